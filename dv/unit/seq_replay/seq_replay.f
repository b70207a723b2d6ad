+incdir+rtl
rtl/rgl_ram_1rw.v
rtl/rgl_replay.v
rtl/rgl_hold_buffer.v
rtl/rgl_hold_beat_buffer.v
rtl/rgl_rx_sequencer.v
dv/bind/rgl_replay_checker.sv
dv/bind/rgl_hold_buffer_checker.sv
dv/bind/rgl_hold_beat_buffer_checker.sv
dv/bind/rgl_rx_sequencer_checker.sv
dv/cov/rgl_cover_replay.sv
dv/cov/rgl_cover_rx_sequencer.sv
dv/unit/seq_replay/seq_replay_pkg.sv
dv/unit/seq_replay/tb.sv

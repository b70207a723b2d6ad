# Receive sequencer at 64 hold slots, flits as beats: deliveries in sequence order, each number once, with the words shown. Bounded (BMC), depth 16 cycles from reset (four flits at x4), no induction.
[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -I rtl --top rgl_rx_sequencer_formal rtl/rgl_ram_1rw.v rtl/rgl_hold_buffer.v rtl/rgl_hold_beat_buffer.v rtl/rgl_rx_sequencer.v dv/formal/rgl_rx_sequencer_formal.sv
prep -top rgl_rx_sequencer_formal

[files]
rtl/rgl_defs.vh rtl/rgl_defs.vh
rtl/rgl_seq.vh rtl/rgl_seq.vh
rtl/rgl_ram_1rw.v rtl/rgl_ram_1rw.v
rtl/rgl_hold_buffer.v rtl/rgl_hold_buffer.v
rtl/rgl_hold_beat_buffer.v rtl/rgl_hold_beat_buffer.v
rtl/rgl_rx_sequencer.v rtl/rgl_rx_sequencer.v
dv/formal/rgl_rx_sequencer_formal.sv dv/formal/rgl_rx_sequencer_formal.sv

-f rtl/rgl_link.f
+incdir+dv/tb
dv/tb/rgl_port_if.sv
dv/tb/rgl_tb_pkg.sv
dv/tb/tb_top.sv
dv/bind/rgl_tx_packer_checker.sv
dv/bind/rgl_tx_protect_checker.sv
dv/bind/rgl_replay_checker.sv
dv/bind/rgl_lane_stripe_checker.sv
dv/bind/rgl_tx_beat_protect_checker.sv
dv/bind/rgl_width_ctrl_checker.sv
dv/bind/rgl_rx_fec_checker.sv
dv/bind/rgl_rx_beat_fec_checker.sv
dv/bind/rgl_hold_buffer_checker.sv
dv/bind/rgl_hold_beat_buffer_checker.sv
dv/bind/rgl_rx_sequencer_checker.sv
dv/bind/rgl_rx_unpacker_checker.sv
dv/bind/rgl_rx_ring_checker.sv
dv/bind/rgl_rx_beat_parse_checker.sv
dv/bind/rgl_flow_control_checker.sv
dv/bind/rgl_regs_checker.sv
dv/cov/rgl_cover_tx_packer.sv
dv/cov/rgl_cover_tx_protect.sv
dv/cov/rgl_cover_replay.sv
dv/cov/rgl_cover_width_ctrl.sv
dv/cov/rgl_cover_rx_fec.sv
dv/cov/rgl_cover_rx_sequencer.sv
dv/cov/rgl_cover_rx_unpacker.sv
dv/cov/rgl_cover_flow_control.sv
dv/cov/rgl_cover_regs.sv

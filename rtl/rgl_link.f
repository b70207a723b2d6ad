+incdir+rtl
rtl/rgl_ram_1rw.v
rtl/rgl_tx_packer.v
rtl/rgl_crc64_bytes.v
rtl/rgl_rs_parity.v
rtl/rgl_rs_correct.v
rtl/rgl_rs_beat_syndrome.v
rtl/rgl_rs_beat_remainder.v
rtl/rgl_rs_beat_correct.v
rtl/rgl_rx_beat_crc_term.v
rtl/rgl_tx_beat_protect.v
rtl/rgl_rx_beat_fec.v
rtl/rgl_tx_protect.v
rtl/rgl_replay.v
rtl/rgl_lane_stripe.v
rtl/rgl_width_frame.v
rtl/rgl_width_msg.v
rtl/rgl_width_arm.v
rtl/rgl_width_ctrl.v
rtl/rgl_rx_flit_fec.v
rtl/rgl_rx_fec.v
rtl/rgl_hold_buffer.v
rtl/rgl_hold_beat_buffer.v
rtl/rgl_rx_sequencer.v
rtl/rgl_rx_parse_prefix.v
rtl/rgl_rx_parse_step2.v
rtl/rgl_rx_parse_step4.v
rtl/rgl_rx_parse_step8.v
rtl/rgl_rx_parse_step16.v
rtl/rgl_rx_parse_step32.v
rtl/rgl_rx_parse_reach.v
rtl/rgl_rx_parse_decode.v
rtl/rgl_rx_parse_double.v
rtl/rgl_rx_parse_chain.v
rtl/rgl_rx_parse.v
rtl/rgl_rx_beat_prefix.v
rtl/rgl_rx_beat_step2.v
rtl/rgl_rx_beat_step4.v
rtl/rgl_rx_beat_step8.v
rtl/rgl_rx_beat_decode.v
rtl/rgl_rx_beat_parse.v
rtl/rgl_rx_compact.v
rtl/rgl_rx_beat_compact.v
rtl/rgl_rx_ring_take.v
rtl/rgl_rx_ring_shift.v
rtl/rgl_rx_ring_merge.v
rtl/rgl_rx_ring.v
rtl/rgl_rx_credit.v
rtl/rgl_rx_slot_scan.v
rtl/rgl_rx_format.v
rtl/rgl_rx_unpacker.v
rtl/rgl_flow_control.v
rtl/rgl_regs.v
rtl/rgl_link.v

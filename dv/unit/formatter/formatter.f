+incdir+rtl
rtl/rgl_ram_1rw.v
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
dv/bind/rgl_rx_unpacker_checker.sv
dv/bind/rgl_rx_ring_checker.sv
dv/bind/rgl_rx_beat_parse_checker.sv
dv/cov/rgl_cover_rx_unpacker.sv
dv/unit/formatter/tb_rx_unpacker.sv

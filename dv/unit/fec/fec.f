+incdir+rtl
rtl/rgl_crc64_bytes.v
rtl/rgl_rs_parity.v
rtl/rgl_rs_correct.v
rtl/rgl_rs_beat_remainder.v
rtl/rgl_tx_beat_protect.v
rtl/rgl_tx_protect.v
rtl/rgl_rs_beat_syndrome.v
rtl/rgl_rs_beat_correct.v
rtl/rgl_rx_beat_crc_term.v
rtl/rgl_rx_beat_fec.v
rtl/rgl_rx_flit_fec.v
rtl/rgl_rx_fec.v
dv/bind/rgl_tx_protect_checker.sv
dv/bind/rgl_rx_fec_checker.sv
dv/cov/rgl_cover_tx_protect.sv
dv/cov/rgl_cover_rx_fec.sv
dv/unit/fec/fec_if.sv
dv/unit/fec/fec_tb_pkg.sv
dv/unit/fec/tb.sv

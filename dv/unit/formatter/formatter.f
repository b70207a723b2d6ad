+incdir+rtl
rtl/rgl_ram_1rw.v
rtl/rgl_rx_parse.v
rtl/rgl_rx_ring.v
rtl/rgl_rx_format.v
rtl/rgl_rx_unpacker.v
dv/bind/rgl_rx_unpacker_checker.sv
dv/unit/formatter/tb_rx_unpacker.sv

+incdir+rtl
rtl/rgl_tx_packer.v
dv/bind/rgl_tx_packer_checker.sv
dv/cov/rgl_cover_tx_packer.sv
dv/unit/packer/packer_if.sv
dv/unit/packer/packer_tb_pkg.sv
dv/unit/packer/tb.sv

+incdir+rtl
rtl/rgl_tx_packer.v
dv/bind/rgl_tx_packer_checker.sv
dv/unit/packer/packer_if.sv
dv/unit/packer/packer_tb_pkg.sv
dv/unit/packer/tb.sv

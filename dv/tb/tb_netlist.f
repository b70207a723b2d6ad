+define+TB_NETLIST
+incdir+rtl
+incdir+dv/tb
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/tb/rgl_port_if.sv
dv/tb/rgl_tb_pkg.sv
dv/tb/tb_top.sv

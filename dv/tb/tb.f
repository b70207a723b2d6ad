-f rtl/rgl_link.f
+incdir+dv/tb
dv/tb/rgl_port_if.sv
dv/tb/rgl_tb_pkg.sv
dv/tb/tb_top.sv

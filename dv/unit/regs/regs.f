+incdir+rtl
rtl/rgl_regs.v
dv/bind/rgl_regs_checker.sv
dv/unit/regs/tb_regs.sv

+incdir+rtl
rtl/rgl_regs.v
dv/bind/rgl_regs_checker.sv
dv/cov/rgl_cover_regs.sv
dv/unit/regs/tb_regs.sv

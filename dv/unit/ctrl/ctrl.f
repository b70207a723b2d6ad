+incdir+rtl
+incdir+dv/unit/ctrl
rtl/rgl_flow_control.v
rtl/rgl_width_frame.v
rtl/rgl_width_msg.v
rtl/rgl_width_arm.v
rtl/rgl_width_ctrl.v
rtl/rgl_lane_stripe.v
rtl/rgl_regs.v
dv/bind/rgl_flow_control_checker.sv
dv/bind/rgl_width_ctrl_checker.sv
dv/bind/rgl_lane_stripe_checker.sv
dv/bind/rgl_regs_checker.sv
dv/cov/rgl_cover_flow_control.sv
dv/cov/rgl_cover_width_ctrl.sv
dv/cov/rgl_cover_regs.sv
dv/unit/ctrl/ctrl_end_if.sv
dv/unit/ctrl/ctrl_end.sv
dv/unit/ctrl/ctrl_tb_pkg.sv
dv/unit/ctrl/tb.sv

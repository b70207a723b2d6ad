# Transmit credits at LANES=4: the sender stays within every received limit, is charged exactly what it sends, a set flag covers one more beat, and a flag set while a beat waits is still covered. Unbounded: k-induction, depth 10 (the base case covers link-up and the first beats).
[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl --top rgl_credit_formal rtl/rgl_flow_control.v dv/formal/rgl_credit_formal.sv
prep -top rgl_credit_formal

[files]
rtl/rgl_defs.vh rtl/rgl_defs.vh
rtl/rgl_flow_control.v rtl/rgl_flow_control.v
dv/formal/rgl_credit_formal.sv dv/formal/rgl_credit_formal.sv

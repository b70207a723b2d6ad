# Receive sequencer at 64 hold slots: deliveries in sequence order, each number once, with the words shown. Bounded (BMC), depth 12 cycles from reset, no induction.
[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -I rtl --top rgl_rx_sequencer_formal rtl/rgl_ram_1rw.v rtl/rgl_hold_buffer.v rtl/rgl_rx_sequencer.v dv/formal/rgl_rx_sequencer_formal.sv
prep -top rgl_rx_sequencer_formal

[files]
rtl/rgl_defs.vh rtl/rgl_defs.vh
rtl/rgl_ram_1rw.v rtl/rgl_ram_1rw.v
rtl/rgl_hold_buffer.v rtl/rgl_hold_buffer.v
rtl/rgl_rx_sequencer.v rtl/rgl_rx_sequencer.v
dv/formal/rgl_rx_sequencer_formal.sv dv/formal/rgl_rx_sequencer_formal.sv

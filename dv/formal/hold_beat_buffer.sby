# Small build's hold buffer, 4 slots of four beats of 2 bits: a release read of a beat returns its last hold write, with reads and writes an odd number of cycles apart. Bounded (BMC), depth 18 cycles from reset, no induction.
[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -I rtl --top rgl_hold_beat_buffer_formal rtl/rgl_ram_1rw.v rtl/rgl_hold_beat_buffer.v dv/formal/rgl_hold_beat_buffer_formal.sv
prep -top rgl_hold_beat_buffer_formal
memory_map

[files]
rtl/rgl_defs.vh rtl/rgl_defs.vh
rtl/rgl_ram_1rw.v rtl/rgl_ram_1rw.v
rtl/rgl_hold_beat_buffer.v rtl/rgl_hold_beat_buffer.v
dv/formal/rgl_hold_beat_buffer_formal.sv dv/formal/rgl_hold_beat_buffer_formal.sv

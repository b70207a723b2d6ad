# Hold buffer, 8 slots of 4 bits: a release read returns the slot's last hold write. Prove (abc pdr, unbounded).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl --top rgl_hold_buffer_formal rtl/rgl_ram_1rw.v rtl/rgl_hold_buffer.v dv/formal/rgl_hold_buffer_formal.sv
prep -top rgl_hold_buffer_formal
memory_map

[files]
rtl/rgl_defs.vh rtl/rgl_defs.vh
rtl/rgl_ram_1rw.v rtl/rgl_ram_1rw.v
rtl/rgl_hold_buffer.v rtl/rgl_hold_buffer.v
dv/formal/rgl_hold_buffer_formal.sv dv/formal/rgl_hold_buffer_formal.sv

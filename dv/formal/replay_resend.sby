# Replay unit at LANES=4, the proofs before assumed: no selective or go-back-N resend is decided for an acknowledged number, and the slot leaves in T3 with the number decided. Unbounded: k-induction, depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl -G STEP=4 --top rgl_replay_formal rtl/rgl_ram_1rw.v rtl/rgl_replay.v dv/formal/rgl_replay_formal.sv
prep -top rgl_replay_formal
memory_map

[files]
rtl/rgl_defs.vh rtl/rgl_defs.vh
rtl/rgl_seq.vh rtl/rgl_seq.vh
rtl/rgl_ram_1rw.v rtl/rgl_ram_1rw.v
rtl/rgl_replay.v rtl/rgl_replay.v
dv/formal/rgl_replay_formal.sv dv/formal/rgl_replay_formal.sv

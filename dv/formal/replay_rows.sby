# Replay unit at LANES=4 (64 rows, 10-bit numbers), first of a chain: a valid row holds one unacknowledged number that maps to it and is written only when free, the span stays within half the sequence space, and the queue head's number is the head entry's. Proved for the row of a free watched number, so for every row. Unbounded: k-induction, depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl -G STEP=1 --top rgl_replay_formal rtl/rgl_ram_1rw.v rtl/rgl_replay.v dv/formal/rgl_replay_formal.sv
prep -top rgl_replay_formal
memory_map

[files]
rtl/rgl_defs.vh rtl/rgl_defs.vh
rtl/rgl_seq.vh rtl/rgl_seq.vh
rtl/rgl_ram_1rw.v rtl/rgl_ram_1rw.v
rtl/rgl_replay.v rtl/rgl_replay.v
dv/formal/rgl_replay_formal.sv dv/formal/rgl_replay_formal.sv

# Replay unit at LANES=4, standing apart from the chain: every cycle the replay timer expires exactly when it runs, no ack makes progress, and REPLAY_TIMER as held in the cycle before is not 0 and is reached by the count plus one. Unbounded: k-induction, depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl -G STEP=7 --top rgl_replay_formal rtl/rgl_ram_1rw.v rtl/rgl_replay.v dv/formal/rgl_replay_formal.sv
prep -top rgl_replay_formal
memory_map

[files]
rtl/rgl_defs.vh rtl/rgl_defs.vh
rtl/rgl_seq.vh rtl/rgl_seq.vh
rtl/rgl_ram_1rw.v rtl/rgl_ram_1rw.v
rtl/rgl_replay.v rtl/rgl_replay.v
dv/formal/rgl_replay_formal.sv dv/formal/rgl_replay_formal.sv

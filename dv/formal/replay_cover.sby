# Replay unit at LANES=4 with every replay property assumed: a row freed by a held range, a resend from the side store, a go-back-N resend of the watched number and a queued nak that waits a slot are each reached. Cover, depth 20; an unreached point fails. VCD traces are off because writing them took longer than the search.
[options]
mode cover
depth 20
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl -G STEP=6 --top rgl_replay_formal rtl/rgl_ram_1rw.v rtl/rgl_replay.v dv/formal/rgl_replay_formal.sv
prep -top rgl_replay_formal
memory_map

[files]
rtl/rgl_defs.vh rtl/rgl_defs.vh
rtl/rgl_seq.vh rtl/rgl_seq.vh
rtl/rgl_ram_1rw.v rtl/rgl_ram_1rw.v
rtl/rgl_replay.v rtl/rgl_replay.v
dv/formal/rgl_replay_formal.sv dv/formal/rgl_replay_formal.sv

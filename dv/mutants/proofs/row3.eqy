# The shown flags differ only in the two cycles after a reset, while the
# arrival flags that qualify them are low. They are left unmatched, and the
# delivery decision is proved with the arrival pipeline as its own state.
[match rgl_rx_sequencer]
gold-nomatch shown_r3_reg,shown_r4_reg

[collect *]
join *

[partition rgl_rx_sequencer]
name row3 deliver_now,fresh,good_flit,arr_r3_reg,arr_r4_reg

[strategy row3]
use sby
pin rgl_rx_sequencer.row3
apply rgl_rx_sequencer.row3
depth 4

# The widest partitions are proved by one step of induction, which takes far
# less time than the SAT step on the widest of them.
[strategy wide]
use sby
depth 1
pin rgl_rx_sequencer.data_r3_reg
pin rgl_rx_sequencer.data_r4_reg
pin rgl_rx_sequencer.upk_words
apply rgl_rx_sequencer.data_r3_reg
apply rgl_rx_sequencer.data_r4_reg
apply rgl_rx_sequencer.upk_words

# Every other partition keeps its match on every net, so one step proves it.
[strategy step]
use sat
depth 1

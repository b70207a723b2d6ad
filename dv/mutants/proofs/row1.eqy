# The changed flags and the counts built from them differ for two cycles
# after the link leaves active, while every limit is zero and then at most one
# has been updated. They are left unmatched, and the partition that uses them
# holds the credit counters and the charge pipeline as its own state, so an
# induction of four steps sees the link leave active.
[match rgl_flow_control]
gold-nomatch st1_pools_reg,st2_pools_reg,pending,pool_ok.in_flight,pool_ok.hdr_need,pool_ok.data_need

[collect *]
join *

[partition rgl_flow_control]
name row1 accept,g_tx_pool*,tx_avail_flat,pool_ok*,pool_good,flag_good,st1_start_reg,st2_*_reg,hdr_lo,hdr_hi,data_lo,data_hi

[strategy row1]
use sby
pin rgl_flow_control.row1
apply rgl_flow_control.row1
depth 4

# Every other partition keeps its match on every net, so one step proves it.
[strategy step]
use sat
depth 1

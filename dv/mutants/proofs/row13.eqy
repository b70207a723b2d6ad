# The beat count differs while framing waits to restart, which masks it, and
# it keeps its value for as long as no beat arrives. No fixed induction depth
# covers that wait, so the framing partition is proved by property-directed
# reachability.
[match rgl_lane_stripe]
gold-nomatch beat_reg

[collect *]
join *

[partition rgl_lane_stripe]
name row13 restart_reg,flit_start,beat_index
# ten receive bytes a partition, as a partition of one byte takes less time to
# prove than to start
merge /g_rx_byte\[(\d*)0\]\.value/ /g_rx_byte\[\1\d\]\..*/

[strategy row13]
use sby
pin rgl_lane_stripe.row13
apply rgl_lane_stripe.row13
engine abc pdr

# The widest partitions are proved by one step of induction, which takes far
# less time than the SAT step on the widest of them.
[strategy wide]
use sby
depth 1
pin rgl_lane_stripe.assembly_next
pin rgl_lane_stripe.assembly_reg
pin rgl_lane_stripe.phy_tx_data
pin rgl_lane_stripe.phy_tx_data_reg
pin rgl_lane_stripe.rx_flit
pin rgl_lane_stripe.rx_flit_reg
pin rgl_lane_stripe.g_tx_beat.g_tx_width.0.parts
pin rgl_lane_stripe.g_tx_beat.g_tx_width.1.parts
pin rgl_lane_stripe.g_tx_beat.g_tx_width.2.parts
pin rgl_lane_stripe.g_tx_beat.g_tx_width.0.share_bits
pin rgl_lane_stripe.g_tx_beat.g_tx_width.1.share_bits
pin rgl_lane_stripe.g_tx_beat.g_tx_width.2.share_bits
pin rgl_lane_stripe.g_tx_beat.tx_lanes
pin rgl_lane_stripe.g_tx_beat.tx_lanes_by_width
pin rgl_lane_stripe.g_tx_beat.tap2_reg
pin rgl_lane_stripe.g_tx_beat.tap3_reg
pin rgl_lane_stripe.g_tx_beat.source
pin rgl_lane_stripe.g_tx_flit.tx_lanes
pin rgl_lane_stripe.g_tx_flit.tx_lanes_by_width
pin rgl_lane_stripe.g_tx_flit.unused_beat
pin rgl_lane_stripe.g_tx_flit.g_tx_width.0.beat
pin rgl_lane_stripe.g_tx_flit.g_tx_width.1.beat
pin rgl_lane_stripe.g_tx_flit.g_tx_width.2.beat
pin rgl_lane_stripe.g_tx_flit.g_tx_width.3.beat
pin rgl_lane_stripe.g_tx_flit.g_tx_width.1.g_many.beats
pin rgl_lane_stripe.g_tx_flit.g_tx_width.2.g_many.beats
pin rgl_lane_stripe.g_tx_flit.g_tx_width.3.g_many.beats
apply rgl_lane_stripe.assembly_next
apply rgl_lane_stripe.assembly_reg
apply rgl_lane_stripe.phy_tx_data
apply rgl_lane_stripe.phy_tx_data_reg
apply rgl_lane_stripe.rx_flit
apply rgl_lane_stripe.rx_flit_reg
apply rgl_lane_stripe.g_tx_beat.g_tx_width.0.parts
apply rgl_lane_stripe.g_tx_beat.g_tx_width.1.parts
apply rgl_lane_stripe.g_tx_beat.g_tx_width.2.parts
apply rgl_lane_stripe.g_tx_beat.g_tx_width.0.share_bits
apply rgl_lane_stripe.g_tx_beat.g_tx_width.1.share_bits
apply rgl_lane_stripe.g_tx_beat.g_tx_width.2.share_bits
apply rgl_lane_stripe.g_tx_beat.tx_lanes
apply rgl_lane_stripe.g_tx_beat.tx_lanes_by_width
apply rgl_lane_stripe.g_tx_beat.tap2_reg
apply rgl_lane_stripe.g_tx_beat.tap3_reg
apply rgl_lane_stripe.g_tx_beat.source
apply rgl_lane_stripe.g_tx_flit.tx_lanes
apply rgl_lane_stripe.g_tx_flit.tx_lanes_by_width
apply rgl_lane_stripe.g_tx_flit.unused_beat
apply rgl_lane_stripe.g_tx_flit.g_tx_width.0.beat
apply rgl_lane_stripe.g_tx_flit.g_tx_width.1.beat
apply rgl_lane_stripe.g_tx_flit.g_tx_width.2.beat
apply rgl_lane_stripe.g_tx_flit.g_tx_width.3.beat
apply rgl_lane_stripe.g_tx_flit.g_tx_width.1.g_many.beats
apply rgl_lane_stripe.g_tx_flit.g_tx_width.2.g_many.beats
apply rgl_lane_stripe.g_tx_flit.g_tx_width.3.g_many.beats

# Every other partition keeps its match on every net, so one step proves it.
[strategy step]
use sat
depth 1

Redgum-LL microarchitecture
===========================

These notes give the timing of every signal that passes between units inside
``rgl_link``. What is seen at the ports is in the interface specification; the
names below are the wires of ``rgl_link.v`` and the fields of ``rgl_defs.vh``.

Cycle names
-----------

We name cycles relative to an event at the port. A register loaded at the end
of cycle *n* is visible in cycle *n+1*.

Transmit, relative to the cycle T0 in which a client beat is accepted
(``s_tx_valid`` and ``s_tx_ready`` both high):

======  ==============================================================
cycle   work
======  ==============================================================
T0      accept, credit-ready flags applied, charges start
T1      beat visible in the packer's stage-1 register; prefixes formed;
        queued words and the beat's words placed into the flit share
        through the rotator; slot use known (``rp_slot_new``)
T2      flit register visible (``pk_flit_words``); CRC and parity terms
        of the payload region (``tp_pay_crc``, ``tp_pay_parity``);
        replay row written (new flit) or read (resend)
T3      payload from the stage-3 copy or from the replay row; link payload
        assembled; CRC and parity completed; ``tp_flit`` presented
T4      PHY output register (``phy_tx_data``) holds the beat
======  ==============================================================

Receive, relative to the cycle R0 in which the flit's last beat is on
``phy_rx_data``:

======  ==============================================================
cycle   work
======  ==============================================================
R1      assembled flit visible (``ls_rx_flit``); syndromes, locate and
        correct
R2      corrected payload visible (``fe_flit_words``, ``fe_flit_count``);
        sequencer selects the unpacker input (arrival or release);
        unpacker decodes every word as a prefix and builds the successor
        pointers 1 to 4 steps on without the used-word count; CRC tree
R3      CRC compare, link payload decode; unpacker forms the pointers 8,
        16, 24 and 32 steps on and, for every word, the words it reaches in
        fewer than 8 steps
R4      ``fe_good`` and ``fe_lp`` visible; sequencer decision
        (``sq_upk_deliver``); unpacker walks from its carry register to the
        prefix positions, applies the used-word count, and picks the exit
        carry
R5      formatter packs segments
R6      ``m_rx_*`` output register holds the first words
======  ==============================================================

So the transmit latency is exactly 4 cycles and the receive latency exactly 6
cycles after the last beat, at x16 on the large build.

Transmit framing
----------------

``rgl_width_ctrl`` owns the transmit flit framing. Its outputs are registered
and aligned with T1, the cycle in which a share is placed:

* ``wc_tx_run`` is high while flit slots run. It changes only at a slot
  boundary, so a slot that has started always completes its shares, even if
  the PHY drops ready. Beats that reach the output register while
  ``phy_ready`` is low are dropped by the PHY and recovered by replay.
* A slot in which ``phy_ready`` was low in any share cycle is followed by at
  least one cycle with ``wc_tx_run`` low, even if ``phy_ready`` has risen
  again by its last share. The framing then restarts at full width with slot
  index 0, as the partner's receiver does at the rise.
* ``wc_tx_slot_start`` and ``wc_tx_slot_end`` mark the first and last share of
  a flit slot. At x16 on the large build both are high in every cycle.
* ``wc_tx_share`` is the share (beat) index within the flit and
  ``wc_tx_width`` the width code in force for that flit.

Share *k* of a flit at *W* lanes holds payload words 4Wk up to
min(4W(k+1), 59) - 1. The flit is sent as 16/W beats and beat *k* carries
flit bytes 16Wk to 16W(k+1) - 1.

The beats that a retraining leaves behind are dropped at the lane striper, not
in the framing. The striper marks a share stale from any cycle with
``phy_ready`` low until the framing's idle cycle reaches T3 with ``phy_ready``
high in that cycle and the one before. An idle cycle that reaches T3 by the
rise left the framing before it restarted, so it does not end the mark. The
mark travels with the share to the output register, and a share in flight when
``phy_ready`` falls is marked on its way. A stale beat loaded while
``phy_ready`` is high is not sent. One loaded while it is low is sent unless
``phy_ready`` rises in the cycle it is on ``phy_tx_data``, where a gate on
``phy_tx_valid`` withholds it. So the first beat after a rise is beat 0 of the
restarted framing, at most the rest of a slot, the idle cycle and the lead
after the rise (11 cycles at x2 on the large build, 22 at x1 on the small
build).

Every other unit sees each slot complete. A dropped flit keeps its replay row,
sequence number and credits and counts as sent. It is resent as a flit that
the PHY dropped while not ready is, by the go-back-N that the rise starts, by a
nak or by the replay timer. Nothing waits for the dropped beats.
``ls_tx_flit_index`` restarts with the stale mark, so it agrees with the
framing's slot index for L0p.

Packer
------

``rp_slot_new`` is driven by the replay unit in every share cycle (T1) of a
slot that was given to new data. In those cycles the packer moves up to one
share of words from its queue, then from the stage-1 beat, into the flit
register. Words are taken in stream order and a packet's prefix is written
when its first word is placed. The packer clears the flit register at the
start of each slot, so unused words are zero.

If a share is not filled while a packet is open (the client paused in the
middle of a packet), the flit closes: later shares of the slot place nothing
and the used-word count stays where it is. If a share is not filled at a
packet boundary, the rest of the share is padding (zero words) and later
shares go on placing words. The used-word count is the index after the last
placed word that is not padding.

In T2 the packer presents ``pk_flit_words`` (the flit register),
``pk_flit_count``, ``pk_share_valid`` and ``pk_share`` (the share placed in
T1) and ``pk_flit_done`` (that share was the slot's last). These follow the
framing in every slot, so they also mark slots not given to new data, whose
count is zero. ``pk_accept`` is high in T0.

The packer accepts a beat only when the link is active, ``rp_row_free`` is
set, its queue is below its threshold (all three registered) and, for every
class that starts a packet in the beat, ``credit_ready`` is set. After the
link leaves the active state the rest of an open packet is accepted and
dropped.

Replay and slot scheduling
--------------------------

The replay unit decides each slot's use in the slot's first share cycle (T1)
from its registered state: selective resend, then go-back-N, then new data,
then NOP. While the link is not active every slot carries an init flit.

A new flit is written to its row (sequence number modulo the row count) in T2
of the slot's last share, if ``pk_flit_count`` is not zero, with the payload
words, the used-word count and the CRC and parity terms of the payload region
(``tp_pay_crc``, ``tp_pay_parity``). A resend reads its row in T2 of the
slot's first share. Each slot does one access, and a slot's access is always
later than the previous slot's, so one single-port row suffices.

Selective resends wait in a 16-entry queue. A received selective nak adds
its number, and so does a received held range whose missing number is the
oldest unacknowledged flit, when that flit is in neither the queue nor a side
entry. The queue entries and side entries are compared in parallel, so the
held range costs no row lookup. A resend decided from the queue copies its
row to a free side entry in T3, and from then on held ranges naming that
flit find it there.

The go-back-N keeps a pointer, and each slot it takes resends the first
stored flit (row or side entry) at or after its position: the pointer, or the
number after it once the pointer's own flit has been resent (the resent bit).
Every row and side entry has a go-back-N flag, which is set while its number
*n* lies less than 512 after the pointer *p*, so (*n* − *p*) mod 1024 < 512,
except for *p* itself while the resent bit is set. The decision uses only the
OR of the valid and flag bits, and the pointer does not reach it. The flags
follow the pointer, by the first of these rules that applies in the cycle:

* A restart sets the flag of every number from its start on and clears the
  others. A restart at a go-back-N nak compares the nak with every row and
  side entry. A restart at the oldest unacknowledged flit or at the ack
  (timer expiry, retrain) sets every flag, because every stored number then
  lies ahead. A restart in the cycle of a go-back-N step wins over the step,
  for the pointer and for every flag, the flit of the step included.
* A go-back-N step clears the flag of the flit it resends, unless a
  go-back-N nak that counts names that flit in the same cycle. Selective
  resends leave the flags alone.
* An ack that passes a waiting pointer takes the pointer along and sets
  every flag.

A row written in the cycle takes the flag that its number has against the
pointer of the next cycle. A side copy is made in the decision cycle of its
selective slot, so never in a step, and takes the flag that the row's number
has after the cycle, a restart or ack pass of the cycle included. It becomes
valid only if no ack or held range of the same cycle frees its flit. The
flags count only while the go-back-N runs, and a start always restarts a
go-back-N that is not running, so they need no other upkeep. The replay
checker compares the flag of every stored flit with the formula in every
cycle of a go-back-N, with the resent bit as the nak compare below leaves it.

The ack test comes late in the cycle and every flag depends on it, so we keep
its path short:

* ``span_reg`` holds ``next_reg`` − ``base_reg``, so the ack test is one
  subtract from ``next_reg`` and one compare. Its four next values (ack or
  none, row write or none) are formed ahead and selected late. The replay
  checker asserts that it equals the difference in every cycle.
* The restart, flag-set and nak-fix terms are formed once for an ack that
  counts and once for none, and the ack test selects between them.
* Each flag's value after a restart at the nak, after a step and while the
  pointer holds comes from early terms, and these three terms only select.

The number to resend is found in the same cycle. A row holds only numbers
whose low bits are its index, so a number splits into its row and its page,
the bits above the index (two on the large build, four on the small build).
The flagged numbers lie within 512 after the pointer, so the first is the
lowest flagged number in the pointer's half of the number space, or, if that
half has none, the lowest in the other half. Every page finds its lowest
flagged row by a prefix OR over the rows, all pages in parallel, and the
lowest page that has one is chosen, the pages of the pointer's half first.
Only the pointer's top bit enters the search, in the order of the pages and
of the side entries.

The two side entries are ordered against every row beside the row search. A
row is resent only if it is the first row and no flagged side entry lies at
or before it. A side entry is resent only if no page before its own holds a
flagged row, the first flagged row of its own page is not below it, and no
other flagged side entry lies before it. The result is a one-hot vector over
the rows, which clears the flag of the resent row directly, and the number
is encoded from it apart, for T2 and the pointer. A decision that finds no
flagged entry loads 511 as the number into T2, where it is not sequenced.
The number goes to T2 and moves the pointer onto it with the resent bit set,
so no increment follows the search. A go-back-N nak that counts and names
that flit in the same cycle clears the resent bit one cycle later, by a
compare of registers, and has already kept its flag.

The search reads the registered rows, so an ack or held range that took
effect in the cycle before is already seen, and a freed run costs no slot. A
decision that finds no stored flit ends the go-back-N and gives the slot to
new data, so a flit sent after the go-back-N has ended is never resent by
it, unless a start in the same cycle keeps the go-back-N running. A flit
becomes stored when its row is written, in T2 of its slot's last share, so a
search in that cycle does not see it yet, and neither does a nak. A nak
counts only for a stored flit. A go-back-N nak restarts a running go-back-N
only if it names a number before the position, and a timer expiry or retrain
in the same cycle wins over it, as its start is older.

The replay timer starts when a new flit is written while none is
unacknowledged, loaded with the cycles since the slot's first share cycle (or
since a later ack progress), so it counts from that share cycle at every
width. Every test of ``REPLAY_TIMER`` is made a cycle ahead and
registered: the compare with the count for each way the timer can change
(loaded, counted or cleared) and the test for 0. The expiry in a cycle
therefore uses the value held in the cycle before, and a running count sees
a write one cycle after the register does. The count stops at 0xFFFF
instead of wrapping. It gets there only while the timer is off, and a
non-zero value written after that expires the timer in the cycle after the
register first holds it.

Resends are counted in T3 of the link-payload share, with the transmitter's
flit count, so a slot that a link exit turns into an init flit counts as
neither.

In T3 the replay unit presents ``rp_out_valid`` and ``rp_out_share`` for the
share, ``rp_out_resend`` (words, count, CRC and parity terms come from the
row read), ``rp_out_payload`` (the flit is sequenced) and ``rp_out_seq``. The
payload flag, the sequence number and the row's terms must be valid in the T3
of the link-payload share, the share whose beat holds byte 236. That is the
last share at every width but x1, where it is share 14 of 16 and share 15
carries only bytes 240 to 255.

Link payload and protection
---------------------------

Tx protect keeps a stage-3 copy of the packer's flit register and terms, and
in T3 takes either that copy or the row read. The CRC and the RS parity are
linear, so both are split into the term of the payload region (computed in
T2 and stored with the row) and the term of the link payload and CRC bytes
(computed in T3). A resent flit thus carries a fresh acknowledgement and
message at the cost of a small tree only.

In the link-payload share's T3 tx protect assembles the link payload: the used-word
count (63 for an init flit, 0 for a NOP), the sequence number of a payload
flit, ``sq_ack`` (the next sequence number the local receiver expects) and one
message. Messages come from three sources, each holding ``*_msg_valid`` and
``*_msg`` until a ``*_msg_taken`` pulse: the sequencer (nak and held range),
width control (L0p) and flow control (credit updates and link-init
messages). Flow control's message goes first whenever it is a link init, in
any link state. Flow control presents one while the link is not active, and
while it is active until the first good non-init flit has arrived. Otherwise,
while the link is active, the priority is sequencer, width control, flow
control. ``tp_flit`` with ``tp_flit_valid`` and ``tp_share`` is combinational in
T3; the lane striper registers the beat into ``phy_tx_data``.

Receive path
------------

The lane striper restarts beat phase and flit index on the first valid beat
after ``phy_ready`` rises and presents each assembled flit in R1 with
``ls_rx_flit_valid``. ``ls_rx_flit_index`` is the index of the flit on
``ls_rx_flit``. While ``wc_rx_switch`` is high, the flit two after the one on
``ls_rx_flit`` is assembled at ``wc_rx_width``, and ``wc_rx_width`` also sets
the width at each framing restart. ``ls_tx_flit_index`` counts the flits whose
last share has passed T3 since the transmit framing restarted. The striper
delays ``wc_tx_width`` by two cycles to align it with ``tp_share`` in T3. The FEC unit presents the corrected payload and the used
word count in R2 (not yet CRC-checked) and, in R4, ``fe_lp_valid`` for every
flit, ``fe_good`` and the corrected link payload ``fe_lp``. Every unit that
acts on the link payload (replay, flow control, width control, sequencer)
does so in R4 and only when ``fe_good`` is set.

The sequencer drives the unpacker input in R2: normally the arriving flit
straight from the FEC unit, or a flit released from the hold buffer, which
then takes the place of the arrival (the arrival is held). In R4 it drives
``sq_upk_deliver`` for the flit it gave the unpacker two cycles earlier. Only
delivered flits move the unpacker's carry.

``sq_ack`` is the commit point, a register (``commit_reg``) that names the
first number after the release pointer that is not held. The sequencer keeps
three registers for it and for the held ranges, all updated in R4 from the
registered slot state:

* ``commit_reg`` jumps to one past the highest held number when the
  valid-slot count equals the distance from the release pointer to that
  number (nothing missing). Otherwise, while its own number is held, it
  moves to one past ``run_reg``, or by one when the run is empty. It also
  moves by one when an arrival is delivered on arrival.
* ``run_reg`` is the last of the run of held numbers after ``commit_reg``. It
  jumps to the highest held number when the count shows that only
  ``commit_reg`` is missing, and otherwise walks one number a cycle by
  looking up the slot after it.
* ``top_gap_reg`` is the highest missing number below the highest held one.
  It is set by a hold that lands more than one number above the highest held
  number and cleared by the hold that fills it.

A walk alone would trail a steady arrival stream for good once a second gap
has closed, so the count jumps are what keep the acknowledgement within a
cycle of the arrivals in the usual case of one gap.

Held ranges are of two kinds, which alternate while both are ready:

* The first names ``commit_reg`` and the value ``run_reg`` takes next. It is
  ready whenever the slot lookups of ``commit_reg`` and of the number after it
  show the first missing and the second held. It does not wait for
  ``run_reg``, which still lies behind ``commit_reg`` in the cycle after a
  jump onto a gap, and it names the highest held number as soon as the count
  shows ``commit_reg`` alone missing.
* The second names ``top_gap_reg`` and the highest held number. It is ready
  while ``top_gap_reg`` lies after ``commit_reg`` with a held number above it.

While ``commit_reg`` is itself held, because it walks after a jump that
landed short of the next gap, only the second kind can be ready.

A go-back-N nak is formed by a drop while no other waits for the message
register or is outstanding. It names ``hi_reg`` (the release pointer when
nothing is held) and is outstanding until that number is held or delivered,
or until the nak retry. The arrival's number is compared with it in R4 beside
the hold decision, so a drop in the next cycle already sees the nak ended.

The held-range repeat count runs from the send cycle of the last range. A
message is taken in T3 of the link-payload share, and its flit's last beat
leaves a fixed number of cycles later at every width but x1, where the link
payload is taken in share 14 and leaves with share 15, a cycle later. The
sequencer follows ``wc_tx_width`` to T2 and T3. A range taken at x1 starts
the count one lower, and a flit at x1 in T2, which would take the next range
in the following cycle, adds one to the count that range is due by. Each
range is then sent from the last one's send cycle plus ``HELD_REPEAT``, also
across a change of width. Width control follows the same two widths for its
L0p timers: the abandon count of a request taken at x1 starts one lower, and
an answer is offered or dropped by the send delay of a flit that would take
it in the next cycle. The framing width alone would be wrong for the last
flit before a switch, which is still in T2 and T3 when the framing already
runs at the new width.

The duplicate test compares the arrival with ``commit_reg``, and the hold
distance test with the release pointer. The valid-slot count is updated by
selecting between its two next values (with and without the hold) by the
hold decision, so that no adder follows the decision on the path from the
received link payload.

The unpacker returns credits per pool as ``up_ret_hdr`` (packets) and
``up_ret_data`` (body words) in the cycle a packet's last word leaves
``m_rx``, summed straight from the ``m_rx`` output register. Flow control
returns non-posted header credits on ``m_rx_np_done`` instead. It loads its
message register with each limit plus the returns of the same cycle, so an
update formed in cycle *F* holds every return made up to *F* - 1.

The sums do not match each end to the packet that owns it. Because every
``m_rx`` beat keeps the segment rules of the specification, a packet that
starts in the beat ends in it exactly when an end follows in a later
segment, or in its own segment when it starts at word 0. The packet left
open by the last beat ends in this one when an end comes before the beat's
first start, other than an end in a segment whose start is at word 0. Each
ended packet adds its length + 1 from its own segment's ``m_rx_length``, so
the words come straight from the register with no select, and the open
packet adds its registered word count. We keep the pool and word count of
the last packet started as a beat leaves, as the open packet of the next.

The terms of a pool (up to eight started packets and the open one) go
through a carry-save tree of full-adder rows and one parallel prefix add.
Flow control adds the sum to the low 12 bits of each limit with a second
parallel prefix add, and the carry out picks the top four bits or their
increment. The path from ``m_rx`` to the message register has no other
adder and no select of an owner.

Receive prefix parse
~~~~~~~~~~~~~~~~~~~~

On the large build the parse takes every payload word as a possible prefix
and follows the chain of prefixes by pointer doubling, so no stage steps
through the flit word by word. It is built as three stage modules, one per
cycle:

* ``rgl_rx_parse_decode`` (R2) decodes each word and builds the successor
  pointers 1, 2 and 4 steps on, without the used-word count.
* ``rgl_rx_parse_double`` (R3) builds the pointers 3, 5 to 8, 16, 24 and 32
  steps on, and from the pointers 1 to 7 steps on the reach row of each word
  (the words it reaches in 0 to 7 steps).
* ``rgl_rx_parse_chain`` (R4) walks from the one-hot carry register 32 steps
  and then 8, 16 and 24 steps on, adds the reach rows of the words found,
  applies the used-word count and picks the exit carry.

The decode and doubling stages hold their registers and little else. The word
decode (``rgl_rx_parse_prefix``), each lookup level of the doubling
(``rgl_rx_parse_step2`` and ``_step4`` in R2, ``_step8``, ``_step16`` and
``_step32`` in R3) and the reach rows (``rgl_rx_parse_reach``) are modules of
their own, and synthesis keeps them. The netlist is then proved equal to the
RTL one level at a time, which the stages as a whole did not allow. Two levels
in one cycle never share a module, as an equivalence job takes every place of
its module at once.

The exit carry, its one-hot copy and the open short-packet flag are ORed over
the words from the fields of the chain's last word. This OR lies on the carry
loop. Synthesis of the whole block once built it as a chain of some 18 gates,
so it is written in levels of four words, and the first two levels are kept
nets.

On the small build ``rgl_rx_beat_decode`` is built the same way, from the
word decode ``rgl_rx_beat_prefix`` and the three doubling steps
``rgl_rx_beat_step2``, ``_step4`` and ``_step8``.

Receive ring and formatter
~~~~~~~~~~~~~~~~~~~~~~~~~~

The parse presents each delivered flit in R5 with its 59 words and, for each
word, a tag (body, last body word, prefix, last body word of a packet below 8
body words), a skip flag (padding, or past the used-word count) and the two
flags of the slot scan: the word takes a client slot, and the position rounds
up to the next segment after it. The formatter lays words out into one beat of
*S* segments (*S* = ``LANES/2``) and loads the ``m_rx`` output register. It
takes words from one of three sources, in this order:

1. the hold register, which keeps the words of the last flit or chunk that did
   not fit in its beat;
2. the ring, whenever it is not empty, through its merged source, which can
   also hold the arriving flit's first words (below);
3. the arriving flit (the bypass).

On the small build the arrival is a 16-word beat and not a flit (see
"Receive beats" below), and the rest is otherwise the same.

This order is the age of the words. An arriving flit is written to the ring
whenever the hold register or the ring holds a word, and the hold register is
loaded only from the source that the formatter takes in that cycle, so words
never pass each other.

Bypass. A flit goes to the formatter in R5 when the hold register is empty and
the ring's empty flag is set. What fits in the beat is loaded into the output
register at the end of R5 and is on ``m_rx`` in R6. The rest moves to the hold
register and leaves in the next beats. A flit of packets of 8 body words or
more has no rest, because 59 words never need more than 64 slots without a
round-up, so this is the path of the fixed receive latency.

Hold register. The hold register keeps a fit flag for each entry and not
the run of entries taken, and the run is formed from those flags at the start
of the next cycle, out of the scan's path. Whether a live entry is left over
is found beside the run: some entry does not fit, and a live entry lies at or
after it. A prefix taken as the beat's last word leaves a pending start for
segment 0 of the next beat. Its length, class and pool are read in the next
cycle from the hold register, which then holds the prefix at the same index
whether it was loaded from the source or was the source, and they are kept in
``pend_*_reg`` after that.

Ring write. A flit that does not take the bypass is written to the ring in R5
(``wr_valid``). The write side drops the skipped words (W1), compacts the
rest toward word 0 (W2) and places them in one of two staging lines at the
write pointer. A complete line is written to one of two banks by the parity of
its line number. The kept words are registered in W1 (R6) with their drop
counts and in W2 (R7) compacted, and they can be in the window from R8.
Words in W1, W2 and the arrival itself can be taken earlier through the
merged source (below). The ring stores at most the words that the credits allow, so no write is ever
refused.

A line is written to its bank in the cycle in which it completes, unless the
bank is read in that cycle, and it then waits one cycle in its staging line.
Reads in consecutive cycles are for neighbouring lines, which lie in different
banks, so a waiting line is always written in the next cycle. Its staging line
is then loaded again at the same clock edge, which is the earliest a
placement can need it.

Stream places. Every word written to the ring has a place in one stream, in
age order. At the start of a cycle it is placed (in a staging line or a bank,
stream index below ``wp``), in W2 (``w2_n`` compacted words from ``wp``), in
W1 (the previous cycle's arrival), or it is the arrival of this cycle. The
compaction unit shows W1 only as its word count, so the ring keeps its own
copy of every write in W1 (``w1c_*``): the words and tags, the slot and
round-up flags, a keep bit per entry, the number of kept words before each
raw entry (``w1c_kept[j]``, a prefix count formed in R5) and the raw length
``L1``, one past the last kept entry. A copy that holds no write reads as
``L1`` = 0 and ``w1c_kept`` = 0. The arrival's raw length ``LA`` is formed
the same way in R5.

``rp_reg`` counts the words taken, in stream order, except that the words of
an arrival that a take covers are counted one cycle later. ``t1_reg`` holds
how many raw entries of the W1 copy were taken while they were the arrival
and are not yet counted. ``fill = wp + w2_n - rp`` counts the placed and W2
words not taken. It is never negative, because ``rp`` never counts a word
before it reaches W1. ``s = fill - w2_n = wp - rp`` is the number of placed
words not taken, and it is negative when the first -s words of W2 were taken.
When ``t1`` is not zero everything older was taken, so ``fill`` is zero and
s = -``w2_n``.

Read window. The read side keeps the four lines from the read pointer's line
in window registers. Each cycle the next window is picked from five candidate
lines (the read line to four lines on), each taken from a staging line, from
a bank read that returns this cycle, or from the window itself, in that order
of priority. The window and the read offset move on by the take's count (or
by the count of a cycle without a take, below), which is at most one beat, so
the window moves on by at most one line a cycle.

One line is read a cycle at most: the lowest window line that is in neither a
staging line nor the window, that lies below the first line not yet written
to its bank (so never a line at or past the write pointer's line, which holds
words of the previous lap), and whose read is not pending. The chunk lies in
the window's first two lines, and the window reaches two lines past them, so
a take that moves the window on finds the line that the next chunk needs
already there, even at the start of a drain from the middle of a line. (With
three lines the second take of such a drain was short, and the drain time
then varied by a cycle with the read offset.) A backlog in the banks
therefore drains at 64 entries a cycle on the large build, which is 57
body words of 8-word packets (59-word flits bring 52.4) and 58 of 10-word
packets (53.5). Lines enter the window in order and each is read once, so
reads in consecutive cycles are for neighbouring lines, and a waiting line is
written in the next cycle as above.

=====================  =======================================================
register               holds
=====================  =======================================================
``rp_reg``             read pointer, line and offset, with spare high bits
``win_data_reg``       the four window lines, words and tags
``win_ok_reg``         each window line holds the ring's current words
``rd_pend_reg``        a bank read returns this cycle, for ``rd_line_reg``
``fill_reg``           placed and W2 words not taken, so no pointer subtract
                       precedes the take
``empty_reg``          nothing is left to take (below)
``present_reg``        chunk thermometer, one bit per entry from the read
                       pointer
``src_flag_reg``       slot and round-up flags of the chunk entries, aligned at
                       the read offset
``complete_reg``       the chunk holds every placed word not taken
``shift_*_reg``        *N* less the position of W2, the W1 copy and the
                       arrival in *M*
``w2_keep_reg``        mask of the words in W2
``enable_reg``         each later part has an entry in *M* and the chunk is
                       complete
``flag_*_reg``         copies of the amounts and ``enable_reg`` for the
                       shifters of the slot and round-up flags
``w1c_*``              the ring's copy of the write in W1, with ``w1c_kept``
                       and ``L1``
``t1_reg``             raw entries of the W1 copy taken as an arrival, not yet
                       counted in ``rp_reg``
``hold_*_reg``         rest of a flit, beat or chunk: words, tags, flags, and
                       per entry a void bit (padding or past the chunk), a
                       fit bit and a start bit (a prefix without its first
                       body word); ``hold_load_reg`` a beat could load
``pend_*_reg``         a prefix taken as a beat's last word, whose start
                       shows in segment 0 of the next beat
``m_rx_*``             the beat on ``m_rx``; ``m_open_reg`` a packet is open
=====================  =======================================================

The chunk. The chunk is the placed words from the read pointer that lie in the
window's first two lines, at most one beat's slots (*N* = 64 entries on the
large build, 16 on the small build), as the thermometer ``present_reg`` with
count *c*. Because the read offset is below 64, two lines always cover a whole
chunk once both are in. The chunk is complete when it holds every placed word
not taken, that is *c* = max(s, 0). A chunk that is not complete has a line
missing or reaches *N*, so then s > *c*.

Merged source. The ring offers the formatter a source *M* of *N* entries.
Entries 0 to *c* - 1 are the chunk. If the chunk is complete, the later
places follow in age order, each shifted to its offset, and entries at or
past *N* are cut:

=========  ==========================  ======================================
part       entries in *M*              position of an entry
=========  ==========================  ======================================
chunk      placed words from ``rp``    word *i* at *i*
W2         words from max(0, -s)       word *i* at s + *i*
W1 copy    raw entries from ``t1``     raw entry *j* at o1 + *j*,
                                       o1 = ``fill`` - ``t1``
arrival    raw entries from 0, if      raw entry *k* at oA + *k*,
           a flit or beat is in R5     oA = o1 + ``L1``
=========  ==========================  ======================================

The parts are contiguous, so *M* holds an entry at every position below
oA plus the arrival's raw entries. The W1 copy and the arrival keep their
skipped entries (padding, words past the count), which are present in *M*
but hold no word, and the formatter's scan passes over them as it does on
the bypass. If the chunk is not complete, *M* is the chunk alone and no later
part is reached. The slot and round-up flags of W2 words come from their tags
and prefix lengths, and the compaction registers them beside W2. Those of the
W1 copy and the arrival come from the parse's flags. Each part passes a log shifter whose amount, *N* less the part's
position, is a register, and so are the complete flag and the mask of W2's
words (below). The later parts therefore reach the scan through the shifter
alone, and the chunk's flags come pre-aligned from ``src_flag_reg``. The
slot and round-up flags of each later part pass a shifter of their own, driven
by copies of the amount and the enable (``flag_*_reg``), so that the scan
does not wait for the select trees of the words. The
arrival is offered whenever a flit or beat is in R5. A take happens only
while the link is active, and then every arrival in R5 is written, so a take
never reaches an arrival that is not written.

The take. In a cycle in which the ring is the source (hold register empty,
ring not empty) and the output register can load, the formatter takes the
whole of *M*. It lays *M* out like a flit, loads the leading run that fits
into the output register and keeps the rest in the hold register. The take
counts *K* words, formed from registers:

* the chunk, *c*;
* if the chunk is complete, the W2 words in *M*, min(*N*, ``fill``) - *c*;
* if the chunk is complete and ``fill`` < *N*, ``w1c_kept[cut1]`` with
  cut1 = min(``L1``, *N* - o1), the kept words of the W1 copy below the cut,
  which also counts the ``t1`` entries taken in the cycle before; otherwise
  ``w1c_kept[t1]``.

The ring adds the first two as one term, min(*N*, ``fill``) with a complete
chunk and *c* otherwise (``t1`` is then zero). The prefix count
``w1c_kept`` stops growing at ``L1``, so the third term is looked up at
min(*N* - o1, *W*) without a compare with ``L1``, and it is zero when *N* -
o1 is not positive (``fill`` >= *N*).

*K* is at most *N*, because ``t1`` is not zero only when the W1 copy is the
oldest part, and the copy holds at most one flit or beat. In a cycle without
a take the count is ``w1c_kept[t1]``, so words taken as an arrival are
counted whether or not the ring is the source in the next cycle.

The ring forms every next-state field (window advance, read offset, fill,
next thermometer and pre-aligned flags) for each count from 0 to *N* from
registers, and picks one column, one-hot, by the count of the take or by the
count of a cycle without one. The column of a count keeps its meaning when
the count passes the placed words: its thermometer holds the fill - *K* W2
words placed at this edge, up to the window, and it is empty when *K* covers
the whole fill. Without a take and with ``t1`` not zero, the column has an
empty thermometer and only moves the offset, and the window by at most a line.

Amounts a cycle ahead. ``complete_reg`` and the three amounts
``shift_w2_reg`` (*N* - s), ``shift_w1_reg`` (*N* - o1) and
``shift_arrival_reg`` (*N* - oA) are next-state fields like the others. With
n1 the W1 count (a register of the compaction unit, zero at a link reset)
and LA the raw length of the arrival if it is written and 0 otherwise, the
column of count *c* leads to ``fill`` - *c* + n1, ``w2_n`` = n1 and ``L1`` =
LA in the next cycle, so s = ``fill`` - *c* there, and each field is picked
from these columns:

=====================  ======================================================
register               value loaded from column *c*
=====================  ======================================================
``complete_reg``       set when ``fill`` <= *c*, or when ``fill`` - *c* <= *N*
                       and both the line of ``rp`` + *c* and the line of the
                       last placed word, ``rp`` + ``fill`` - 1, are among the
                       candidate lines that enter the next window
``shift_w2_reg``       (*N* - ``fill``) + *c*
``shift_w1_reg``       (*N* - ``fill`` - n1) + *c*
``shift_arrival_reg``  (*N* - ``fill`` - n1 - LA) + *c*
=====================  ======================================================

The lines are the candidates of this cycle, numbered from the read line (0
to 3), and a line that this edge's W2 placement opens counts, as it does for
the thermometer. Both lines are the same or neighbours, so the thermometer of
the column then holds exactly ``fill`` - *c* entries. The term *N* -
``fill`` is ``shift_w1_reg`` itself while ``t1`` is zero, and *N* otherwise
(``fill`` is then zero), so the columns need two subtracts from registers,
one of them after LA, and the constant *c*. The amounts are nine-bit two's
complement and are exact modulo 512. While the chunk is not complete they can
read as plausible values, so every use of them (the shifters, the present
bits, the W1 term of *K* and ``t1``) is gated by ``complete_reg``. The
enable of each part's shifter drives every bit of the part, so it is a
register too (``enable_reg``): the complete flag, an amount that lands an
entry in *M* (0 to *N* + *W* - 1, and not 0 for the arrival) and, for the W1
copy, a write. It is picked like the amounts, from a range test of each
column's amount.

A take that reaches into the arrival loads ``t1_reg`` with a value that is
not zero, min(*W*, ``shift_arrival_reg``), formed only with a take, a complete
chunk, the arrival in R5 and 0 < ``shift_arrival_reg`` < *N* + *W*. It covers
everything older, so o1 = -``t1`` in the next cycle, and the two later
amounts are loaded with *N* + ``t1`` and *N* + ``t1`` - LA instead of the
column's values, and the two enables with the range of these amounts. Reset
and ``fc_link_reset`` come first and load an empty ring (complete, every
amount *N*, no W1 copy), then this override, then the column. The ring
writes nothing and takes nothing in the cycle of ``fc_link_reset``, and W1
and W2 are cleared at its edge. The mask of W2's words is loaded from the W1
count in the same way. The ring checker recomputes the complete flag, the
three amounts, the enables and the mask from each cycle's registers and
asserts that they match.

The arrival's part is not counted in *K*. When the take happens, the chunk is
complete and the arrival is written, ``t1_reg`` is loaded with the arrival's
raw entries in *M*, min(*W*, *N* - oA) if oA < *N* (*W* the raw entries of an
arrival, 59 or 16), and otherwise with 0. The arrival is written to the ring
whole, as before, so its words, taken or not, go on through W1, W2 and the
staging lines. The taken ones are placed at most *W* words behind ``rp``,
into lines that the read side has passed, and are never offered again.

Winning back the lag. With full 59-word flits of 8-word packets arriving
every cycle after a stall, each take covers 64 entries while 59 arrive, so
the words not taken shrink by about 5 entries a cycle. Once they fit in *M*
with room to spare, the take reaches into the arrival, ``t1`` grows by 5
entries a cycle, and the take that covers the whole arrival sets the empty
flag. The next arrival takes the bypass and leaves in R6. On the small build
the arrivals are 16-word beats, so the win-back is 5 entries a flit, and the
flag can be set only on the take of a flit's beat 3, whose 11 payload words
leave room in the chunk. No rule of the receive latency changes: a flit whose
first words leave in the take of its own R5 shares that beat with earlier
words, which are then not taken before R6.

Backpressure. The output register can load when it is empty or
``m_rx_ready`` is high, no abort beat is pending and the link is active.
Otherwise nothing is taken: the output register keeps its beat, the hold
register keeps its words, an arrival that finds the hold register and the
ring empty is kept whole in the hold register, and any other arrival is
written to the ring. The window goes on filling, and the chunk grows up to
its limit.

Ring empty. The empty flag is set for the next cycle when nothing is left to
take:

* with a take, when the chunk is complete, ``fill`` <= *N*, oA <= *N* (the
  W1 copy fits) and the arrival is not written or oA + ``LA`` <= *N*;
* without a take, when ``fill`` is zero, the W1 copy holds no kept entry at
  or past ``t1`` (``L1`` <= ``t1``), and the arrival is not written or has
  no kept word.

While the flag is set the taken words of the last arrivals may still be in
W1, W2 or a staging line, but they are counted in ``rp`` by then, so the
checker's level (placed words not taken, max(s, 0)) is zero. The first
arrival after the flag is set takes the bypass.

Ring full. The ring holds at most the sum of the credit pools. Words taken
before they are placed only overwrite words that were taken. The bound
checker asserts that the fill never exceeds the ring and that a staging line
waiting for its bank is never needed for a new line. The pointers carry two
spare high bits, so a full ring and an empty one differ.

Link reset. On ``fc_link_reset`` the ring clears its pointers, fill, the
four window lines, the thermometer, the pending bank read, the staging lines
(a line waiting for its bank is dropped), the W1 copy and ``t1``, and sets
the empty flag. Words in W1 and W2 are dropped, and the formatter clears the
hold register and the pending start. A packet that was open on ``m_rx`` ends
with an abort beat as soon as the output register is free. Nothing is taken
and no arrival is delivered until the link is active again.

Link state
----------

Flow control owns the link state. ``fc_link_active`` is high in the active
state; ``fc_link_reset`` is a one-cycle pulse when the link leaves the active
state. On that pulse every unit discards its link state (sequence numbers,
replay rows, hold slots, credits, queued words, the unpacker's carry), and it
keeps it discarded until the link is active again. The slots already framed
are the exception. Each keeps the source of its words (the packer's flit
register, a replay row or the side store) and its count to its last share,
so a flit that has started on ``phy_tx_data`` ends with a CRC over its own
beats. The replay unit marks these slots stale. A stale slot writes no row,
is not sequenced and leaves as an init flit.

Events
------

Each unit reports events as one-cycle pulses, at most one per counter per
cycle. ``rgl_link`` gathers them into the counter vector of the registers.

Registers
---------

The register block decodes the APB address in the setup phase and registers
the result as one select per register, one per counter and a mapped flag.
The access phase only gates these with ``PSEL``, ``PENABLE`` and ``PWRITE``,
so no address compare lies on the path of a write, a counter clear or
``PSLVERR``. APB4 holds the address through the access phase, so the
registered decode always matches the address of the access. The decode
registers also load in reset and have no reset value, because a transfer
whose setup phase falls in the last cycle of reset completes in the first
cycle after it.

Each counter adds one to its own register, and its event only enables the
load, so neither the event nor the clear enters the carry chain.

Small build beat datapath
-------------------------

The small build moves every flit as four 64-byte beats, one per cycle at
x4, and no unit of the small build holds a whole flit in one register, reads
a flit in one access or computes over all 256 bytes at once. Beat *b* (0 to 3)
is flit bytes 64b to 64b+63, that is flit words 16b to 16b+15, so beat 3
holds payload words 48 to 58 followed by the link payload, the CRC and the
parity. The large build keeps its one-flit-per-cycle datapath, and each unit
chooses its datapath from ``LANES``.

Beat byte *o* of beat *b* lies in interleave (b + o) mod 3, because 64 is
1 mod 3. The bytes of one residue class of *o* therefore share an interleave
within a beat, so ``rgl_tx_beat_protect`` and ``rgl_rx_beat_fec`` have one
constant tree per class that serves every beat, and only the interleave that
a class feeds changes with *b*.

We keep the control of every unit as it is on the large build. The slot
scheduler, the link payload, the sequencer's decisions, flow control and
width control act once per flit, at the same cycle names (T1 of a slot's
first share, R4 of a received flit). Only the data moves in beats.

Transmit beats
~~~~~~~~~~~~~~

A slot at *W* lanes has *S* = 4/*W* shares per 64-byte beat (1 at x4, 2 at
x2, 4 at x1). Share *k* belongs to beat *b* = k div S and is share
*j* = k mod S of that beat, and the beat's last share, *c* = Sb + S - 1, is
the share that completes it. Cycles below are named from T1 of the share in
question (``s_k`` is the share cycle of share *k*).

* The packer places share *k* into a beat register of 16 words at word
  offset 4Wk mod 16. The register is cleared in the first share of each
  beat (*j* = 0), so words that are not placed stay zero. In T2 the packer
  presents the register with ``pk_share``, ``pk_beat`` (the beat index),
  ``pk_beat_done`` (the share is the beat's last) and ``pk_beat_early``
  (x1, where the beat is protected in T2). The used-word count is presented
  with every share and is final from the link-payload share on.
* The replay unit keeps four rows per flit in one single-port array of
  256 x 512 bits, row 4 x (sequence number mod 64) + *b*, and the flit's
  used-word count in a 64-entry register file. A new-data slot writes beat
  *b* in T2 of share *c*. A resend slot reads it in T2 of share *c* at x4
  and x2 and in T2 of share *c* - 1 at x1. A new-data slot writes its beats
  even if the flit ends as a NOP, because its row is free (the slot was
  given to new data only then) and stays invalid. Rows store no CRC or
  parity terms.
* Each cycle does at most one row access, also across a change of width.
  Within a slot the accesses are one per completing share (or the share
  before it). The last write of a new flit is in T2 of its last share, and
  the first read of a following resend is in T2 of that slot's share 0 (x4),
  1 (x2) or 2 (x1), which is a later cycle.
* The side store keeps two flits, each as four beats in flops with a copy of
  the count. A selective resend decided from the queue copies each beat into
  its side entry in the cycle it leaves the array. A resend decided from a
  side entry takes beat *b* there in that same cycle and does no row access.
  A later slot that reads the same entry reads beat *b* after it was copied,
  because its shares come later.
* A new flit's sequence number and payload flag reach T3 with its
  link-payload share, where the count is final: the last share, or share 14
  at x1.
* Tx protect takes beat *b* into ``rgl_tx_beat_protect`` in T3 of share *c*
  at x4 and x2, from its stage-3 copy of the packer's register (new data,
  NOP, init) or from the replay unit (row or side entry). At x1 it takes the
  beat in T2 of share *c*, from the packer's register or from the replay
  unit, whose T3 output of share *c* - 1 falls in that cycle. Beat 3 takes
  the link payload (beat bytes 44 to 49), which is assembled in T3 of the
  link-payload share: share *c* itself at x4 and x2, and share 14 at x1,
  whose T3 is the T2 of share 15. The protected beat is in the protect
  unit's output register one cycle later.
* The lane striper loads share *k* into ``phy_tx_data`` at the end of
  ``s_k + 5`` (T6), so it leaves in T7. Every share is taken from the
  protected beat: tap 1 is the protect unit's output register and taps 2 to
  4 are copies of it one to three cycles later, in registers that shift
  every cycle. Tap *d* is read *d* - 1 cycles after the protected beat of
  share *c* appears, so it holds that beat whatever the width of the next
  slot. The width code, the tap and the share's part of the beat travel with
  each share from T3 to T6, so the last shares of a flit keep their width
  when the next slot changes it.

=====  ====  ==========  ===================================================
width  S     taps        protected beat of share *c* appears in
=====  ====  ==========  ===================================================
x4     1     3           ``s_c + 3``
x2     2     2, 3        ``s_c + 3``
x1     4     1 to 4      ``s_c + 2``
=====  ====  ==========  ===================================================

No share leaves before its 64-byte beat is complete and protected. Tx latency
is therefore 7 at every width: a packet accepted in T0 is placed in T1 and its
share leaves in T7. The protect stage takes one beat a cycle at most, also
when the width changes between slots (x1 to x4: the last x1 beat in ``s``,
the first x4 beat in ``s + 2``, with ``s`` the first share cycle of the x4
slot). The tables give the shares of one slot, with ``s`` the slot's
first share cycle.

x4 (one beat per share):

===========  ==========================================================
cycle        beat *k*
===========  ==========================================================
s + k        T1, placed into the beat register
s + k + 1    T2, row write (new) or row read (resend)
s + k + 2    T3, stage-3 copy or row data; beat 3 takes the link
             payload; beat enters the protect unit
s + k + 3    protected beat (tap 1)
s + k + 5    tap 3, loaded into ``phy_tx_data``
s + k + 6    T7, beat *k* on ``phy_tx_data``
===========  ==========================================================

x2 (share *k*, beat *k* div 2, completing share *c* = 2b + 1):

===========  ==========================================================
cycle        work
===========  ==========================================================
s + c + 1    T2 of share *c*, row write or read of beat *b*
s + c + 2    T3, beat *b* complete; beat 3 takes the link payload
             (share 7); protect input
s + c + 3    protected beat (tap 1)
s + c + 4    share 2b loaded from tap 2
s + c + 5    share 2b + 1 loaded from tap 3; share 2b on ``phy_tx_data``
s + c + 6    share 2b + 1 on ``phy_tx_data``
===========  ==========================================================

x1 (share *k*, completing share *c* = 4b + 3):

===========  ==========================================================
cycle        work
===========  ==========================================================
s + c        T2 of share *c* - 1, row read of beat *b* (resend)
s + c + 1    T2 of share *c*, row write of beat *b* (new); beat *b*
             complete; protect input (beat 3 in ``s + 16``, the T3 of
             share 14, takes the link payload assembled there)
s + c + 2    protected beat (tap 1); share 4b loaded from tap 1
s + c + 3    share 4b + 1 loaded from tap 2
s + c + 4    share 4b + 2 loaded from tap 3
s + c + 5    share 4b + 3 loaded from tap 4
===========  ==========================================================

A selective or go-back-N resend follows the same cycles. The slot is decided
in T1 of share 0 and its count is taken in T2 of share 0 from the count
register file (or the side entry). Beat *b* comes from its row or side entry
in the cycle in which a new beat would come from the packer, and the link
payload with a fresh acknowledgement is inserted and protected as for a new
flit.

Receive beats
~~~~~~~~~~~~~

* The lane striper assembles 64-byte beats from 1, 2 or 4 PHY beats and
  presents each one registered on ``ls_rx_flit`` with ``ls_rx_beat``, beat 3
  in R1. Its PHY beat and flit counters run and restart as on the large
  build, and ``ls_rx_flit_index`` moves with beat 3, so it still names the
  flit whose last beat is on ``ls_rx_flit``.
* ``rgl_rx_fec`` contains ``rgl_rx_beat_fec`` on the small build and the
  flit datapath (``rgl_rx_flit_fec``) on the large one. It presents the
  corrected beats on ``fe_flit_words`` with ``fe_flit_beat`` in R2 to R5, one
  per cycle, the lead beat (below) in R2, and ``good`` and ``lp`` in R4, at
  every width (ports below).
* The sequencer gives the unpacker each flit as beats 0 to 3 in consecutive
  cycles from R2, with ``sq_upk_beat`` and the flit's used-word count on
  every beat. ``sq_upk_deliver`` comes in R4 for the flit whose beat 0 came
  in R2, as on the large build. A released flit takes the place of an
  arrival. A shown arrival also carries its lead beat on
  ``sq_upk_lead_valid``, ``sq_upk_lead_beat`` and ``sq_upk_lead_words`` in
  R2, and a release never does.
* The unpacker parses one beat per cycle in ``rgl_rx_beat_parse``. Beat *b*
  of a flit is registered in R3 + b, where ``rgl_rx_beat_decode`` decodes
  every word as if it were a prefix and doubles the successor pointers to 8
  steps inside the beat, together with the set of words that each word
  reaches in up to 8 steps. In R4 + b the carry register (words from the beat's word 0 to the
  next prefix, also kept one-hot) picks the chain of prefix and padding
  positions from those sets, the beat's share of the used-word count (the
  count less 16b, 0 to 16) cuts it, and the node that leaves the used words
  gives the exit carry. The formatter packs the beat's words into two
  segments in R5 + b, and the client beat is on ``m_rx`` in R6 + b. Words 59
  to 63 of beat 3 lie past every count and are never parsed.
* Beat 0 takes ``sq_upk_deliver`` in its own R4, and beats 1 to 3 take it
  from a register, so the beats of a flit that is not delivered show nothing
  and leave the carry as it is. A protocol error is counted once per flit,
  in the first beat that finds one.
* A link reset clears the carry and that register, and the parse's valid
  registers drop every beat in R2 to R4. The beats of a flit whose walk has
  not finished at the pulse are therefore dropped with no output and no
  event. A packet open on ``m_rx`` ends with the abort segment, as on the
  large build. Nothing is loaded in the cycle of the pulse, so with
  ``m_rx_ready`` high the abort segment is on ``m_rx`` two cycles after the
  pulse, and otherwise in the cycle after the waiting beat is taken.
* The ring takes 16-word beats instead of 59-word flits
  (``rgl_rx_beat_compact`` drops the skipped words), and the formatter's
  ring source and hold register hold 16 entries. The read side and the
  formatter are those of the large build with two segments and the same
  64-word lines and four-line window, so the ring offers a merged source of
  16 entries (*N* = 16, and an arrival or W1 copy of 16 raw entries) and the
  formatter takes it whole, as in "Receive ring and formatter". A beat
  bypasses the ring when the
  formatter's hold register and the ring are empty, as a flit does on the
  large build, so a flit of packets of 8 body words or more takes four
  cycles on ``m_rx`` and every beat meets R6 + b.
* Lead beat. An arrival whose beat 0 has only zero payload words below the
  count comes with a lead beat in R2 (``sq_upk_lead_valid``,
  ``sq_upk_lead_beat`` = k, the first beat with a non-zero used word, and
  ``sq_upk_lead_words``). A second decode (``rgl_rx_beat_decode``, the same
  unit as the in-order beat's) takes it beside beat 0 in R3. In R4 the carry
  register tells whether a packet is open at the flit's start. With none
  open, beats 0 to k - 1 are padding, so the lead beat is walked in place of
  beat 0 from carry 0 and shown in R5, and the in-order beats 1 to k are
  dropped when they come. With a packet open, beat 0 starts with its body
  words and the lead is ignored. Either way the first body word leaves in
  R6. Padding ends at a share boundary (4 words at x1), so the lead beat's
  first prefix is never its last word and its first body word is in the
  same beat. Released flits carry no lead.

Memories
~~~~~~~~

===============  =========================  ================================
array            rows x bits                macros
===============  =========================  ================================
replay rows      256 x 512                  2 of 256 x 256
hold buffer      2 banks of 128 x 512, by   4 of 256 x 256, half the rows used
                 beat parity
receive ring     2 banks of 64 x 2,176      by ``rgl_ram_1rw``
                 (lines of 64 words and
                 tags, 8,192 words)
===============  =========================  ================================

Receive windows and the hold buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer keeps every decision of the large build at R4, once per flit,
and moves only the data in beats. An arrival is shown to the unpacker when
its first beat comes in R2 while nothing is held and no release beat is on
the unpacker input. Nothing can then be released before its window ends,
because a release needs a held flit and the only hold in R2 to R5 is the
arrival's own, which is not the release pointer's number if it is held.

The arriving beats are delayed by two registers (``data_r3_reg``,
``data_r4_reg``), so the window's first beat is in ``data_r4_reg`` in R4. A
hold writes the window's beats in R4 to R7, one row a cycle, and stores the
used-word count and the window's first beat in flops next to the slot's
sequence number. A release reads the same window from the slot, one row a
cycle, and its beats reach the unpacker one cycle after each read. It
delivers in R4 of its first beat, as an arrival does, and the next release
can start in the cycle after its last read.

The hold buffer (``rgl_hold_beat_buffer``) has two banks by beat parity,
one single-port macro pair each, and beat *b* of slot *s* is row 2*s* +
*b*/2 of bank *b* mod 2. A hold writes beat *b* in R4 + *b* of its arrival.
A release that starts in cycle *X* reads beat *b* in *X* + *b*, and the
sequencer starts it only when *X* is not R2, R2 + 2 or R2 + 4 of the last
arrival (``since_arrival_reg``), so *X* - R4 is odd for every hold write
that its reads can overlap. Release windows follow each other every four
cycles and keep their parity. The table shows a release started in R3 of
arrival *A*, which is held, with *A*'s write (R *n* is cycle *n* of *A*).

=====  =====================  =====================
cycle  release read (bank)    hold write of A (bank)
=====  =====================  =====================
R3     beat 0 (0)
R4     beat 1 (1)             beat 0 (0)
R5     beat 2 (0)             beat 1 (1)
R6     beat 3 (1)             beat 2 (0)
R7     next release beat 0    beat 3 (1)
       (0)
=====  =====================  =====================

The read and the write are always in opposite banks, because they start an
odd number of cycles apart, and the same holds for the next release. A
release of *A* itself can start in R5 at the earliest, which reads beat *b*
in R5 + *b*, one cycle after its write. A hold into a slot whose release
has started writes each beat after the release has read it. No write waits
and no delay register is needed. A release waits at most one cycle for its
phase. ``make formal-hold_beat_buffer`` checks that a release returns each
beat's last hold write before it, for 18 cycles from reset on a buffer of
four slots (a bounded proof, not an unbounded one), and its bound checker
asserts that no read and write meet in a bank. ``make unit-seq_replay``
checks every delivered flit at the small build and fails unless some
releases ran beside hold writes. In that test releases always found their
phase, so no test reaches the wait.

A hold stores the window's first beat with the count and a release reads
from it, but the FEC starts every window at beat 0, and the bank rule above
depends on that: a hold write that started at a later beat could overtake a
release of the same slot.

Lead beat
~~~~~~~~~

A flit whose beat 0 holds only padding would put its first body word on
``m_rx`` in R7 to R9, so the FEC offers the first beat with a payload word
in R2 beside beat 0. ``rgl_rx_beat_fec`` corrects all four beats in R1, one
bank of compares per beat, from the syndromes as they complete, and writes
the corrected beats back into its beat registers. Beat 0 goes to its output
register from its bank and beats 1 to 3 follow from the registers. When the
payload words of corrected beat 0 are all zero and a later beat has one
that is not, the FEC sets ``m_lead_valid`` in R2 with ``m_lead_index`` (*k*)
and ``m_lead_data``, beat *k* read from its register. The test is made in R2
on the corrected beat registers, not in R1 behind the correction, to keep it
off the syndrome path, so ``m_lead_index`` and ``m_lead_data`` are defined
only while ``m_lead_valid`` is high. Only words 0 to 58
count, because words past the used-word count are zero by the placement
rule, and words 59 to 63 of beat 3 hold the link payload, CRC and parity.
Beat *k* leaves its register no earlier than the end of R2 + *k*, so the
lead and the in-order beats both come from it.

The sequencer passes the lead with a shown arrival and never with a
release. The unpacker decides in R4, from its carry, whether to walk the
lead beat (no packet open, so beats 0 to *k* - 1 are padding) or the
in-order beats. ``make unit-fec`` checks the lead of about 300 flits a seed
with leading zero beats, with and without correctable errors in them.

Latency at every width
~~~~~~~~~~~~~~~~~~~~~~

Transmit share *k* leaves 6 cycles after its share cycle, so a packet placed
in T1 leaves in T7 at x4, x2 and x1 (Transmit beats above). Receive
beats come in R2 to R5 at every width, so the receive side meets 6 cycles
after the last beat at x4, x2 and x1 without a width-dependent path.

The FEC units are tested alone (``make -C dv/unit/fec test-sim``) and take
beats with ``s_beat_valid`` and ``s_beat_index`` in order,
0 to 3, at most one per cycle, with any gap between beats (none at x4, one
cycle at x2, three at x1). A flit may be cut short, and the next one then
starts at beat 0, which restarts the accumulators; after reset the first beat
must be beat 0. The bound checkers assert this order.

Transmit
~~~~~~~~

===================  =====  ==================================================
port                 dir    meaning
===================  =====  ==================================================
``s_beat_data``      in     512-bit beat; in beat 3 bytes 192 to 241 (link
                            payload included), bytes 242 to 255 ignored
``s_beat_valid``     in     a beat is presented
``s_beat_index``     in     beat index 0 to 3
``m_beat_data``      out    the beat one cycle later, with the CRC field in
                            bytes 242 to 249 and the parity in 250 to 255 of
                            beat 3; other bytes unchanged
``m_beat_valid``     out    registered, exactly one cycle after ``s_beat_valid``
``m_beat_index``     out    index of the beat on ``m_beat_data``
===================  =====  ==================================================

The unit keeps the CRC register and the three RS remainders between beats.
Beats 0 to 2 advance the CRC over their 64 bytes (beat 0 from all ones) and
each remainder of m(x) x^2 mod g(x) as R x^k + T, where *k* is the interleave's
symbols in the beat and *T* the class term. Beat 3 completes the CRC over bytes
192 to 241, places the field, and completes the remainders with the field and
with zeros in place of the parity, which leaves parity times x^2. The parity is
that times x^253 (x^255 = 1 mod g). Both steps of beat 3 fall in its input
cycle, so the protect stage is one register deep.

For integration the beat enters in T3 of the share that completes it (T2 at
x1), from tx protect's stage-3 copy of the packer's beat register (the
packer's register at x1) or from the replay unit, and ``m_beat_data`` one
cycle later is tap 1 of the lane striper. The link payload is in beat 3 by
the cycle that beat enters. Because a resent flit goes through the same
accumulation, the replay rows need not store CRC or parity terms.

Receive
~~~~~~~

===================  =====  ==================================================
port                 dir    meaning
===================  =====  ==================================================
``s_beat_data``      in     512-bit received beat, from a register (stage 1)
``s_beat_valid``     in     a beat is presented
``s_beat_index``     in     beat index 0 to 3; beat 3 is presented in R1
``m_beat_data``      out    corrected beat *b* in R2 + *b*, registered
``m_beat_valid``     out    high in R2 to R5 of every flit that reached beat 3
``m_beat_index``     out    index of the beat on ``m_beat_data``
``flit_count``       out    corrected used-word count, valid from R2 (with
                            beat 0) until the next flit's R2
``m_lead_valid``     out    R2, beat 0's payload words are zero and beat
                            ``m_lead_index`` is the first with one that is not
``m_lead_index``     out    R2, the lead beat *k* (1 to 3)
``m_lead_data``      out    R2, corrected beat *k*
``lp_valid``         out    R4, one pulse per flit
``good``             out    R4, the flit passed correction and the CRC
``lp``               out    R4, corrected link payload
``ev_corrected``     out    R4, good and at least one byte corrected
``ev_bad``           out    R4, not good
===================  =====  ==================================================

The cycle names are those of the receive table above, with R1 the cycle in
which beat 3 is on ``s_beat_data``. The outputs at R2 and R4 thus come in the
same cycles as ``fe_flit_words`` and ``fe_good`` of ``rgl_rx_fec``, and beats
1 to 3 follow beat 0 one per cycle.

=====  =====================================================================
cycle  work
=====  =====================================================================
<R1    beats 0 to 2 stored; per-class terms T0 and T1 and the CRC over 64
       bytes advance S0 = S0 + T0, S1 = S1 alpha^k + T1 and the CRC register
R1     beat 3 completes S0, S1 and the CRC over bytes 192 to 241; all four
       beats and the link payload bytes are corrected and the lead beat
       found; syndromes, the CRC XOR the received field, the corrected link
       payload and the corrected beats registered
R2     alpha^k = S1/S0 through a log table, the code bound k < n, and the
       uncorrectable cases (one syndrome zero, or k >= n)
R3     the CRC check adds, for each corrected interleave, the term e(x)
       x^(8(249-p)) mod P of its value e at byte p (0 for parity bytes),
       taken from a table by k
R4     ``good``, ``lp`` and the events registered
=====  =====================================================================

Correction compares alpha^d (alpha^D S0) with S1 for each of a beat's 64
bytes, where D is the degree of the class's last byte in that beat and *d*
the byte's distance from it. Each beat has a bank of 64 compares with its
own constants, so all four beats are corrected in R1, as the lead beat
needs. The depth is the same whether nothing or three bytes are corrected.
A beat is held in its own register, corrected from R1 on, until it leaves,
and at one beat per cycle the next flit's beat *b* arrives just after.

Redgum-LL interface specification
=================================

Redgum-LL is the link layer of one chip-to-chip port. A client hands packets
to ``s_tx``, the block packs them into 256-byte flits and sends them over the
SerDes lanes, and the partner's block delivers them on its ``m_rx`` in order,
each once. Every flit carries up to 59 words of packets, a 6-byte link payload,
a CRC-64 and three interleaved Reed-Solomon codes. A flit that fails the CRC
after correction is resent alone while later flits are held. The block runs on
one clock of 437.5 MHz with one synchronous active-low reset, ``rst_n``.

We build the same RTL in two sizes, chosen by the ``LANES`` parameter. Both
are specified here, and every figure below holds for both unless a table
gives one per build.

===============================  ===============  ===============
item                             large            small
===============================  ===============  ===============
``LANES``                        16               4
client segments per beat         8                2
flit cadence at full width       1 per cycle      1 per 4 cycles
L0p widths                       x16, x8, x4, x2  x4, x2, x1
replay rows and hold slots       256              64
receive ring (words)             32,768           8,192
Tx latency (cycles)              4                7
Rx latency after the last beat   6                6
===============================  ===============  ===============

A word is 4 bytes. Byte *i* of a flit is bits [8i+7:8i] of the 2,048-bit flit
vector, and word *w* is bytes 4w to 4w+3 in little-endian order, so byte 4w is
word bits [7:0]. A cycle count "n cycles after X" means the event is seen in
cycle X+n. Classes are numbered 0 posted, 1 non-posted and 2 completion.


Ports
-----

*S* is the number of segments (``LANES``/2). A per-segment field of width *f*
holds segment *s* in bits [fs+f-1:fs].

.. list-table::
   :header-rows: 1
   :widths: 24 6 12 58

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - block clock, 437.5 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_tx_valid``
     - in
     - 1
     - client transmit beat presented
   * - ``s_tx_ready``
     - out
     - 1
     - beat accepted when both are high
   * - ``s_tx_data``
     - in
     - 256S
     - segment *s* in bits [256s+255:256s], its word *i* in bits
       [256s+32i+31:256s+32i]
   * - ``s_tx_seg_valid``
     - in
     - S
     - segment holds words
   * - ``s_tx_start``
     - in
     - S
     - a packet starts in the segment, at word ``offset``
   * - ``s_tx_end``
     - in
     - S
     - a packet ends in the segment
   * - ``s_tx_offset``
     - in
     - 3S
     - word index of the start
   * - ``s_tx_empty``
     - in
     - 3S
     - unused words at the segment's end
   * - ``s_tx_class``
     - in
     - 2S
     - class of the starting packet, valid with start
   * - ``s_tx_length``
     - in
     - 8S
     - body words minus one of the starting packet, valid with start
   * - ``s_tx_credit_ready``
     - out
     - 3
     - bit *c* set when a packet of class *c* may be started (registered)
   * - ``m_rx_valid``
     - out
     - 1
     - receive beat presented
   * - ``m_rx_ready``
     - in
     - 1
     - beat taken when both are high
   * - ``m_rx_data``, ``m_rx_seg_valid``, ``m_rx_start``, ``m_rx_end``,
       ``m_rx_offset``, ``m_rx_empty``, ``m_rx_class``, ``m_rx_length``
     - out
     - as ``s_tx``
     - same segment format as ``s_tx``
   * - ``m_rx_abort``
     - out
     - S
     - with end, the packet was cut short by a link down and its words are
       not valid data
   * - ``m_rx_np_done``
     - in
     - 1
     - one pulse per non-posted request that the client has released
   * - ``phy_tx_data``
     - out
     - 128 LANES
     - lane *l* in bits [128l+127:128l]
   * - ``phy_tx_valid``
     - out
     - 1
     - ``phy_tx_data`` holds a beat
   * - ``phy_rx_data``
     - in
     - 128 LANES
     - lane *l* in bits [128l+127:128l]
   * - ``phy_rx_valid``
     - in
     - 1
     - ``phy_rx_data`` holds a beat
   * - ``phy_link_up``
     - in
     - 1
     - the PHY has a link
   * - ``phy_ready``
     - in
     - 1
     - the PHY is trained and carries beats
   * - ``phy_retrain``
     - out
     - 1
     - one-cycle request to retrain
   * - ``phy_lane_idle``
     - out
     - LANES
     - lane not in use, may be put to sleep
   * - ``phy_lane_ready``
     - in
     - LANES
     - lane awake and trained
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - high whenever ``rst_n`` is high (no wait states), low in reset
   * - ``s_apb_pslverr``
     - out
     - 1
     - unmapped address
   * - ``irq``
     - out
     - 1
     - OR of ``INT_STATUS & INT_ENABLE``

No port accepts a transfer while the block is in reset. In every cycle in
which ``rst_n`` is low, ``s_tx_ready``, ``m_rx_valid`` and ``s_apb_pready``
are low. The outputs ``phy_tx_valid``, ``phy_retrain`` and ``irq`` are low,
and ``phy_lane_idle`` is all zero, from the cycle after the first clock edge
that samples ``rst_n`` low until reset ends. The first cycle after reset is
the first cycle in which ``rst_n`` is high, and an APB transfer whose setup
phase is in that cycle completes normally.


Client stream
-------------

Both client streams carry packets as a packed run of words in *S* segments of
8 words per beat, under valid and ready. A packet is a body of 1 to 256 words
with a class. The block adds and removes the 4-byte link prefix, so the client
never sees it.

Segment fields
~~~~~~~~~~~~~~

===========  =====  ==========================================================
field        bits   meaning
===========  =====  ==========================================================
seg_valid    1      the segment holds words
start        1      a packet starts at word ``offset``
end          1      a packet ends in the segment
offset       3      word index of the start
empty        3      unused words at the segment's end
class        2      class of the starting packet, valid with start
length       8      body words minus one of the starting packet, valid with
                    start
abort        1      ``m_rx`` only, valid with end, the packet was cut short
===========  =====  ==========================================================

The packet words of a valid segment are words 0 to 7 - empty, in order. With
only start set, offset is 0 and the packet starts at word 0. With start and
end set and offset 0, a packet starts at word 0 and ends at word 7 - empty.
With start and end set and offset non-zero, words 0 to offset - 1 end the
packet that was open and a new packet starts at word offset. With only end
set, the open packet ends at word 7 - empty. A segment with neither carries
words of the open packet.

Every beat obeys these rules, on ``s_tx`` (the client's duty) and on ``m_rx``
(the block's):

* Valid segments run from segment 0 upward without a gap. A beat with
  ``*_valid`` high has segment 0 valid.
* A segment holds at most one start and at most one end. Its words begin at
  word 0 with either the continuation of the open packet or a start.
* Offset is non-zero only when the segment first ends the open packet (its
  last word at offset - 1) and then starts a new one. A packet that starts
  after an end in the same segment does not end in that segment.
* Empty counts the unused words after an end that is not followed by a start,
  or after the last word of the beat's last valid segment. A segment that is
  not the beat's last valid segment and has no end after its last start has
  empty 0.
* The last valid segment of a beat may stop partway through a packet (no end,
  empty above 0 allowed). The next beat carries the rest of that packet from
  segment 0.
* The words from a start to its end number exactly length + 1, except for a
  packet ended by abort.
* Class 3 is never used.

Example beat
~~~~~~~~~~~~

The beat below, on the large build, begins with no packet open and carries
packets A (posted, 10 words), B (completion, 20 words) and C (non-posted, 3
words) and the first 24 words of D (posted, 100 words). The next beat continues D with
D24 in segment 0, word 0.

=======  =====  =====  ======  =====  =====  ======  ===========================
segment  start  end    offset  empty  class  length  words 0 to 7
=======  =====  =====  ======  =====  =====  ======  ===========================
0        1      0      0       0      0      9       A0 to A7
1        1      1      2       0      2      19      A8, A9, B0 to B5
2        0      0      0       0                     B6 to B13
3        0      1      0       2                     B14 to B19, 2 unused
4        1      1      0       5      1      2       C0 to C2, 5 unused
5        1      0      0       0      0      99      D0 to D7
6        0      0      0       0                     D8 to D15
7        0      0      0       0                     D16 to D23
=======  =====  =====  ======  =====  =====  ======  ===========================

Transmit handshake
~~~~~~~~~~~~~~~~~~

A beat is accepted in a cycle in which ``s_tx_valid`` and ``s_tx_ready`` are
both high. Once presented, a beat and ``s_tx_valid`` stay unchanged until it
is accepted. The client must not make ``s_tx_valid`` depend on ``s_tx_ready``.
``s_tx_ready`` can depend, through a few gates, on the start, class and
segment valid bits of the presented beat. The client may pause between beats
at any point, including inside a packet.

``s_tx_credit_ready[c]`` is a registered flag. The client presents a beat that
starts a packet of class *c* only while the flag of class *c* is set. While
the link is active, ``s_tx_ready`` is high only if, for every class that
starts a packet in the presented beat, that class's flag is set. It can also
be low while the block's own queue or replay rows are full. While the credit
flags stay set, a client that presents full beats back to back has every
new-data slot filled. Once a beat is presented, every flag that is set stays
set, with its pool choice, until the beat is accepted, so a waiting beat never
loses its credits. A flag that is clear may still rise while the beat waits.
The only exception is the link leaving the active state, which clears every
flag. Because each class has its own flag, posted and completion packets can
always pass a non-posted packet that waits for credits.

Receive handshake
~~~~~~~~~~~~~~~~~

A beat is taken in a cycle in which ``m_rx_valid`` and ``m_rx_ready`` are
both high, and the block holds it unchanged until then. ``m_rx_ready`` may
be low for any time. The block stores what arrives meanwhile in its receive
ring, within the credits it has advertised, so nothing is dropped. How the
words of a backlog are divided into beats is the block's choice within the
segment rules.

The client releases each non-posted request by one pulse of
``m_rx_np_done``, at or after the cycle in which the request's last word is
taken. The block returns the non-posted header credit on that pulse, so a
client with as many request buffers as the non-posted header pool (256 on the
large build, 64 on the small build) never has to hold ``m_rx_ready`` low for
lack of them.
The client must not pulse ``m_rx_np_done`` more often than it has taken
non-posted packets.


Flit format
-----------

===========  ==============================================================
bytes        content
===========  ==============================================================
0 to 235     payload region, words 0 to 58
236 to 241   link payload, 48 bits
242 to 249   CRC-64 over bytes 0 to 241
250 to 255   Reed-Solomon parity, two bytes for each of three interleaves
===========  ==============================================================

Packets in the payload region
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each packet is sent as a 4-byte prefix word followed by its body words.

=======  =================================================================
bits     prefix field
=======  =================================================================
31       marker, 1
30:29    class (0 posted, 1 non-posted, 2 completion)
28       credit pool used (0 dedicated, 1 shared)
27:8     zero
7:0      body words minus one (1 to 256 words)
=======  =================================================================

Packets are packed word after word, may span any number of flits, and run on
from one payload flit to the next in sequence-number order. The link payload's
used-word count (below) says how many words of the region belong to the
stream. Words at and after the count are not part of the stream and are sent
as zero. A packet that is open at the end of a flit's used words continues at
word 0 of the next payload flit.

A zero word where a prefix is expected is one word of padding and is skipped.
Padding appears only at reduced widths, where a share of the region ends at a
packet boundary with nothing more to place (see Transmit timing and
placement). A body word may be zero. A word where a prefix is expected that is
neither zero nor a prefix with marker 1 and class 0 to 2 is a protocol error.
The receiver counts it, and the packets of that flit and later flits are not
defined until the link is reset. Bits 27:8 of a prefix are sent as zero and
ignored on receive.

For the example beat above, with an empty queue and a new-data slot at x16,
the flit holds A's prefix (0x8000_0009) in word 0, A0 to A9 in words 1 to 10,
B's prefix in word 11, B0 to B19 in words 12 to 31, C's prefix (0xA000_0002)
in word 32, C0 to C2 in words 33 to 35, D's prefix (0x8000_0063) in word 36
and D0 to D21 in words 37 to 58. The used-word count is 59. D22 and D23 wait
in the queue for the next flit. If the completion flag came from the shared
pools, B's prefix is 0xD000_0013, and otherwise 0xC000_0013.


Link payload
------------

The link payload is bytes 236 to 241 read as a 48-bit little-endian value, so
its bit 0 is bit 0 of byte 236.

========  ====================================================================
lp bits   field
========  ====================================================================
5:0       used-word count. 0 is a NOP flit, 1 to 59 a payload flit whose words
          0 to count - 1 are used, 63 an init flit. 60 to 62 are reserved.
15:6      sequence number of a payload flit, zero otherwise
25:16     acknowledgement, the commit point of the receiver at the sending
          end. Every number before it has been received and is delivered or
          held.
47:26     message, 22 bits (message bit *m* is lp bit 26 + *m*)
========  ====================================================================

A NOP flit is not sequenced and not stored for replay, but carries the
acknowledgement and a message like any flit. An init flit carries only an
init message. Its sequence and acknowledgement fields are zero, and the
receiver ignores them and the payload region, whose content is not
specified. A flit with a reserved count is
treated as a bad flit (counted in ``BAD`` and subject to the nak rule of the
sequencer), so no part of it is used. Unused message bits are sent as zero
and ignored on receive.

Messages
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 30 15 15 20

   * - message
     - field
     - msg bits
     - lp bits
     - value
   * - every message
     - kind
     - 21:20
     - 47:46
     - 0 control, 1 credit update, 2 held range, 3 reserved
   * - control
     - sub
     - 19:18
     - 45:44
     - 0 none, 1 nak, 2 L0p, 3 init
   * - nak
     - go-back-N
     - 10
     - 36
     - 0 selective, 1 go-back-N
   * - nak
     - sequence number
     - 9:0
     - 35:26
     -
   * - L0p
     - op
     - 17:15
     - 43:41
     - table under L0p
   * - L0p
     - width code
     - 14:13
     - 40:39
     - lanes = LANES >> code
   * - L0p
     - priority
     - 12
     - 38
     -
   * - L0p
     - epoch
     - 11
     - 37
     -
   * - L0p
     - flit index
     - 9:0
     - 35:26
     -
   * - init
     - heard
     - 0
     - 26
     -
   * - init
     - epoch
     - 1
     - 27
     -
   * - init
     - echo
     - 2
     - 28
     -
   * - credit update
     - select
     - 18:16
     - 44:42
     - {pool[1:0], data}
   * - credit update
     - limit
     - 15:0
     - 41:26
     - absolute, modulo 2^16
   * - held range
     - missing
     - 19:10
     - 45:36
     -
   * - held range
     - highest
     - 9:0
     - 35:26
     -

* Nak. Bit 10 is 0 for a selective nak, which asks for the one flit named, and
  1 for a go-back-N nak, which asks for every unacknowledged flit from the one
  named.
* L0p. The op is 1 request, 2 ack, 3 reject, 4 announce, 5 echo and 6
  wake-ready (0 and 7 are not used). Each op's use of the fields is given
  under L0p.
* Init. Heard is 1 when the sender has received a good init flit since it
  entered init, and is always 1 in an init message sent while active. Epoch
  is the sender's epoch bit. It is 0 after reset and is inverted each time
  the link goes down, so every init message a block sends from one link down
  to the next carries the same epoch. Echo, with heard set, is the partner's
  epoch as last received in a good init flit while in init. With heard clear
  it is 0.
* Credit update. Select is {pool[1:0], data}, with pool 0 posted, 1
  non-posted, 2 completion and 3 shared, and data 0 for header and 1 for data
  credits. The limit is absolute, modulo 2^16.
* Held range. It acknowledges every sequence number after missing up to and
  including highest.
* A reserved message (kind 3) in a good flit is a protocol error and is
  ignored.

Example. A payload flit with count 59, sequence number 5 and acknowledgement
17 that carries a credit update of the non-posted data limit to 1,024 has the
message 0x13_0400 and the link payload 0x4C10_0011_017B, which is bytes 236 to
241 = 7B 01 11 00 10 4C.


CRC-64
------

============================  ==================================================
parameter                     value
============================  ==================================================
polynomial                    0x42F0_E1EB_A9EA_3693 (x^64 term implied)
initial register              all ones
message                       flit bytes 0 to 241 in increasing order, each byte
                              bit 7 first
reflection                    none, in or out
final XOR                     none
result placement              bytes 242 to 249, most significant byte first
                              (byte 242 = crc[63:56])
============================  ==================================================

The register shifts left. For each message bit *b*, the feedback is
crc[63] XOR *b*, the register shifts one place, and the polynomial is XORed in
when the feedback is 1. The initial value is not zero because an all-zero flit
is a valid Reed-Solomon codeword, and a dead link must not yield flits that
pass. The receiver checks the CRC on the corrected flit.

Check values. Over the nine ASCII bytes "123456789" these parameters give
0x9D13_A61C_0E5B_0FF5. A flit whose bytes 0 to 241 are all zero (a NOP with
acknowledgement 0 and no message) has CRC 0x2317_AC72_0D4A_7B4F, so bytes 242
to 249 are 23 17 AC 72 0D 4A 7B 4F.


Reed-Solomon FEC
----------------

Each interleave is a Reed-Solomon code over GF(2^8) shortened from
RS(255,253), and corrects one byte.

==========================  ====================================================
parameter                   value
==========================  ====================================================
field                       GF(2^8), primitive polynomial x^8+x^4+x^3+x^2+1
                            (0x11D), alpha = 0x02
interleave *j* (0, 1, 2)    flit bytes j, j + 3, j + 6 and so on up to 255,
                            in increasing byte order
lengths *n*                 interleave 0 has 86 bytes (84 data), interleaves 1
                            and 2 have 85 (83 data)
parity bytes                interleave 0 in 252 and 255, interleave 1 in 250
                            and 253, interleave 2 in 251 and 254
symbol order                the interleave's first (lowest-index) byte is the
                            highest-degree coefficient, its last byte the
                            coefficient of x^0
generator                   g(x) = (x - alpha^0)(x - alpha^1) = x^2 + 0x03 x +
                            0x02
parity                      remainder of m(x) x^2 mod g(x), systematic. The
                            earlier parity byte holds the coefficient of x^1,
                            the later one the coefficient of x^0.
==========================  ====================================================

The parity covers the whole flit up to byte 249, so it protects the link
payload and the CRC as well. For the all-zero NOP flit above, bytes 250 to 255
are BD 22 2F 5B 08 7A.

The receiver computes, for each interleave, S0 = c(1) (the XOR of its bytes)
and S1 = c(alpha), where c is the received interleave polynomial.

* If S0 and S1 are both zero, the interleave has no error.
* If both are non-zero and S1/S0 = alpha^k with k < n, the byte of degree *k*
  is corrected by XORing S0 into it. That byte is flit byte j + 3(n - 1 - k).
* Otherwise (exactly one of them zero, or k >= n) the interleave is
  uncorrectable and the flit is bad.

So any error of at most one byte per interleave, and any burst within three
consecutive flit bytes, is corrected. After correction the CRC is checked, and
a mismatch makes the flit bad. A flit is good when every interleave is
correctable and the CRC matches. Correction takes the same cycles whether it
changes no byte or three. A bad flit is acted on only by the nak rule of the
sequencer (see Replay and sequencing). Nothing in its link payload is used.


PHY lanes
---------

At *W* active lanes a flit is sent as 16/*W* beats in consecutive cycles.
Beat *b* carries flit bytes 16Wb to 16W(b+1) - 1. Within the beat, beat byte
*j* goes to lane (j mod W) at byte position floor(j/W) of that lane's 128-bit
word, which is lane bits [8p+7:8p] for position *p*. Lane *l* is
``phy_*_data[128l+127:128l]``, and the active lanes are lanes 0 to W - 1.
Inactive lanes are driven with zero and ignored on receive. At x16 on the
large build one beat is one flit, and flit byte *i* is ``phy_tx_data`` bits
[128(i mod 16) + 8 floor(i/16) + 7 : 128(i mod 16) + 8 floor(i/16)] (byte 17
is bits 143:136).

=================  =============  =============  ==============
width              beats (large)  beats (small)  bytes per beat
=================  =============  =============  ==============
x16                1                             256
x8                 2                             128
x4                 4              4              64
x2                 8              8              32
x1                                16             16
=================  =============  =============  ==============

``phy_tx_valid`` is high in exactly the cycles that carry a beat. While
``phy_ready`` is high, flits are sent back to back, each a NOP, payload or
init flit. A flit that has started is sent whole even if ``phy_ready`` falls,
unless ``phy_ready`` rises again before its last beat. From the cycle of a
rise on, no beat is sent of a flit whose first share cycle (see Transmit
timing and placement) came before the rise, whether it has started or not.
The first beat sent after ``phy_ready`` rises is therefore beat 0 of a fresh
flit, and it is on ``phy_tx_data`` no later than 11 cycles after the cycle of
the rise on the large build and 22 on the small build. So that the beat in the
cycle of the rise can be withheld, ``phy_tx_valid`` depends on ``phy_ready`` in
that cycle. The PHY drops beats that it cannot carry, and replay recovers them.

On receive, only beats with ``phy_rx_valid`` high count, and they may come
with gaps between them. The receiver restarts its beat phase and flit index on
the first valid beat after ``phy_ready`` rises, and that beat is beat 0 of a
flit. The PHY model must therefore deliver, after each training, only beats
that the partner sent after its own ``phy_ready`` rose, starting with its
first.


Transmit timing and placement
-----------------------------

Each flit slot is given to one use, in this order of priority: a selective
resend, a go-back-N resend, new data, a NOP. A slot is given to new data
unless a resend is pending, the window is full (no free replay row, see
Replay and sequencing) or the link is not active, in which case every slot is
an init flit. A new-data slot that places no word goes out as a NOP.

A slot at *W* lanes has 16/*W* share cycles, one per beat, in consecutive
cycles. Share *k* holds payload words 4Wk to min(4W(k+1), 59) - 1.

=======  ======  ====================================================
width    shares  share sizes in words
=======  ======  ====================================================
x16      1       59
x8       2       32, 27
x4       4       16, 16, 16, 11
x2       8       8 in shares 0 to 6, 3 in share 7
x1       16      4 in shares 0 to 13, 3 in share 14, none in share 15
=======  ======  ====================================================

Beat *k* of a slot leaves on ``phy_tx_data`` exactly 3 cycles after share
cycle *k* on the large build and exactly 6 cycles after it on the small
build.

The link-payload share cycle of a slot is the share cycle of the beat that
carries byte 236, which is the last beat at every width but x1, where it is
beat 14. The link payload, with its message, sequence number and kind, is
formed two cycles after it, so 1 cycle (large) or 4 cycles (small) before
that beat is on ``phy_tx_data``.

Placement rule. In share cycle *k* of a new-data slot, the packer places
min(size of share *k*, A) words, where A counts the words queued from earlier
beats plus the words of the beat accepted in the cycle before, in stream
order, each packet counting one prefix word plus its body words. Words of a
beat accepted in the share cycle itself wait for the next share cycle.

* If share *k* is not filled and a packet is open after the last word placed,
  the flit closes. Later shares of the slot place nothing, and the count is
  4Wk plus the words placed in share *k*.
* If share *k* is not filled at a packet boundary, the rest of the share is
  padding and later shares go on placing words.
* The used-word count is the index after the last word placed that is not
  padding. A slot whose count is 0 is a NOP and takes no sequence number.

At x16 this reduces to a count of min(59, A). A flit is never held back to
fill it.

Tx latency is measured from the cycle T0 in which a packet's first word is
accepted on ``s_tx`` to the cycle in which the beat carrying its prefix is on
``phy_tx_data``. A packet whose prefix is placed in T1 = T0 + 1 leaves in
T0 + 4 on the large build and T0 + 7 on the small build, at every width. A
packet that queues behind earlier words, a resend, a NOP decision, a closed
flit or a full window leaves at the later share that the placement rule
gives. The reference model computes every departure from port activity alone,
taking the use of each slot from what the block sends.


Receive timing
--------------

R0 is the cycle in which a flit's last beat is on ``phy_rx_data`` with
``phy_rx_valid`` high. A flit that is delivered on arrival has its first body
word on ``m_rx`` (``m_rx_valid`` high, segment 0, word 0) in R6 = R0 + 6,
whether it was corrected or not. A flit is delivered on arrival when it is
good, its sequence number is the next expected one, no flit is held and no
release is pending, and every body word of earlier flits has been taken from
``m_rx`` before R6. Its first body word is either the continuation of the open
packet or the first body word after its first prefix. A flit with no body word
(a NOP or one that holds only padding) puts nothing on ``m_rx``. The
placement rule never sends a payload flit without a body word, and a flit
that follows one has no fixed latency.

With beats in consecutive cycles the first beat is (beats per flit - 1)
cycles before R0, which gives these figures. The required 6 cycles large and
9 cycles small from the first beat hold exactly at each build's full width.
At reduced widths the CRC sits in the flit's last beat, and no design that
checks it before releasing packets can deliver earlier, so the figure from
the first beat grows with the beat count.

=======  =====  ===============  ===============  ===============
build    width  beats per flit   from last beat   from first beat
=======  =====  ===============  ===============  ===============
large    x16    1                6                6
large    x8     2                6                7
large    x4     4                6                9
large    x2     8                6                13
small    x4     4                6                9
small    x2     8                6                13
small    x1     16               6                21
=======  =====  ===============  ===============  ===============

Flits released from the hold buffer, and flits whose words queue behind
earlier words in the receive ring, have no fixed latency. They leave in
order, and held flits are released at up to one flit per cycle.

A release can pause for a cycle, so the end of a release backlog is not
fixed by the arrivals alone. At the ports it shows through the last
released flit. When the flit before an arrival was released from the hold
buffer and its last body word is on ``m_rx`` before R3 of the arrival, no
release was pending when the arrival came. When that word is on ``m_rx`` in
R3 or later, a release may still have been pending, and the arrival then
has no fixed latency.

Rx rate. With ``m_rx_ready`` high and every packet body 8 words (32 bytes) or
longer, the block delivers one flit per cycle on the large build at x16, and
one flit per 4 cycles on the small build at x4, without limit of time. Every
such flit then meets the latency above. Shorter packets can need more than
*S* segments for one flit's words, and the ring then absorbs the difference
within the credits.


Credits
-------

Each class has a dedicated header pool and a dedicated data pool, and one
shared header and data pair serves the posted and completion classes. A
header credit is one prefix word and a data credit is one body word, so a
packet of *n* body words uses exactly 1 + *n* words of the receive ring, and
the ring holds the sum of the pools.

=============  ==========  ==========  ==========  ==========
pool           large hdr   large data  small hdr   small data
=============  ==========  ==========  ==========  ==========
posted         512         2,048       128         512
non-posted     256         2,048       64          1,152
completion     512         2,048       128         512
shared         2,560       22,784      640         5,056
total          3,840       28,928      960         7,232
=============  ==========  ==========  ==========  ==========

The totals give a ring of 32,768 words on the large build and 8,192 words on
the small build. The pools cover the credit round trip plus the hold backlog
that a selective replay leaves on a saturated link.

Sender. For each of the eight pools the sender keeps a 16-bit consumed count
C and a 16-bit limit L, both zero when the link becomes active. A credit
update sets L to its limit. The available credit is L - C modulo 2^16.

* The worst-case charge of one beat is 8 headers and 320 data words on the
  large build and 2 headers and 272 data words on the small build (every
  segment starts a packet, all but the last end inside the beat and the last
  is 256 words long). The exact charge of an accepted beat is known only two
  cycles later, so until then each accepted beat is reserved at the
  worst-case charge in the pools it draws on.
* ``s_tx_credit_ready[c]`` is registered. It is set when the dedicated pools
  of class *c*, less the reservations of beats whose exact charge is not yet
  counted, still hold one more worst-case charge, or else, for the posted and
  completion classes only, when the shared pools do. The flag records which
  pools it came from. Non-posted packets never use the shared pools.
* An accepted beat is charged exactly, one header and length + 1 data credits
  for each packet it starts, to the pools that the class's flag chose. The
  whole packet is charged at its start, so it never waits for credits later.
  The prefix's pool bit records the pool.
* A charge and a credit update in the same cycle are both applied.
* The sender never lets C pass L in any pool.

Receiver. The receiver's limit for a pool is its size plus the credits
returned since the link became active, modulo 2^16. Credits for a packet are
returned to the pool named by its class and prefix pool bit when its last
word is taken from ``m_rx``. The exception is the non-posted header credit,
which is returned on each pulse of ``m_rx_np_done``. Credit updates go out as
the lowest-priority message, one per flit whose message is free, in rotation
over the eight limits (select 0 to 7). A lost update is repaired by the next
one for the same pool, because the limits are absolute. A return made in the
cycle in which an update of the same pool is formed appears in that update or
in the next one, and the order is free.

The receiver never drops a packet for lack of space.


Link state
----------

The block is in one of three link states, down, init and active, shown in
``STATUS``. A change of link state caused by a received flit shows in
``STATUS`` from its R5.

Bring-up. After reset the block is down. It pulses ``phy_retrain`` in the
second cycle after reset ends (the first cycle in which a register can have
left its reset value) and waits until ``phy_ready`` has been low. It enters
init in the cycle after the first cycle in which ``phy_ready`` and
``phy_link_up`` are both high again. The retrain makes the partner restart its
framing too, so a reset of one end alone never leaves the link out of step.
In down and init every flit sent is an init flit, apart from a flit whose
link payload was formed while the block was still active (see Leaving
active). The block enters active on
a good flit that carries an init message with heard = 1 and echo equal to its
own epoch. This is normally an init flit. It can also be a non-init flit,
because a block that is active sends its link-init message in non-init flits
until its first good non-init flit has arrived (see below). Any other good
flit received in init is ignored, except that a good init flit sets heard and
gives the partner's epoch. The echo keeps a block from going active on an
answer meant for an earlier session, such as an init flit still in the
channel after an init time-out. The link-init message keeps it from taking
stale data of the previous session as an answer.
In init the sequence, acknowledgement, nak, credit and L0p fields of
non-init flits are ignored. In down every received flit is ignored, apart
from the bad-flit count.

On entering active, sequence numbers, acknowledgements, credit counts and
limits start from zero and ``INT_STATUS`` bit 0 is set. The first credit
updates then follow, and ``s_tx_credit_ready`` and ``s_tx_ready`` can rise
once they have arrived.

Link-init message while active. From entering active until its first good
non-init flit takes effect (in R4), the block puts its link-init message
(heard = 1, its epoch, echo of the partner's epoch) in every non-init flit
whose link-payload share cycle is R4 - 2 or earlier. This message goes ahead
of naks, held ranges, L0p messages and credit updates, which wait. From share
cycle R4 - 1 on, the message field is used as usual, and the first credit
update goes out then.

Init flits in flight. A block that has just become active can still receive
init flits that the partner sent before it became active. While active, good
init flits are ignored until the first good non-init flit has arrived. A
non-init flit with which the block enters active counts as its first good
non-init flit. If none arrives within ``INIT_TIMEOUT`` cycles of entering
active, the link goes down and returns to init. After that first non-init
flit, a good init flit means that the partner was reset, and the link goes
down and re-inits.

Leaving active. Whatever the cause, the block discards every flit, its
sequence state, its credits and every queued word, and sets ``INT_STATUS``
bit 1 and counts ``LINK_DOWNS``. A packet that is open on ``m_rx`` ends with a
segment that has end and abort set (its data and empty are not defined). The
rest of a packet that is open on ``s_tx`` is accepted and dropped, so
``s_tx_ready`` is high for the beats of that packet up to its end and low
otherwise. A packet started in the beat that ends the open one is dropped as
well, and beats go on being accepted and dropped until no packet is open.

Whatever the cause, the block is down in the exit cycle and enters init in
the cycle after the first cycle, from the exit cycle on, in which
``phy_ready`` and ``phy_link_up`` are both high. A fall of ``phy_link_up``
in init takes the block down in the same way. An exit with ``phy_ready``
high keeps the framing and asks for no retraining, unless an L0p change is
in progress (see L0p). Beats that the PHY loses while ``phy_link_up`` is low
are lost with the session. If they make up a whole number of flits at the
receive width, the receiver stays in step with the flits and its flit count
falls behind the partner's by that number. Otherwise it is out of step and
finds every flit bad, and the bad-flit limit then asks for retraining, which
restarts the framing of both ends.

The block leaves active in the first cycle in which ``STATUS`` shows another
link state. For a fall of ``phy_link_up`` that is the cycle after the first
cycle in which it is low. A flit that has started on ``phy_tx_data`` by then
is sent whole, and its CRC and parity cover the bytes of all its beats as
sent. If its link payload is formed in the exit cycle or later, it goes out
as an init flit, and its payload region keeps the words that it started
with. If its link payload was formed before the exit, it goes out as the
payload or NOP flit that it was, with its sequence number, acknowledgement
and message. It belongs to the ending session and is discarded from the
replay buffer with it.

Bad-flit limit. The block counts received flits that are bad (see Reed-Solomon
FEC), in every link state. A good flit and a fall of ``phy_ready`` clear the
count. The flit that brings the count to ``BAD_LIMIT`` pulses
``phy_retrain`` in R5 and clears the count. A limit of 0 turns this off.

Reset of one end. The block has one clock domain, and a reset of one
instance alone goes as follows. The reset end pulses ``phy_retrain``, both
ends see the PHY retrain and restart their framing, and the reset end sends
init flits. The partner, still active, receives a good init flit after
non-init flits and goes down. Both ends then init and become active again.

Retraining. The block asks for retraining when the replay limit is reached,
when ``BAD_LIMIT`` received flits in a row are bad, when software writes
``CONTROL`` bit 0, when it leaves active during an L0p change as given under
L0p, and after reset. Retraining (a fall of
``phy_ready`` while active, for any cause, including a lane drop) loses
whatever is in the channel. Framing restarts on both paths as described under
PHY lanes, the width returns to full, and a pending L0p change is cancelled.
Sequence, replay, hold and credit state are kept, and the transmitter resumes
with a go-back-N from the oldest unacknowledged flit.

Link down under traffic
~~~~~~~~~~~~~~~~~~~~~~~

A link down loses packets but never reorders, duplicates or corrupts them.
We call the time from a block's entering active to its leaving active (or
its reset) a session of that block. The end that goes down first ends its
session at once. The partner stays active, sending and receiving as usual,
until it leaves active in turn, normally on the first good init flit it
receives. For each direction, with the sender's session in question, the
clients see the following.

* Sender's ``s_tx``. Every packet accepted while the sender is active
  belongs to its session. When it leaves active, every
  ``s_tx_credit_ready`` flag clears. The rest of a packet open on ``s_tx``
  is accepted and dropped (see Leaving active), and no other beat is
  accepted until the next session's flags are set.
* Delivered packets. The packets of one session that the receiver delivers
  are a leading run of the packets accepted in that session, each once, in
  order and intact. The packets after the run are lost, and none of them is
  delivered later, in that session or in another. A packet of one session is
  never delivered after a packet of a later session.
* Late delivery. A packet whose flits left before the sender went down can
  still be delivered after that, from the channel, the hold buffer or the
  receive ring, while the receiver is active. Nothing that was accepted before
  the receiver leaves active is delivered after it, because the receiver
  discards its flits and ring at once. The one exception is the beat on
  ``m_rx`` in the exit cycle. The receive handshake holds it until it is
  taken, however long that is, and the packets that end in it count as
  delivered before the exit. A packet that starts or continues in it
  without ending is the open packet of the next bullet. No later beat
  carries a packet of that session, apart from the segment that ends an
  open packet with abort, which follows the held beat.
* Abort. A packet open on ``m_rx`` when the receiver leaves active ends with
  end and abort set. It is the packet after the last one delivered of its
  session, and it is lost. A packet that the sender's client was still
  handing over when the sender went down is lost too. Its first words may
  have left in flits before, and if the receiver has started it on ``m_rx``
  it ends with abort.
* Credits. On entering active both ends restart their counts. The sender's
  consumed counts and limits are zero, the receiver's limits are its pool
  sizes, and its ring is empty. The flags rise once the first credit updates
  of the new session have arrived. Because the receiver's limits restart
  from its pool sizes, the client must not pulse ``m_rx_np_done`` for a
  request of an earlier session once the new session has started. It drops
  the releases it still owes when the receiver leaves active (``INT_STATUS``
  bit 1), and owes none for requests in the beat held across the exit.
  Pulses of ``m_rx_np_done`` while the block is not active are ignored.
* Credits of the held beat. The beat held on ``m_rx`` in the exit cycle and
  the abort segment return no credits, whenever they are taken, because the
  receiver's limits for the next session start from its pool sizes with an
  empty ring. A beat returns credits only if it is taken in the session in
  which it was loaded onto ``m_rx``.
* Every packet accepted once both ends are active again is delivered, unless
  the link goes down again before it is.

Retraining alone loses no packet. A link down during a replay, a go-back-N or
an L0p change follows the same rules: the resends and held flits of the old
session are discarded with it, and the width in force is kept as described
under L0p.


Replay and sequencing
---------------------

Sequence numbers are 10 bits and wrap. Replay rows number 256 on the large
build and 64 on the small build, and a flit uses row (sequence number mod
rows). Hold slots are numbered the same way.

Transmitter
~~~~~~~~~~~

* Each new payload flit takes the next sequence number. A NOP takes none.
* Window. A slot may take new data only if the row for the next number is
  free and the span from the oldest unacknowledged number to the next number
  is below 512. The span is measured from the cumulative acknowledgement
  point, even when a held range has already freed that flit.
* A flit is kept until a cumulative acknowledgement or a held range covers
  it. A flit read for a selective resend is copied to a two-entry side store,
  which frees its row for the flit one row count later while the flit itself
  stays unacknowledged. A resend that finds both side-store entries in use is
  not copied, and the flit keeps its row.
* Acknowledgement. Every good flit's acknowledgement frees every
  unacknowledged flit before the number it names. A value outside the span
  from the oldest unacknowledged number to the next number is stale and
  ignored.
* Held range. A good flit's held range frees every unacknowledged flit after
  missing up to and including highest. A held range whose missing number or
  highest is outside the unacknowledged span, or whose highest is not after
  its missing number, is ignored. A range whose missing number is before
  its own flit's acknowledgement and whose highest is not is never sent by a
  partner that keeps this specification, and its outcome is free. A held
  range whose missing number is the oldest unacknowledged flit also queues a selective resend of that flit,
  as a selective nak would, unless the flit is already queued or in the side
  store. The receiver names a flit as missing only while it lacks it, so this
  repairs a lost nak, and once the resend has copied the flit to the side
  store later held ranges do not resend it again.
* Selective nak. It queues a resend of the flit named, in a queue of 16. A
  nak that names a number that is not unacknowledged is counted
  (``NAK_IGNORED``) and ignored. A nak that finds the queue full is dropped,
  and the receiver's retry repeats it. A queued resend whose flit is
  acknowledged before its slot is skipped.
* Resend bound. A selective nak that is queued for an unacknowledged flit
  takes effect in R4 (see Timers). The flit is resent by one of the first 16
  slots whose first share cycle is after that R4 and falls while the link is
  active, unless an acknowledgement or held range frees the flit first. The
  same bound holds for a resend queued by a held range.
* Acknowledged flits. A flit freed by an acknowledgement or held range in
  R4 is not resent by any slot whose first share cycle is after that R4,
  whether selective or go-back-N. A slot whose first share cycle is that R4
  or earlier has already chosen its flit and sends it.
* Go-back-N nak. It resends, in order, every flit from the one named that is
  still unacknowledged, in a row or the side store, skipping acknowledged
  ones. A go-back-N nak that arrives during a running go-back-N moves it back
  only if the number named is earlier. A go-back-N that an acknowledgement
  has passed resumes at the oldest unacknowledged flit.
* A resent flit carries the same payload region, count and sequence number,
  with a fresh acknowledgement and message, so its CRC and parity are
  recomputed.
* Replay timer. It runs while any flit is unacknowledged and restarts on every
  cumulative acknowledgement that makes progress. A held range does not
  restart it. On expiry it starts a go-back-N from the oldest unacknowledged
  flit, counts ``TIMER_EXPIRIES``, sets ``INT_STATUS`` bit 3 and restarts. When
  ``REPLAY_LIMIT`` expiries in a row pass without progress, the block pulses
  ``phy_retrain`` in the cycle after the last of them, and the expiry count
  clears. A ``REPLAY_TIMER`` of 0 turns the timer off and a ``REPLAY_LIMIT``
  of 0 turns the retrain request off.
  The exact cycles are given under Timers.

Receiver
~~~~~~~~

The receiver keeps two pointers. The release pointer *r* is the next number
to deliver. The commit point *c* is the first number from *r* on that the
receiver has not received: every number from *r* to *c* - 1 is held, and *c*
is not. The acknowledgement the receiver sends is *c*, so it runs ahead of
*r* while held flits wait for release. A held flit is committed and is never
dropped, so acknowledging it before delivery is safe. The link payload of
every good flit is used at once, whatever happens to its payload. For each
good payload flit with sequence number *s*, let d = (s - r) mod 1024.

* A flit with (s - c) mod 1024 from 512 to 1023 (older than the commit point,
  within half the sequence space), one that its slot already holds, or the
  one being read for release in that cycle, is a duplicate. It is dropped
  and counted. This test comes first, then the distance test below, and only
  then is the slot looked at.
* A flit with d = 0 is delivered on arrival when nothing is held and no
  release is pending. Otherwise it is written to its slot and released in
  turn.
* Any other flit is newer, so a gap is open. It is dropped if d is not less
  than the number of hold slots. Otherwise it is held if it fills a hole
  below the highest number already held, or if the free-slot count is at
  least ``HOLD_ROOM``, and it is dropped if neither holds. When a flit is
  held, a selective nak goes out for each missing number between r and s
  that has not been naked.
* When a flit is dropped and no go-back-N nak is outstanding, a go-back-N nak
  names the number after the highest number held, or r when nothing is held.
  This is the first flit dropped unless flits between were lost as well. The
  nak is no longer outstanding once its number has been held or delivered. A
  drop while a go-back-N nak waits to be sent forms no other.
* A bad flit raises a nak for r when r is not held, since its own sequence
  number cannot be trusted.

The duplicate test is measured from *c* because the sender's span is
measured from the acknowledgement, which never passes *c*. Every new flit
the sender can send is therefore less than 512 numbers after *c*, and every
flit it can resend that the receiver already has is less than 512 numbers
before *c*. Measured from *r*, which can trail *c* by up to the number of
hold slots, the test would take a new flit for an old one.

The acknowledgement follows *c* through the receiver's register updates. It
reaches *c* within one cycle while at most one number between *r* and the
highest held number is missing, and otherwise advances by at least one
number a cycle while the number it names is held.

The distance rule keeps the flit one hold-buffer size after a still-missing
one out of the missing flit's slot. While any slot is valid or a release is
pending, every good arrival goes to its slot, and flits are released from the slots in
sequence order, matching the stored number, at up to one per cycle. There is
one delivery point, so a flit is never delivered twice. On a saturated link
the release backlog after a replay settles near one round trip and stays
there, and because the acknowledgement runs ahead of it the sender's rows are
freed as fast as flits arrive.

A nak for a number is sent once and repeated only at the retry, so a nak for a
flit whose resend is already in flight does not cause a second resend. One
retry timer restarts whenever the release pointer moves, and when it reaches
``NAK_RETRY`` cycles a go-back-N nak is allowed again. The retry timer runs
only while a flit is held or being released, a nak waits to be sent, or a
go-back-N nak waits or is outstanding. At the retry every number from *r* up
to the highest number held or naked that is not held is naked again.

While *c* is missing and *c* + 1 is held, a held-range message goes out with
nak priority every ``HELD_REPEAT`` cycles. It names *c* as missing and, as
highest, a number of the run of held numbers after *c*: the last of the run
within one cycle while *c* is the only number missing below the highest held
number, and otherwise one that follows the run by at least one number a
cycle. While a second gap is
open above that run, held ranges alternate between that one and one that
names the highest missing number and the highest held number. The missing
number of the first kind equals the acknowledgement in the same flit unless
*c* moved between the message's choice and its flit, in which case the
sender ignores it. A held range is absolute, so a lost one is repaired by the
next. A held flit is never dropped after a held range has acknowledged it.


L0p
---

L0p changes the number of active lanes while traffic flows. The large build
runs at x16, x8, x4 or x2 and the small build at x4, x2 or x1. The width code
gives LANES >> code lanes, so code 3 is not used on the small build.

=========  ============  ===========================================  =========
op         name          meaning                                      fields
=========  ============  ===========================================  =========
1          request       asks for the target width                    width,
                                                                      priority
2          ack           accepts the partner's request                width
3          reject        refuses the partner's request                width
4          announce      the sender switches at this flit index       width,
                                                                      epoch,
                                                                      index
5          echo          the receiver has armed for that index        width,
                                                                      epoch,
                                                                      index
6          wake-ready    the sender's woken lanes are ready           width
=========  ============  ===========================================  =========

* Software requests a change by writing ``L0P_REQUEST`` with go set. The
  partner's answer timer starts in R4 of the request, and its ack or reject
  is sent (the last beat of its flit on ``phy_tx_data``) no later than start
  + ``L0P_ACK_LIMIT``. An answer that cannot be sent by then is not sent.
  The answer to a partner's request is a reject when its width code is one
  the build lacks (3 on the small build), and an ack otherwise. A request
  that takes effect while this end's answer to an earlier request waits to
  be sent, or from the agreement of a change until this end's transmitter
  switches or the change is abandoned, gets no answer.
* The abandon timer starts in the cycle the block's own request is sent. If
  no ack or reject has taken effect before start + ``L0P_ABANDON_LIMIT``, the
  request is abandoned in that cycle and ``L0P_ABANDONED`` counts it. A reject
  that takes effect in that cycle or later is ignored. An ack that does so
  makes the block follow the partner's change, and the abandon remains the
  outcome.
* A locally rejected request (the width in force, code 3 on the small build,
  a request while one is in progress, while the link is not active or while
  ``phy_ready`` is low) is counted in ``L0P_REJECTED`` and sets the last
  outcome to rejected.
* Crossing requests (each end receives the other's request while its own is
  waiting for an answer) resolve to the higher width, unless only the lower
  request carries the priority flag. With both flags set the higher width
  wins. Both ends reach the same result from the two requests alone. The link
  changes to the winning width, the end whose request won counts it done, and
  the other end counts its own request rejected. Two crossing requests for the
  same width both win, whatever their priority flags: the link changes once
  and each end counts its own request done.
* After the ack, each transmitter announces the flit index at which it
  switches, with the change's epoch bit. The announced index is the index of
  the flit that carries the announcement (the carrier) plus 256/B, where B
  is the number of beats per flit at the width in force, so the lead is 256
  cycles at every width, longer than the 175-cycle round trip.
  The flit index is the count of flits sent since framing last restarted,
  modulo 1,024. The flit with the announced index is the switch flit, the
  first at the new width.
* The partner's receiver arms in R4 of a good carrier received while active,
  and echoes the index. It does not use its own flit index. It finds the
  switch flit by counting flit frames from the carrier on, where a frame is
  every group of B valid beats at the receive width, whatever the flit's
  kind and whether it is good or bad. B is the beats per flit of the receive
  width in force when the carrier arrives, and the switch flit is the
  (256/B)th frame after the carrier. Whole flits lost in the channel before
  the carrier thus leave the switch of both ends on the same flit. The
  receiver is armed from R4 + 1 of the carrier up to and including R1 of the
  last frame before the switch flit. A new announcement accepted while armed
  re-arms from its own carrier and replaces the earlier one.
* The transmitter switches at the switch flit if the echo has taken effect
  (R4) no later than two cycles before the flit's first share cycle.
  Otherwise it sends the flit at the old width and announces again, from a
  later carrier, with the same epoch.
* The first change after reset carries epoch 0, and the epoch flips each
  time the transmitter switches width. A change that is announced again or
  abandoned keeps its epoch. The receiver ignores an announcement whose
  epoch equals that of the last switch it made since its framing last
  restarted. Such an announcement is not armed or echoed, and does not count
  as the partner's wake-ready. A receiver that has made no switch since its
  framing restarted accepts either epoch.
* To grow, the block first wakes the lanes (clears their ``phy_lane_idle``),
  waits for their ``phy_lane_ready``, sends wake-ready, and announces only
  after wake-ready has been both sent and received. The lanes are woken once
  the change is agreed: in R4 + 1 of the partner's ack for this end's
  request, and in the cycle after the link payload that carries this end's
  ack is formed for the partner's request.
* After a shrink, a lane that the new width does not use is reported on
  ``phy_lane_idle`` once neither direction uses it. The transmit side uses it
  up to and including the cycle in which this end's last beat at the old
  width is on ``phy_tx_data``. The receive side uses it up to and including
  R1 of the last frame before the switch flit, counted from the carrier as
  above. So ``phy_lane_idle`` rises exactly in the cycle after the later of
  the two, and no earlier than that.
* Traffic flows at the old width until the switch. Each change from x16 to x8
  and back under saturating traffic costs at most two idle flit slots.
* If the echo is lost the ends disagree, the resulting bad flits end in
  retraining, and retraining restarts both ends at full width.
* Received L0p messages, echoes included, are acted on only while active.
  L0p messages that take effect while ``phy_ready`` is low are ignored.
* Link exit. An exit from active in cycle E while ``phy_ready`` is high (a
  fall of ``phy_link_up``, a good init flit after a non-init flit, or the
  init time-out) ends the change in progress at this end. A request, answer,
  wake or announcement in progress is abandoned, and the transmitter makes
  no switch whose switch flit has its first share cycle after E. If in E
  the transmitter has a switch pending or the receiver is armed, the block
  pulses ``phy_retrain`` in E + 1, because flits lost in the channel around
  the exit can put the partner's switch on another flit. The transmitter has
  a switch pending from the cycle in which the link payload of its first
  announcement of the change is formed up to and including the cycle in
  which the first beat of the switch flit is on ``phy_tx_data``. Until
  ``phy_ready`` falls, an armed receiver keeps counting frames and switches
  at its count. Retraining then restarts both ends at full width. An exit
  with no switch pending and no arm keeps the widths in force.
* Outcomes are counted only by the end whose request the change is (the
  winner of crossing requests, or both ends when both win). That end counts a completed change in
  ``L0P_DONE`` and an abandoned one in ``L0P_ABANDONED``, for every cause of
  the abandon (no answer, a link exit, or retraining), and sets its last
  outcome and ``INT_STATUS`` bit 5 or 6 to match. The partner that acked or
  lost the crossing follows the change but counts neither its completion nor
  its abandon, and its last outcome is left as it was. A change is done in
  the cycle before the first share cycle of the requesting end's switch flit,
  and a retraining or link exit after that does not abandon it.


Timers
------

Every timer counts cycles exactly. The table gives each one's start and the
cycle in which it acts, from these reference points. A received message
takes effect in R4, 4 cycles after the last beat of the good flit that
carries it is on ``phy_rx_data``. A message is sent in the cycle in which the
last beat of its flit is on ``phy_tx_data``. A slot's first share cycle is 3
cycles (large) or 6 cycles (small) before its first beat leaves. A timer
that acts in cycle *t* shows its effect on ``STATUS`` and ``L0P_STATUS`` in
that cycle, and the counters and ``INT_STATUS`` bits it sets read their new
value from *t* + 1.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - timer
     - starts or restarts in
     - acts
   * - replay timer
     - the first share cycle of a slot that sends a new flit while none is
       unacknowledged, R4 of an acknowledgement that makes progress while
       flits stay unacknowledged, and the cycle of its own expiry
     - expires in start + ``REPLAY_TIMER``, and the first slot whose first
       share cycle is after the expiry starts the go-back-N
   * - nak retry
     - the cycle the release pointer moves, its own expiry, and the last
       cycle in which it is stopped
     - in start + ``NAK_RETRY`` the naks are repeated as given under
       Receiver
   * - held-range repeat
     - the cycle a held range is sent
     - the next held range is sent, with nak priority, from start +
       ``HELD_REPEAT``
   * - init time-out
     - R4 of the flit with which the link enters active
     - the link goes down in start + ``INIT_TIMEOUT`` + 1 if no good
       non-init flit has taken effect by start + ``INIT_TIMEOUT``, so such a
       flit in that last cycle still wins
   * - L0p answer
     - R4 of a partner's request
     - the ack or reject is sent no later than start + ``L0P_ACK_LIMIT``
   * - L0p abandon
     - the cycle the block's own request is sent
     - the request is abandoned in start + ``L0P_ABANDON_LIMIT`` if no answer
       has taken effect by then


Registers
---------

The registers sit on an APB4 slave with a 12-bit byte address, 32-bit data
and no wait states. A transfer completes in its access phase. A write takes
effect at the end of that cycle, and a read returns the value held in that
cycle. Address bits 1:0 are ignored. Byte lanes whose ``PSTRB`` bit is 0 keep
their value. ``PPROT`` is ignored. An unmapped address gives ``PSLVERR`` with
``PREADY``, a write to it is ignored, and a read returns 0. Writes to
read-only registers and to unused bits are ignored without error, and unused
bits read 0.

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 12 52

   * - offset
     - register
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5247_4C01
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - 0x0100_0810 large, 0x0040_0204 small
     - [7:0] lanes, [15:8] segments, [27:16] replay rows
   * - 0x008
     - ``CONTROL``
     - RW
     - 0
     - [0] retrain request, write 1 to pulse ``phy_retrain``, reads 0
   * - 0x00C
     - ``STATUS``
     - RO
     - 0, with [2] following ``phy_ready``
     - [1:0] link state (0 down, 1 init, 2 active), [2] ``phy_ready``,
       [4:3] width code in force, [7:5] L0p state
   * - 0x010
     - ``INT_STATUS``
     - RW1C
     - 0
     - [7:0] interrupt bits, table below
   * - 0x014
     - ``INT_ENABLE``
     - RW
     - 0
     - [7:0] enable per interrupt bit
   * - 0x020
     - ``REPLAY_TIMER``
     - RW
     - 512
     - [15:0] replay timer in cycles; 1 to 16 are not supported
   * - 0x024
     - ``REPLAY_LIMIT``
     - RW
     - 4
     - [7:0] expiries in a row before retraining
   * - 0x028
     - ``NAK_RETRY``
     - RW
     - 400
     - [15:0] cycles before a nak is repeated
   * - 0x02C
     - ``HOLD_ROOM``
     - RW
     - 8
     - [8:0] a newer flit above the highest held number is held only while at
       least this many slots are free
   * - 0x030
     - ``L0P_ACK_LIMIT``
     - RW
     - 438
     - [15:0] cycles within which the block answers a request
   * - 0x034
     - ``L0P_ABANDON_LIMIT``
     - RW
     - 875
     - [15:0] cycles after which a request is abandoned
   * - 0x038
     - ``INIT_TIMEOUT``
     - RW
     - 2,048
     - [15:0] cycles to wait for the first non-init flit after active
   * - 0x03C
     - ``HELD_REPEAT``
     - RW
     - 16
     - [7:0] cycles between held-range messages
   * - 0x040
     - ``L0P_REQUEST``
     - RW
     - 0
     - [1:0] target width code, [2] priority, [31] go, write 1 to request,
       reads 0
   * - 0x044
     - ``L0P_STATUS``
     - RO
     - 0
     - [2:0] L0p state, [4:3] last outcome (0 none, 1 done, 2 rejected,
       3 abandoned), [6:5] width code in force
   * - 0x048
     - ``BAD_LIMIT``
     - RW
     - 32
     - [7:0] bad flits in a row that request retraining, 0 never
   * - 0x100 to 0x14C
     - counters
     - RO, write clears
     - 0
     - counter *i* at 0x100 + 4i, table below

L0p state 0 is idle. The other codes are the width control's own and are
reported for debug only. The link state code 3 is not used.

Interrupts
~~~~~~~~~~

Each bit of ``INT_STATUS`` is set by its event and cleared by writing 1.
``irq`` is the OR of ``INT_STATUS & INT_ENABLE`` and follows the registers in
the same cycle.

===  ==========  ===========================================================
bit  name        set when
===  ==========  ===========================================================
0    LINK_UP     the link enters active
1    LINK_DOWN   the link leaves active
2    BAD_FLIT    a received flit is bad
3    REPLAY      the replay timer expires
4    RETRAIN     retraining is requested by the replay or bad-flit limit, by software
                 or by a link exit during an L0p change
5    L0P_DONE    an L0p change that this end requested completes
6    L0P_FAIL    an L0p request of this end is rejected or abandoned
7    PROTOCOL    a protocol error is counted
===  ==========  ===========================================================

Counters
~~~~~~~~

Each counter is 32 bits, read-only, wraps, and is cleared by any write to its
address whatever the strobes. Each counts at most one event per cycle.

=====  =======  ==================  ==================================================
index  offset   name                counts
=====  =======  ==================  ==================================================
0      0x100    TX_FLITS            payload flits sent, new and resent
1      0x104    TX_NOPS             NOP flits sent
2      0x108    RX_FLITS            payload flits delivered in order, each number once
3      0x10C    CORRECTED           good flits in which the FEC changed a byte
4      0x110    BAD                 bad flits (uncorrectable or CRC mismatch)
5      0x114    DUPLICATES          good payload flits dropped as duplicates
6      0x118    HELD                good payload flits written to a hold slot
7      0x11C    NAK_SENT            naks sent, both kinds, repeats included
8      0x120    NAK_RECEIVED        naks received in good flits
9      0x124    NAK_IGNORED         received naks naming a number not unacknowledged
10     0x128    SEL_RESENDS         flits resent for a selective nak
11     0x12C    GBN_RESENDS         flits resent in a go-back-N
12     0x130    TIMER_EXPIRIES      replay timer expiries
13     0x134    RETRAINS            retrain requests from the replay limit, the
                                    bad-flit limit, software or a link exit
                                    during an L0p change (not the request after
                                    reset)
14     0x138    L0P_DONE            own L0p requests completed
15     0x13C    L0P_REJECTED        L0p requests rejected, locally or by the partner
16     0x140    L0P_ABANDONED       own L0p requests abandoned
17     0x144    PROTOCOL_ERRORS     protocol errors (reserved message kind,
                                    bad prefix)
18     0x148    LINK_DOWNS          times the link left active
19     0x14C    GBN_NAKS            go-back-N naks sent
=====  =======  ==================  ==================================================

A counter or ``INT_STATUS`` bit reads its new value from the cycle after its
event. The event of a bad flit is in its R4, that of a reserved message or of
the bad-flit limit in R5 of its flit, and that of a link exit in the exit
cycle.

The retrain request that follows reset is not counted and sets no interrupt,
so every counter and ``INT_STATUS`` read 0 after reset until an event occurs.


Where requests meet
-------------------

The table gives the outcome wherever two requests can meet on one state,
address or resource. Where it says the order is free, the reference model
must accept either order.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - acknowledgement and nak in one flit
     - the acknowledgement is applied first, then the nak, which is ignored and
       counted if its flit is no longer unacknowledged
   * - acknowledgement and held range in one flit
     - the acknowledgement first, then the range. Freeing a flit twice has no
       further effect.
   * - selective resend, go-back-N and new data pending for one slot
     - selective resend, then go-back-N, then new data, then NOP
   * - nak for a flit whose resend is already in flight
     - the flit is resent again if still unacknowledged, and the receiver drops
       the extra copy as a duplicate. The nak retry interval keeps this rare.
   * - nak naming a flit whose link payload is not yet formed when the nak
       takes effect
     - applied, or ignored and counted in ``NAK_IGNORED``. The outcome is
       free.
   * - go-back-N nak while a go-back-N is running
     - the go-back-N continues from the older of the running position and the
       named number
   * - replay timer expiry while a go-back-N is running
     - the go-back-N restarts from the oldest unacknowledged flit
   * - acknowledgement of a flit queued for a selective resend
     - the resend is skipped
   * - arrival of a good flit while held flits are released
     - the arrival goes to its slot and leaves in sequence order
   * - arrival of a flit already held
     - dropped as a duplicate, its link payload used
   * - arrival one hold-buffer size after a missing flit
     - dropped, with a go-back-N nak
   * - resend that fills a hole while the hold buffer is short of room
     - held, because the room test applies only above the highest held number
   * - messages competing for one flit
     - nak and held range first, then L0p, then credit updates. The order
       between naks and held ranges is free. Among L0p messages the order is
       echo, ack or reject, announce, wake-ready, request, and one that becomes
       due while another is waiting for a flit goes after it. While the link
       is not active only init messages are sent, apart from the flit whose
       link payload was formed before the exit.
   * - credit charge and credit update for one pool in one cycle
     - both applied
   * - credit return and update being sent for one pool in one cycle
     - the return goes into the next update of that pool
   * - ``m_rx_np_done`` pulse and a packet's last word in one cycle
     - both returns applied
   * - counter cleared by a write in the cycle it counts
     - reads 1 afterwards, the event is not lost
   * - ``INT_STATUS`` bit written 1 in the cycle its event sets it
     - the bit stays set
   * - timer or limit register written while in use
     - the new value is used from the next start of that timer or interval.
       Whether a running count sees it is free.
   * - two retrain requests in one cycle (software, replay limit, bad-flit
       limit, link exit during an L0p change, after reset)
     - one ``phy_retrain`` pulse, counted once
   * - software L0p request while one is in progress or a partner request is
       being answered
     - ignored and counted as rejected
   * - software L0p request for the width in force, for width code 3 on the
       small build, while the link is not active or while ``phy_ready`` is low
     - ignored and counted as rejected
   * - partner's L0p request while this end's own request waits to be sent
     - the own request is withdrawn and counted as rejected, and the
       partner's is answered
   * - crossing L0p requests
     - the higher width, unless only the lower carries priority, and both
       ends reach the same result
   * - retraining during an L0p change
     - the change is cancelled and counted as abandoned by the requesting
       end only, and the width returns to full
   * - link exit during an L0p change
     - the change ends at this end, and the block asks for retraining if its
       transmitter has a switch pending or its receiver is armed
   * - a good non-init flit in the cycle the init time-out expires
     - the flit wins and the link stays active
   * - good init flit while active, before any good non-init flit
     - ignored
   * - good init flit while active, after a good non-init flit
     - the link goes down and re-inits
   * - fall of ``phy_link_up`` with any other event
     - the link goes down
   * - link leaves active while a packet is open on ``s_tx``
     - the rest of the packet is accepted and dropped
   * - link leaves active while a packet is open on ``m_rx``
     - the packet ends with abort
   * - link leaves active while a beat waits on ``s_tx`` with no packet open
     - the beat waits, not accepted, until the link is active and its flags
       are set again
   * - reset of one end alone
     - the reset end retrains and inits, the partner goes down on its first
       good init flit, and both become active again. Packets in flight are
       lost as stated under Link state.

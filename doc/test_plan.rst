Redgum-LL test plan
===================

Most tests run two instances back to back through the channel model, which
can inject random bit errors, single-lane DFE bursts and cross-lane bursts,
vary the delay and drop a lane. The scoreboard checks every packet against
the transaction-level reference model, which is written from the interface
specification, and checks the latency of every flit that the specification
makes exact. Unit tests check the FEC and CRC against vectors from an
independent implementation. A status of planned means that the test is not
written yet.

Tests
-----

Top-level tests run two large instances through the channel model
(``make top-NAME``). Unit tests run one unit or a small group
(``make unit-NAME``). A status of planned means that the test is not written
yet, and known means that it runs and fails for a listed known issue.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - test
     - checks
     - status
   * - clean_traffic
     - random packets of every class and length, no errors. Every packet
       arrives once, in order and intact.
     - passes
   * - latency
     - Tx latency of 4 cycles and the placement rule, Rx latency of 6 cycles
       after the last beat, for every flit
     - passes
   * - rx_rate
     - saturating traffic with bodies of 8 words and more, one flit
       delivered per cycle
     - passes
   * - reset_a_mid_traffic, reset_b_mid_traffic
     - reset of one instance alone under traffic, abort on ``m_rx``, a beat
       offered in the first cycle after reset
     - passes
   * - apb_after_reset
     - ``PREADY`` low in reset, an access in the first cycle after reset,
       reset values, strobes, unmapped accesses, a counter cleared as it counts
     - passes
   * - tb_selftest, channel_selftest
     - the testbench's CRC and FEC codec against check values, the channel's
       coding round trip and its error placement
     - passes
   * - fec_correctable, fec_directed
     - errors within one byte per interleave, in prefixes, link payloads and
       3-byte bursts. All corrected, exact Rx latency for corrected flits.
     - passes
   * - ber_default, error_mix
     - bit errors near 1E-6 with DFE and cross-lane bursts and uncorrectable
       flits
     - passes
   * - replay_uncorrectable, nak_resend_in_flight, wrap_in_gbn,
       lp_carrier_loss, mid_flit_resend, double_loss_gbn
     - selective replay, a nak for a resend in flight, sequence wrap inside
       a go-back-N, errors in flits carrying an ack, a nak or a held range, a
       packet spanning three flits whose middle flit is resent, a double loss
     - passes
   * - lane_drop_retrain, retrain_beats_lost, replay_limit_retrain
     - lane drop, retraining with beats lost, the replay limit
     - passes
   * - goodput
     - 1E-3 uncorrectable flits on a 174-cycle round trip, goodput at least
       99% of the error-free figure
     - known
   * - review_hold_distance, review_reset_idle, review_mid_packet_pause,
       review_flag_wait, review_np_deadlock, review_np_store_at_pool,
       review_init_in_flight, review_init_lost_answers
     - the cases of the second review of the plan (design review S1 to S6)
     - passes
   * - credits_stalled_consumer, credits_np_exhausted
     - a stalled consumer with the ring full, non-posted credits exhausted
       while the other classes flow
     - passes
   * - unit-packer
     - compaction, queue and placement against an independent model, every
       width, both builds
     - passes
   * - unit-fec
     - transmit CRC and parity and receive correction against vectors from
       the galois package, both builds
     - passes
   * - unit-formatter
     - prefix parse, ring and formatter against an independent model, exact
       latency and rate, both builds
     - passes
   * - unit-seq_replay
     - replay and sequencer back to back over lossy channels
     - passes
   * - unit-ctrl
     - two ends of flow control, width control, lane striper and registers:
       init, reset of one end, credits, every L0p change and width, timers
     - passes
   * - unit-regs
     - every register, counters, interrupts, first cycle after reset
     - passes
   * - l0p_top
     - L0p changes under saturating traffic at the top level, with at most
       two idle slots per x16 to x8 and back change, and exact latency at
       every width
     - planned
   * - small_build
     - the tests above on the small build at x4
     - planned

Runs
----

=============  ==========================================================  ============
run            checks                                                      status
=============  ==========================================================  ============
model          the replay protocol (selective, go-back-N, held range,      passes
               init, lossy channel, 4-bit sequence space) and the cycle
               model of the slot scheduler and sequencer
formal         credits, the hold buffer and in-order delivery              passes
synth          the full large build, with the carry-select path and the    fails timing
               path from the ``s_tx`` pins to ``s_tx_ready`` reported
=============  ==========================================================  ============

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - group
     - points
   * - packets
     - each class with dedicated and shared pools, body lengths 1, 2, 7, 8,
       59 and 256 words, a packet spanning three flits
   * - segments
     - each count of valid segments, a start at a non-zero offset, an end and
       a start in one segment, a beat stopping partway through a packet, a
       client pause inside a packet
   * - flits
     - used-word counts 1, 58 and 59, NOP, init, a flit closed inside a
       packet, padding at a reduced width
   * - FEC and CRC
     - 0, 1, 2 and 3 corrected bytes, a correction in the link payload, in the
       CRC bytes and in the parity bytes, each uncorrectable pattern, a CRC
       failure after correction
   * - sequencer
     - expected, duplicate, held, dropped by distance, dropped for room, bad
       flit, sequence wrap, release while arrivals continue
   * - replay
     - selective resend, go-back-N, side store full, timer expiry, replay
       limit reached, nak ignored, resend skipped after an acknowledgement
   * - messages
     - each message kind and L0p op sent and received, a held range repeat,
       a nak repeat after the retry interval
   * - credits
     - flags from dedicated and from shared pools, a flag held while a beat
       waits, a charge and an update in one cycle, ``m_rx_np_done`` with a
       last word in one cycle
   * - link state
     - each transition, an init flit ignored while active, the init
       time-out, a fall of ``phy_link_up``, a reset of one end
   * - registers
     - every register read and written, a bit cleared in the cycle its event
       sets it, a counter cleared in the cycle it counts, an unmapped access,
       partial strobes
   * - widths
     - every width of each build, crossing L0p requests with each priority
       case, a reject, an abandon

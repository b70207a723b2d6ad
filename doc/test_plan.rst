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

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - checks
     - status
   * - clean_traffic
     - large build at x16, random packets of every class and length, no
       errors. Every packet arrives once, in order and intact.
     - being written
   * - latency
     - Tx latency of 4 cycles and the placement rule, and Rx latency of 6
       cycles after the last beat, for every flit, corrected flits included
     - being written
   * - rx_rate
     - saturating traffic with bodies of 8 words and more, one flit delivered
       per cycle with no idle beat
     - being written
   * - reset_a_mid_traffic, reset_b_mid_traffic
     - reset of one instance alone under traffic. No port accepts a transfer
       in reset, the open ``m_rx`` packet ends with abort, the link comes back,
       packets follow the loss rule, and a beat is offered in the first cycle
       after reset.
     - being written
   * - apb_after_reset
     - ``PREADY`` low in reset, an access in the first cycle after reset, every
       register's reset value, strobes, unmapped accesses, and a counter
       cleared in the cycle it counts
     - being written
   * - fec_vectors
     - Rx FEC and CRC unit against generated vectors, with every single-byte
       error in each interleave, bursts within three bytes, uncorrectable
       patterns and CRC failures, all at fixed depth
     - planned
   * - tx_protect_vectors
     - CRC-64 and Reed-Solomon parity of the transmit path against generated
       vectors
     - planned
   * - prefix_errors
     - corrected errors in prefix, length and padding words. Framing follows
       the corrected words.
     - planned
   * - random_errors
     - the full channel error model with variable delay. Packets arrive once
       and in order.
     - planned
   * - replay_corners
     - a nak for a flit whose replay is in flight, sequence wrap inside a
       go-back-N, an error in the link payload that carries the ack, a packet
       spanning three flits whose middle flit is replayed, a double loss with
       go-back-N, and the replay model's counterexamples
     - planned
   * - hold_distance
     - a gap kept open with a long run held behind it. The flit one
       hold-buffer size later is dropped and recovered.
     - planned
   * - goodput
     - 1E-3 uncorrectable flits on a 175-cycle round trip, goodput at least
       99% of the error-free figure, both builds
     - planned
   * - credits_exhaust
     - credits driven to exhaustion in each class with ``s_tx_ready`` stalls.
       The sender never exceeds them and flags hold while a beat waits.
     - planned
   * - np_deadlock
     - two instances whose clients hold non-posted requests while completions
       flow
     - planned
   * - client_pause
     - ``s_tx`` pauses inside packets at every width
     - planned
   * - rx_backpressure
     - an ``m_rx_ready`` pulse under saturation, then exact latency again
       within a bounded number of cycles
     - planned
   * - width_latency
     - exact Tx and Rx latency at every width of both builds
     - planned
   * - retrain
     - retraining with beats lost in the channel at every width, then framing
       restart and go-back-N
     - planned
   * - link_bringup
     - bring-up with a long channel delay and lost init answers, the init
       time-out, and a reset of one end on an idle link
     - planned
   * - l0p_change
     - x16 to x8 and back under saturation with at most two idle slots,
       corrupted announcements and echoes, a change across index wrap, and
       requests from both sides in the same cycle
     - planned
   * - small_build
     - the tests above that apply, on the small build at x4 with two
       segments
     - planned

Runs
----

=============  ==========================================================  =========
run            checks                                                      status
=============  ==========================================================  =========
model          the replay protocol (selective, go-back-N, held range,      planned
               init, lossy channel, 4-bit sequence space) and the cycle
               model of the slot scheduler and sequencer
synth          the full large build, with the carry-select path and the    planned
               path from the ``s_tx`` pins to ``s_tx_ready`` reported
=============  ==========================================================  =========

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

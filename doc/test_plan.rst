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
(``make top-NAME``), and the same tests run on two small instances
(``make small-NAME``). The testbench follows every width change, so a flit
of several beats is assembled, placed and timed by the reference model as
the interface specification gives it. Unit tests run one unit or a small group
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
   * - regs_map
     - every register of the map against the register model: reset values,
       RW registers under each strobe pattern with unused bits reading 0,
       writes to read-only registers, ``INT_STATUS`` write-one-to-clear, the
       ``CONTROL`` and ``L0P_REQUEST`` pulse bits (no action without their
       byte lane), ``PSLVERR`` with read data 0 and no effect at every
       unmapped word below 0x150 and at random higher addresses, and a reset
       of A with a write in its first cycle after reset, every counter and
       ``INT_STATUS`` reading 0 before the link is up and an L0p request
       rejected while the link is not active
     - passes
   * - regs_counters
     - one counter window over correctable errors, uncorrectable flits with
       and without hold room (selective and go-back-N naks), an
       acknowledgement blackout with a short replay timer, and NOPs
       rewritten with a reserved message kind or used-word count. Every
       counter and ``INT_STATUS`` of both ends compared with the reference
       model's count of the event (bad, corrected, held, duplicate and
       delivered flits, naks, link downs) or the register model's event
       tracker (resends by kind, ignored naks, timer expiries, retrain
       requests, L0p outcomes, protocol errors, NOPs)
     - passes
   * - regs_retrain
     - a software retrain request (none when its byte lane is not written),
       the replay limit reached in an acknowledgement blackout and a fall of
       ``phy_link_up``, with ``TIMER_EXPIRIES``, ``RETRAINS``,
       ``LINK_DOWNS``, the resend counters and ``INT_STATUS`` compared in
       one window
     - passes
   * - regs_interrupts
     - each interrupt bit reachable at full width (bad flit, protocol
       error, L0p reject, retrain, replay, link down, link up) set while
       masked, ``irq`` raised when enabled, kept by writes of other bits and
       of an unstrobed lane, cleared by writing 1. ``irq`` equals
       ``|(INT_STATUS & INT_ENABLE)`` at every read and is low while
       ``INT_ENABLE`` is 0
     - passes
   * - regs_collisions
     - ``BAD`` cleared by a write in the exact cycle it counts a bad flit
       (reads 1) and one cycle later (reads 0), ``INT_STATUS`` bit 2 written
       1 in the exact cycle a bad flit sets it (stays set) and one cycle
       later (cleared); the cycles are measured first from ``irq`` and from
       reads in every cycle
     - passes
   * - regs_init_epoch
     - the two link-init counterexamples of the protocol model at the top
       level: a short ``INIT_TIMEOUT`` written just after reset and a
       100-cycle channel leave init flits with heard set and non-init flits
       answering an earlier epoch in the channel. No end may go active
       except on a good answer to its current epoch, epochs start at 0 and
       change at every link down, and the link then carries traffic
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
     - lane drop, retraining with beats lost, the replay limit (with the
       receiver's bad-flit limit off, since it only receives bad flits)
     - passes
   * - replay_timer_ack_start
     - A sends without pause while B's acknowledgement is held (B's link
       payloads are rewritten on the way, CRC and parity recomputed), with
       ``REPLAY_TIMER`` 101 and then 103 and ``REPLAY_LIMIT`` 5. Every slot
       of A is judged from the ports: the expiries fall in R4 of the last
       acknowledgement that made progress plus k ``REPLAY_TIMER``, the first
       slot whose first share cycle is after each expiry resends the oldest
       unacknowledged flit and the go-back-N runs on in order, no other slot
       resends, and ``phy_retrain`` pulses only in the cycle after the fifth
       expiry. The two timer values put the expiries on every phase of the
       small build's slots
     - passes
   * - replay_timer_new_start
     - every flit acknowledged, B's acknowledgement held, then one flit from
       A, so the timer starts in that slot's first share cycle.
       ``REPLAY_TIMER`` 100 to 103 and ``REPLAY_LIMIT`` 3, with the slot and
       retrain checks above
     - passes
   * - replay_timer_counters
     - ``TIMER_EXPIRIES`` and ``INT_STATUS`` bit 3 read around eight
       expiries, each register in every cycle over two of them (reads of
       opposite parity): the old value up to the expiry cycle t and the new
       one from t + 1. With ``INT_ENABLE`` 0x08, ``irq`` is low in t and high
       in t + 1 at every expiry
     - passes
   * - replay_timer_write
     - ``REPLAY_TIMER`` written while A's timer runs, with ``REPLAY_LIMIT``
       1 and ``INT_ENABLE`` 0x08. First, with A sending without pause, B's
       acknowledgement is held (rewritten on the way) so that the last
       progress starts the timer in its R4, P, and a write from 0 to a value
       of several hundred cycles or more is placed to take effect in P - 2
       to P + 12. Six more writes from 0 take effect a few cycles after the
       first share cycle of a lone new flit that starts the timer. Then 320
       writes of 0 or such values at random cycles while both ends send
       with their acknowledgements, A from saturating to sparse. A tracker
       follows the timer's starts from the ports and the register's value
       from A's APB port: an expiry (seen on ``irq``) is wrong before start
       plus the least non-zero value held since the start, or with 0 held
       throughout. As every non-zero value is above the longest run between
       starts, no resend on ``phy_tx_data``, no ``phy_retrain`` pulse and no
       change of ``TIMER_EXPIRIES``, ``GBN_RESENDS``, ``SEL_RESENDS``,
       ``RETRAINS``, ``LINK_DOWNS`` or ``INT_STATUS`` bits 1 to 4 may
       follow. Floors: 10 placed writes from 0 landing with flits
       unacknowledged 2 to 16 cycles after a progress start, one 1 cycle
       after and one in the start cycle, 4 of the 6 after a new flit with a
       count of 2 or more, and 20 random writes from 0 with a count of 2 or
       more (2 of them after a start by a new flit), 20 to 0 and 10 between
       non-zero values
     - passes
   * - gbn_nak_later
     - with B's acknowledgement held and the timer off, a go-back-N nak from
       B for n1 and, 0 to 12 flits later, one for n1 + 28, which the running
       go-back-N has not reached. From its first resend on, every slot of A
       resends n1, n1 + 1 and so on in order, each once, up to the newest
       flit
     - passes
   * - resend_count_exit
     - ``phy_link_up`` of A falls three times while a go-back-N runs (timer
       expiry with B's acknowledgement held) and once while selective
       resends run (naks from B for twelve flits). ``GBN_RESENDS`` and
       ``SEL_RESENDS`` equal the resends that went out on ``phy_tx``, so the
       slots that the exit turned into init flits are not counted
     - passes
   * - bad_limit_retrain
     - runs of ``BAD_LIMIT`` - 1 bad flits with one good flit between (no
       request), a run of ``BAD_LIMIT`` (one request, ``phy_retrain`` in R5
       of the flit that reaches the limit), a limit of 5 at the other end, a
       limit of 0 under 300 bad flits, then a fall of ``phy_link_up`` in the
       middle of a flit at x4 on a quiet link while 42 beats of each
       direction are lost. Both receivers fall out of step, the bad-flit
       limit asks for retraining, and traffic flows again at full width
     - passes
   * - bad_limit_link_lost_traffic
     - the same fall of ``phy_link_up`` at x4 with both sources running,
       placed in the middle of one of the falling end's flits on ``phy_tx``
     - passes
   * - goodput
     - 1E-3 uncorrectable flits on a 174-cycle round trip, goodput at least
       99% of the error-free figure
     - passes
   * - review_hold_distance, review_reset_idle, review_mid_packet_pause,
       review_flag_wait, review_np_deadlock, review_np_store_at_pool,
       review_init_in_flight, review_init_lost_answers
     - the cases of the second review of the plan (design review S1 to S6)
     - passes
   * - credits_stalled_consumer, credits_np_exhausted
     - a stalled consumer with the ring full, non-posted credits exhausted
       while the other classes flow
     - passes
   * - credits_update_loss
     - credit updates lost to errors: 90% of the flits that carry them made
       uncorrectable under saturating traffic (traffic continues), then every
       update of the posted and shared pools (the posted flag falls and stays
       clear, no posted packet is accepted, the other classes flow), then
       none (flags and traffic recover). Every charge is checked against the
       limits the sender received
     - known on the large build (a held range late while the commit point
       walks), passes on the small build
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
     - replay and sequencer back to back over lossy channels. Then seven
       directed go-back-N cases (design review P2, P5 and P7), in which the
       sender hears only naks and acknowledgements that the testbench drives
       in chosen cycles. Every resend, its kind and its slot are checked
       against a model of the resend rules, as are the naks ignored, and
       each case has a floor on the resend seen in the slot it aims at
     - passes
   * - unit-ctrl
     - two ends of flow control, width control, lane striper and registers:
       init, reset of one end, credits, every L0p change and width, timers
     - passes
   * - unit-regs
     - every register, counters, interrupts, first cycle after reset
     - passes
   * - l0p_widths_a, l0p_widths_b
     - saturating traffic while the link changes among x16, x8, x4 and x2,
       all twelve changes between them, requested by each end in turn. The
       model follows each transmitter's width from its announcements and the
       echoes it receives, checks the placement rule and latency at every
       width, the lanes reported idle, and that a wider width starts only on
       lanes that report ready at both ends. After every shrink of every L0p
       test, each unused lane must rise on ``phy_lane_idle`` in exactly the
       cycle after the later of the end's last beat at the old width and R1
       of the last flit it receives at the old width.
     - passes
   * - l0p_idle_slots
     - idle flit slots (NOP flits and missing beats on ``phy_tx``) per x16 to
       x8 and back change under saturating traffic, printed as a result line
       against the limit of two and a baseline window without a change
     - passes
   * - l0p_crossing
     - requests from both ends in the same cycle with no priority flag, with
       the flag on the lower width only, on both and on the higher only. Both
       ends reach the winning width, the winner counts done and the other
       rejected.
     - passes
   * - l0p_timeouts
     - the partner's answer delay measured, then ``L0P_ACK_LIMIT`` one cycle
       short of it (no answer, the requester abandons) and equal to it. The
       abandon in exactly ``L0P_ABANDON_LIMIT`` cycles after the request is
       sent, seen on ``irq`` one cycle later, with every request lost.
     - passes
   * - l0p_request_after_switch
     - A's request placed, from its announced switch index, so that it
       takes effect in the cycle after A's transmitter decides to switch
       to the narrowest width, and so goes out in the last flit at the old
       width (checked, or the test fails). With ``L0P_ABANDON_LIMIT`` 40,
       shorter than any answer, ``irq`` must rise exactly 41 cycles after
       that flit's last beat. Changes from full width and from the next
       narrower one (on the small build x4 and x2 to x1)
     - passes
   * - l0p_corrupt
     - the first announcement of each direction lost (a new index is
       announced and the change completes), then an echo lost (the ends
       disagree, retraining restores full width, replay recovers every
       packet and a later change succeeds)
     - passes
   * - l0p_index_wrap
     - a change whose announced flit index wraps past 1023
     - passes
   * - l0p_during_replay
     - flits of both directions lost shortly before the switch index, so
       that selective resends and held flits cross a shrink and a growth
     - passes
   * - l0p_retrain_mid
     - software retraining after the announcement of a shrink and during
       the wake of a growth. The change is counted abandoned, both ends
       return to full width and a later change succeeds.
     - passes
   * - l0p_latency
     - light traffic at x16, x8, x4 and x2 in turn, at least 40 prefixes at
       the exact Tx latency and 40 flits at the exact Rx latency per width
       and direction
     - passes
   * - ring_drain_arrival
     - the receive ring emptied around a flit's arrival. Each round builds a
       backlog with ``m_rx_ready`` low, stops the sources, releases
       ``m_rx_ready`` and starts the sources again a fixed time later. Each
       round measures R0 of the first new flit and the cycle in which the
       last backlog word was taken, and the next round sets its release from
       them, aiming at R0 - 1, R0 and R0 + 1 in turn until the last backlog
       word has left in each of the three in each direction (at most 40
       rounds). Every flit's latency rule and every packet checked.
     - passes
   * - link_down_traffic
     - random falls of ``phy_link_up`` at A, B or both (1 to 200 cycles,
       with and without the channel emptied) under saturating traffic both
       ways. The scoreboard follows the rule of link down under traffic
       (leading run per session, no delivery after the receiver left active
       but from the beat held on ``m_rx`` in the exit cycle, every packet of
       the next session delivered), ``LINK_DOWNS`` of each end equals the
       exits from active, one per fall
     - passes
   * - link_down_held_beat
     - the client holds ``m_rx_ready`` low with a beat that ends a packet
       while ``phy_link_up`` of its end falls, and takes the beat only once
       both ends are active again and the new session's credit updates have
       come round. The packets ending in the beat are delivered, a packet
       open in it ends with abort, and every credit update of both ends
       carries the pool size plus the credits returned in its own session
       (the held beat returns none)
     - passes
   * - link_down_gbn
     - the same, with the fall during a go-back-N (``HOLD_ROOM`` 511) once
       its resends have started on ``phy_tx``. Traffic checked after each
       recovery
     - passes
   * - link_down_replay
     - the same, with the fall while the receiver holds flits behind a lost
       one or the resend is in flight
     - passes
   * - link_down_l0p
     - the same, with the fall in each phase of an L0p change (after the
       request, the partner's ack, the first announcement, the switch). An
       exit with the transmit switch pending or the receiver armed must pulse
       ``phy_retrain`` in the cycle after, and one with neither must not
     - passes
   * - retrain_random
     - falls of ``phy_link_up`` and software retrains at random points,
       some retrains while the link comes back, with uncorrectable flits at
       1E-3 both ways under saturating traffic
     - passes
   * - rx_rate_after_stall
     - saturating traffic of 10-word bodies, ``m_rx_ready`` low for 40
       cycles, then the body words taken per cycle over 3,000 cycles against
       a window before the stall (the Rx rate holds without limit of time)
     - see the README
   * - link_loss_mid_flit
     - ``phy_link_up`` of A falls between two beats of a flit at each
       reduced width (x8, x4, x2; small build x2, x1), on an idle and on a
       busy link, with the channel losing every beat while it is low. The
       link must come back and carry traffic.
     - passes
   * - three_gaps_lost_nak
     - three flits of A four numbers apart lost at once, and B's selective
       nak of the second lost too. Every packet once and in order, every
       counter, and A's NOP flits sent while words wait (rows full) at most
       ``REPLAY_TIMER`` plus one round trip in a row
     - passes
   * - soak_1e2
     - uncorrectable flits at 1E-2 both ways under saturating traffic for at
       least 2,000 new flits each way, every check on. The goodput against an
       error-free window is printed (no target).
     - passes
   * - cover_init_link_lost
     - ``phy_link_up`` of B falls while active and again while B is in init,
       with the channel losing what it carries. Both ends come back without
       a retrain request, each counts one link down, and every packet is
       delivered once
     - passes
   * - cover_sel_queue_full
     - A requests the narrowest width while every announcement of B is
       corrupted, so only A's transmitter switches. With A narrower than B,
       a run of A's flits is made uncorrectable and B's selective nak queue
       fills. Every lost flit resent once, no go-back-N, no duplicate, every
       packet once and in order, then B's switch completes once its
       announcements get through
     - passes
   * - replay_held_gbn_retrain
     - flit s of A and its selective resend are lost while B frees the flits
       after s with held ranges, and ``phy_ready`` falls with flits after the
       freed run unacknowledged. The slot judge (below) requires the
       go-back-N after the rise to resend s and then those flits in order,
       passing the freed run without spending a slot, before any new flit
       or NOP. Three rounds, A's replay timer off
     - passes
   * - replay_held_gbn_timer
     - the same loss with A's replay timer at 150 cycles, so the timer's
       go-back-N meets a long freed run. Three rounds
     - passes
   * - replay_held_random
     - uncorrectable flits at 5E-3 both ways under saturating traffic,
       replay timers of 150 and 300 cycles, ``NAK_RETRY`` 150, B holding A's
       flits with a hold room of half the slots and A holding none of B's
       (go-back-N naks), and retrainings by the PHY and by software at
       random points, some while B holds flits behind a loss. The slot judge
       checks every slot of both ends, so that no resend goes out that a
       nak, a held range, a running go-back-N or the timer did not ask for
     - passes
   * - replay_ack_held_resend
     - flit s of A is lost, and B's flits that carry acknowledgement s or a
       nak of s are corrupted up to B's first held range naming s, so that
       range arrives with the acknowledgement that makes s the oldest
       unacknowledged flit. Its resend must go out in one of the first 16
       slots after its R4, with later held ranges and naks of s corrupted.
       Four rounds
     - passes
   * - replay_release_end
     - under saturating traffic flit s of B and its first resend are lost,
       then single flits of B, 16 or 17 cycles apart, whose resends arrive
       while A releases the flits held behind s. B's source then sends with
       gaps, so that the backlog drains while flits arrive. Sixteen rounds.
       A flit whose release-free arrival the ports show must meet R6, and on
       the large build the run must reach a flit that arrived after the end
       of the backlog at the full-width flit rate but met a release still
       pending (the released flit before it leaving ``m_rx`` in R3 or
       later). Only seed 1 is known to reach it
     - passes
   * - replay_nak_freed_ignored
     - after B's held range frees s + 1 to at least s + 2, B's next flit
       with a free message is rewritten to carry a selective nak of s + 2
       (CRC and parity recomputed). A must resend nothing for it and count
       it in ``NAK_IGNORED``, which must read the round number after each
       of six rounds
     - passes
   * - held_repeat_spacing
     - one flit kept bad at one end's receiver (every copy of its number
       made uncorrectable) so that a hole stays open, that end's naks lost
       on the way back, the sender's replay timer off and the nak retry at
       its longest. Each held range must go out in the first flit sent at
       or after the last one's send cycle plus ``HELD_REPEAT`` that carries
       no nak (exactly ``HELD_REPEAT`` cycles apart at x16 on the large
       build), name the missing number as its flit's acknowledgement and,
       once the run has arrived, its last number as highest. A software
       retrain in each round drops ``phy_ready`` with the hole open, and no
       two held ranges may then be closer than ``HELD_REPEAT``.
       ``HELD_REPEAT`` 4, 5, 9, 16, 25 and 45, the ends taking turns
     - passes
   * - held_repeat_width
     - the hole of ``held_repeat_spacing`` kept open while the end that
       sends the held ranges requests changes of width, each after a random
       wait of up to 63 cycles. Every held range must go out in the first
       flit without a nak sent at or after the last one's send cycle plus
       ``HELD_REPEAT``, also where the two flits have different widths, and
       each change must give at least one such pair. On the small build
       ``HELD_REPEAT`` 25 (x1 to x4 and x1 to x2 each give a flit sent 24
       cycles after the last range), 32 (x4 to x1 and x2 to x1 can give an
       x1 flit sent exactly 32 cycles after it) and 17, with pairs from x1
       to x4, x4 to x1, x1 to x2 and x2 to x1 required. On the large build
       25, 32 and 9 among x16, x8, x4 and x2. Three rounds, the ends taking
       turns
     - passes
   * - credits_exact_returns
     - bodies of 1 to 4 words both ways, ``m_rx`` taken on 60% of the cycles
       and the non-posted releases within 6 cycles of the last word or in
       its cycle. Every credit update must carry the pool size plus every
       return made before the cycle its link payload was formed, and may
       leave out only those of that cycle. The reference model makes the
       same check of every credit update in every top-level test
     - passes
   * - reset_one_cycle_a, reset_one_cycle_b
     - ``rst_n`` of one end low for exactly one clock edge, at power-up
       (the partner has the usual reset) and twice under traffic, once with
       a packet open on the partner's ``m_rx``. In the first cycle after
       reset ``phy_tx_valid``, ``phy_retrain`` and ``irq`` are low and
       ``phy_lane_idle`` is zero, ``phy_retrain`` is high in the second
       cycle only, an APB read set up in the first cycle completes, and
       the link comes back and carries traffic with every bound assertion
       on
     - passes
   * - bad_limit_consecutive
     - ``BAD_LIMIT`` 1 at one end and three bad flits in a row towards it,
       with the PHY model lowering ``phy_ready`` 12 cycles after a request.
       ``phy_retrain`` must be high in exactly R5 of each of the three
       flits (three cycles running on the large build, four cycles apart on
       the small build) and ``RETRAINS`` must count three. Once for each end
     - passes
   * - timers_across_widths
     - one flit of one end kept bad at the other end's receiver (every copy
       made uncorrectable) with ``HELD_REPEAT`` 17, 17, 21 and 30,
       ``NAK_RETRY`` 6000, ``BAD_LIMIT`` 0 and the replay timers off, while
       L0p requests of both ends take the link through every ordered pair
       of widths (six changes on the small build, twelve on the large) and
       the holding end sends packets. Every pair of held ranges must follow
       the repeat rule exactly: the next one goes in the first flit without
       a nak whose last beat is on ``phy_tx`` at or after the last one's
       send cycle plus ``HELD_REPEAT``. Each crossing of a width change is
       counted by the widths of the two flits, and credit updates sent at
       every width are checked by the reference model. Every copy of the
       kept-bad flit is lost, and a resent copy would take an L0p message of
       its sender with it (a lost echo leaves the ends at different widths
       until retraining). The copies during the changes answer the
       receiver's nak retries, which come ``NAK_RETRY`` apart, so a change
       that could still be under way when the next copy is due waits until
       that copy has been sent. Here and in timers_nak_retry, a copy that
       carries an L0p message fails the test
     - passes
   * - timers_nak_retry
     - the same hole with ``HELD_REPEAT`` 255, the holding end's naks lost on
       the way and ``NAK_RETRY`` 150, 203, 331 and 177, through every ordered
       pair of widths. The release pointer cannot move, so the retry
       expiries are exactly ``NAK_RETRY`` apart. Each repeated nak must go in
       the first flit without a held range whose link payload is formed at
       or after its expiry plus one fixed delay, and one offset must fit
       every nak of a round (it settles to a single cycle)
     - passes
   * - timers_l0p_widths
     - at each width of the build each end requests another width. The
       partner's answer delay from R4 of the request is measured, then
       ``L0P_ACK_LIMIT`` takes every value from that delay less one flit's
       beats less one up to the delay plus one. Every answer must be sent
       (last beat on ``phy_tx``) within the limit, and every request left
       unanswered must be abandoned in exactly ``L0P_ABANDON_LIMIT`` (a
       different value each time) after the cycle it was sent, seen on
       ``irq`` one cycle later, with the width, ``L0P_STATUS`` and the L0p
       counters to match
     - passes
   * - timers_l0p_switch
     - one end changes the width and the other, while it follows, writes a
       request for the third width back to back from a set cycle before its
       own switch flit, so that the request goes in one of its last flits at
       the old width, its switch flit or a later one. The first end answers
       nothing in time (``L0P_ACK_LIMIT`` 1), and the request must be
       abandoned in exactly ``L0P_ABANDON_LIMIT`` after the cycle the last
       beat of its flit was on ``phy_tx``, seen on ``irq`` one cycle later.
       Every ordered pair of widths, the ends taking turns
     - passes
   * - timers_replay_widths
     - every flit of one end acknowledged, then one new flit whose copies
       are all made uncorrectable at the partner, with the partner's naks
       lost and ``REPLAY_LIMIT`` 0, sent once the end has sent its
       announcement and echo of an L0p change, so that the expiries run on
       across its switch. ``REPLAY_TIMER`` from 120 to 217. The timer starts
       in the first share cycle of that flit's slot, the first expiry shows
       on ``irq`` exactly one cycle after it, and after every expiry the
       first slot whose first share cycle is after it must resend the flit
       while no other slot does. Every ordered pair of widths, the ends
       taking turns
     - passes
   * - gbn_freed_dense
     - go-back-N runs of A that meet freed runs. B's flits towards A are
       rewritten on the way (CRC and parity recomputed). B's acknowledgement
       is held until 160 flits of A are unacknowledged (48 on the small
       build), a go-back-N nak starts a run, and then B's free messages
       carry held ranges and its acknowledgement moves on. Each is aimed at
       the flit that A's first slot after its R4 would resend, from two
       flits before it to three after, so flits are freed just before, in
       and just after the slot decisions. Up to two naks a run name an
       earlier unacknowledged flit and move the run back, and one names a
       later flit. Ranges and acknowledgements name only flits before B's
       own acknowledgement. Ten runs at x16, one with a retraining during
       it. On the small build, two runs in each of six settings: x4, x2 and
       x1, each once with B's messages taking effect in the cycle before a
       slot decision of A and once in a decision cycle. The slot judge
       checks every slot of both ends. The test prints, per width, the runs
       that met a freed run, the steps past a flit freed in the cycle before
       the decision and the resends of a flit freed in the decision cycle.
       It fails if fewer than all runs but one met a freed run, if fewer
       than ten of each of those two are seen at x16 or fewer than one at
       each width of the small build, or if fewer naks than settings moved
       a run back
     - passes
   * - timer_writes
     - each timer and limit register written while its count or interval
       runs. The event it governs must fall where the old value or the new
       one puts it (Timers), and never earlier, as the specification leaves
       open whether a running count sees the new value. ``L0P_ABANDON_LIMIT``
       from 300 to 900 and from 900 to 300 after the request was sent, and
       ``L0P_ACK_LIMIT`` from 60 to 4000 at the answering end between R4 of
       the request and the forming of its answer, at full and at the
       narrowest width. ``REPLAY_TIMER`` from 120 to 400 and from 400 to 150
       after its start, then from 150 to 400 one to four cycles before the
       expiry that 150 gives, with every expiry seen on ``irq``.
       ``REPLAY_LIMIT`` from 0 to 200 in the cycle before an expiry, in it
       and one and two cycles after it, and from 3 to 200 after the first
       expiry. ``BAD_LIMIT`` from 0 to 200 in every phase of the flit
       period during a run of 60 bad flits, and from 12 to 200 after the
       fourth. ``NAK_RETRY`` from 150 to 500 and ``HELD_REPEAT`` from 30 to
       200 after three messages of a series. ``INIT_TIMEOUT`` from 60 to 4000
       seven cycles after entering active, with a channel of 110 cycles. Each
       part fails as not reached unless the count ran at the write and the
       write took effect in the phase wanted. Writes from 0 are made only to
       ``REPLAY_LIMIT`` and ``BAD_LIMIT``, and ``REPLAY_TIMER`` is written
       here only between non-zero values. In the other registers 0 is no off
       value: it puts the event at the start, so a write from it cannot show
       an early event. A write to a value below a count that has already
       passed it is not made, because the specification gives no cycle for
       the event then
     - passes
   * - short_retrain_widths
     - retrainings shorter than the rest of a flit under way, six at each
       width of the build (x16 to x2, small build x4 to x1), under saturating
       traffic both ways with ``BAD_LIMIT`` and ``REPLAY_LIMIT`` at 0, so that
       no retrain request of the block can bring back a receiver put out of
       step. Each round drops ``phy_ready`` for one or two cycles after beat
       0 of a flit of A or B, or for a drawn length after a drawn beat. The
       first flit after every rise must frame from its first beat (see
       Framing after a rise), each rise must be followed by 30 packets each
       way within 8,000 cycles, every packet arrives once and in order, the
       block asks for no retraining, and ``BAD``, ``RETRAINS``,
       ``LINK_DOWNS`` and ``PROTOCOL_ERRORS`` read 0. A width change after
       the last round checks, through its announcement, the flit index
       counted from the last rise. The test fails as not reached unless
       ``phy_ready`` rose with a flit of each end unfinished at each width
       of two beats or more
     - passes
   * - held_repeat_second_gap
     - B holds A's flits behind two gaps, the second opened below a round
       trip after the first and kept open by losing its first resend too, so
       the resend of the first fills it while the second is still open and
       the commit point moves onto the second gap. ``HELD_REPEAT`` of B is 1
       in four of twelve rounds, and 2, 5, 9, 12 and 16 (four rounds) in the
       others, so that the move falls at another point of the interval each
       time. A retraining before each round adds the round number modulo 4
       to the delay from A to B, so that on the small build the move falls
       in each cycle of B's flit period. The reference model's
       held-range rule (Receiver messages) judges B's flits, and each round
       must move the commit point onto a second gap and have a flit due to
       carry a held range judged within 64 cycles after the move
     - passes
   * - gbn_nak_outstanding
     - B holds nothing (``HOLD_ROOM`` 511) when every copy of A's flit *s*
       starts to be lost, so the first flit after it is dropped and B names
       *s* in a go-back-N nak. A window of bad flits covers a write of
       ``HOLD_ROOM`` 8, after which A's go-back-N fills B's hold slots
       behind *s* (one flit among them lost once) until flits are dropped
       for room, all within ``NAK_RETRY`` (400) of the release pointer's
       last move. The reference model's go-back-N rule (Receiver messages)
       judges B's naks, and each of three rounds must have four drops at B
       while the nak of *s* is outstanding and the retry is not due
     - passes
   * - small_build
     - every top-level test on the small build (``make small-NAME``, the
       testbench built for four lanes), with flits of four beats at x4, Tx
       latency 7 and Rx latency 9 from the first beat
     - passes

Slot judge
~~~~~~~~~~

The replay tests above run a slot judge beside the reference model. From
the flits on both PHY ports alone it follows each transmitter's replay state
as the interface specification gives it: a message in a good flit takes
effect in R4, and a slot sees every message whose R4 comes before its first
share cycle, the acknowledgement first, then the held range, then the nak.
It judges every slot on ``phy_tx``:

* a resend must answer a queued selective request, be the next step of a
  running go-back-N or start one from the replay timer;
* while a go-back-N has an unacknowledged flit left, no slot carries new
  data or a NOP, and freed flits cost no slot;
* a queued selective request is served by one of the first 16 slots after
  its R4, unless the flit is freed first;
* a nak naming no unacknowledged flit is counted, for ``NAK_IGNORED``.

The judge knows the replay timer's start only as a lower bound, so it allows
a go-back-N from the timer once that bound has passed and never requires
one. It allows both readings where the specification leaves the outcome
open: whether a selective resend of the flit that a go-back-N is about to
send also counts as its step, whether a second nak for a queued flit queues
a second resend, and whether a held range naming a flit already read for a
selective resend queues it again (the side store keeps two such flits, and
which two is not given). A selective request is required only while fewer
than eight others are queued, since the block may still hold entries that an
acknowledgement made stale. With ``+hd_trace`` the judge prints its state at
every slot that resends or follows a go-back-N.

In ``gbn_freed_dense`` the judge frames each transmitter's flits at the
width that the reference model follows, so it also judges x2 and x1. The
other replay tests frame at full width and judge only there.

In ``gbn_freed_dense`` a message of B takes effect d cycles before the
first slot of A that sees it, with d from 1 (the cycle before that slot's
decision) to the slot length (the decision cycle of the slot before). The
test sets d by retraining. At x4 d follows the channel delay from B to A.
At x2 and x1 it keeps its value modulo 4 and otherwise follows the switch
flits of the L0p change, which were seen to move with the delay from A to B
only when the two ends take turns to request the change. The test goes
round, each end requesting in turn, until d is reached.

A retraining that a test starts with ``phy.retrain_now()`` at a rising
edge can come after the PHY model has taken the beat of that cycle. The
beat outlives the emptied channel, and with a channel delay longer than
the training (48 cycles) it arrives after ``phy_ready`` rises and puts both
receivers out of step. ``gbn_freed_dense`` trains for 110 cycles to avoid
it. The other tests that start retrainings this way use delays of 40
cycles or less by default.

Receiver messages
~~~~~~~~~~~~~~~~~

The reference model follows each receiver's sequence from the good flits on
``phy_rx`` and judges the messages that the receiver sends, in every test:

* While *c* is missing and *c* + 1 is held, the first flit sent at or after
  the last held range's send cycle plus ``HELD_REPEAT`` that carries no nak
  (and no link-init message, which goes first) must carry a held range.
  Both held ranges must fall in one stretch in which the model has had *c*
  missing and *c* + 1 held, and the due flit's link payload must be formed
  at least 12 cycles after the stretch began, as the block takes an arrival
  some cycles after its R0.
* A go-back-N nak must not be formed while an earlier one is outstanding
  (its number neither held nor delivered since 64 cycles before that nak
  was formed) and the nak retry cannot have expired since. The model takes
  an expiry as possible after any stretch of ``NAK_RETRY`` less 12 cycles
  without a delivery, because the block moves its release pointer later
  than the model delivers.

Neither rule is judged across a reset, a link exit or entry, a write of its
register, or a stretch the model does not follow (a receiver framing unlike
the sender, a fall of ``phy_link_up``), and the held-range rule not across a
fall of ``phy_ready``. The model releases held flits at once, so while a
release may still run it can hold a flit that the block drops by distance
from its lagging release pointer. The block's pointer is taken to trail the
model's by at most twice the backlog that the model estimates at the full
release rate, plus 16 flits. From an arrival that could be past the hold
slots by that bound, neither rule is judged until the block's
acknowledgement equals the model's commit point with nothing held and no
release running. A hold decision near
``HOLD_ROOM`` while no release the model knows of can still be running is
followed on for these rules only, and the counters and latencies of that
direction are no longer judged, as before. Each test prints the due flits
and naks judged, and ``+msg_trace`` prints every message the receivers
send.

Link exits
~~~~~~~~~~

The reference model takes a fall of ``phy_link_up`` as an exit from active
in the cycle after the first low cycle, which we call E. From E on it checks
the following:

* ``s_tx`` accepts only the rest of an open packet. A packet started from E
  on belongs to no session and must not be delivered.
* A flit whose link payload was formed before E (two cycles after the share
  cycle of the beat that carries byte 236) goes out as the non-init flit it
  was, and every later flit is an init flit.
* The receiver delivers nothing of the old session after E, apart from the
  packets that end in the beat held on ``m_rx`` in E. The held beat owes no
  ``m_rx_np_done`` and returns no credits.
* L0p messages take effect only while active. The transmitter switches
  exactly when the echo took effect no later than two cycles before the
  switch flit's first share cycle and that share cycle is not after E.
* ``phy_retrain`` pulses in E + 1 if, and only if, the transmitter had a
  switch pending or the receiver was armed in E.

For an exit on a received init flit or on the init time-out, the model
knows E only as lying between the cycle after the last non-init link
payload was formed and the cycle the first init one was. It checks the
retrain rule there only where the rule gives the same answer over the whole
range.

Framing after a rise
~~~~~~~~~~~~~~~~~~~~

In every test the reference model restarts its framing of each ``phy_tx``
at the first beat after ``phy_ready`` rises, at full width, whatever the
flit before it, and the flit framed from that beat must pass its CRC and
parity. A flit left unfinished at the rise is kept for two uses:

* The beats after the rise are also taken as its rest. If it then passes
  its CRC, the check names the beats of the old flit sent after the rise.
* The slots from it (or from the one after the last flit sent) up to the
  rise may hold new flits that are resent in the go-back-N that follows.
  Each of the next new flits uses one of these slots up. A new flit that
  does not fit the placement of its own slot is placed in the first of them
  whose placement it fits, the payload bytes of any beats sent included.

``short_retrain_widths`` trains for fewer cycles than the channel delay, so
it starts every retraining through the PHY model's own retrain cycle, which
empties the channel after the beat of that cycle has entered it. The beat
that outlives a retraining started at a rising edge (see Slot judge) cannot
arise then. A guard in the test fails the run if a receiver is given a beat
that was sent before the rise.

A slot that begins before a rise sends nothing after it, so the first beat
after a rise can wait for the next slot and the share lag. The testbench
reports a cycle without a beat on ``phy_tx`` only from 23 cycles after a
rise on the small build (an x1 slot and the share lag) and from 17 cycles
after it on the large build, while ``phy_ready`` stays high.

Sizing on the small build
~~~~~~~~~~~~~~~~~~~~~~~~~

Each test takes its figures from the build's parameters, so that it reaches
the same case on both builds with unchanged checks on the large build:

* The register tracker frames both ends' flits as the blocks do (full width,
  beat 0 after reset and at the first beat after ``phy_ready`` rises) and
  logs a flit's events in the cycle of its last beat. The rewrite and
  credit-loss hooks change a flit in its last beat, which holds the link
  payload, the CRC and the parity.
* The specification leaves the cycle in which ``TX_NOPS`` counts to the
  design. With one NOP every four cycles the window's count then depends on
  that cycle, so the count is accepted over the window shifted by up to 12
  cycles each way. At one flit per cycle every shift gives the same count.
* Uncorrectable flits are injected per beat, so a blackout keeps its length
  in cycles. Runs of bad flits are judged in cycles (beats per flit times
  flits): 200 cycles in ``regs_retrain`` and ``REPLAY_LIMIT`` times the
  200-cycle replay timer in ``replay_limit_retrain``.
* Held flits are released at up to one per cycle, and at least at the flit
  rate of full width, or the backlog that settles after a replay on a
  saturated link would grow. The reference model takes a backlog to end at
  the slower rate, and an expected flit that arrives before then may go
  through its hold slot (``HELD``) and has no fixed latency.
* The receive watch finds each receive switch by counting frames of B
  beats at the receive width from the flit that carries the announcement,
  as the block does, so its switch stays on the partner's flit after whole
  flits are lost and moves with a partial loss. The same watch keeps the
  cycles in which each receiver is armed, which decide the retrain on a link
  exit.
* In ``cover_init_link_lost`` each direction loses a whole number of flits
  while ``phy_link_up`` is low, so both receivers stay in step. A loss of
  part of a flit puts them out of step, and the bad-flit limit then asks
  for retraining as specified, which is the case of ``bad_limit_retrain``.

Runs
----

=============  ==========================================================  ============
run            checks                                                      status
=============  ==========================================================  ============
model          the replay protocol (selective, go-back-N, held range,      passes
               init, lossy channel, 4-bit sequence space) and the cycle
               model of the slot scheduler and sequencer
formal         credits, the hold buffers, in-order delivery and the        passes
               replay rows (see Formal proofs)
macro path     the top-level tests with ``RAM_MACROS=1``: the RAMs tiled   partly run
               from the platform macros (``RGL_USE_MACROS``) with their
               simulation models in ``dv/models``. Of the link-down,
               ring, replay, soak, bad-limit and cover tests run so on
               the large build, all passed but ``cover_sel_queue_full``,
               which failed without it too on that tree
synth          the full large build, with the carry-select path and the    fails timing
               path from the ``s_tx`` pins to ``s_tx_ready`` reported
=============  ==========================================================  ============

Formal proofs
-------------

``make formal`` runs every proof in ``dv/formal`` with SymbiYosys, each as
its own check (``make formal-NAME``). A proof passes only when it ends PASS.
A failed, undecided or timed-out proof fails the target. The solver takes
only immediate assertions, so a harness in ``dv/formal`` states each
property for the proof.

===========================  ==============================================  ======================
check                        property                                        kind
===========================  ==============================================  ======================
``formal-credit``            the sender stays within every received limit,   k-induction, depth 10
                             is charged exactly what it sends, and a set
                             flag covers one more beat, also while a beat
                             waits
``formal-hold_buffer``       a release read returns the slot's last hold     abc pdr, unbounded
                             write (8 slots of 4 bits)
``formal-hold_beat_buffer``  the same for the small build's beat buffer (4   bounded, depth 18
                             slots of four beats)
``formal-rx_sequencer``      flits are delivered in sequence order, each     bounded, depth 16
                             number once (64 hold slots, flits as beats)
``formal-replay_timer``      the replay timer expires exactly when it runs,  k-induction, depth 2
                             no ack makes progress, and the value
                             ``REPLAY_TIMER`` held in the cycle before is
                             not 0 and is reached by the count plus one,
                             whatever was written (``LANES=4``; also
                             ``a_timer_expiry`` in ``rgl_replay_checker``)
===========================  ==============================================  ======================

Replay rows
~~~~~~~~~~~

The replay unit has no parameter for its row count or sequence width, so its
proofs run at the small build's size (``LANES=4``: 64 rows, 10-bit numbers,
a selective queue of 16, slots of 4, 8 or 16 shares) with the row data cut
away. One sequence number is watched. It is a free input held for the whole
trace, so a property proved for it holds for every number. The proofs form a
chain in the order of the table, and each assumes the properties of the
proofs above it, which are proved for every reachable state. The first
proves its row properties for the row of the watched number, so for every
row, and the later ones assume them for all rows. The cover check then
shows that the assumptions still let the unit reach the cases the properties
are about. Each property is also a concurrent assertion in
``rgl_replay_checker``, which is bound into the replay unit in every unit and
top-level test.

.. list-table::
   :header-rows: 1
   :widths: 18 44 18 20

   * - check
     - property
     - kind
     - concurrent assertion
   * - ``formal-replay_rows``
     - a row holds one number at a time: a valid row holds an
       unacknowledged number that maps to it, and a new flit is written only
       to a free row. The span stays within half the sequence space, and
       while the selective queue is not empty, the number kept for its head
       is that of the head entry.
     - k-induction, depth 2
     - ``a_rows_in_span``, ``a_row_keeps_number``, ``a_write_free_row``,
       ``a_window``, ``a_queue_head``
   * - ``formal-replay_side``
     - side entries hold distinct unacknowledged numbers that no row holds
     - k-induction, depth 2
     - ``a_side_in_span``, ``a_side_one_place``
   * - ``formal-replay_store``
     - a row is freed only by an acknowledgement (cumulative or held range)
       that covers its number, or by the copy of its flit to the side store.
       A flit is stored, in one place, exactly while it is unacknowledged.
     - k-induction, depth 2
     - ``a_row_freed_by_ack``, ``a_side_freed_by_ack``,
       ``a_stored_unacked``
   * - ``formal-replay_resend``
     - no flit is resent after its acknowledgement took effect: a selective
       or go-back-N resend is decided only for an unacknowledged number, and
       the slot leaves in T3 with that number
     - k-induction, depth 2
     - ``a_resend_unacked``, ``a_resend_out_decided``
   * - ``formal-replay_nak``
     - a selective nak, or a held range that stands in for one, queued for an
       unacknowledged flit is resent within 16 slots decided while the link
       is active (the resend bound of the interface specification, Replay
       and sequencing)
     - k-induction, depth 2
     - ``a_nak_resent``
   * - ``formal-replay_cover``
     - with every replay property assumed, a row freed by a held range, a
       resend from the side store, a go-back-N resend and a queued nak that
       waits a slot are each reached
     - cover, depth 20
     - none

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - group
     - points
   * - packets
     - every class accepted on ``s_tx``, posted and completion from the
       dedicated and from the shared pools, bodies of 1, 2, 7, 8, 59 and 256
       words (``rgl_cover_tx_packer``)
   * - segments
     - an ``m_rx`` beat with every segment valid and with one, a start at a
       non-zero offset, a beat stopping partway through a packet,
       ``m_rx_valid`` held without ``m_rx_ready``, an abort
       (``rgl_cover_rx_unpacker``)
   * - flits
     - used-word counts 0 (NOP), 1, 58 and 59, a flit closed inside a packet,
       a short share at a reduced width, an ``s_tx`` beat waiting, the rest of
       a packet dropped after a link reset (``rgl_cover_tx_packer``)
   * - FEC and CRC
     - a flit passing the CRC with 0, 1, 2 and 3 corrected bytes, a correction
       in the link payload, in the CRC bytes and in the parity bytes, a bad
       flit, each uncorrectable pattern (S0 with no symbol located, S1 alone),
       a CRC failure with and without a correction, a reserved used-word count
       (``rgl_cover_rx_fec``)
   * - sequencer
     - expected flit delivered, duplicate dropped, held, dropped by distance,
       dropped for room, bad flit, delivery across the sequence wrap, a release
       in the cycle a good flit arrives, selective and go-back-N naks and held
       ranges sent, the second held range, a nak repeated after the retry
       interval (``rgl_cover_rx_sequencer``)
   * - replay
     - selective resend, resend from the side store, go-back-N resend, side
       store full, selective queue full, window full, selective and go-back-N
       naks and held ranges received, nak ignored, a resend queued by a held
       range, timer expiry, retrain request at the replay limit, go-back-N
       after retraining, a new flit numbered 1023, a go-back-N step across the
       wrap (``rgl_cover_replay``)
   * - messages
     - sent in the link payload: selective and go-back-N nak, held range, each
       L0p operation (request, ack, reject, announce, echo, wake-ready), credit
       update, init, and a resent flit and a payload flit numbered 1023
       (``rgl_cover_tx_protect``)
   * - credits
     - the flag of each class falling while the link stays active, posted and
       completion flags from the shared pools, a flag kept while a presented
       beat waits (``rgl_cover_flow_control``), the receive ring half full and
       within two beats of worst-case charge per pool of full
       (``rgl_cover_rx_unpacker``)
   * - link state
     - the retrain request after reset, down to init, active on a good init
       flit and on a non-init flit, an init flit ignored while active, link
       loss in init and in active, the init time-out, a partner reset seen as
       an init flit (``rgl_cover_flow_control``)
   * - link down under traffic
     - printed by the tests, not bound to the RTL: a fall of ``phy_link_up``
       while the receiver holds flits, during a go-back-N, in each L0p phase
       and between two beats of a flit at each reduced width, an abort on
       ``m_rx`` after a fall, and the last backlog word of the receive ring
       taken in R0 - 1, R0 and R0 + 1 of an arriving flit
   * - registers
     - reads and writes, a write with partial strobes, ``PSLVERR`` on a read
       and on a write, the interrupt raised and cleared, an ``INT_STATUS`` bit
       written 1 in the cycle its event sets it, a counter cleared in the cycle
       it counts, the ``CONTROL`` retrain pulse, a software L0p request
       (``rgl_cover_regs``)
   * - widths
     - a switch to each width and back to full, done (shrink and growth),
       rejected and abandoned outcomes, crossing requests with equal priority,
       with the priority flag deciding and for one width, a new announcement
       after a missed echo, a late ack (``rgl_cover_width_ctrl``)

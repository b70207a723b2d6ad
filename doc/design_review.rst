Redgum-LL design review
=======================

We had the plan reviewed twice before design work, each time by reviewers who
had only the requirements and the plan. They worked concrete cases through it
and reported only faults they could show. The first review found twelve
faults (F1 to F12) and the second six more (S1 to S6). Every fix below is part
of the design. Four later changes of the architecture, the small build's beat
datapath, the large build's registered ring read path, the ring's take
past its window and the merged source's amounts formed a cycle ahead, were
reviewed the same way before their RTL (sections below). A fifth, the
link-exit rules and the L0p switch found by counting frames from the
announcement, was reviewed only after its RTL had been written. The
go-back-N flags and the replay timer's tests of ``REPLAY_TIMER`` were
reviewed before their RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 31 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - F1
     - A flit lost at cycle 0 is naked, its resend arrives near cycle 263, and
       the cumulative acknowledgement that covers it gets back near cycle 350.
       The sender fills its 256 rows near cycle 256 and sends NOPs until then,
       about 94 slots per bad flit, so goodput at 1E-3 is near 91% against
       99%. The small build would need 88 rows and has 64.
     - serious
     - While a gap is open the receiver sends held-range acknowledgements
       (missing number, highest held). Held flits are committed, so their rows
       are freed. A flit read for a selective resend moves to a two-entry side
       store and frees its row. The window counts rows in use and keeps the
       span below 512.
     - goodput (large build, 0.9985 and 0.9993 of the error-free figure);
       small-goodput on the small build
   * - F2
     - A one-bit error in the length field of a prefix is corrected and the
       flit passes the CRC, but the prefix parse had already used the
       uncorrected length. Every later packet is misframed and the carry stays
       wrong.
     - serious
     - Correction happens in the same stage as the syndromes, and prefixes
       are decoded only from corrected words.
     - fec_directed, fec_correctable, ber_default
   * - F3
     - The one-flit carry loop of the prefix parse chains up to 59 adds (all
       padding) or 29 (4-byte packets) in one cycle at x16, about 32 ns
       against 2,285.7 ps.
     - serious
     - Two earlier stages compute the exit carry and prefix mask for all 60
       entry offsets by pointer doubling. The loop stage only selects them by
       the registered carry.
     - ``make synth`` on the large build, the parse's paths in the per-unit
       slack table
   * - F4
     - With eight starts per beat and a dedicated-then-shared choice per
       packet, the credit test from the input pins to ``s_tx_ready`` takes
       about eight adders in series.
     - serious
     - Registered per-class credit-ready flags (8 headers and 320 data words
       available) leave a few gates before ``s_tx_ready``. The exact charge is
       summed over two stages after acceptance.
     - credits_stalled_consumer, credits_np_exhausted, the two-end control
       test credits; the port-to-port path in synthesis (``make synth``)
   * - F5
     - B advertises 32 non-posted headers. A's 33rd read waits at ``s_tx``,
       A's completions for B queue behind it, and B stops taking reads because
       its own completions are stuck. Both ends deadlock.
     - serious
     - The port publishes a credit-ready flag per class, and the client
       starts a packet only in a class whose flag is set.
     - credits_np_exhausted
   * - F6
     - Counted from the first beat, receive latency is 7, 9 and 13 cycles at
       large x8, x4 and x2, and 13 and 21 at small x2 and x1, against 6 and 9.
       At large x2 the CRC bytes arrive 7 cycles after the first beat.
     - serious
     - No design change. The required figures hold exactly at each build's
       full width, and at reduced widths latency is fixed at (beats per
       flit - 1) + 6 from the first beat, because the CRC sits in the last
       beat.
       The interface specification states this reading of the requirement.
     - latency and l0p_latency (large build at every width), and their
       small-build runs (small-latency, small-l0p_latency)
   * - F7
     - With one staging line the receive ring's write wins every bank clash.
       A 10-line backlog after a short drop of ``m_rx_ready`` stayed above 8
       lines for 20,000 saturated cycles, so exact latency never returned.
     - moderate
     - Two staging lines. A read wins a clash and the write waits a cycle.
     - ring_drain_arrival, rx_rate_after_stall, and the formatter unit
       test's deep drain at full arrival rate
   * - F8
     - B decodes none of A's announcements of switch index X (a lane drop, or
       A's message slot taken by naks). A switches and B does not, every flit
       is bad, and retraining keeps the mismatch. A late repeat of an 8-bit
       index re-arms B 256 flits later.
     - serious
     - The receiver echoes the armed index and the transmitter switches only
       after the echo. The index is 10 bits with a lead longer than a round
       trip and carries an epoch bit. Retraining restarts both ends at full
       width and cancels a pending change.
     - l0p_corrupt, l0p_wrap, l0p_old_epoch (two-end control test)
   * - F9
     - B is reset in mid-traffic while the SerDes stays up. A keeps sequence
       100 and its credits. B naks 0 to 99 and delivers flit 0 mid-packet with
       its carry cleared, or takes every flit as a duplicate and retrains for
       ever.
     - serious
     - A block in init sends only init flits and ignores the sequence,
       acknowledgement, nak and credit fields of non-init flits. A good init
       flit received while active takes the link down. Counters start only
       after both ends have heard each other's init.
     - reset_a_mid_traffic, reset_b_mid_traffic, apb_after_reset
   * - F10
     - On the small build at x4, 42 beats lost in the channel leave B two
       beats out of phase. Every flit is bad, and only one retrain in four
       lands aligned. At x16, B's flit index ends 42 behind A's and a later
       width switch lands late.
     - serious
     - Retraining restarts framing. Each transmitter starts a fresh flit on
       the first beat after ``phy_ready`` rises, and each receiver restarts
       beat phase and flit index on its first valid beat. Sequence, replay,
       hold and credit state are kept.
     - retrain_beats_lost and lane_drop_retrain at x16, link_loss_mid_flit
       at x8, x4 and x2, bad_limit_retrain
   * - F11
     - Flit 100 and its selective resend are lost while the receiver holds
       101 to 355. A go-back-N from 100 then delivers 100, and the held 101
       and the resent 101 are both due. Either both are delivered, or stale
       held copies are released later in place of 357 and on.
     - serious
     - One delivery point. While any slot is valid or a release is pending,
       every good arrival goes to its slot. An arrival whose slot is valid or
       that is older than the release pointer is a duplicate. Slots store
       their sequence number and release on a tag match.
     - double_loss_gbn, the replay and sequencer unit test with random loss,
       and the slot pipeline model (``make model``)
   * - F12
     - Three words of an open packet are left at the end of a flit, short of
       a full segment, and then the client idles. The rule that a segment without an end must be
       full holds them back without bound, and the next flit misses its
       latency.
     - serious
     - The last valid segment of a beat may stop partway through a packet
       with an empty count, and the next beat resumes at segment 0.
     - latency checks every flit, and review_mid_packet_pause covers a
       client that idles inside a packet
   * - S1
     - Flit g is missing and the receiver holds the run behind it. Flit
       g + 256 (one hold-buffer size later) maps to g's slot and is held
       there. When g arrives its slot is taken, so g is dropped as a
       duplicate and the gap never closes.
     - serious
     - A newer flit is held only if its distance from the release pointer is
       less than the number of hold slots, and above the highest held number
       only while ``HOLD_ROOM`` slots are free. Otherwise it is dropped and a
       go-back-N nak asks for it.
     - review_hold_distance, and the protocol model's distance check
       (``make model``, counterexample-distance)
   * - S2
     - One end is reset while the SerDes stays up and the link is idle. Its
       receiver restarts beat phase and flit index at an arbitrary beat, so
       every flit it receives is bad. The partner has nothing unacknowledged,
       so its replay timer never runs and nothing ever retrains.
     - serious
     - A block leaving reset requests retraining and enters init only after
       ``phy_ready`` has fallen and risen, so both ends restart framing.
     - reset_a_mid_traffic, reset_b_mid_traffic, review_reset_idle, and the
       two-end control test reset_one_end, and their small-build runs
   * - S3
     - The client pauses inside a packet. The flit is sent with the rest of
       its region as zero padding, but inside a packet a zero word is a body
       word, so the receiver delivers the zeros as data.
     - serious
     - The link payload carries a used-word count in place of the flit type.
       A flit closes after a short share while a packet is open, and the
       packet continues at word 0 of the next payload flit.
     - review_mid_packet_pause (x16), and the packer unit test at every width
   * - S4
     - A beat that starts a non-posted packet is presented with its flag set
       and waits for another reason. Its flag falls meanwhile, the beat
       cannot be withdrawn, and completions behind it are stuck as in F5.
     - serious
     - Once a beat is presented with its flags set, the flags and pool choices
       of the classes it starts are held until it is accepted.
     - review_flag_wait, and the flag-hold assertion of the flow-control
       checker
   * - S5
     - The client can buffer a limited number of non-posted requests and
       lowers ``m_rx_ready`` when they are full. Completions behind the
       requests on the one receive stream are then stuck, and both ends
       deadlock.
     - serious
     - Non-posted header credits return only on ``m_rx_np_done``, the
       client's release of a request, so the client never stalls ``m_rx``
       for lack of request buffers. Non-posted packets never use the shared
       pools.
     - review_np_deadlock, review_np_store_at_pool, credits_np_exhausted
   * - S6
     - A becomes active while B's earlier init flits are still in the channel.
       A reads the next good init flit as a partner reset and takes the link
       down, and the same happens after every re-init.
     - serious
     - While active, good init flits are ignored until the first good
       non-init flit, within ``INIT_TIMEOUT``. The protocol model then showed
       that taking any good non-init flit as the answer, or one heard bit,
       lets an end go active on a stale answer, so the init message carries
       the sender's epoch and an echo of the partner's, and an active end
       sends it in its non-init flits until its first good non-init flit.
     - review_init_in_flight, review_init_lost_answers, the two-end control
       tests init_long_delay and init_lost_heard, and the protocol model's
       epoch check (``make model``, counterexample-epoch)

Changes after the review
------------------------

The goodput target exposed a fault in the plan itself, and its fix changes
the acknowledgement rule. The fix was checked with the protocol models and
the top-level tests; it has not had a review of its own by readers outside
the design work.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - After a gap closes, held flits leave at one per cycle while new flits
       arrive at one per cycle, so the release backlog stays near a round
       trip. The cumulative acknowledgement follows the release pointer and
       held ranges stop with the gap, so the sender's rows fill and new data
       stops. Goodput at 1E-3 uncorrectable flits was 0.85 of the error-free
       figure.
     - serious (target missed)
     - The acknowledgement names the receiver's commit point, the first
       number after the release pointer that is not held. The duplicate test
       is measured from it. Held ranges name the commit point, alternate with
       a second range while two gaps are open, and a held range that names
       the oldest unacknowledged flit queues its resend, which repairs a lost
       nak.
     - goodput, the protocol model's data and commit-distance checks
       (``make model``), the sequencer checker's commit assertions

Review of the small build's beat datapath
-----------------------------------------

The small build moves each flit as four 64-byte beats instead of carrying it
through the large build's 256-byte datapath. The plan for that change was
reviewed before its RTL by a reviewer who had only the requirements, the
plan and the interface specification. Every finding was accepted.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 30 16

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - B1
     - On an idle link at x4 a packet accepted one cycle into a slot is
       placed in share 1 after a share of padding. With beats walked in
       order, its first body word reaches ``m_rx`` in R7, and in R9 for
       share 3, against R6.
     - serious
     - The beat FEC corrects all four beats by R2, and for an arrival whose
       beat 0 is all zero the sequencer also gives the first beat that holds
       a used word (the lead beat) in R2. With no packet open the skipped
       beats are padding, and the unpacker walks the lead beat first. With a
       packet open it ignores the lead.
     - formatter unit test (lead beats 1 to 3, with and without a packet
       open), small-latency, small-clean_traffic
   * - B2
     - Beat 3 enters the protect stage in T2 of the link-payload share at x4
       and x2, but the link payload is chosen in T3. Choosing it a cycle
       earlier puts the link-init message into the flit whose link-payload
       share cycle is R4 - 1.
     - serious
     - At x4 and x2 every beat enters the protect stage in T3 of the share
       that completes it. x1 keeps T2.
     - small-regs_init_epoch, small-clean_traffic, packer and replay unit
       tests at four lanes
   * - B3
     - At x4 a resend slot after a new-data slot reads beat 0 of its row in
       the cycle the new flit writes beat 3, on one single-port array.
     - serious
     - The timing of B2 moves the resend's reads to T2 of its own shares,
       after the last write of the slot before.
     - replay unit test at four lanes (``seq_replay-small-*``),
       small-replay_uncorrectable
   * - B4
     - Flit 10 is bad, 11 is held, and the resend of 10 is written to its
       slot. The next window releases 10 and reads its beat 3 before it is
       written.
     - serious
     - The hold buffer is banked by beat parity. Beat *b* of a held flit is
       written in R4 + b, one cycle before any release can read it.
     - formal-hold_beat_buffer, ``seq_replay-small-*``, small-double_loss_gbn
   * - B5
     - Three holds of one sequence parity in a row during a release run fill
       the single delay register, and a held flit that was already
       acknowledged is lost.
     - serious
     - Banks by beat parity with writes an odd number of cycles from the
       release reads, so a read and a write never meet, and no delay register
     - formal-hold_beat_buffer, ``seq_replay-small-*``
   * - B6
     - At x1, shares taken from the packer's beat register before the beat
       is protected send link-payload bytes 236 to 239 as zero.
     - serious
     - Every share comes from the protected beat, which always exists one
       cycle before the share is registered.
     - small-l0p_latency, small-l0p_widths_a
   * - B7
     - After an L0p change the striper applies the new width to the last
       three shares of the old flit, because it delays the width by 2 cycles
       where the small build needs 5.
     - moderate
     - The width and share index travel with each share to the output stage.
     - small-l0p_widths_a, small-l0p_idle_slots
   * - B8
     - A link reset in the middle of a delivered flit's four-cycle walk lets
       the later beats be walked from a cleared carry, which can make a
       phantom packet.
     - minor
     - Beats whose walk has not finished at the pulse are dropped with no
       output and no event. The abort segment leaves two cycles after the
       pulse.
     - formatter unit test (link reset between beats)

Review of the receive ring's registered read path
-------------------------------------------------

The large build missed the clock in the loop from the ring's read window
through the formatter's take back into the next window. The new read path
registers that loop. Its description was reviewed before its RTL in the same
way.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 30 16

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - G1
     - Full-rate traffic of 8-word packets and one cycle of ``m_rx_ready``
       low. A word reaches the window three cycles after arrival, so each
       take covers one flit, the ring never empties, and every later flit
       leaves in R9 instead of R6.
     - serious
     - A take that may cover words beyond the window (the two write stages
       and the arrival of the same cycle, in age order, up to one beat), so
       the lag is won back and the bypass returns; the specification's
       latency rule is unchanged. Built and reviewed in the section below.
     - formatter unit test (its drain phase measures the lock-in),
       rx_rate_after_stall
   * - G2
     - Draining a deep ring while flits arrive at full rate. A completed
       line waits behind a bank read, and the next placement needs a third
       staging line, so stored words are overwritten.
     - serious
     - No change. A finished line is written to its bank in the cycle it
       completes, and reads in consecutive cycles are for neighbouring lines,
       which sit in different banks, so the third staging line is never
       needed. This is reasoning, not a proof; the staging assertion of the
       ring checker guards it.
     - formatter unit test (deep drain at full arrival rate),
       credits_stalled_consumer
   * - G3
     - The empty flag's rule does not look at the second write stage, so a
       flit there is overtaken by the next arrival on the bypass.
     - moderate
     - The rule counts every word in either write stage.
     - ring_drain_arrival, formatter unit test

Review of the ring's take past its window
-----------------------------------------

The read side gained a window that reads ahead of the chunk, and a
merged source that lets a take cover the write stages and the arrival of
the same cycle (rows G1 above and the ring's drain rate). Its description
was reviewed before its RTL in the same way. Every finding was accepted.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 30 16

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - H1
     - 8-word packets at the end of a drain: a take that covers the chunk
       and part of W2 is said to leave the next thermometer empty, so the
       next chunk is not complete, *M* is empty, and the bypass never
       returns.
     - serious
     - The column of the count keeps the W2 words placed at the same edge
       (fill - *K*, up to the window), as it does for any newly placed word.
       The sentence is gone.
     - formatter unit test (drain phase counts flits delivered on arrival),
       rx_rate_after_stall; ring checker (present within the fill)
   * - H2
     - Without a take and with ``t1`` not zero, ``rp`` moves on but the
       window and read offset stay, so taken words are offered again and
       others are lost.
     - serious
     - A cycle without a take picks the column of ``w1c_kept[t1]``, which
       moves the offset and the window too.
     - ring checker (read pointer moves by the picked count), formatter
       unit test, credits_stalled_consumer
   * - H3
     - The text said s is zero when ``t1`` is not zero; it is -``w2_n``.
     - minor
     - Text corrected.
     - none needed
   * - H4
     - The first take of a drain from the middle of a line finds its next
       line unread and is short.
     - minor
     - The window holds four lines, so the line is read before the advance
       needs it and no take of a drain is short.
     - formatter unit test (deep drain), ring_drain_arrival
   * - H5
     - The count, ``t1`` and a W1 copy without a write were not gated: a
       literal ``t1`` load with no arrival is not zero, and an old ``L1``
       after a link reset clears the empty flag.
     - moderate
     - Every later part needs a complete chunk, ``t1`` loads only for a
       written arrival, and a copy without a write reads as ``L1`` = 0.
     - formatter unit test (link resets in mid-traffic)
   * - H6
     - Reads of lines past the write pointer, candidate priority, one read a
       cycle, and the offset of the W1 copy were not stated.
     - moderate
     - Only lines already written to a bank are read, one a cycle; staging
       wins over a returning read, which wins over the window; raw entry
       *j* of the copy is at o1 + *j*.
     - formatter unit test, ring checker (staging conflict)
   * - H7
     - The depth of the new paths into the count and into the scan was not
       given.
     - moderate
     - Stated: offsets formed in the cycle from registers. Not met yet: the
       small build's synthesis puts the later parts at the scan about 970 ps
       into the cycle, and the path from ``carry_reg`` through the offsets and
       the scan into the pending-start registers misses the clock by
       118.7 ps. Forming the shift amounts a cycle ahead is the next step.
     - synthesis of the small build (``make synth``, synthesis step); the
       large build was not synthesized
   * - H8
     - Link reset, the old register table and the small build's figures
       were incomplete.
     - minor
     - The reset clears the pending read and staging lines; the table is
       updated; the small build's *N*, lines and win-back are given.
     - formatter unit test at four lanes, small-rx_rate_after_stall

Review of the link-exit rules and L0p arming
--------------------------------------------

The link-exit rules of the specification and the L0p switch found by
counting received frames from the flit that carries the announcement were
reviewed after their RTL, from the specification alone. Rows L1 to L10 are
faults with a failing case and A1 to A6 are places where two readers would
build different logic. The figures are for the large build, x16 to x8, with
an 80-cycle channel. Where the test named is not yet written, the row says
so.

.. list-table::
   :header-rows: 1
   :widths: 5 37 9 31 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - L1
     - A flit inside the 256-flit lead is bad. A receiver that counts only
       good flits reaches its count late, reads the partner's x8 flits as
       bad x16 flits and retrains after 32. At 1E-3 this hits about one x16
       change in four.
     - moderate
     - The specification now counts frames, every group of B valid beats at
       the receive width, good or bad and of any kind. The RTL already
       counted the striper's frames.
     - l0p_during_replay (a bad flit in each lead)
   * - L2
     - ``phy_link_up`` falls at B while it is armed and the PHY drops 30
       whole flits. The framing is kept, so B's count ends 30 frames late
       and B switches 15 flits after A, or a beat out of phase for good.
     - moderate
     - An exit from active while the transmitter has a switch pending or the
       receiver is armed pulses ``phy_retrain`` in the next cycle, so
       framing restarts at full width at both ends.
     - link_down_l0p
   * - L3
     - B is armed when it leaves active. Keeping the arm is wrong if its
       echo never left, and dropping it is wrong if the echo did, and in
       both cases the link loops on bad flits until the bad-flit limit.
     - moderate
     - As L2. An armed receiver at the exit always retrains, so whether the
       echo left no longer matters.
     - link_down_l0p
   * - L4
     - An announcement rides in a flit whose link payload was formed before
       the exit and whose last beat leaves after it. One reading abandons
       the change and another switches on the echo.
     - moderate
     - The switch is pending from the cycle the link payload of the first
       announcement is formed, and an exit then retrains (L2). The formed
       cycle is defined at the ports.
     - link_down_l0p (exit in phase 2, announcement sent)
   * - L5
     - An echo reaches A in a non-init flit after A left active. Link state
       said it is ignored and L0p said it is acted on, so the two readings
       disagree on the switch.
     - moderate
     - L0p messages, echoes included, are acted on only while active. With
       the retrain of L2 no switch depends on a late echo.
     - link_down_l0p
   * - L6
     - The epoch bit was not defined. If it flips per announced change, a
       change lost in a link exit leaves the next one with the partner's
       last epoch, and it is announced again without end.
     - moderate
     - Defined as the RTL had it: epoch 0 after reset, flipped each time
       the transmitter switches, kept by a change announced again or
       abandoned, and either epoch accepted after a framing restart.
     - l0p_widths_a, l0p_retrain_mid; a change abandoned in a link exit then
       a second change is not yet tested (link_down_l0p_epoch)
   * - L7
     - The held ``m_rx`` beat ends 8 posted packets and is taken in the next
       session. Its returns would raise the new limits by 8 headers and 64
       data credits that cover no ring space.
     - moderate
     - No RTL change. The formatter already clears the held beat's credit
       flag at the exit and the abort segment has none. The specification
       now says so, and that ``m_rx_np_done`` is not owed for that beat and
       is ignored while not active.
     - link_down_traffic with ``m_rx_ready`` held low across the next
       bring-up (to be added)
   * - L8
     - Flits whose link payload was formed before the exit leave as
       non-init flits after it, against two statements that only init
       flits and messages are sent while not active. "Formed" was not
       defined, least of all at x1.
     - minor
     - The link payload is formed two cycles after the share cycle of the
       beat that carries byte 236 (beat 14 at x1). Both statements carry
       the exception, and such a flit is discarded with the session.
     - link_loss_mid_flit
   * - L9
     - Twenty beats lost at x16 are twenty whole flits. The receiver stays
       in step and never retrains, against the statement that every flit is
       then bad.
     - minor
     - The specification separates whole-flit losses, which leave the
       receiver in step and its count behind, from others.
     - link_down_traffic, bad_limit_link_lost_traffic
   * - L10
     - ``phy_lane_idle`` for the receive side was written in the receiver's
       own flit index, which after a whole-flit loss is behind the sender's.
     - minor
     - Written in frames counted from the carrier, as the RTL does.
     - l0p_idle_slots, l0p_widths_a
   * - A1
     - After a link exit the directions could differ, and a receiver taking
       B from the width in force shown in ``STATUS`` counts the wrong lead.
     - minor
     - B is the receive width in force when the carrier arrives. With L2 the
       directions no longer differ after an exit.
     - l0p_widths_a, l0p_widths_b
   * - A2
     - A second announcement of the same epoch arrives while armed.
     - minor
     - It re-arms from its own carrier, as the RTL did.
     - not yet tested; it needs a carrier lost after the echo
       (l0p_rearm)
   * - A3
     - "The echo has arrived before the index" named no cycle.
     - minor
     - The echo must take effect no later than two cycles before the first
       share cycle of the switch flit.
     - l0p_corrupt (echo lost, announced again); the two-cycle edge itself
       is not yet tested (l0p_echo_edge)
   * - A4
     - The order of L0p messages due for one flit was not given, and a
       delayed announcement moves its index.
     - minor
     - Echo, ack or reject, announce, wake-ready, request. A message that
       becomes due while another waits goes after it.
     - l0p_crossing, cover_crossing_same_width; the order is not checked
       on its own
   * - A5
     - Whether a packet that starts in the held beat counts as delivered.
     - minor
     - Packets that end in the held beat are delivered. One that starts or
       continues in it is the open packet and ends with the abort segment.
     - link_down_traffic
   * - A6
     - When init starts after a fall of ``phy_link_up`` with ``phy_ready``
       high.
     - minor
     - The block is down in the exit cycle and enters init in the cycle
       after the first in which ``phy_ready`` and ``phy_link_up`` are both
       high, as the RTL does.
     - link_down_traffic, bad_limit_link_lost_traffic

Review of the merged source's amounts formed a cycle ahead
----------------------------------------------------------

The small build missed the clock on the path from ``carry_reg`` through the
offsets of the merged source, its shifters and the formatter's scan (row
H7). The complete flag and the three shift amounts are now registers, picked
by the count's column like the fill. The description was reviewed before
its RTL in the same way. The review worked the stall, drain, toggling-ready,
short-packet, bank-clash, link-reset and small-build cases cycle by cycle and
found every register equal to the value of the old formulas, so it reported
no fault. It reported four ambiguities, each accepted and stated in the
microarchitecture notes, and a gap in the tests. The W2 mask and the
shifter enables became registers after the review, by the same rule, once
synthesis of the unpacker showed their fan-out on the path. That step was not
reviewed; the ring checker asserts both against the old formulas.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 30 16

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - I1
     - The complete flag's column tests two lines, but their numbering was not
       given. A reader who numbers them in the next window, or who counts
       only lines already in a staging line, clears the flag for a chunk of
       59 words whose second line this edge's W2 placement opens, and the
       next take covers the chunk alone.
     - moderate
     - The lines are the candidates of this cycle, numbered from the read
       line, and a line opened by this edge's placement counts, the same
       flags as the thermometer's.
     - ring checker (complete flag against the thermometer), formatter unit
       test
   * - I2
     - The amounts are right only modulo 512 and can look plausible while
       the chunk is not complete; a reach flag without the complete flag
       would count 59 entries of an arrival not offered. The carry formula
       lacked its "otherwise 0".
     - moderate
     - Every use of the amounts is gated by the complete flag, and ``t1`` is
       min(*W*, amount) only with a take, a complete chunk, the arrival in
       R5 and an amount in 1 to *N* + *W* - 1.
     - ring checker (amounts, ``t1`` drained), formatter unit test
   * - I3
     - The link reset cycle, whether its arrival is written, and the order
       of reset, override and column were not stated. The reset values are
       right only if W1 and W2 clear at the reset edge.
     - minor
     - Stated: nothing is written or taken in the cycle of the reset, W1
       and W2 clear at its edge, and reset comes before the override, which
       comes before the column.
     - formatter unit test (link resets in mid-traffic), ring checker
   * - I4
     - The source and depth of n1 and LA, which now sit before the column
       pick, were not given.
     - minor
     - n1 is the compaction unit's registered W1 count. LA is formed in R5.
       The column needs *N* - ``fill``, which is ``shift_w1_reg`` while
       ``t1`` is zero, so only two subtracts come before the pick.
     - ``make synth`` not yet run on this change
   * - I5
     - The checker catches a slip in a column only in columns the tests
       reach. Removing the second line's term from the complete flag's
       column passed the formatter unit test on both builds (seed 1), so the
       case of a chunk complete but for its second line is not reached.
     - moderate
     - No change to the design. The gap is listed under known issues.
     - none yet


Review of the go-back-N search
------------------------------

The go-back-N stepped its pointer one number per slot and resent only when
the flit at the pointer was stored, so every flit freed by a held range cost
a slot. It now finds the first stored flit at or after its pointer in one
cycle (microarchitecture notes, Replay and slot scheduling). The description
went to a reviewer who had only the requirements, the specification and the
description, while its RTL was being written, so the review came before the
change was merged but not before its RTL was started. The reviewer worked
freed runs across the wrap, rows shared by two numbers of the span, side
entries, naks and acks in the decision cycle, link exits and the small
build's slots by hand, and estimated the logic depth. Four of its findings
were already met by the RTL, whose description was loose, and two were not
acted on. The reviewer's ambiguities (a nak older than a pointer that lags
an ack, which resend a same-cycle nak compares with, the full-number check
of the queue head, the side copy's single edge, an ack in the expiry cycle)
are answered in the microarchitecture notes as the RTL does them.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 30 16

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - N1
     - Read literally, every stored row sets a spot, so a flit already
       resent behind the pointer wins the search (oldest 0, next 20,
       pointer 10: flit 0 again in every slot), and a window that starts at
       the pointer puts 520 ahead of 300.
     - serious
     - None needed in the RTL, which sets a spot only for a number less
       than 512 after the pointer, at ((*n* - *p*) mod 1024) + the row of
       *p*, side entries alike. The description now gives that formula.
     - ``replay_held_gbn_retrain``, ``replay_held_gbn_timer``,
       ``replay_held_random``
   * - N2
     - At x16 a search, encode, increment, nak compare and pointer select
       in one cycle is some 3.5 ns, and a pointer moved in T2 would make
       the next slot resend the same flit.
     - serious
     - The pointer moves onto the flit found, with a bit that marks it
       resent, so no increment follows the search, and a nak naming that
       flit is compared a cycle later on registers.
     - replay unit synthesized alone at 2285.714 ps: +89.8 ps on the
       pointer loop, +61.1 ps worst (large), +66.5 ps (small);
       ``gbn_nak_later``
   * - N3
     - The search reads the registered rows, so a flit whose row is written
       in the decision cycle is not seen. With ``REPLAY_TIMER`` 1 at x8 the
       go-back-N that the expiry starts finds nothing and ends.
     - moderate
     - No change. A flit counts as stored from its row write. The x16 case
       the reviewer gave does not arise, since ack progress in R4
       suppresses that cycle's expiry. The short-timer case is N6.
     - none
   * - N4
     - A row write, side copy or timer load in or after a link exit would
       carry state into the next session.
     - serious
     - None needed. Each is gated with the active state and the link reset,
       which clears rows, side store, queue, go-back-N and timer.
     - ``link_down_gbn``, ``link_down_replay``, ``resend_count_exit``
   * - N5
     - A pointer moved in T2 drops a go-back-N nak in T1 + 1 for the flit
       just chosen, and a restart and a step on one edge need an order.
     - moderate
     - None needed. The pointer moves at the end of T1 and a restart wins.
       A nak for the flit just chosen finds it marked resent and restarts
       onto it.
     - ``gbn_nak_later``
   * - N6
     - A ``REPLAY_TIMER`` no longer than a slot expires late, as the flit is
       known to be new only at its row write.
     - minor
     - Not changed. The Registers table gives 1 to 16 as not supported.
     - none


Change to the same-cycle credit return
--------------------------------------

The credit return reaches flow control's limit and message registers in the
cycle a beat leaves ``m_rx``, and on the large build that path missed the
clock in whole-design synthesis. The fix rewrites only the logic between the
``m_rx`` output register and those registers, with the same registers holding
the same values in every cycle, so it was not sent for a review of its own.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 30 16

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - K1
     - Large build, whole-design synthesis at 2285.714 ps: the path from the
       ``m_rx`` output register through the owner select of each end, the
       sums and the limit add to the message register misses by 103.4 ps.
     - serious
     - Each ended packet is counted at its start segment, found from the
       ends after it, so no owner is selected. The limit add is a parallel
       prefix add (microarchitecture notes, receive credits).
     - ``make synth`` (synthesis step), flow control +26.0 ps on the large
       build (README, Synthesis by unit); ``credits_exact_returns``,
       formatter unit test


Review of the go-back-N flags
-----------------------------

In whole-design synthesis the go-back-N search missed the clock, because
every spot was formed against the pointer, whose fan-out to every row came
before the found bit, the slot decision and the packer's flit register. Each
row and side entry now has a go-back-N flag, set while its number lies at or
after the position, and every number has a spot of its own (microarchitecture
notes, Replay and slot scheduling). The description went to a reviewer who
had the requirements, the interface specification and the description, before
its RTL was written. The reviewer worked restarts, naks, acks and side copies
in the cycle of a step by hand, enumerated the half search for every pointer,
and found no fault in the search itself. All eight findings were already met
by the design, whose description was loose or silent, and each is now stated
in the notes. The replay checker's ``a_gbn_ahead`` compares every flag of a
stored flit with its formula in every cycle of a go-back-N, in every test.
We counted, in a copy of the RTL, which of the reviewer's cases the replay
tests reach (``replay_held_random``, ``replay_held_gbn_*``,
``gbn_nak_later``, ``double_loss_gbn``, ``wrap_in_gbn``,
``replay_timer_counters``, ``soak_1e2``). The column below names a test only
where the count was above zero, or where a directed case of
``unit-seq_replay`` reaches the case. Each directed case drives the sender's
naks and acknowledgements in chosen cycles, checks every resend that follows,
in order and in its slot, against a model of the resend rules, and fails
unless the resend seen in the slot it aims at shows that it got there.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 30 16

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - P1
     - A timer expiry or an older go-back-N nak in the cycle of a step: if
       the step cleared the flag of its flit (121) while the restart set the
       others, the restarted go-back-N would skip 121, and a step pointer
       with every flag set would send 512 before 490.
     - serious
     - None needed. The restart wins the pointer and every flag, the step's
       flit included. The notes list the flag rules in order of precedence.
     - ``replay_timer_counters`` (a restart meets a step 7 times)
   * - P2
     - A go-back-N nak naming the pointer's flit one or more cycles after its
       resend (120 resent, nak 120 in the next cycle, or as the go-back-N
       ends) would be ignored if it had to be older than the pointer.
     - serious
     - None needed. The nak is compared with the position, which is one past
       the pointer while the resent bit is set, so it restarts at 120. The
       notes now define the position.
     - ``unit-seq_replay`` (``P2_NEXT_CYCLE``, nak in the cycle after the
       resend's first share cycle; ``P2_AT_END``, nak in the slot that ends
       the go-back-N; ``P5_WRAP``, at flit 1023)
   * - P3
     - A side copy in the cycle of a restart or ack pass that took the
       row's registered flag would keep a stale clear flag, and a copy
       written in T2 could meet a step.
     - moderate
     - None needed. The copy is made in its selective slot's decision cycle
       and takes the flag of the number after the cycle. Now stated.
     - ``replay_held_random``, ``wrap_in_gbn`` (copies in restart or ack
       pass cycles)
   * - P4
     - Two restarts in one cycle (timer and nak, retrain and nak), and a
       start in the cycle that ends the go-back-N, had no stated order.
     - moderate
     - None needed. A timer expiry or retrain wins over a nak, as its start
       is older, and a start keeps the go-back-N running. Now stated.
     - none yet for two restarts in one cycle
   * - P5
     - The resent bit cleared a cycle after a nak naming the step's flit
       could land on a later pointer, for example when the same flit's ack
       makes the nak not count.
     - minor
     - None needed. Only a nak that counts sets the pending clear, which
       applies in the next cycle only. The checker's formula uses the resent
       bit after that clear. Now stated.
     - ``unit-seq_replay`` (``P5_COUNTED``; ``P5_OWN_ACK``, where the nak's
       own ack covers the flit; ``P5_NEXT_ACK``, the flit's ack in the next
       cycle; ``P5_WRAP``, a step of flit 1023 with a nak of a later flit)
   * - P6
     - If a selective resend cleared a flag, the go-back-N would skip that
       flit.
     - minor
     - None needed. Only a go-back-N step clears a flag. Now stated.
     - ``a_gbn_ahead``
   * - P7
     - A side copy made in the cycle in which an ack frees its flit, if
       valid and flagged, would win the half search behind the pointer.
     - minor
     - None needed. The copy becomes valid only if no ack or held range of
       its cycle frees the flit. Now stated.
     - ``unit-seq_replay`` (``P7_COPY_ACK``, the selective resend decided
       in the cycle of the ack that frees its flit, then a go-back-N from
       the next flit)
   * - P8
     - The pointer's top bit still selects between the halves, and the nak
       is compared with every row for the flags.
     - minor
     - Agreed. Both are off the decision and timed in whole-design synthesis.
     - synthesis step of ``make synth`` at 2285.714 ps, with the flag
       update formed ahead of a late select, one build on tree ab01bda:
       replay unit -98.4 ps (small) and -33.0 ps (large), packer +67.3 ps
       and +83.5 ps (README, Synthesis by unit)


Review of the replay timer's REPLAY_TIMER tests
-----------------------------------------------

The replay timer's due flags are formed a cycle ahead against
``REPLAY_TIMER``, while its test for 0 and its test for a value of at most 1
were made on the value of the cycle of use. In the first cycle after a write
from 0, a flag formed against 0 was therefore gated with the new value, and
the timer expired however recently it had started. The proposed change gave
the replay unit the register's next value from the register block, to form
the due flags against. Its description was reviewed before its RTL, from the
requirements, the interface specification, the description and the RTL of
the replay unit, the register block and every other consumer of a timer or
limit register. The review worked writes from 0, to 0 and between non-zero
values in the cycles of a load, a count, a clear, an expiry and an
acknowledgement, partial strobes, writes to other addresses and resets by
hand, found the proposal's logic right in each, and found no other timer or
limit register compared a cycle ahead. It synthesized the small build. A
formal proof of the timer rule, run on a copy of the proposal, found the
count's wrap (T2). The change as built keeps the register block as it was
and registers the two tests beside the due flags (T1), and stops the count
at 0xFFFF (T2). When a count already past a new value expires, and what the
count does while the timer is off, are stated in the microarchitecture notes
as the RTL does them.

.. list-table::
   :header-rows: 1
   :widths: 5 40 9 30 16

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - T1
     - Small build, whole-design synthesis at 2285.714 ps: with the next
       value taken from the register's D, the path from ``PADDR`` through
       the address decode, the read-data mux, the strobe merge and a 17-bit
       ripple compare into ``due_count_reg`` misses by 248.8 ps, against
       98.4 ps for the worst path before. With the next value merged from
       the register itself, the worst path misses by 148.7 ps.
     - serious
     - No new port. The replay unit registers the test for 0 and the test
       for at most 1 beside the due flags, so the expiry in a cycle uses
       ``REPLAY_TIMER`` of the cycle before throughout, and a running count
       sees a write one cycle after the register does, which the
       specification leaves free. That form without T2's stop,
       synthesized in the review, put ``due_count_reg`` at +986.8 ps; the worst path, on the go-back-N
       flags and not touched by the change, moved between -98 and -223 ps
       across the review's runs.
     - ``replay_timer_write`` (both builds), the replay checker's
       ``a_timer_expiry``; ``make synth`` on the change as built (best of
       four builds): replay unit -26.3 ps (small) and -93.0 ps (large),
       worst of the design -30.9 ps and -234.2 ps (README, Synthesis by
       unit)
   * - T2
     - With ``REPLAY_TIMER`` 0 the count wraps at 65,536. Started in 1000
       and written to 200 when the wrapped count is 10, the timer expires
       189 cycles later, neither in the first cycles of the new value nor
       from the next start. The flag formed at a count of 0xFFFF against the
       new value also disagrees with the wrapped count.
     - minor
     - The count stops at 0xFFFF. A write after such a run expires the
       timer in the cycle after the register first holds the new value.
     - ``formal-replay_timer`` (the rule, proved by induction over every
       count); no simulation keeps the timer off for 65,536 cycles
   * - T3
     - Small build at x1, ``REPLAY_TIMER`` 16: a slot that sends a new flit
       while none is unacknowledged has its first share cycle in 2000, its
       row write and timer load come in 2016, and the timer expires in 2017
       instead of 2016, so ``phy_retrain`` (``REPLAY_LIMIT`` 1) and
       ``TIMER_EXPIRIES`` follow a cycle late.
     - minor
     - No change in the RTL. The flit is known to be new only at its row
       write (N6), and the Registers table now lists 1 to 16 as not
       supported.
     - none
   * - T4
     - The timer runs, and its expiries count toward ``REPLAY_LIMIT``, while
       ``phy_ready`` is low. With ``REPLAY_TIMER`` 1, or ``REPLAY_TIMER``
       times ``REPLAY_LIMIT`` below the retraining time plus a round trip
       (16 and 4 on the large build), the block retrains again before any
       resent flit can be acknowledged, and the link never recovers. Worked
       by hand, not simulated.
     - moderate
     - No change with this fix, as the specification sets no bound on the
       two registers. Listed under known issues.
     - none
   * - T5
     - A check that compares the expiry with the RTL's own count passes T2
       and T3, where the count differs from the cycles since the start that
       the specification gives.
     - minor
     - The replay checker states the rule on the count with
       ``REPLAY_TIMER`` of the cycle before. ``replay_timer_write`` follows
       the timer's starts from the ports, as the specification gives them,
       and judges every expiry against them, so it does not depend on the
       count.
     - ``replay_timer_write``; T3 is reached by no test

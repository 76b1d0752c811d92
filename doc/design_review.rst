Design review
=============

The plan of the block was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through it and reported only faults that
they could show with a failing case. A second reading of the plan added the
cases from row 17 on, a review of the first integrated build (its RTL,
testbench, synthesis and timing) added the cases from row 23 on, and the
top-level tests of the second integration added the cases from row 37 on, and
those of the third the cases from row 42 on. The reset tests of the fourth
added row 45. Tracing the hot-spare takeover and a stuck lane added the fix
of row 49 and rows 54 to 59, from failing seeds, the lane-set model and
reasoning. Splitting the retry layer, the loss-count tests of double resets
and exact RETRY counts, and the proofs of the receiver's sequence acceptance
added rows 50 to 53 and 60 to 65. The changed specification of the takeover
and the stuck-lane rules was then given, with the requirements, to a
reviewer outside the work, whose findings are rows 66 to 68 (which replace
the data-run rule of row 56 and fix row 59) and rows 72 to 75. A layout
run of the LANES=1, VCS=1 build added rows 69 to 71. Registering the reset inputs
showed the two testbench faults of rows 76 and 77, and the final runs of the
takeover sweeps and the recovery sweep added rows 78 to 81. A review of
the changed interval, deskew, credit, drop-count and lane-set rules added
rows 82 to 89. The table keeps each fault, its severity, the change made to
the design (or the reason for none) and the test or run that covers it. A row whose test has not been written yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - Credit counted in words overfills a receive buffer that stores whole
       rows. At LANES=4 with the sink stalled, 1-word packets take a 4-word
       row each, so 1,024 words of credit admit 1,024 frames into 256 rows.
     - high
     - Credit, FCT limits and frame charges are counted in receive-buffer
       rows, ceil(words / LANES) per frame.
     - top_credit_stall_l1 and top_credit_stall_l4 (sink stalled with 1-, 3-,
       5- and 20-byte packets until credit runs out, credit checked at every
       frame start); LANES=3 not yet covered
   * - 2
     - Credit leaks when a frame is cut short. A replayed middle frame ends
       as EEP after an uncorrectable retry-buffer row, the last frame is
       dropped as a continuation and its rows are never freed.
     - high
     - The transmitter charges the rows it sends, rows of accepted frames
       that are not stored count as freed at once, and a replay keeps the
       original row count (row 21).
     - retry unit tests (uncorrectable transmit-buffer and retry-buffer rows,
       credit checked) and top_loss_edac_fail_l1 and top_loss_edac_fail_l4
       (uncorrectable rows in all three buffers, then a full-rate run on every
       VC that must reach full credit)
   * - 3
     - A reset of one clock domain moves a crossing pointer. The user domain
       of one end resets, its read pointer jumps to zero and the far end is
       given about twice the region as credit.
     - high
     - A reset never moves a crossing pointer by itself. Both sides re-base
       through a handshake with the ports closed, and the discarded rows are
       added to the freed count.
     - vc_tx and vc_rx unit tests (each domain reset alone in mid-traffic),
       and top_loss_link_reset_a_l1, top_loss_link_reset_b_l4,
       top_loss_user_reset_a_l4 and top_loss_user_reset_b_l1 (each domain
       alone at either end in mid-traffic, ports checked closed, an access in
       the first cycle after, credit and delivery checked)
   * - 4
     - A one-bit NACK identifier aliases. Recovery 1 is acted on, recovery 2
       (started by a lane error on an idle word) is ignored as out of window,
       and recovery 3 carries the same identifier as 1 and is ignored until
       the ACK timeout.
     - medium
     - A 4-bit recovery number, compared with the last NACK received whether
       acted on or not, and a damaged word between frames raises no NACK.
     - Murphi retry model (``make model``) and the retry unit tests (the
       recovery-number sequence case)
   * - 5
     - An automatic LSET loses a master-bit collision and is never sent
       again, so one end keeps striping over a dead lane.
     - high
     - An automatic request beats a manual one whatever the master bit, and
       failure handling follows state: while an active lane is down and no
       LSET is pending, an automatic request is sent.
     - laneset unit tests (automatic against manual requests from either
       end, and equal master bits), the Murphi lane-set models, and
       top_mlane_manual_both_l4, top_mlane_fail_change_l4 and
       top_mlane_equal_masters_l4
   * - 6
     - LSET has no repeat. The answer to a lane swap is lost, one end
       switches and powers a lane down, and the other keeps sending on it.
     - high
     - The request repeats with its tag until answered, a repeated tag gets
       the same answer, and a retired lane is powered down only after the far
       end's ALIGN rows show it has switched.
     - laneset unit tests (each LSET word lost once during a change); top
       level not yet covered
   * - 7
     - A lone VC using spare bandwidth is isolated as babbling, because its
       bucket runs below the threshold even on an idle link.
     - high as raised
     - No change. The reservation is the rate a VC is expected to use, so a
       VC far past it is babbling even on an idle link. A threshold of zero
       turns detection off, and the throughput test configures the VC for its
       load.
     - sched unit tests (isolation past the reservation, none within it);
       top_qos_babble_l4 checks the isolation rule at every new frame at the
       top level
   * - 8
     - Clock correction in the PHY is counted as a lane error. Each ALIGN word
       dropped by the elastic buffer forces a NACK and a replay, and payload
       falls to 85 to 88%.
     - high
     - ALIGN goes out as a pair of words per lane, the PHY may drop or repeat
       one, deskew releases on the last word of the pair, and only a pair
       missing entirely is a lane error.
     - lane and mlane unit tests (dropped and repeated ALIGN words give no
       error); top_qos_throughput_l4 (the throughput run with clock
       correction, no lane error and no retry counted)
   * - 9
     - An FCT on every freed row takes about a quarter of each direction with
       both directions backlogged.
     - medium
     - FCT for a VC only when its limit has moved by a full frame of rows, or
       once per FCT_REFRESH, and ACK at most once per ACK_GAP.
     - top_qos_throughput_both_l4 (both directions backlogged, 91.0% each
       way against 90%)
   * - 10
     - The end word and LSET can't hold their fields with a CRC-8 in every
       control word.
     - medium
     - The END word carries the CRC-16 and its byte count in a byte the CRC-16
       covers. LSET is a header word and two map words, each with its own
       CRC-8, on three K codes.
     - laneset_l8 (LSET at LANES=8); packets of every length mod 4 at the
       top level in top_lengths
   * - 11
     - Frames end in the middle of a row at LANES 3, 5, 6 and 7, so the
       receive AXI port shows a partial beat inside a packet.
     - medium
     - FRAME_WORDS is rounded down to a multiple of LANES, so only the last
       frame of a packet can end mid-row.
     - mlane_l3_v4 (rows aligned to LANES from the SOF at LANES=3); long
       packets at the top level at LANES 3, 5, 6 and 7 not yet covered
   * - 12
     - A one-way lane can't finish the INIT handshake, which needs both
       directions.
     - medium
     - Every lane initializes in both directions, and the unused direction of
       a one-way lane goes quiet only once it is up.
     - laneset unit tests (one-way lanes mirrored); reinitialization of a
       one-way lane not yet covered
   * - 13
     - With 64-word frames the LANES=1 retry loop comes to 240 to 244 cycles
       against 234.
     - high
     - FRAME_WORDS is 32 at LANES=1, which brings the worst case to about 184
       cycles.
     - top_recovery_time_l1 and top_recovery_time_l4 (recovery sweep over
       the error position with PHY-detected and CRC-only errors)
   * - 14
     - A stuck lane is not disconnected within 4 us, because the error
       threshold must let a 4-word burst pass.
     - high
     - ALIGN pairs missing at two ALIGN positions in a row disconnect at once.
     - lane unit tests (stuck lane disconnects at the second missing pair);
       the takeover time is not yet covered
   * - 15
     - The retry window of 16 frames is about one round trip at LANES=8, not
       two.
     - medium
     - No change. The buffer is fixed at 16 frames, which can't also be twice
       the round trip with 256-byte frames. The shortfall is a known issue and
       its effect is measured.
     - top_mlane_throughput_l8 (known issue): 69.6% of the line rate with no
       retry. Receive credit binds before the window does, see row 41
   * - 16
     - A replay sent over a dead lane leaves the receiver waiting in the same
       recovery, whose repeated NACKs are ignored.
     - high
     - After an automatic switch the transmitter replays from the oldest
       unacknowledged frame, and a receiver in recovery starts a new one when
       the awaited frame arrives damaged or RECOVERY_TIMEOUT passes.
     - Murphi retry model (``make model``) and the retry unit tests
       (RECOVERY_TIMEOUT); the stuck-lane case at the top level is not yet
       covered
   * - 17
     - A hot spare can't take over when only one lane is active. Both
       directions of the active lane are down, and LSET travels on active
       lanes only, so neither the request nor the answer can cross.
     - high
     - LSET requests and answers go on every active and hot lane, and hot
       lanes are decoded for LSET.
     - laneset_l2 (the request crosses on the hot lane) and the Murphi
       lane-set model, whose variant with LSET on active lanes only hangs; top
       level not yet covered
   * - 18
     - After a far-end reset, the credit limit ignores unread packets in the
       receive buffer, and the far end may overwrite them.
     - high
     - At a link reset the freed count restarts at minus the rows still held,
       error-end rows included.
     - vc_rx unit tests (credit re-based with rows held at a link reset) and
       top_loss_far_reset_l1 and top_loss_far_reset_l4 (every FCT checked
       against the rows held after the far end's reset)
   * - 19
     - After a user-domain reset, the tail of a packet emptied from the
       receive buffer is delivered as a good packet.
     - high
     - A VC emptied in mid-packet discards continuation frames until a frame
       with the first bit, as after an EEP, and counts them.
     - top_loss_user_reset_a_l4 and top_loss_user_reset_b_l1 (user-domain
       reset with packets of up to 1,100 bytes, several frames each, in
       flight), top_loss_tail_* (end frame swept around the zeroing, see
       row 65)
   * - 20
     - No CRC protects the K character that tells EOF, EOP and EEP apart, so
       a two-bit error can turn EEP into EOP undetected.
     - high
     - All end kinds share one K code, the kind is a field of byte 1, and the
       CRC-16 covers bytes 0 and 1 of the END word.
     - not yet covered (END kind and count bits flipped silently)
   * - 21
     - A replay cut short by an uncorrectable row loses credit for good,
       because the receiver frees fewer rows than were charged.
     - high
     - A replayed frame keeps its original row count, with the damaged row
       sent as read, and only its end kind becomes EEP.
     - retry unit tests (an uncorrectable retry-buffer row gives EEP with a
       correct CRC-16 and the same row count, also with a two-frame region
       and in a frame cut by a NACK)
   * - 22
     - A four-lane link degraded to one lane still sends 64-word frames and
       misses the 234-cycle recovery target.
     - medium
     - New frames are limited to the smaller of FRAME_WORDS and 32 times the
       active lanes, rounded down to whole rows, and the scheduler's credit
       check uses that limit.
     - lane_set unit tests (frame limit in rows) and retry_l4_limit8 (frames
       limited to 8 rows); the recovery sweep with one active lane is not yet
       covered
   * - 23
     - The row CRC-16 is computed in one cycle over the SOF, every payload
       word and the END bytes, about 40 XOR levels in series. Before placement
       it leaves 1.09 ns of the 12.8 ns link period at LANES=4 and is twice as
       deep at LANES=8. The statistics counter update is as long.
     - high
     - The CRC is split into a per-word stage and a stage that combines the
       partial remainders by a constant matrix, at both the transmitter and
       the receiver, and the counter update is pipelined.
     - ``make synth`` and ``make timing`` (worst slack per clock in README);
       top_recovery_time_l1 and top_recovery_time_l4 keep the 234-cycle limit
       with the extra stages
   * - 24
     - The two-port SRAM read access (7.45 ns at the slow corner) feeds the
       SECDED decoder and the failure OR in one user-clock cycle, 9.5 ns of
       10.4 ns.
     - high
     - The RAM word is registered ahead of the decoder wherever a macro feeds
       one (receive buffer, transmit buffer, retry buffer).
     - ``make timing``; vc_rx, vc_tx and retry unit tests and the top-level
       tests at the changed latency
   * - 25
     - The multi-lane gearboxes are flop arrays in which every entry is
       written from every input slot and read by every output slot, 49,000
       cells of 147,000 at LANES=4 and about four times as many at LANES=8.
     - medium
     - Word-interleaved banks with one write and one read port each and a
       rotator on each side, sized from the lane count. The deskew FIFOs store
       one control bit instead of four K flags.
     - mlane unit tests and every top-level test; cell counts by ``make
       synth`` in README
   * - 26
     - An isolated channel can run one frame past its reservation, because
       its bucket is charged when the frame ends.
     - high
     - A full frame is charged when the frame is taken and the unused part is
       refunded at its end, so an isolated channel never starts a frame that
       its bucket does not cover.
     - sched unit tests (the bound checked every cycle) and the top-level
       babbling tests top_qos_babble_l1, top_qos_babble_l4 and
       top_qos_babble_l8_v8, whose monitor checks every isolated VC and the
       broadcast channel at every frame
   * - 27
     - An uncorrectable sideband during a receive-buffer flush hides the
       packet boundary, so the flush can take the next packet's first row.
     - high
     - The packet toggle bit is kept in the codeword of every word of a row
       as well as in the sideband, and the flush takes a correctable copy.
     - vc_rx unit tests and the top-level tests top_loss_rx_sideband_l1 and
       top_loss_rx_sideband_l4 (sidebands of the last row of a packet and the
       first row of the next made uncorrectable with the user stalled)
   * - 28
     - Packets sent but not acknowledged when the far end resets are lost
       without a count.
     - medium
     - They are counted in DROP_TX_RESET.
     - retry unit tests, and top_loss_far_reset_l1 and top_loss_far_reset_l4
       (DROP_TX_RESET compared with the packets left unfinished, a far-end
       reset in mid-frame)
   * - 29
     - The broadcast FIFOs are emptied only when both domains are reset, and
       resets that overlap by less than a few cycles are not supported.
     - medium
     - A reset of either domain alone empties them through a re-base
       handshake, with both ports closed until it is done, as for the VC
       buffers.
     - bcast unit tests (each domain reset alone in mid-traffic, with an
       access in the first cycle after the reset), and at the top level
       top_loss_bcast_user_reset_a_l1, top_loss_bcast_user_reset_b_l4,
       top_loss_bcast_link_reset_a_l4 and top_loss_bcast_link_reset_b_l1
   * - 30
     - A lane-set commit that arrives while a manual request is pending is
       dropped, so a user's change can vanish.
     - high
     - Such a commit waits until the pending request has been answered and
       is then carried out or refused, and COMMIT_STATUS shows which.
     - laneset unit tests
   * - 31
     - Promoting a cold spare or turning a lane to one direction takes two
       commits.
     - medium
     - One commit warms the lane up as a hot spare while traffic stays on the
       old set and then switches the set.
     - laneset unit tests, top_mlane_cold_spare_l4 and top_mlane_one_way_l4
   * - 32
     - The scheduler makes no pick in the cycle after a take, so one-row
       frames go out at most every other cycle.
     - medium
     - A frame can be taken in every cycle in which the previous frame issues
       its last row. The credit check sees the charge of the cycle before.
     - sched unit tests and top_qos_throughput_l4 (short packets)
   * - 33
     - ALIGN_INTERVAL below 40 lets a lane joining a running set lock onto the
       wrong ALIGN pair, and the register accepted such values.
     - medium
     - A LINK_CFG write below 40 stores 40.
     - mgmt unit tests (register test of the clamp); the multi-lane
       transmitter takes a value below 40 as 40 too, and mlane_l4_align16_as_40
       drives 16 straight into the unit and checks 40 rows between pairs
   * - 34
     - The lane-error count of a burst that straddles an ALIGN pair differed
       by one between the design and the testbench's reference.
     - low
     - The specification states how such a burst is counted.
     - top_bursts_l4_s23 and top_bursts_l4_s24
   * - 35
     - The SECDED code of a buffer row was written out three times, in both
       VC buffers and, per word, in the retry buffer.
     - low
     - One pair of row-codec modules serves all three.
     - row_codec unit tests and the unit tests of the three buffers
   * - 36
     - The CI run took 17 to 25 minutes on 8 cores, mostly in two top-level
       builds and 68 unit builds, and would pass its time limit on 2 cores
       once the parameter sweeps are added.
     - medium
     - Builds are split and compiled in parallel sized by the core count,
       the 8b/10b code functions of the testbench are kept out of line,
       compiled objects are shared through ccache so that a mutant rebuilds
       only what it changes, lint and elaboration run in parallel, and each
       top-level test runs from a process of its own, so that no coroutine
       holds the whole test program. The steps the tests share are class
       methods that compile once, the files of test processes compile at
       -O0, each test starts as soon as its own build is done, and lint and
       elaboration run beside the tests.
     - ``.ci/run`` prints the time of each phase. A clean clone took about 22
       minutes on 8 cores, with every build carrying line coverage, still
       above the aim (see README)
   * - 37
     - Each lane's elastic buffer may drop or repeat one ALIGN word on its
       own, so two lanes 16 words apart can reach their ALIGN pairs 18 words
       apart, and the deskew released only up to 17. The late lane took a
       deskew error and left the set.
     - high
     - The deskew releases marks up to 18 words apart, and the
       specification states the range.
     - mlane unit tests with slips in both directions and a lane pushed past
       the range; top_mlane_stripe_l3 to top_mlane_stripe_l8
   * - 38
     - A lane up to 16 words ahead of a running set never joined it. The set
       waited the full window for lanes that had shown no mark, and a lane
       ahead of it overfilled its FIFO at every ALIGN pair.
     - high
     - A running set waits only for lanes that have shown a mark since they
       came up, and not for a lane that dropped its mark ahead of the set.
     - mlane_l3_v4_join and mlane_l4_v1_join
   * - 39
     - Both ends reset with master bit 0, so two automatic lane-set requests
       refused each other for ever.
     - high
     - Equal master bits are settled by the lower table and then the lower
       tag, and two automatic requests with the same table and tag are both
       accepted. A LANE_TABLE register shows the table in force.
     - laneset unit cases with equal master bits; register tests;
       top_mlane_equal_masters_l4
   * - 40
     - After a change of reservations and priorities the VCs that gained
       priority spent up to two frames of saved tokens each before a low one
       was served, a stall of about 200 link cycles over the 156 target.
     - high
     - A change of any VC's reservation or priority empties every bucket
       above zero. With the threshold at zero a bucket's debt is floored at
       512 frames, so spare bandwidth used in one phase is not paid back for
       long after it.
     - top_qos_live_l4 (changes of reservations, of priorities, of both in
       one commit, and of lane sets)
   * - 41
     - One backlogged VC at LANES=8 with maximum skew reaches 69.6% of the
       line rate, because the receive region of 16 frames of 8 rows lasts
       less than the credit loop of about 180 cycles.
     - medium
     - None yet. The 90% target is set for four lanes. A deeper receive
       region per VC at LANES=8 or a shorter credit loop would raise it.
     - top_mlane_throughput_l8 (known issue)
   * - 42
     - At a far-end link reset the framer counted no packet whose end frame
       sat 8 to 15 frames past the oldest unacknowledged one, so such packets
       were lost without a count in DROP_TX_RESET.
     - high
     - The window mask takes the slot distance unsigned, and an assertion
       checks that it covers exactly the frames from the oldest
       unacknowledged one to the next to send.
     - retry unit tests (12 one-frame packets outstanding at the reset);
       top_loss_link_reset_b_l4 and top_loss_link_drops_a_l4
   * - 43
     - After a switch to fewer lanes a frame taken with the larger frame
       limit left on the new set, so a 64-word frame went out on one lane.
     - medium
     - With the link up, a switch that lowers the limit blocks new frames
       from the accept and sends its switching ALIGN pair only once the
       frames taken before it have left. With the link down the queue can't
       drain, so those frames keep their limit, as replays do.
     - lane-set unit tests (every switch that changes the limit);
       top_mlane_degrade_l4; top_mlane_limit_stall_l8 (stall of the held
       switch from two lanes to one and back at LANES=8)
   * - 44
     - A switching ALIGN pair sent right after a regular pair restarted the
       interval, so the next pair came two rows late. A word repeated by
       clock correction then pushed it past the lane layer's window and
       raised a lane error and a retry with no fault on the line.
     - medium
     - The rows of a switching pair that follows a pair count toward the
       interval, so pairs stay ALIGN_INTERVAL + 2 rows apart from run start
       to run start. The transmitter also takes an interval below 40 as 40.
     - multi-lane unit tests (spacing after a switch, interval 16 taken as
       40); top_mlane_one_way_l4 and top_qos_reconfig_l3_v3
   * - 45
     - A reset lost packets that no counter named. A link reset of one end
       emptied the complete packets in its receive buffer, and lost a
       transmit packet whose end word had left the buffer but was still on
       its way to the PHY port, or was not decoded at the far end because
       the lanes with the least skew lost lock first. A user-domain reset
       emptied the receive buffer without a count.
     - high
     - Every packet lost at a reset counts. A transmit packet counts at a
       link reset of either end unless its end frame was acknowledged, a
       receive packet counts when a reset empties any of its stored frames
       before its last beat was taken, and a user-domain reset counts the
       packets it cuts at its transmit ports.
     - top_loss_link_reset_a_l1, top_loss_link_reset_b_l4,
       top_loss_link_drops_a_l4, top_loss_link_drops_b_l1,
       top_loss_link_late_a_l4, top_loss_far_reset_l1, top_loss_far_reset_l4,
       top_loss_user_reset_a_l4, top_loss_user_reset_b_l1,
       top_loss_continuation_a_l4 and top_loss_continuation_b_l1 (every
       drop counter of both ends compared with the packets lost)
   * - 46
     - An automatic request that rejoins a lane was accepted before the lane
       was deskewed at the accepting end, so that end's link went down for
       tens of cycles and the held switch of a frame-limit change went at
       once. Two automatic rejoin requests with the same tag could also be
       refused.
     - high
     - An automatic request that adds a lane and removes none is held, with
       no answer, until the lane is deskewed at the accepting end, or until
       that end has an active lane down or 2,343 cycles have passed. An
       automatic request is never refused.
     - laneset unit tests; top_mlane_rejoin_l4 and top_mlane_rejoin_l8 (no
       link-down event at either end, no replay and no refusal in each
       rejoin); top_mlane_degrade_l4
   * - 47
     - A switching ALIGN pair sent a few rows after a regular pair leaves
       two marks less than twice the deskew range apart. A lane that came up
       between them could be taken in at the wrong one. With a lane 16 words
       behind the set at LANES=4, manual switches 13 and 16 rows after the
       lane's first pair gave a lane error on every other lane and took the
       link down.
     - high
     - A joining lane is taken in only at a mark whose ALIGN tag equals the
       tag of the marks the set releases.
     - multi-lane unit tests; top_mlane_join_manual_l4,
       top_mlane_join_takeover_l4, top_mlane_join_manual_l8 and
       top_mlane_join_takeover_l8 (manual switches and takeovers 1 to 20
       rows after the joining lane's first or second pair)
   * - 48
     - A commit that widens a one-way active lane back to both directions
       gave the lane its hot-spare role at the accepting end's switch, and a
       hot spare runs both ways. The quiet direction woke and restarted the
       lane while the far end still sent rows on it, so every row at the
       receiver had a missing word and each frame raised a new recovery
       (RETRY 21 at LANES=8 with no fault on the line).
     - medium
     - A one-way active lane that becomes a hot spare keeps its role and
       direction until the far end's ALIGN rows name the new set, and the
       receive set leaves out a lane whose receiver is still off.
     - laneset unit tests (assertion a_wake_after_switch);
       top_mlane_one_way_l4 and top_mlane_one_way_l8_s2001
   * - 49
     - A stuck lane repeats its last word until it is disconnected at its
       second missing ALIGN pair. An old ACK repeated this way is ignored
       while it lies behind the retry window, but if A moves on by 48 frames
       or more before the disconnect (short frames and a long
       ALIGN_INTERVAL), it lies inside the window again and would
       acknowledge frames the far end may not have received.
     - high
     - A control word other than IDLE and ALIGN that equals the word before
       it on the same lane is a lane error, so it is damaged and never
       decoded, and the multi-lane transmitter never sends such a repeat (it
       holds the word for a row). A stuck lane's second copy of an ACK or
       NACK is therefore dropped whatever the frame rate and
       ``ALIGN_INTERVAL``. The rule lives in the lane layer, so the retry
       protocol and its model are unchanged.
     - lane unit tests (case_repeat, case_stuck_run on a control word),
       mlane unit tests (no lane sends a control word twice in a row,
       assertion a_no_repeat); the top-level stuck ACK and NACK tests are
       written separately and were not run on this change
   * - 50
     - A second reset of the link domain after the transmit buffer's link
       side had settled from the first, and before the ports opened again,
       counted the first reset's packets again. The user side keeps the
       packet ends of its last open session until the ports open, so the
       second settle start loaded them once more, against a retired count
       that had been re-based in between. With short packets this added up
       to the whole buffer (147 counts where 29 packets were lost at
       LANES=1).
     - medium
     - The link side takes the ends of a re-base at one settle start only,
       and takes them again only after the ports have opened.
     - vc_tx_rst2_l4_v4 and vc_tx_rst2_l1_v1 (second link-domain reset
       after the ports opened, between the settle start and the opening,
       and before the settle start)
   * - 51
     - A receiver in recovery started a new recovery when the row that
       carried a good SOF numbered other than E also carried a damaged
       payload word, so the sender replayed again (RETRY 7 against 6 at
       end B in nack_hit at seed 5, 9 against 8 at end A in recovery_hits
       at seed 18, both at LANES=1). A SOF hit by a lane error, which
       arrives as a damaged word between frames, started no new recovery.
     - medium
     - A good SOF is judged by its number alone. Damage in its row starts a
       new recovery only for frame E, and enters recovery otherwise, as
       damage later in such a frame does. Frame words that arrive outside
       a frame after a damaged word between frames are taken as a damaged
       SOF and start a new recovery, and the rest of that frame is dropped.
       The sequence proof checks that a new recovery in recovery needs
       frame E, a damaged SOF or the timeout, and that a damaged SOF starts
       one.
     - top_nack_hit_l1 and top_recovery_hits_l1; proof
       ldg_link_rx_seq.sby (a_new_recovery_cause, a_damaged_sof)
   * - 52
     - RETRY counted every replay trigger, so an automatic lane-set switch
       counted one at an end that had no frame outstanding and sent nothing
       again (takeover_retry at LANES=4, RETRY 1 against 0 at the end that
       never sent a frame). A NACK acted on before a waiting replay had
       sent its first row also counted a second time.
     - low
     - RETRY counts at the first row that a replay sends. A NACK or switch
       that restarts a replay before that row joins it, and a replay that
       finds nothing to send is not counted. The transmitter asserts that
       the count comes at the first row of a frame.
     - top_takeover_retry_l4; retry unit tests
   * - 53
     - After two link-domain resets of one end 40 link cycles or more apart,
       DROP_TX_RESET and DROP_RX_RESET read 0 at LANES=4, where the top-level
       test expected every packet the resets lost (31 to 33 of A, 116 to 129
       of B). The counts of the first reset are made 11 to 23 link cycles
       after it ends, before the second begins, and the statistics clear of
       the second reset removes them.
     - low
     - None to the design, which meets the rule of Lost packets. The test
       expected the lost packets in the counters read after the second reset,
       while the transmit buffer's unit test already subtracted the counts
       made before it. The test now sums the counts that reach the counters
       between the resets and adds them to the counters read after the
       second.
     - top_loss_double_reset_l4, top_loss_double_reset_150_l4 and
       top_loss_double_reset_400_l4; top_loss_double_reset_40_l4 stays a
       known issue for its receive counts
   * - 54
     - Hot-spare takeover after loss of lock took 313 to 324 link cycles at
       four swept seeds. The end whose lane fails towards the far end (A,
       with the master bit) learns of the failure only when the far end's
       lane goes quiet, about 52 cycles later, and its own automatic request
       then beats the far end's earlier one. A refused the far end's request
       at about cycle 75 and waited for the accept of its own, which came
       back at about cycle 197, before it switched and replayed.
     - medium
     - An automatic request that takes an active lane out and wins over an
       automatic request for the same table is committed at once and kept
       pending, and repeated, until the far end accepts it. It holds no
       replay. Requests that only add lanes keep waiting for their accept.
     - lane-set model (master failure model, early-commit cover), laneset
       unit tests (case_master_early, random cases with a master bit),
       top_mlane_hot_spare_l4_s1003, top_mlane_hot_spare_l4_s1005,
       top_mlane_hot_spare_l3_s2002, top_mlane_hot_spare_l5_s2004
   * - 55
     - After a takeover the sending end replays from its oldest
       unacknowledged frame and resends frames that the receiving end
       already holds. The receiving end's link is down from its own
       disconnect, so its NACK, which names the first frame lost, waited
       for its own switch and reached the sending end about 120 cycles late.
     - medium
     - While the link is down the transmitter sends NACK rows as well as
       LSET rows on the lanes of its map that are up, so the far end knows E
       before it switches.
     - the four hot-spare seeds of row 54 (loss-of-lock phase)
   * - 56
     - A stuck lane was found only by missing ALIGN pairs at two ALIGN
       positions, up to ``2 * ALIGN_INTERVAL + 9`` words (over 500 cycles
       at 255). At ``ALIGN_INTERVAL`` 64 the stuck-lane takeover of the four
       seeds took 279 to 329 cycles, of which detection was 92 to 134.
     - high
     - A run of 16 equal control words other than IDLE, or of 32 equal data
       words during which the retry layer of this end has started a
       recovery, is a stuck lane. Both bounds are fixed. The retry layer's
       recovery start is wired to every lane.
     - lane unit tests (case_stuck_run on a control word, an ALIGN word and
       a data word with a recovery, case_data_run_kept), the stuck phase of
       top_mlane_hot_spare_l4 and the four seeds of row 54 (213 to 269
       cycles)
   * - 57
     - The first form of the early commit of row 54 ignored a refusal of
       the committed request. A refusal decided against an older request of
       the far end then came back for every repeat, because the far end
       answers every copy of a tag alike, and the two ends never agreed
       again. The rejoin model found the loop as a liveness violation.
     - high
     - A refused early-committed request is sent again under a new tag and
       committed again when that is accepted.
     - lane-set model (rejoin and master failure models), laneset unit tests
   * - 58
     - An early commit of a request that only adds a lane would let the
       winning end send on that lane before the far end, which may hold the
       request until the lane is deskewed there, could receive it.
     - high
     - The early commit applies only to requests that take an active lane
       out, which the far end accepts at once. Assertion
       a_join_accepted_ready is kept for accepted far-end requests.
     - lane-set model (rejoin model, with the rule limited), laneset unit
       tests (case_rejoin_joint, case_rejoin_held)
   * - 59
     - A lane stuck on IDLE is still found only by the ALIGN rule, because
       long IDLE runs are normal on a lightly loaded link. Its takeover
       meets 312 cycles only for ``ALIGN_INTERVAL`` up to 45.
     - medium
     - Fixed by row 67.
     - see row 67
   * - 60
     - A packet that the receiver ended with an error end row of its own (a
       reset of the far end's link domain, or a first frame while the packet
       was open) counted once when the receiver wrote that row and again when
       a reset of either domain emptied the buffer before the error end beat
       was taken. Leaving such packets out on the link side alone made the
       count fall below zero and wrap DROP_RX_RESET when the packet also had
       an uncorrectable row, which the user side counts as it makes its error
       end.
     - medium
     - The receive buffer tells the receiver's error end rows by their byte
       count of zero, which no far-end packet end has (assertion
       a_far_end_bytes in the receiver's store unit). The link side counts
       no packet for them, the user side skips them when they are taken, and
       takes back the count of its own error end when the discard after an
       uncorrectable row meets one. A packet open at the fold of a
       user-domain reset counts at its end or at the zeroing of its VC, so
       an error end written while the VC is emptied still keeps it out. The
       count made at the settle start stops at zero for the two cases that
       the buffer cannot see, which Lost packets states.
     - vc_rx_own_end_l4, vc_rx_own_end_l1 and vc_rx_own_end_l8 (error end
       row not taken, then a reset of each domain, with and without an
       uncorrectable first row, and a reset before the discard reaches the
       error end row, where assertion a_drops_left_bound catches a wrap,
       and an error end row with an uncorrectable sideband); the model of
       every vc_rx test
   * - 61
     - A second reset of the link domain that began while the receive
       buffer was still making the DROP_RX_RESET counts of the first cleared
       the counts not yet made (for example 14 counts where 97 packets were
       lost at LANES=1).
     - medium
     - The receive buffer keeps its counts through the second reset as the
       transmit buffer does. Counting waits until the link side has settled
       again, the counts of the second reset are added at its settle start,
       and the first settle start after power-up clears the unknown counts.
     - vc_rx_rst2_l4_v4, vc_rx_rst2_l1_v1 and vc_rx_rst2_l8_v8 (second
       link-domain reset after the ports opened, between the settle start
       and the opening, and before the settle start)
   * - 62
     - A reset of the link domain that began in the cycle in which the user
       side dropped its request released the receive buffer's link side in
       the first reset cycle. The visible count went to zero while its
       crossing was held out of reset, so the Gray register moved by many
       bits at once.
     - medium
     - The link side's session logic releases only out of reset.
     - vc_rx_rst2_l1_v1 and vc_rx_rst2_l4_v4, second reset before the
       settle start (assertion a_count_step of the count crossing)
   * - 63
     - A receive packet cut at its port by a reset of the link domain lost
       its error end beat when a second reset emptied the output FIFO
       before the beat was taken, so the next packet's beats joined the cut
       one at the port.
     - medium
     - The user side keeps the packet open until its error end beat is
       taken, so every re-base in between makes that beat again.
     - vc_rx_rst2_l4_v4, vc_rx_rst2_l1_v1 and vc_rx_rst2_l8_v8 (each VC
       has a packet cut at its port at both resets)
   * - 64
     - The receive buffer's user side keeps its packet-end count valid
       through a re-base without an open session, the pattern of row 50,
       so a second reset of the link domain between the settle start and
       the opening of the ports might count the first reset's packets
       twice.
     - none
     - No fault. The user side copies its end count at the start of every
       re-base, and the re-base before had cleared that count, while the
       link side clears its emptied count at each settle start, so the
       second settle start adds only what the second reset emptied. Keeping
       the count valid is what lets that settle start keep the first
       reset's counts.
     - vc_rx_rst2_l4_v4, vc_rx_rst2_l1_v1 and vc_rx_rst2_l8_v8 (second
       reset between the settle start and the opening, counts compared
       exactly)
   * - 65
     - After a reset of the user domain, the receive buffer zeroes a VC at
       a frame boundary, and the retry receiver stops ending that VC's open
       packet in the same cycle. An error end already waiting in the
       receiver's operation queue behind another VC's operation commits
       after the zeroing, so its packet counts both at the zeroing and in
       the receiver.
     - low
     - Every operation that the receiver queues carries a one-bit count of
       the emptyings of its VC, and one queued before the zeroing is dropped
       as it leaves the queue, so nothing of it reaches the buffer. A
       dropped frame frees its rows and counts as a continuation, or its
       packet as lost when it has the first bit. A dropped error end counts
       nothing, because the receiver counts its own error ends as they
       leave the queue, and the zeroing counts the packet. The zeroing also
       drops the VC's error end and rewind still to come after a link reset.
       The same window let an end frame taken just before the zeroing out
       as a packet of its own.
     - retry_* (end frame, error end behind another VC's rewind, and error
       end of a link reset, each swept around the zeroing) and
       top_loss_tail_* (end frame swept around a user-domain reset at
       LANES 4 and 8)
   * - 66
     - A healthy lane with a constant payload (all-zero 256-byte packets)
       carries runs of 32 equal data words. At LANES 1 a damaged SOF starts
       a recovery inside the payload run that follows, so the only lane is
       taken as stuck and restarts. At LANES 4 a single damaged word on lane
       1 disconnects the other lanes one after another, and with a hot spare
       slot 1 carries 64-word runs.
     - high
     - Data words are scrambled per lane by an additive scrambler
       (x^31 + x^28 + 1) that restarts after each ALIGN run. Its mask never
       repeats from one word to the next, so a constant payload forms no run.
       IDLE and INIT words carry an alternating bit. A run of 16 equal words
       of any kind is then a stuck lane, with no recovery condition. The
       receiver restarts its scrambler after a damaged second ALIGN word and
       where a lost pair was due, so a damaged word or a burst never puts it
       out of step. A self-synchronizing scrambler was tried first and
       dropped, because a damaged ACK, FCT or IDLE word then damaged the next
       two data words of its lane and failed a frame (top_single_errors_l1
       counted CRC16_ERR 5 against 2).
     - lane unit tests (case_constant_payload with all zeros, all ones and a
       random word, longest run on the line at most 2, and
       case_second_align_damaged), top_scramble_constant_l1
       (damaged SOF before 32 zero words, worst 225 cycles, and of a first
       frame, worst 229) and top_scramble_constant_l4 (one damaged data word
       on lane 1 with four lanes, worst 199, then three lanes and a hot spare,
       worst 219), LANE_DISCONNECT 0 in both
   * - 67
     - A lane stuck on IDLE (or INIT3) is found only by the ALIGN rule, after
       ``2 * ALIGN_INTERVAL + 9`` words. At ``ALIGN_INTERVAL`` 255 the
       takeover is about 732 cycles, and it fails already at 40 for K 1 and
       K 2.
     - high
     - The alternating IDLE and INIT words make the run rule of row 66 find a
       lane stuck on them in 16 words, at every ``ALIGN_INTERVAL``.
     - lane unit tests (case_stuck_run on an IDLE word),
       top_scramble_stuck_idle_l4 (194, 225 and 215 cycles at
       ``ALIGN_INTERVAL`` 40, 128 and 255) and top_scramble_stuck_idle_l2
       (235, 200 and 238), limit 312
   * - 68
     - A lane that sticks while a recovery is already running is not found in
       time. An error on lane 0 starts a recovery, lane 1 sticks on a data
       word 17 cycles later, and the frames that follow are dropped and start
       nothing, so the takeover took about 350 to 372 cycles.
     - medium
     - The run rule of row 66 needs no recovery start, so the time to find the
       lane does not depend on what the retry layer is doing.
     - lane unit tests (case_stuck_run on a data word with no recovery
       input), the last phase of top_scramble_stuck_idle_l4 (lane 3 sticks 18
       cycles after a damaged word on lane 1, 199 cycles) and
       top_scramble_stuck_idle_l2 (the one active lane, 220 cycles)
   * - 69
     - Setup failed at the slow corner in layout (user clock, -0.311 ns).
       The APB address was decoded in the access phase into the write
       enable of every shadow register, and the input's 0.2 ns minimum
       delay, measured from the ideal edge while the flops sat 1.1 ns down
       the clock tree, made the flow put 5.5 ns of hold buffers on the path
       from ``i_apb_paddr[6]`` to ``bcast_cfg_r``.
     - high
     - The address is decoded in the setup phase into registered selects,
       and the write data is registered there as well, so the access phase
       takes its write enable and read select from flops with no wait
       state. The port delays are measured from virtual I/O clocks that
       carry a 1.0 ns source latency for the clock trees of the devices on
       the other side.
     - mgmt unit tests, top_apb_smoke_l1, gls_rtl; ``make pnr`` for timing
   * - 70
     - ``i_link_rst_n`` reached ``drops_left_r`` of the transmit buffer's
       read side through a long buffer chain (link clock +0.350 ns, the
       thinnest margin), and at clock tree synthesis ``i_user_rst_n``
       missed by 0.02 ns into ``o_bc_tx_ready`` through the gating that
       closes the port in reset.
     - high
     - Each reset input is registered once in ``ldg_top``
       (``ldg_reset_reg``), and the flop drives the domain's reset tree,
       the other-domain reset ports of the buffers, the broadcast FIFOs and
       the management crossings, and the closing of the ports. No output
       depends on a reset input through logic. The logic enters and leaves
       reset one cycle after the port, as the specification gives under
       Resets.
     - top_loss_user_reset_*, top_loss_link_reset_* and the other
       single-domain reset tests (reset cycle checks at every edge);
       ``make pnr`` for timing
   * - 71
     - A transfer offered in the cycle in which a reset input falls is
       taken by logic that is not yet in reset, and an APB access whose
       setup phase is sampled in the first cycle after the release is lost.
     - low
     - The specification gives the fate of a transfer at that edge and the
       first edge at which an APB setup phase may be sampled. The user-reset
       loss tests start their first reads one cycle later.
     - top_loss_user_reset_* (first reads after the release), reset cycle
       checks
   * - 72
     - At K 1 a lane stuck on a data word just after a SOF hides the END
       and the next SOF, so the receiver starts recovery only when the frame
       grows past ``FRAME_WORDS`` (the 65th word at ``LANES`` 2), although
       the frame limit is 32. The budget stage ``FRAME_ROWS_K + 13`` (47) is
       then longer, and the stuck-data takeover above the aim of 280.
     - medium
     - Row 66 finds a lane stuck on a data word by its run of 16 equal
       words, 19 cycles after it sticks at every K, so the stage no longer
       waits for the frame to fail. A check against the frame limit of the
       map in force was not added, because a frame taken before a switch
       that lowers the limit, and every replay of it, keeps its longer
       length.
     - top_mlane_one_active_l2 (lane 0 stuck on the word after a SOF that
       follows an ALIGN pair), lane unit tests (case_stuck_run on a data
       word)
   * - 73
     - A lane fails while a manual request of the end that sees it is
       pending. Failure handling waited for that request, the far end's
       automatic request then beat the manual one, and the far end waited
       for the accept of its own request. At ``LANES`` 4 and K 3 the first
       beat came about 338 cycles after the failure.
     - medium
     - A failure request replaces a pending manual request of its end, and
       the commit is refused. An automatic request that takes an active
       lane out and beats a manual request of the far end is committed at
       once, as against an automatic request for the same table. If the far
       end had already accepted the replaced request, the two ends can hold
       different committed sizes afterwards, while their tables agree.
     - laneset unit tests (case_fail_in_commit, failure 0 to 150 cycles
       after the request, 90-cycle bound that fails without the fix),
       lane-set model (fail-in-commit model), top_mlane_fail_in_commit_l4
       (178 to 184 cycles against the budget's aim of 280, 292 at the
       failure 0 cycles after the request without the fix)
   * - 74
     - At ``LANES`` 2 with one active lane, R's transmit map holds only the
       failed lane, so R's NACK rows sent while its link is down reach no
       lane, S replays from A and a duplicate frame of 34 rows adds about
       34 cycles to the loss-of-lock takeover.
     - low
     - While the link is down the NACK row goes on the hot spares as well,
       and the receiver takes a NACK from any lane of its receive set, as
       it takes LSET words.
     - top_mlane_one_active_l2 (B's NACK seen on lane 1, replay starts at
       B's E, no duplicate, takeover 183 cycles)
   * - 75
     - The far-end-quiet takeover was budgeted as the loss-of-lock total
       plus loss of signal with no bound on the PHY's loss-of-signal time,
       so the 312-cycle limit could not be checked for that failure.
     - low
     - The PHY interface requires ``i_phy_rx_lol`` within 64 link cycles of
       the far transmitter going quiet, which bounds that takeover in the
       takeover budget of the specification. The testbench PHY asserts it
       about one cycle after the quiet word arrives.
     - none beyond the existing quiet-lane tests, which use the
       testbench PHY and do not exercise a slow loss of signal
   * - 76
     - With the link reset registered inside the block, the double-reset
       test still took the port level as the reset that A's counters see at
       the next edge. The drop counts made in the cycle before the logic
       entered the second reset reached the counters and were cleared with
       them, but the test filed them as made after the second reset began.
       At a 40-cycle gap two DROP_RX_RESET counts were missing from its sum
       (121 against 123 lost packets).
     - low
     - Testbench fault, no change to the design. The test sums the counts
       against A's registered link reset and skips the registered tail of
       the first reset.
     - top_loss_double_reset_l4, top_loss_double_reset_40_l4,
       top_loss_double_reset_150_l4, top_loss_double_reset_400_l4
   * - 77
     - The first read after a link reset was queued at the first user
       falling edge after the port was released. Where a user rising edge
       fell between the release and that falling edge, the setup phase was
       sampled at the third user edge that saw the port high, outside the
       bin of ``cg_reset_access``. The one-cycle reset register moved the
       release phase of end B so that ``b_x_link`` was no longer hit.
     - low
     - Testbench fault, no change to the design. The test releases the port
       at a link edge where the user clock is high, so the setup phase is
       sampled at the second user edge that sees the port high, and it
       fails when the setup phase lands on any other edge.
     - top_loss_link_reset_b_l4, top_loss_bcast_link_reset_b_l1,
       top_loss_link_drops_b_l1 (``cg_reset_access.x_end_domain.b_x_link``
       hit by all three), and every other test of ``loss_link_reset`` and
       ``loss_far_reset``
   * - 78
     - A lane of end B's receive direction sticks just as B's accept of a
       manual swap leaves B (ALIGN_INTERVAL 64, trial 74 of the takeover
       sweep). B has already switched to the swap and holds every automatic
       request until A's switching ALIGN pair arrives, so its request goes
       out about 129 cycles after the failure against 26 in the takeover
       budget. It then loses to A's own request for the same failure, which
       B accepts, and the first resent beat reaches B 327 (LANES=3) and 314
       (LANES=4) link cycles after the failure, against 312.
     - medium
     - None yet. The failure policy would have to send its automatic request
       while the end waits for the far end's switch that follows a manual
       swap it has accepted, as it already does for its own pending request.
       Listed in Known issues.
     - top_mlane_takeover_l3 and top_mlane_takeover_l4 (known issue)
   * - 79
     - The takeover sweep at LANES=5 stops on the testbench's credit check
       (limit 117 rows above the rows it counted, one more than a region).
       The link model charged a cut copy of frame 54 that it saw as broken by
       its 55 words (11 rows), while the receiver dropped that copy and stored
       the 60-word replay (12 rows), so the model's count of rows received is
       one short. The receiver's limit is exactly the rows read plus the
       region.
     - low
     - Testbench fault, not yet fixed. The model must not charge a broken
       copy by its word count when a replay of that number follows.
     - top_mlane_takeover_l5 (known issue)
   * - 80
     - The recovery sweep withdrew a fault whose wait ran out after it had
       already hit a word in the channel. That word reached the port after
       the next fault was armed and was taken as the next fault's damage, so
       a recovery was measured from a word 26 cycles older than the one that
       caused it (239 link cycles at LANES=4, where the damaged frame was
       resent in 205).
     - low
     - Testbench fault, no change to the design. A fault whose wait runs out
       now waits up to 128 link cycles for a word it hit to reach the port
       and is measured as a hit if one does, so no marked word is in flight
       when the next fault is armed.
     - top_mlane_recovery_l4, top_recovery_time_l1, top_recovery_time_l4,
       top_single_errors_l1, top_bursts_l1, top_bursts_l4_s23,
       top_bursts_l4_s24
   * - 81
     - The manual join-switch sweeps aimed a switch at a row offset after the
       joining lane's ALIGN pair and landed within about five rows of it, so
       ten tries missed some offsets (12 at LANES=4, 6, 14, 17, 18 and 20 at
       LANES=8) and the sweep did not reach what it claimed to sweep.
     - low
     - Testbench fault, no change to the design. The sweeps aim with the
       delay seen most often and retry each offset until it is reached, and
       fail if an offset from 1 to 20 rows is never hit. The takeover join
       sweeps aim the same way.
     - top_mlane_join_manual_l4, top_mlane_join_manual_l8,
       top_mlane_join_manual_b_l8, top_mlane_join_takeover_l4,
       top_mlane_join_takeover_l8
   * - 82
     - A lost ALIGN pair is placed only at word P, so a burst over a pair
       that stands anywhere else is never placed. The pair of a lane-set
       switch is sent at once, anywhere in the interval. At
       ``ALIGN_INTERVAL`` 255 and ``LANES`` 4, a 2-word burst over both
       ALIGN words of a switching pair on one lane leaves that lane's
       descrambler without its load, and its data words are wrong until the
       far end's next pair, 257 rows later. The first frame after the burst
       fails its CRC-16, and so do the replays that arrive about 120 and 240
       cycles after it, so the first resent beat comes after about 390 link
       cycles against 234. The pair after a run of four ALIGN rows fails the
       same way, because it comes at word ``ALIGN_INTERVAL - 2`` (Striping
       still says that the far end numbers its words from the start of the
       run, where the receiver now numbers them from the load after it), and
       so does every pair in the two intervals after the far end shortens
       its interval. Scrambling and alternation says that the receiver stays
       in step after any burst of up to four words once a gap of P or less
       has been measured.
     - medium
     - Fixed. A switching pair carries a flag in byte 2 and keeps the
       regular pitch, the scrambler loads only at regular pairs and steps
       over switching words at both ends, so a lost switching pair leaves
       the lane's data right. Deskew keeps the flag with each mark, so a
       lane never takes a switching mark for the set's regular one.
     - top_recovery_switch_pair_l4, _l4_b, _l8, _l8_i64, mlane unit tests
   * - 83
     - The far end commits ``ALIGN_INTERVAL`` 255 at its end alone while
       this end has measured P 40, and in the first interval after the
       change a single damaged word falls on word 40 of a lane. It is a slot
       of the third kind, so the seed is loaded at word 41 with the
       missing-pair error. Word 42 after that load is an ALIGN position
       again, because no slot has come and the last gap measured (40) is
       not above P. Two positions in a row make the lane stuck, and it
       disconnects before the far end's pair arrives, where Scrambling and
       alternation says that only the lane's data words are wrong until the
       next pair. At one active lane the link goes down and the lane
       reinitializes (about 360 link cycles), against the 234-cycle target
       for a single-word error.
     - low
     - Fixed. The ALIGN interval is a field of the lane-set table agreed by
       LSET, and the receiver takes the interval of each regular pair from
       its tag, so a damaged word is placed as a lost pair only where the
       far end's pair was due.
     - top_align_lengthen_l1, _l1_p40, _l4, _l4_p40, _l8
   * - 84
     - The specification does not say where a lane's word numbering starts
       when the lane enters ACTIVE or regains lock, before any slot has
       come. A lane can enter ACTIVE about 40 cycles before the far end's
       lane does, and at ``ALIGN_INTERVAL`` 255 the far end sends its first
       pair on it up to 257 rows after that, so the pair reaches this end up
       to about 340 words after the lane entered ACTIVE. Counted from there,
       word 257 of a healthy lane has the missing-pair error, and RX_ERROR
       at lane bring-up cannot be predicted from the specification.
     - low
     - No change to the design. The specification now states that the word
       numbering and the loads run in every lane state, and that the
       missing-pair rule and the stuck-lane count start at the first good
       ALIGN word that the lane receives in ACTIVE, so a healthy lane has no
       missing-pair error before its first pair.
     - not written yet
   * - 85
     - At ``ALIGN_INTERVAL`` 64, a 2-word burst removes a map lane's pair
       before any gap has been measured since lock. The burst count of Lane
       errors and disconnection gives this pair its load at word 257, with
       the missing-pair error there. The far end's next pair comes at word
       130 and is a slot, so by the rules of Scrambling and alternation no
       load and no missing-pair error come at word 257, and RX_ERROR is one
       lower than the burst count gives. The same rule gives the deskew error
       whenever the receive set has another lane, while Deskew counts it only
       when another lane is at its mark as the lane is read, which a hot
       spare that trails a single map lane is not.
     - low
     - Superseded by the fix of rows 82 and 83. The receiver knows the
       interval from the lane-set tag, places every lost regular pair at its
       word and gives it the missing-pair error, and no load waits for word
       257.
     - top_recovery_bursts_*, lane unit tests
   * - 86
     - A lane fails at P 200 with a changing pattern of damaged words, and
       ``ERROR_WINDOW`` is no longer than ``ERROR_THRESHOLD`` cycles, so the
       threshold is never passed. The stuck-lane rule is said to find such
       a lane within 266 words when P is below 255. Each damaged word at
       word P is a slot of the third kind, so the two ALIGN positions are
       the placed lost pairs at words P + 2 and 2P + 4 counted from the
       failure, and the lane is found after about 404 words.
     - low
     - Superseded by the fix of rows 82 and 83. Every missing regular pair
       is a lane error, and two in a row are a stuck lane, found within
       2 * ``ALIGN_INTERVAL`` + 9 words whatever the failing lane carries.
     - top_align_missing_*, lane unit tests
   * - 87
     - ``LANES`` 4, lane 3 has failed for good, and a commit has left it off
       at both ends (or a hot spare has taken its place). The far end resets
       its link domain, and both ends return to the table of the reset
       LANE_CFG, which makes every lane active. Lane 3 is powered up and
       never reaches ACTIVE. A lane that has not been ACTIVE since the last
       link reset is not down for failure handling, so no automatic request
       drops it, and the link stays down, with no traffic on any VC, until
       software at one end commits a table without lane 3. One reset of the
       far end thus undoes the lane's retirement and stops the link with no
       bound. A reset of this end's own link domain does the same.
     - medium
     - After a link reset of either end, and at power-up, a lane of the
       active set that has not reached ACTIVE 2,343 link cycles after the
       first lane of its end did counts as down, so failure handling
       replaces it with a hot spare or drops it. Lanes that come up within
       that time are not dropped one by one.
     - top_mlane_retired_reset_b_l4, top_mlane_retired_reset_a_l4,
       top_mlane_retired_spare_b_l4, the same at LANES=8
       (top_mlane_retired_reset_b_l8, top_mlane_retired_reset_a_l8,
       top_mlane_retired_spare_a_l8), top_mlane_dead_power_up_l4 and _l8,
       and ``case_reset_dead_lane`` of the lane-set testbench
   * - 88
     - The user domain of one end resets two user clock cycles after a reset
       of its link domain ends. Lost packets says that the counts of the link
       reset are kept through a reset of the user domain that begins after
       it, and also that this user reset overlaps the link reset, so that
       the packets lost are not all counted. The two rules give different
       DROP_TX_RESET and DROP_RX_RESET for the same reset pair.
     - low
     - No change to the design. The specification now keeps the counts
       through a user reset whose edge E comes at the third user clock edge
       after the link reset's edge R or later, and takes one at or before the
       second edge as overlapping, where a packet is counted once at most.
     - not written yet
   * - 89
     - At ``LANES`` 1 with ``RX_FRAMES`` 16 a receive region has 1,024 rows.
       With the sink stalled, 1-byte packets fill it with 1,023 one-row
       packets on one VC, and a reset of the link domain empties them. Lost
       packets makes the counts at up to one packet per VC and link cycle
       after the reset ends, so the last comes at least 1,023 link cycles
       after it, and all come within 600 link cycles after the ports open
       only if the ports open more than 423 cycles after the reset ends,
       which the specification does not say.
     - low
     - No change to the design. The specification now bounds the last
       count of a VC at N link cycles after the ports of its buffer open,
       where N is the packets counted on that VC, at most
       ``RX_REGION_ROWS`` in the receive buffer at a link reset alone.
     - not written yet

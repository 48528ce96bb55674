Design review
=============

The plan was reviewed before design work by working concrete cases through
it: operations that meet on the same state, full queues, errors and resets
in mid-operation, and its budgets. Every fault below was shown with a
failing case, and the plan was fixed as stated. Rows R1 to R12 come from the
first review and rows C1 to C6 from a second review of the fixed plan. Rows
D1 to D9 come from a review of the landed D2D design, and D10 to D17 from
the work on the tunnel at failures and resets and on the doorbell buffer.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 30 13

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Every channel sends 1518-byte packets, so each has a partial packet
       open. With egress waiting for whole packets, the pool reached XOFF
       with no packet complete and never drained.
     - deadlock
     - Egress forwards every committed burst at once, interleaved by TDEST,
       and rows are released per burst.
     - top_rate_1518, top_rate_uniform
   * - R2
     - A replayed payload word has bit 63 set. Without a record of which
       words were control words, the stamp stage overwrote it with fresh
       fields and a valid CRC24.
     - silent corruption
     - The replay buffer stores each beat's control-word mask.
     - top_replay_payload
   * - R3
     - 64-byte packets on one slice only. One ingress port takes one packet
       per cycle, which is 59% of the link.
     - target scope
     - None in structure. The rate targets assume both slices, and the
       one-slice figure is reported.
     - top_rate_one_slice
   * - R4
     - Acknowledges are lost on the reverse path alone. The acknowledge
       timeout replays from the oldest beat, and the receiver committed about
       130 beats a second time.
     - duplication
     - REPLAY_START carries its first sequence number, and the receiver
       discards whole beats it already holds.
     - Murphi model, top_reverse_errors
   * - R5
     - A reverse lane dies while a sink is stalled. No calendar arrives, and
       the transmitter kept its last XON states and filled the pool. The same
       happens in C2C when the far FC domain is reset.
     - overflow
     - Calendar age rule: every flow-controlled channel is XOFF after
       CAL_TIMEOUT without a good round or while the own receiver is not
       aligned. In C2C a CRC4 failure, a missing or misplaced FC_SYNC and a
       reset of the receive domain force every channel XOFF at once, until
       a good round reaches the core.
     - top_reverse_stuck_stall, top_c2c_reset_domains,
       top_c2c_oob_faults, oob_fc bench (oob_sync_errors,
       oob_reset_domains)
   * - R6
     - A pool sits just below its threshold when an error stops commits. The
       transmitter keeps sending, and after the replay about 200 beats
       commit on top.
     - overflow
     - The unacknowledged beats are limited and counted in the headroom. The
       commit guard refuses a beat that does not fit and asks for a replay.
     - top_threshold_errors, top_guard_no_attempt
   * - R7
     - Eight failed attempts force a retrain on one side. The other side took
       it for a reset, flushed its replay buffer and failed AXI requests that
       had completed.
     - loss, wrong data
     - Only a changed reset epoch is a peer reset, and both sides exchange
       their next expected numbers after every bring-up.
     - top_eight_failures with tunnel traffic (no SLVERR, nothing lost; it
       fails on a transmit CRC24 around the retrain, listed in the README),
       top_reset_side, top_peer_reset_axi, top_peer_reset_midburst
   * - R8
     - C2C, a bit error in the second burst word of a packet interleaved with
       another channel. 192 bytes of an unknown channel were dropped, and the
       packet left short without the error flag.
     - undetected corruption
     - A C2C error closes every open packet with the flag, and bursts that
       do not fit the open or closed state start or close flagged packets.
     - top_c2c_errors (seeds 1 to 3)
   * - R9
     - C2C with a stalled sink. At one out-of-band bit per clock the loop was
       longer than the pool.
     - overflow
     - Two bits per FC_CLK period, and C2C thresholds from their own loop
       as built: 377 cycles with the measured out-of-band part, so 197 rows
       of headroom and POOL_THRESH.XOFF 315.
     - oob_fc bench (oob_loop, the out-of-band part measured),
       top_c2c_fc_loop, top_c2c_sink_stall
   * - R10
     - Two BurstMax visits are read in one cycle, and a doorbell arriving a
       cycle later waited behind both and the read pipeline.
     - target missed
     - The doorbell bypasses the read pipeline and is merged at the packer
       output, ahead of every burst that has not started on the link, one
       message per beat, so a message waits at most BurstMax / 8 + 1
       words.
     - tx_sched bench (tx_msg), top_msg_latency
   * - R11
     - A lane sticks. Every beat fails until the map changes, eight attempts
       ran out within half a metaframe, and a full retrain overtook the
       degrade.
     - target missed, AXI loss
     - The attempt count and both timeouts freeze while a lane is unhealthy
       or a map change is pending. Healthy lanes are never relocked by a
       degrade.
     - top_lane_stuck_mf2048, top_lane_stuck, top_lane_stuck_replay with
       tunnel traffic
   * - R12
     - One bit error turns an idle word's type bits into the skip code. The
       receiver dropped it and the lane slipped a word.
     - minor, retrain
     - A block is removed as a skip only when all 67 bits are within one
       bit of a skip block. An idle word is scrambled on the wire, so one
       error cannot bring it that close, while a skip word with one error is
       still removed.
     - lane_rx bench (lane_rx_r12, lane_rx_skip_bits), top_error_soak
   * - C1
     - A link beat sits between a burst's data and the word that closes it.
       With the commit point after any good control word, the data was
       committed before its EOP_Format was known.
     - wrong data
     - Data commits only at the next good burst or idle word. Link words
       never move the commit point.
     - parse bench (link beats between data beats), top_commit_link_word
   * - C2
     - C2C, a burst word with SOP fails CRC24 and its whole packet follows.
       The rules of R8 cannot name its channel, and the packet vanished with
       no flag.
     - undetected loss
     - Burst and idle words repeat the channel of the burst they close in
       the acknowledge field. The next packet to end on a channel named by
       a good word among the discarded words, or by the first good word
       after the error, is flagged, and two errors with no good word
       between them flag the next packet of every channel.
     - top_c2c_channel_repeat (fails on its own injection, see the README),
       top_c2c_errors, parse bench (parse_c2c_errors)
   * - C3
     - A side is reset and comes back with the same epoch it sent before,
       since it cannot remember it. The far side saw no change and kept the
       old sequence numbers.
     - loss, duplication
     - Each side echoes the far side's epoch, and a reset side adopts the
       echo plus one.
     - link_mgr bench, top_reset_side
   * - C4
     - After a peer reset the surviving completer still held requests of the
       old epoch, issued them and sent their responses to the new peer.
     - wrong data
     - Requests carry the far side's epoch. On a new epoch the unissued ones
       are dropped, and the issued ones finish with their responses
       discarded.
     - top_peer_reset_axi
   * - C5
     - The headroom was the larger of the loop and the unacknowledged limit.
       After a replay commits the whole window, the XOFF it raises still
       takes a loop to act, and the beats past the gate arrive too.
     - overflow
     - The headroom is the sum of the three terms, 318 rows per D2D pool.
     - top_threshold_errors
   * - C6
     - Packets of 64, 8 and 8 bytes with BurstShort 64 close three bursts in
       one beat, and the commit bus carried two.
     - loss
     - The commit bus carries three segments, and reassembly appends three
       bursts per beat and slice.
     - top_three_commits, tx_sched bench (tx_three_close), parse bench
   * - D1
     - One sink stalls for good. After a replay its channel took the slice
       pool past POOL_THRESH.XOFF, and the 31 other channels of the slice
       stayed at XOFF for as long as the one egress port was congested.
     - head-of-line blocking
     - The headroom is derived again as ``H + C + max(T, U + Δ)`` from the
       loop as measured, every reset threshold follows from it, and
       SHARE_LIMIT keeps share plus headroom below the slice XOFF threshold
       (:doc:`flow_control`).
     - top_fc_loop_mf2048 and top_fc_loop (loop measured and checked), pool
       bound checker in every top-level test, top_stalled_sink_replay
   * - D2
     - The headroom ``U + H + T`` counts the acknowledge path twice, and the
       larger of ``U`` and ``T`` plus ``H`` misses the beats numbered between
       the acknowledge of a replayed window and the XOFF arriving.
     - overflow or lost buffer space
     - The window bound is ``U + L - A`` beats after the threshold commit,
       whatever the errors, and the rate bound ``F + L`` applies without them.
     - top_fc_loop_mf2048, top_fc_loop, pool bound checker
   * - D3
     - The D2D loop measured about 170 cycles against the 150 that the
       thresholds used, because the stamp, lane transmitter, parser, commit
       stage and reassembly are over their latency budgets.
     - overflow (commit guard acts)
     - The budgets are replaced by the measured paths, and the thresholds use
       them rounded up.
     - top_fc_loop_mf2048, top_fc_loop
   * - D4
     - Under full load a whole row lost or repeated without a bit error, with
       no idle word in the beats after it, reached the commit point through a
       CRC24 that happened to match.
     - loss, duplication
     - Every burst and idle word folds its beat's sequence number into its
       CRC24, so the first one after a slip fails whatever the data. The
       retry receiver keeps a running count so that acknowledges keep a full
       24-bit check.
     - retry_slip, retry_slip_errors, parse bench, top_row_slip
   * - D5
     - Two packets that end in one cycle on the two egress ports counted once
       in RX_PKTS, and likewise for TX_PKTS and ERR_PKTS.
     - wrong count
     - Counters 19 to 21 add the number of ports that report the event.
     - regs bench, top_pkt_counters
   * - D6
     - METAFRAME.LENGTH 64 with 32 blocks of skew. The sync word of the next
       metaframe on the earliest lane arrives inside the hunt window of the
       latest lane, so the deskew unit can align on two different metaframes.
     - wrong data
     - A write of a length below 72 ends with PSLVERR and leaves the register
       unchanged.
     - regs bench
   * - D7
     - Mutant M02 was waived because its equivalence proof did not finish, and
       M21 and M25 survived with neither a test nor a proof.
     - test gap
     - M02, M21 and M25 are proved equivalent by k-induction over miters
       strengthened by register correspondence, and every mutant run repeats
       the proofs.
     - dv/formal/mutants/M02.sby, dv/formal/mutants/M21.sby,
       dv/formal/mutants/M25.sby
   * - D8
     - With 32 blocks of skew in both directions the acknowledge round trip
       came within two beats of the unacknowledged limit of 160.
     - throughput
     - The round trip is measured in every case that lengthens it, and the
       longest error-free one is 167 beats, with retimers four blocks late.
       RETRY.UNACK_LIMIT resets to 184, and POOL_THRESH.XOFF to 284 for the
       larger headroom of 228 rows.
     - top_ack_window, top_ack_window_map8, top_ack_window_retimer,
       top_ack_window_reverse, each also at metaframe 2048 (``_mf2048``)
   * - D9
     - The packer placed each chunk into a 48-word buffer from any of 16
       source words at any position, which built a full crossbar of 157,000
       cells in standalone synthesis.
     - area
     - Each engine's chunk is rotated once by its destination position in
       two four-way stages with one-hot selects and written into a ring of
       four beat rows by word enables. The chunk queues read one chunk per engine and cycle, so
       their data sits in register-file macros.
     - ``make synth SYN_TOP=azd_burst_pack``, tx_sched bench, top_rate_uniform,
       top_rate_64, top_three_commits
   * - D10
     - A read of the requester is cut by a reset of the far side while
       RREADY is low and the output queue of ``s_axi`` holds two beats of
       interleaved reads. The beat behind the presented one left with RRESP
       OKAY after the new far epoch was seen, so its read's SLVERR fill began
       one beat late.
     - wrong response
     - The failure takes that queued beat back and rewinds its ID's beat
       count, so the error walk answers it with SLVERR. The beat presented
       on ``s_axi`` stays, as AXI4 requires, and the specification names it
       as the last live beat.
     - axi_rsp bench (rsp_peer_reset_stall, rsp_link_fail_stall),
       top_interleave_reset
   * - D11
     - The doorbell buffer was 16 banks of 32 x 64 bits, each below the size
       from which the RAM wrapper uses a macro, and took 245,111 cells of
       flip-flops and multiplexers in the D2D top, for one 64-bit message
       per beat.
     - area
     - The doorbell buffer is its own unit, one RAM of 512 x 64 bits in
       four register-file macros written one message per cycle, with the
       depth, and so the thresholds, unchanged.
     - ``make synth SYN_TOP=azd_msg_rxbuf``, top_msg_order, top_msg_latency,
       doorbell checker
   * - D12
     - A request ended with SLVERR at a link failure while it was in the
       channel 64 transmit queue or the replay buffer was sent after the link
       returned and executed at the far memory, after its SLVERR.
     - data integrity
     - Every failure advances the requester generation carried in the tag,
       and the far completer refuses requests of any other generation. The
       generation reaches the completer in the IDLE link beat that directly
       precedes the REPLAY_START its receiver accepts, ahead of every
       replayed beat.
     - Murphi model tunnel_fence, retry bench (every forwarded beat checked
       against the far generation), cpl_stale_epoch, top_link_fail_inflight
   * - D13
     - The generation was first carried in any IDLE link beat. After a
       return, a request accepted after the failure reached the completer
       before an IDLE beat of the new generation (the beats before it lost or
       damaged, or none sent), was refused without a response, and 31
       requests stayed outstanding for good. A damaged IDLE beat also let a
       fenced request execute under the old generation.
     - hang
     - A REPLAY_START is accepted only directly behind a good IDLE link beat,
       with no numbered or damaged beat between, and the completer's
       generation changes only at that acceptance. The transmitter always
       sends the pair.
     - Murphi model tunnel_fence (liveness, and its ANY_IDLE variant shows
       both cases), top_link_fail_axi
   * - D14
     - A side whose far side alone was in FAIL gave no SLVERR, so its
       transactions waited for the link to return.
     - hang
     - FAIL reports STATE down, and in D2D a far side that reports down
       after its epoch was seen sets LINK_FAIL, which ends the tunnel
       transactions within two metaframes and 100 cycles of the far FAIL.
     - link_mgr_far_fail, axi_req_far_fail, top_far_fail_axi
   * - D15
     - A fenced request never gets a response, but the requester kept the
       reservation of every request ended with SLVERR at a link failure
       until its response came, so the response buffer room would be lost.
     - deadlock
     - Every failure releases all reservations and empties the response
       buffer, and responses whose tag is not the present one are dropped
       where they enter it.
     - axi_req_link_fail, axi_req_far_fail, rxbuf_tag_random
   * - D16
     - A request that the far completer had parsed before a link failure and
       that waited for AWREADY or ARREADY was issued after the link was up
       again, although the requester had ended it with SLVERR.
       top_link_fail_inflight seed 1 saw 6 and 5 such requests with the
       memories 15% ready.
     - data integrity
     - The completer drops every unissued request and issued write data, as
       at a peer reset, in the cycle after it takes the new generation of the
       far requester, and reads and drops the rest of a write packet already
       started.
     - cpl_gen_change, cpl_gen_change_b, top_link_fail_inflight
   * - D17
     - The far memory holds AWREADY, WREADY and ARREADY low while the
       completer presents a request, with its first W beat, of a requester
       that then enters FAIL or is reset. The requester ends the request
       with SLVERR, the link returns and the exchange completes, and when
       the memory raises its ready signals the held address is accepted and
       the beat written with its strobes. AXI4 lets the completer withdraw
       neither the address nor the beat.
     - data integrity
     - The completer presents nothing more of the old generation once the
       IDLE link beat of the new one has arrived or a peer reset has been
       seen, and sends the rest of presented writes with WSTRB zero. The
       receiver takes the new generation or epoch only in a cycle in which
       no address and no W beat with strobes of the old one waits on
       ``m_axi``, and until then refuses the REPLAY_START and asks again
       with SEQ_SYNC, which counts no attempt. The memory's AXI4 obligation
       to raise its ready signals bounds the wait.
     - Murphi model tunnel_fence (its HOLD variant shows the case),
       cpl_gen_change_hold, cpl_peer_reset_held, completer checker
       (a_old_accept, a_take_quiet), top_cpl_held_fence

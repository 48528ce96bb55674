Verification
============

The block is verified at two levels. The hardest units have testbenches of
their own, and the whole design is verified with two adapters connected back
to back through a lane PHY model. Every expected value comes from a
transaction-level reference model or an independent implementation written
from this specification, never from the RTL. Where the model and the RTL
disagree, the specification decides which is fixed.

Testbench
---------

The top-level testbench is module based, with tasks and bus-functional
models:

* a lane PHY model per direction with settable skew per lane, random and
  burst bit errors, errors aimed at a chosen word and bit, stuck lanes, loss
  of lock, bit and block slips, skip insertion and deletion at any metaframe
  position, and edits of the descrambled stream (whole rows dropped or
  repeated, framing bits 00 and 11 on a data word or on a chosen kind of
  block, unknown control forms, a flipped inversion bit, damaged
  scrambler-state words and diagnostic CRC32 errors). It can also rewrite one
  control word of the stream with its CRC24 repaired, a burst word into an
  idle word or an idle word after the second burst word of a beat into a
  third burst word, so that only the form of the beat is wrong.
  A single bit flip can also be aimed at a data word chosen by its content
  before it reaches the model, at the next burst or idle word of a lane, or
  at the next burst or idle word with the reset-calendar bit set, and a
  CRC24 bit of every burst, idle or link word with that bit can be flipped
  for as long as a test asks, with the diagnostic CRC32 kept whole;
* AXI4-Stream source and sink models per port, with random TVALID and TREADY
  gaps, random ``chan_ready`` patterns and stalled channels;
* AXI4 master and slave models with random IDs, lengths, sizes and delays,
  and a memory behind the slave, which can interleave the read data of up to
  ``+axi_interleave=N`` reads of different IDs in a random pattern;
* for the C2C build, an out-of-band pin model that runs each side's
  ``fc_clk`` at its own offset from 90 MHz with drift and a random phase,
  corrupts one bit of a round, removes FC_SYNC for a round, checks every
  round sent against the pin rules and decodes every round delivered with a
  receiver written from them;
* a doorbell source and sink, an APB master, and the reset and clock
  generators of every domain;
* the reference model and the scoreboards;
* the bound checkers of every unit and the invariant checkers below.

The reference model keeps, per direction, a queue of packets per channel, the
AXI transactions of each requester with their expected data and responses,
the doorbell messages, and the flow-control state each receiver advertises.
It predicts the bursts of every packet from the sizing rule of
:doc:`link_format`, and it predicts which transactions end with SLVERR and
which packets carry the error flag from the events the testbench injects.
Scoreboards compare what leaves each port against the model.

Invariants
----------

These are checked in every top-level test:

* per channel, the data delivered equals the data sent, in order and without
  duplication, and in C2C every packet that differs carries the error flag,
  every lost packet is followed by a flagged packet on its channel, and a
  flagged packet holds only whole words of one packet sent on its channel;
* in C2C, every channel is XOFF at the scheduler from the bound after an
  out-of-band failure until a good round, and each good round sets the
  scheduler's states within the bound of :doc:`interface`;
* no receive buffer ever exceeds its depth, and POOL_GUARD stays zero;
* after the scheduler samples ``fc_xon[c]`` low, channel ``c`` stays within
  the transmitter bound of :doc:`flow_control`;
* every AXI transaction completes exactly once, with OKAY or the response of
  the memory unless the model predicts SLVERR, and same-ID responses return
  in request order;
* per requester tag, the response words sent on channel 65 never exceed the
  response words of the requests sent on channel 64 with that tag, counted
  from the first sending of each beat;
* every doorbell is delivered once and in order;
* every egress transfer follows the TKEEP, TLAST and TUSER rules of
  :doc:`interface`, and no port accepts a transfer while its domain is in
  reset;
* ``|RD|`` stays within 96 on every lane, and every block has framing 01 or
  10 on the transmit side;
* every handshake follows its protocol, checked by bound SystemVerilog
  checkers.

Unit tests
----------

Each unit bench lives in ``dv/unit/<bench>/`` and lists its runs in
``tests.txt``.

=============  =================================================================
Bench          Checks
=============  =================================================================
lane_tx        framing, scrambler against the worked keystream, disparity
               bound, CRC32 against the worked example, metaframe lengths 64 to
               8192
lane_rx        block lock from every bit offset, unlock at 16 invalid headers in
               64 and not at 15, metaframe lock and loss, bad scrambler state
               after three mismatches and not after one corrupted state word, a
               state word four bits off the running state not loaded and one
               five bits or more off loaded, each with every state bit, loaded
               words counted as mismatches, a word one to four bits off loaded
               in bad state, the bad state compared with the model in every
               metaframe, skips added and dropped, a bit error that turns an
               idle word into the skip type code, and FRAMING events for framing
               bits 00 and 11 on every kind of block of a locked lane, none for
               a skip block damaged in its framing bits alone or before lock
deskew         random skew 0 to 32 per lane, exactly 32, both maps, alignment
               loss
lane_map_tx    both maps, beat enable pattern, lanes outside the map
crc24          CRC24 over random beats with control words at every position
               against a bit-serial model, both worked examples
parse          decode of every control form, unknown forms, CRC24 failures at
               every position, calendar and acknowledge extraction, a
               numbered beat sent after the link drops, a peer reset in each
               build, and in C2C the packets cut by the link drop and the
               flag on the next packet of every channel, and one count per
               taken beat with a word out of place
tx_sched       burst sizes for every packet length 1 to 2048 with and without
               BurstMin, the 513-byte split, DRR fairness, the XOFF bound
pack           BurstShort spacing, idle padding, three bursts closed in one
               beat, doorbell insertion at the next burst boundary
retry          retry transmitter and receiver over a lossy channel, errors in
               sequence and CRC fields, acknowledge loss alone, a commit
               stand-in whose guard refuses every beat for 12,000 cycles
               (no attempt counted and no retrain asked for), and completers
               that hold an old request for 2,000 to 6,000 cycles after each
               link event (``retry_cpl_hold``): no generation taken, no
               attempt, acknowledge timeout or retrain and only SEQ_SYNC
               requests during the hold, nothing lost afterwards
replay         the environment of the replay proof below at random, episode by
               episode, with the proof's properties as concurrent assertions
reasm          interleaved bursts of many channels, stalled channels, row
               release, three segments per beat, one channel's bursts
               forwarded one per cycle
fc             chunk order, reset-calendar loss, calendar age, thresholds and
               share limit
oob_fc         CRC4 against the worked examples, FC_SYNC loss, reset of each
               domain alone, and a receive-domain reset of 800 ps between core
               clock edges with no ``fc_rx_clk`` edge near it
link_mgr       bring-up, epoch adoption, peer reset detection, degrade with the
               freeze, retrain
regs           every register's reset value and access type, PSLVERR cases,
               every counter of both builds saturating at all ones, FRAMING
               adding up to 16 blocks in a cycle, a clearing write with 0 to 3
               events in its own cycle (also at all ones),
               W1C, an interrupt source firing in the cycle of its W1C write,
               ``irq``
proto_rxbuf    every word and end flag of one channel against the sent stream,
               with packets of two channels in up to three segments per beat,
               closes with and without words, random pops, flushes in
               mid-packet with the rest of the cut packet dropped, and the room
               rule
               of the commit guard, on buffers of 8 rows and of 6 rows
               (``proto_rxbuf_odd``, a depth that is not a power of two), and
               the channel 65 tag check (``proto_rxbuf_tag``), where packets
               of another requester epoch and their later bursts never enter
               the buffer, while tag 0 and other generations of the epoch do
axi_cpl        requests in bursts of up to 32 words, responses against a
               reference memory per direction and ID, request tag and BRESP
               and RRESP returned, random ready on every channel, and the data
               rates of 16-beat writes and reads with an always-ready memory,
               and a new far epoch in mid-traffic: no response of the old
               epoch starts after it, every issued transaction is finished on
               ``m_axi`` and every request of the new epoch is answered, and
               requests meant for an earlier epoch of the completer's side or
               sent in an earlier epoch of the far side mixed into the stream,
               none of which reaches ``m_axi``, and a new generation of the
               far requester while a stalled memory holds a write with its
               first beat and a read of the old one (``cpl_gen_change``,
               ``cpl_gen_change_hold``): the bench, standing in for the
               receiver, takes the generation only once ``cpl_quiet`` is
               high, which must stay low while the memory stalls; no request
               of the old generation is presented or accepted, and no beat
               with strobes of it written, after the change, a write whose
               data is cut by it is dropped whole, and the requests that
               follow are answered; a new far epoch with a write or a read
               held by a stalled memory (``cpl_peer_reset_held``), taken in
               the same way, and each of these with a
               memory that interleaves the read data of up to 4, 8 or 32
               reads (``+interleave=N``): every beat leaves in ``m_axi``
               order with its OFFSET, END and packet ends as the link format
               gives them
axi_rsp        the response unit of the requester against a far side that
               sends responses of up to 4 or 8 interleaved reads split into
               packets as the link format gives them: read data, RLAST and
               the per-ID order on ``s_axi``, the reservation released in
               full, and a peer reset or a link failure that cuts reads
               mid-way on several IDs, whose remaining beats must return as
               SLVERR with zero data and nothing live after them
axi_req        random transactions on ``s_axi`` against a far completer model
               that refuses requests of another epoch, reservations, and the
               SLVERR paths of a peer reset, a link failure and an own reset
=============  =================================================================

Top-level tests
---------------

Each test runs on fixed seeds, with assertions on and random backpressure on
every port unless it says otherwise. D2D tests run the D2D build and C2C
tests the C2C build. The testbench sets a metaframe of 256 blocks unless a
test or its ``+mf_len`` argument gives another length, which shortens
bring-up. The rate, soak and doorbell latency tests and the rows with the
suffix ``_mf2048`` run at the reset length of 2048 blocks, and the targets of
the requirements are judged on those runs.

=======================  ======================================  ==================================
Test                     Scenario                                Pass condition
=======================  ======================================  ==================================
top_smoke                a few packets per slice, one AXI write  all delivered
                         and read, one doorbell
top_all_channels         all 64 channels, random sizes 1 to      invariants
                         2048 bytes, random ingress
                         interleaving
top_burst_split          the 513-byte packet with BurstMax 256,  a lane monitor sees bursts of 256,
                         BurstShort 64 and BurstMin 64, then     192 and 65 bytes, then 256, 256
                         BurstMin off                            and 1
top_single_channel       one channel of back-to-back 1518-byte   90% of the capacity
                         packets
top_single_channel_64    one channel of back-to-back 64-byte     85% of one packet per cycle
                         packets
top_sink_xoff            sinks stall channels until they reach   the XOFF bound and the buffer
                         XOFF                                    depths hold
top_skew32               skew of exactly 32 blocks on one lane,  link up, invariants
                         then random skew up to 32 on all lanes
top_skip                 skip words inserted and deleted on      no error counted, invariants
                         every lane
top_random_init          random initial contents of unreset      invariants
                         state and a random legal configuration
top_reset_side           one side reset mid-traffic, then an     SLVERR and error flags as
                         access on every port in the first       predicted, new epoch
                         cycle after reset
top_peer_reset_midburst  side a reset for 10 cycles while the    traffic toward a within 20,000
                         packer of side b holds a beat inside a  cycles of the exchange, no replay
                         burst of 1000 to 3000-byte packets,     and no retrain on either side,
                         repeated up to four times until it      the first packet to end on the
                         does                                    cut channel flagged exactly when
                                                                 the cut burst did not end it
top_reset_midburst       side b sends 1000 to 3000-byte packets  traffic to a resumes, the rest of
                         on random channels; side a is reset     the burst cut at b's packer is not
                         for 10 cycles after a beat of b's       delivered, the later bursts of
                         packer that leaves 17, 5 or 28 data     each packet b had started form
                         words in its burst (seeds 1 to 3) and   exactly one flagged packet, every
                         writes CTRL 0x4, METAFRAME 256 and      packet not started arrives whole,
                         CTRL 0x5 in its first cycles after      RETRAIN 0 at a and at most 1 at b
                         reset
top_guard_refusals       every m0_axis sink of side b holds      POOL_GUARD 9 or more,
                         TREADY low while side a sends 1000 to   LINK_STATUS.ATTEMPTS of b always
                         1518-byte packets on every channel of   0, RETRAIN 0 at b, and at a 0 on
                         slice 0, with POOL_THRESH XOFF 500 and  the clean link or only after eight
                         XON 480 (+guard_case=thresh), or at     attempts of its own on the damaged
                         the reset thresholds with CAL_TIMEOUT   one, every packet delivered once,
                         65535 at side a, random traffic from b  in order and unchanged after the
                         and every calendar round from b         sinks resume
                         failing CRC24 for 12,000 cycles from
                         250 rows on (+guard_case=calendar)
top_c2c_reset_domains    each C2C reset domain alone mid-        forced XOFF and recovery, no loss
                         traffic, then an access in the first
                         cycle after each reset
top_c2c_fc_rx_short      fc_rx_rst_n of side a low for 800 ps    OOB_CRC4 1 at a, every packet
                         from 200 ps after a rising edge of      channel XOFF at a's scheduler from
                         clk, with no fc_clk or fc_rx_clk edge   the failure bound until a round
                         from that edge until 1.2 ns after the   begun after the pulse has ended,
                         assertion, traffic both ways, four      at most 128 data words of a
                         seeds                                   channel leave a's packer
                                                                 meanwhile, no loss or flag
top_rate_1518            all channels, 1518-byte packets at      no deadlock, rate reported
                         full load, some sinks stalled
top_rate_uniform         all channels, uniform 64 to 1518 bytes  92% with all sinks ready
                         at full load, with and without stalled
                         sinks
top_rate_64              all channels, 64-byte packets           85%
top_ack_window           1518-byte packets on every channel      no cycle in which a full window
                         both ways, 32 blocks of skew both       holds a transmitter, no replay;
                         ways; ``+map8`` on the 8-lane map,      the round trip of every beat
                         ``+retimer`` with skip words added up   reported; with ``+reverse`` no
                         to four blocks on every lane,           replay by side a, the window
                         ``+reverse`` with random errors on the  reported and not judged
                         lanes from b to a; each at metaframes
                         of 256 and 2048 blocks
top_fc_loop              slice 0 of side b fills with its sinks  the loop and the calendar lag
                         stalled while side a sends to that      within the figures the headroom
                         slice alone, 32 blocks of skew both     is derived from, no overflow
                         ways, at metaframes of 256 and 2048
                         blocks
top_rate_one_slice       64-byte packets on even channels only   reported, not judged
top_error_soak           1e-6 random bit errors per lane for     no corruption, loss or
                         500,000 cycles                          duplication, goodput at least 80%
                                                                 of the error-free run
top_lane_stuck           a lane sticks mid-traffic, at           traffic resumes in the 8-lane map
                         metaframes of 256 and 2048 blocks       within eight metaframes, no AXI
                                                                 loss
top_unack_limit_change   RETRY.UNACK_LIMIT written to 8 at side  no bound checker fails, the beats
                         a while at least 120 beats are          outstanding stay within the new
                         unacknowledged, CTRL.LINK_EN cleared    limit from the first cycle they
                         for 50 cycles, later raised back the    fall to it, each channel exact
                         same way, 1518-byte packets both ways
top_burst_max_change     BURST.MAX written from 32 to 24, 16,    no bound checker fails, packets
                         32 and 16 words on both sides under     that start after each change
                         2000 to 4000-byte packets on every      split by the new BurstMax, each
                         channel                                 channel exact
top_burst_short_change   BURST.SHORT raised from 8 to 17 to 32   no bound checker fails, burst
                         words with BurstMin off and back, on    words spaced by the new
                         both sides, under 1 to 300-byte         BurstShort from 2000 cycles after
                         packets on every channel and doorbells  each change, each channel and
                                                                 doorbell exact
top_lane_stuck_replay    a lane sticks while the replay of an    the 8-lane map, DEGRADE 1, no loss
                         error burst runs
top_field_errors         errors aimed at CRC24 fields and        invariants
                         sequence fields
top_lost_reset_cal       errors on control words with the        states held and recovered, no
                         reset-calendar bit set                  overflow
top_xoff_axi             every packet channel held at XOFF       every AXI transaction completes
                         while AXI reads and writes run
top_axi_random           random reads and writes both ways over  invariants, each completer memory
                         every burst type, size, length and ID,  equal to the model
                         with exclusive accesses, backpressure
                         on every AXI channel and packet
                         traffic on every channel
top_link_fail_axi        nine lanes stick each way with AXI in   SLVERR as predicted, new requests
                         flight, then recover                    never sent, tunnel works again
top_axi_read_interleave  random reads and writes both ways with  invariants, each completer memory
                         both memories interleaving read data    equal to the model, interleaved
                         of up to 2, 4, 8 or 16 reads            beats seen at both memories
top_link_fail_inflight   long writes and reads in flight when    SLVERR as predicted, a request
                         nine lanes stick each way, then the     answered SLVERR executed at most
                         lanes return                            once and ahead of later requests,
                                                                 never if it was not on the link
                                                                 before the failure, no packet
                                                                 lost, each memory equal to the
                                                                 model byte for byte
top_peer_reset_resp      a side is reset while long reads are    no hang, new reads of the same IDs
                         in flight both ways and read data is    get their own data, no response
                         taken slowly                            exceeds the words its tag reserved
top_interleave_reset     the far side is reset while its         each read open at the reset keeps
                         memory interleaves the read data of     the beats it returned and the
                         several IDs and the requester holds     beat then presented on s_axi, and
                         RREADY low from before the reset on     ends with SLVERR fill, the
                         (both sides were wrong at first: the    surviving completer finishes its
                         test wanted the presented beat          reads
                         replaced, which AXI4 forbids, and the
                         requester sent the beat queued behind
                         it with RRESP OKAY)
top_link_fail_exec       nine lanes stick each way while writes  no request answered with SLVERR
                         wait in both transmit queues and one    that was not on the link before
                         has just been sent, at a time that      the failure executes, none is
                         varies with the seed, then recover      issued after a request accepted
                                                                 after the return (so after the far
                                                                 completer took the new
                                                                 generation), each memory equal to
                                                                 the model byte for byte, doorbells
                                                                 once and in order
top_far_fail_axi         nine lanes stick into one side only,    the other side raises LINK_FAIL
                         then heal, either side                  within two metaframes and ends its
                                                                 open transactions with SLVERR, one
                                                                 beat per cycle plus 100 cycles,
                                                                 new ones SLVERR, doorbells once
                                                                 and in order, no SLVERR request
                                                                 executed that was not on the link
                                                                 before the failure, exact traffic
                                                                 after healing
top_link_fail_return     nine lanes stick each way while each    every transaction accepted after
                         completer holds requests not yet        the return answered, each memory
                         issued and both tunnel transmit queues  equal to the model byte for byte,
                         of each side hold work under packet     no fenced request issued after the
                         load, then the lanes return             exchange
top_one_way_fail         nine lanes stick into one side only,    the far side raises LINK_FAIL
                         either side, with transactions of up    within two metaframes plus 100
                         to 16 beats and BREADY and RREADY high  cycles, every transaction open at
                         from the failure on, then heal          the failure on either side ends
                                                                 within the bound of the requester
                                                                 port (reported as a figure), no
                                                                 fenced request executed after the
                                                                 exchange or when not on the link
                                                                 before the failure, exact traffic
                                                                 after healing
top_epoch_wrap           one side reset eight times with tunnel  epochs 1 to 7, 0 and 1 in
                         traffic both ways and retrained once    LINK_STATUS of both sides, the
                         on request, a read of its first epoch   retrain keeps the epoch, the new
                         held at the far memory throughout,      read returns its own data, eight
                         then a read of the same ID in the       peer resets counted
                         wrapped epoch
top_link_fail_random     random tunnel traffic, packets and      both sides raise LINK_FAIL, every
                         doorbells with three failures at        transaction ends once as the model
                         random times, both ways or into one     allows, OKAY data and each memory
                         side, four seeds                        exact, no fenced request issued
                                                                 after the exchange or when not on
                                                                 the link before the failure
top_fence_link_damage    requests wait in both channel 64        no fenced request executed after
                         transmit queues when the lanes stick    the exchange, every request
                         both ways, and at the return every      accepted after the return
                         IDLE link word up to the first          answered, each memory exact
                         REPLAY_START is damaged (+damage=1),
                         or the IDLE words and the first
                         REPLAY_START while new requests are
                         accepted (+damage=2)
top_cpl_held_fence       side b's memory holds every ready low   side b's receiver completes the
                         while it presents the first of six      exchange only after the memory
                         requests of side a, side a enters FAIL  accepted the held requests, no
                         for 300 cycles (or its core is reset    address and no W beat with strobes
                         with +core_reset), and the memory       of side a's old requests accepted
                         raises its ready signals 500 cycles     after it, no retrain, no
                         (+hold=N) after the link is up again    acknowledge timeout and ATTEMPTS 0
                                                                 during the hold, exact tunnel
                                                                 traffic afterwards
top_cpl_held_fail        the far memory holds AWREADY, WREADY    all six end with SLVERR, the memory
                         and ARREADY low while six requests of   takes none of them and no byte of
                         1 to 4 beats wait at its completer,     them after the exchange, each
                         the first presented on m_axi; 200       executes at most once, AXI4
                         cycles later nine lanes into the        stability holds on m_axi, new
                         requester side stick, 300 cycles after  requests are exact. The exchange
                         its LINK_FAIL they return, and the      has completed by the far side's
                         memory takes requests 500 cycles after  first acknowledge past the first
                         the exchange (or 4000 cycles after      replayed beat
                         both sides are up, or 20000 after the
                         return, if it has not completed), six
                         seeds
top_cpl_held_reset       as top_cpl_held_fail, with the          as top_cpl_held_fail, without the 
                         requester side's core reset for 300     SLVERR responses, which the reset
                         cycles in place of the failure, two     removes
                         seeds
top_msg_order            doorbells both ways, random             every message once and in order
                         ``db_rx_ready``, channel 66 at XOFF
top_axi_rate_write       16-beat full-width INCR writes, packet  90% of one W beat per cycle
                         channels idle, memory always ready
top_axi_rate_read        16-beat full-width INCR reads, packet   90% of one R beat per cycle
                         channels idle, memory always ready
top_axi_rate_loaded      writes one way and reads the other      reported, not judged
                         beside full packet load
top_replay_payload       payload words with bit 63 set, errors   invariants
                         forcing replays
top_reverse_errors       errors on the reverse direction only,   no duplicate
                         forcing acknowledge-timeout replays
top_reverse_stuck_stall  a lane of b to a sticks while every     side a holds every channel but 65
                         sink of slice 0 at side b is stalled    at XOFF once no good calendar
                         and its pool is still below             round has arrived for CAL_TIMEOUT
                         POOL_THRESH.XOFF                        cycles, never at XON where the
                                                                 calendar gives XOFF, 65 always at
                                                                 XON, the 8-lane map, no overflow,
                                                                 no loss
top_threshold_errors     a stalled sink holds a pool near its    no overflow, POOL_GUARD zero
                         threshold while error bursts hit
top_guard_no_attempt     POOL_THRESH 500 and 480 at side a,      POOL_GUARD counts, LINK_STATUS.
                         every ``m0_axis`` sink stalled, side b  ATTEMPTS 0 on both sides, no
                         sending 1000 to 1518-byte packets on    retrain and no acknowledge
                         slice 0 for 15,000 cycles               timeout, then nothing lost
top_eight_failures       every payload word of one direction     RETRAIN 1 and at least eight
                         damaged until eight attempts force a    replays, the 8-lane map after the
                         retrain with AXI in flight, then a      retrain, no SLVERR, nothing lost
                         lane sticks during the retrain
top_c2c_errors           C2C errors in burst words, CRC fields   every differing packet flagged,
                         and data, both directions, three seeds  every lost packet followed by a
                                                                 flagged one
top_c2c_sink_stall       C2C with four sinks stalled, then       no overflow, pool peak reported
                         every sink of one side
top_msg_latency          doorbells under BurstMax load on every  latency within budget
                         channel
top_three_commits        packets of 64, 8 and 8 bytes with       invariants
                         BurstShort 64 on many channels
top_commit_link_word     RETRY.UNACK_LIMIT 32 at side a, so      every flip seen where it was
                         runs of IDLE link beats fall inside     aimed, CRC24, SEQ_GAP, CRC32 and
                         bursts; a bit flipped in a data word    REPLAY equal to the flips, no
                         just before such a run, or in the       retrain, no loss or damaged byte
                         CRC24 field of the word that closes
                         the burst after it
top_lost_reset_cal_hold  the reset-calendar bit of a burst or    side a never at XON where the
                         idle word from side b flipped while     calendar from b gives XOFF, no
                         stalled sinks at side b give the        forced XOFF, CRC24, CRC32 and
                         calendar XOFF entries in several        REPLAY equal to the flips, no loss
                         chunks
top_c2c_channel_repeat   a payload error in channel 5's burst,   channel 5's packet flagged,
                         so the word that closes it and opens    channel 7's packet lost and its
                         channel 7's single-burst packet fails   next packet flagged
top_peer_reset_axi       a side is reset with requests issued    SLVERR as predicted, no stale
                         and not yet issued at the far           response
                         completer
top_c2c_smoke            a few packets per slice each way in     all delivered, no flag and no
                         the C2C build                           out-of-band failure
top_c2c_rate_uniform     all channels, uniform 64 to 1518 bytes  92% of the 8-lane capacity
top_c2c_rate_64          all channels, 64-byte packets           85% of the 8-lane capacity
top_c2c_oob_faults       CRC4 errors, FC_SYNC removed for a      XOFF held until a good round, no
                         round and the far ``fc_clk`` domain     overflow, no loss
                         reset, with sinks stalled
top_c2c_framing_count    as top_framing_count, without the       as top_framing_count, lost packets
                         degrade                                 followed by flagged ones
top_c2c_place_count      the beat faults of top_place_count and  UNKNOWN 1 per fault, CRC24 and
                         top_place_at_end, twice each way        FRAMING zero, every packet that
                                                                 differs flagged, lost packets
                                                                 followed by flagged ones
top_c2c_fc_rx_pulse      ``fc_rx_rst_n`` low for 800 ps from     OOB_CRC4 1, every channel XOFF
                         200 ps after a core clock edge with no  until a good round that started
                         ``fc_rx_clk`` edge near it, twice on    after the reset reaches the core,
                         each side                               then that round's states
top_c2c_lane_fail        a lane sticks mid-traffic and later     LINK_FAIL, its interrupt and
                         recovers                                counters, lost packets followed
                                                                 by flagged ones
top_block_slip           a lane drops 1 to 66 bits, a lane of    block or metaframe lock lost and
                         the other direction drops a whole       regained and DEGRADE 1 for the
                         block, then a lane of the 8-lane map    drops, no lock loss, degrade or
                         repeats a whole block                   retrain for the repeat, a replay,
                                                                 no loss
top_skip_retimer         skip words inserted at every metaframe  no error counter counts, no
                         position and deleted, one lane losing   replay, SKIP_DROP counts
                         a skip as another gains one in the
                         same metaframe, both directions
top_framing_errors       phases of framing bits 00 and 11,       FRAMING, UNKNOWN and CRC24 each
                         reserved EOP_Format with a good CRC24,  equal to the blocks injected, a
                         and the inversion bit flipped on data   replay per phase, CRC32 as
                         and control words                       predicted
top_framing_count_all    framing bits 00 or 11 on one sync,      FRAMING rises by one per damaged
                         scrambler-state, diagnostic or payload  block, so by two for two lanes
                         block of one lane of the receive map,   damaged in one row, no lock loss,
                         both values, both directions, then the  degrade or
                         same kinds on two lanes in one row,     retrain, no loss
                         and in D2D on every kind of block of
                         the block-locked lanes outside the
                         8-lane map after a degrade, in both
                         builds
top_beat_error_count     a control word rewritten with a         exactly one receive error counter
                         matching CRC24: in C2C a burst word     rises by one per event, in D2D a
                         made an idle word, so its data follows  replay and no loss or duplicate, in
                         an idle word, and in both builds an     C2C every differing packet flagged
                         idle word after the second burst word
                         of a beat made a third burst word
top_framing_count        framing bits 00 or 11 on sync,          FRAMING equal to the blocks
                         scrambler-state, diagnostic and         damaged on the receiving side and
                         payload words of one lane and of up to  zero on the other, none for the
                         16 lanes in one row, on a skip word,    skip word, no lock lost
                         and after a degrade on lanes outside
                         the 8-lane map
top_place_count          a word of a beat turned into another    UNKNOWN 1 per fault, CRC24,
                         kind with a matching CRC24: an idle     FRAMING and SEQ_GAP zero, a
                         word after the second burst word into   replay, no retrain, no loss
                         a burst word, a burst word followed by
                         data into an idle word, twice each way
top_place_at_end         a burst word that ends its beat, with   as top_place_count
                         data at the start of the next, turned
                         into an idle word, twice each way
top_scrambler_bad        two damaged scrambler-state words then  no flag after two, SCRAM_BAD 1,
                         a good one, then three in a row         DEGRADE 1 and a healthy lane
                                                                 after three
top_scrambler_far        one scrambler-state word 4, 5, then 6   CRC24 and a replay at 5 bits or
                         to 58 bits off the running state, a     more and none at 4, CRC32 1 each,
                         lane at random each time, at least      no SCRAM_BAD, degrade, retrain or
                         four metaframes apart                   loss
top_crc32_errors         diagnostic CRC32 errors on one lane     CRC32 equal to the words injected,
                         per metaframe, then on every lane of a  health and map unchanged, no
                         row                                     replay
top_phy_lock_drop        ``phy_rx_lock`` low for 64 to 1064      PHY_LOCK_LOSS 1, DEGRADE 1, the
                         cycles on one lane, each direction      lane relocks, no loss
top_second_lane_fail     a lane of the 8-lane map sticks after   RETRAIN 1 into another 8-lane map,
                         a degrade, then only seven lanes stay   then LINK_FAIL, then link up and
                         healthy, then all are repaired          no loss
top_widen_after_repair   a stuck lane repaired, then             no widening before the request,
                         CTRL.RETRAIN written                    16 lanes both ways after it,
                                                                 no loss
top_retrain_skew32       skew of exactly 32 blocks on one lane   link up on 16 lanes after each
                         per direction, two requested retrains,  retrain, no loss
                         the skew moved to another lane during
                         the second
top_row_slip             a whole row dropped or repeated on      a replay for every slip, no lane
                         every lane without a bit error, the     error counted, no loss or
                         metaframe made whole by a later row     duplicate
top_stalled_sink_replay  one sink channel stalled for the whole  the other 31 channels of its slice
                         test, error bursts both ways, every     at 80% or more of the per-channel
                         other channel loaded                    rate of the other slice,
                                                                 POOL_GUARD zero, no overflow
top_fault_mix            every fault above at random times and   invariants, counters of the
                         lanes under random traffic, 8 seeds     injected kinds count, seeds,
                                                                 fault counts and bytes printed
top_seq_gap              a payload row replaced by the next row  SEQ_GAP equal to the gaps, one
                         on every lane of one direction, twice   replay each, CRC24, CRC32,
                         each way, where each of the three rows  ACK_TIMEOUT and CAL_TIMEOUT zero,
                         ends in a burst or idle word            no loss
top_reverse_stall        every word of one direction damaged in  CAL_TIMEOUT one per stall,
                         a CRC24 bit for 400 cycles, twice b to  ACK_TIMEOUT 1 at a for the long
                         a and once a to b, then for 1,600       stall and 0 otherwise, no loss
                         cycles b to a, with the acknowledge
                         timer of the stalled direction's
                         transmitter off
top_align_loss           a lane skewed by 48 blocks, past the    ALIGN_LOSS 1, RETRAIN 2, 16 lanes
                         hunt window, during a requested         after the skew is removed, no
                         retrain, then the skew removed          loss
top_counter_clear        RX_PKTS cleared while egress is held    each count equals the packet ends
                         so that one or two packet ends fall in  from the write's cycle on
                         the write's cycle, then RX_PKTS and
                         TX_PKTS cleared under random traffic
top_soak                 ``make soak``: 500,000 cycles at 1e-6   no corruption, loss or
                         per bit per lane with error bursts and  duplication, goodput at least 80%
                         retimers adding and dropping skips      of the error-free window
=======================  ======================================  ==================================

Every fault test runs AXI writes, reads and doorbells through the tunnel
both ways when it is given ``+tunnel``. Every fault test reads the counter
and INT_STATUS bit of each receive error and link event it injects over APB
and compares them with what it injected.
The count must be exact where one injection gives one event in one cycle,
and at least one where the fault can cascade. Each test ends by checking
that a write clears every counter and that INT_STATUS clears by W1C. Counters
19 to 21 are compared with the packet ends seen at the stream ports, which
are in turn compared with the packet counts of the reference model.
Saturation at all ones cannot be reached from the ports in simulation and is
left to the ``regs`` unit bench. A clearing write with events in its own cycle
is judged at the top level on the packet counters, whose events the testbench
sees at the stream ports.

In ``top_seq_gap`` the PHY model replaces a row by the row after it only when
the row before, the row itself and the row after each end in a burst or idle
word. The copy then passes bits 23:8 of its CRC24 and fails its sequence fold
alone, and the repeated row is in order again, so exactly one beat is off the
receiver's count. In ``top_reverse_stall`` the damaged bit is bit 16 of every
scrambled word, inside the CRC24 remainder that the parser checks, so no
calendar word or acknowledge of the stalled direction passes.

The PHY model edits the retimed stream of each lane by metaframe position. It
follows each lane's scrambler state, so it can drop, repeat or change a
descrambled word and send the result scrambled with the keystream of the slot
it lands in, and it recomputes the diagnostic CRC32 of an edited metaframe
when the edit is not meant to be a bit error. The self-test
``selftest_phy_edits`` checks each edit against the receive lane monitor.
Edits are applied ahead of the stuck-lane and loss-of-lock impairments, so
the model follows each edited unknown form to the receiver's pins. In
``top_fault_mix`` UNKNOWN must count when an unknown form arrived intact on a
lane of the receive map while the receiver was up, judged from the receiver's
own diagnostic fields at arrival and two metaframes later. A lane outside the
map is ignored by the receiver, as :doc:`link_format` requires.

Cover points
------------

The coverage run requires each of these to be hit:

* a control word at every beat position, and two burst words in one beat;
* three bursts closed in one beat, and a segment of zero words;
* every EOP_Format valid-byte count, and a received EOP with error;
* every link type received, and a stale REPLAY_START;
* a replay that starts mid-burst, and a replay with the window full;
* the sequence number wrapping, and the epoch wrapping from 7 to 0;
* every calendar chunk lost once, and the calendar age forcing XOFF;
* each pool at XOFF, the share limit acting, and XON after XOFF;
* skew of 0 and of 32 blocks, and a skip added and dropped on each lane;
* a degrade of each direction, a degrade during a replay, and a retrain
  during a degrade;
* an AXI read of 256 beats, a request waiting for its reservation, and 32
  transactions outstanding;
* a doorbell waiting behind a BurstMax burst;
* every counter counting and saturating, and every interrupt source firing;
* in C2C, each rule of the error recovery acting once.

Every bench of ``make test`` is built with Verilator line, branch and user
coverage, and each run writes its own data file next to its log in
``build/test``. ``make coverage`` merges the files of every listed run with
``verilator_coverage`` and reports line and branch coverage of every file
under ``rtl/`` and in total, so it must follow ``make test``. A run that left
no data is named, and a bench without data fails the target. The testbench
and the bound checkers are not measured. Every exclusion is kept in
``dv/coverage.vlt`` with its reason.

The cover points are cover properties and covergroup bins of
``azd_tb_cover``, which is bound into the top-level testbench and watches the
transmitted link beats, the lane PHY models, the transmit lane monitors, the
AXI requester ports and the APB reads of each side. Verilator gives a cover
property inside a generate loop one point for all iterations, so every point
per beat position, EOP_Format count, pool, lane, link type, degrade
direction, counter and interrupt source is a bin of its own. The counter and
link type bins are named after the counter and the type, and the other bins
are numbered from 0. Counts are read
from the merged data, because ``get_coverage()`` returns 0 in Verilator. A
counter counts when an APB read returns it nonzero, and an interrupt source
fires when a read of INT_STATUS returns its bit set. The run fails when line
or branch coverage in total is below 90% or a cover point is never hit,
unless ``dv/coverage_known.txt`` lists that point with the reason no test
hits it yet. A listed point that does not exist fails the run too.

Points that are decided inside the design are covered from what the
testbench sees:

* a stale REPLAY_START is a REPLAY_START that echoes a request id the far
  receiver sent before its latest SEQ_SYNC (``c_stale_replay_start``);
* a calendar chunk is lost when a control word is flagged bad on the checked
  beat bus while the receiver's chunk count is known (``cg_chunk_lost``, one
  bin per chunk);
* the calendar age forcing XOFF is the CAL_TIMEOUT bin of ``cg_counting``;
* the share limit acts when one packet channel of a slice stays XOFF at the
  far scheduler while another channel of the same slice is XON for 400
  cycles, longer than a calendar round in either build (``c_share_limit``),
  since the pool limits and the calendar age act on every channel of a slice
  alike;
* a request waits for its reservation when AWVALID, or ARVALID with no write
  open, is refused with fewer than 32 transactions outstanding
  (``c_reservation_wait``). A full table of 64 transactions refuses it the
  same way, which needs one transaction to stay open while 63 younger ones
  complete;
* counter saturation is ``cg_saturated`` of the ``regs`` bench, one bin per
  counter, hit when a counter reads all ones. The coverage report judges the
  cover groups of unit benches with those of the top level.

The C2C error recovery rules have no cover item. Which rule flags a packet is
decided inside the parser, several rules can flag the same packet, and at the
ports every rule shows as a flagged packet, which the C2C scoreboard checks
in every C2C error test.

Verilator evaluates the constant functions of the CRC units
(``azd_crc24_beat``, ``azd_crc32_64``) only at elaboration, where they build
the xor masks of localparams, so their lines are excluded in
``dv/coverage.vlt``. ``azd_crc32_64`` is then left with continuous
assignments only, which line coverage does not instrument. A file of
``rtl/`` without line points must be named with its reason in
``dv/coverage.vlt``, or ``make coverage`` fails.

Targets
-------

==========================================  ============  =====================
Figure                                      Target        Run
==========================================  ============  =====================
uniform 64 to 1518 bytes, all channels      92%           top_rate_uniform
64-byte packets, all channels               85%           top_rate_64
64-byte packets, one slice                  reported      top_rate_one_slice
one channel of 1518-byte packets            90%           top_single_channel
one channel of 64-byte packets              85% of one    top_single_channel_64
                                            packet per
                                            cycle
tunnel writes, 16-beat INCR, channels idle  90% of one W  top_axi_rate_write
                                            beat per
                                            cycle
tunnel reads, 16-beat INCR, channels idle   90% of one R  top_axi_rate_read
                                            beat per
                                            cycle
doorbell wait behind full BurstMax load     BurstMax / 8  top_msg_latency,
                                            + 1 words     tx_sched bench
                                                          (tx_msg)
goodput at 1e-6 errors per bit per lane     80%           top_error_soak
goodput at 1e-6 errors per bit per lane     80%           top_error_soak,
                                                          top_soak
other channels of a slice with a stalled    80%           top_stalled_sink_replay
sink, against the other slice
stuck lane to traffic resumed               8 metaframes  top_lane_stuck_mf2048
line and branch coverage                    90%           coverage
==========================================  ============  =====================

Throughput is measured as data bytes delivered per cycle over a window after
the link is up, divided by the post-64b/67b capacity of the active lanes. The
one-slice figure is bounded at 59% by the single ingress port and is reported
without a pass condition.

Models and proofs
-----------------

A Murphi model of the retry and acknowledge messages over a lossy link runs
with ``make model``. Its scope and findings are in :doc:`retry`.

``make formal`` runs the SymbiYosys proofs below, two at a time, and prints
one line per proof with its engine, its depth or ``unbounded``, its result and
its time. It fails on a proof that fails, ends undecided or runs past 420 s.
The replay and row pool proofs read the shipped RTL with
``dv/formal/include/azd_defs.vh``, which is ``rtl/include/azd_defs.vh`` with
a beat of 4 words (a 2-bit word position), a 4-bit sequence number, a replay
buffer of 16 beats and a pool of 8 rows. The list proof reads
``dv/formal/lists_include/azd_defs.vh``, which has the same changes except
for a pool of 2 rows, and also 2 channels per slice (a 1-bit TDEST). The
target fails if either file differs from the shipped one in any other
line.

Replay environment
~~~~~~~~~~~~~~~~~~

The environment joins ``azd_retry_tx`` of one side to ``azd_retry_rx`` of the
other. Everything around them is a stand-in written from :doc:`retry` and
:doc:`link_format`, and every choice below is free in the proof.

==================  ==========================================================
Part                Stand-in
==================  ==========================================================
packer              beats of data words and burst or idle words in any mix,
                    with at most 3 data words in a row, offered on every beat
                    enable that the transmitter does not hold
forward link        an ordered queue of two beats with any delay. A beat can
                    be lost whole, but never two in a row outside a freeze.
                    Any word can be flagged bad, and any data word can be
                    altered.
CRC24 and fold      a burst or idle word fails when the receiver's
                    accumulation differs from the transmitter's: after an
                    altered data word, or after a lost beat that held data
                    words or followed pending data, or a REPLAY_START lost
                    or damaged in every word after pending data. Its fold is
                    the number of its beat.
parser              one register stage, fields taken as the checked beat bus
                    of :doc:`microarchitecture` defines them
commit stage        a latency of one cycle in the proofs (the shortest, so
                    that the depth holds the most recovery) and three in
                    the bench, then the rules that the retry
                    chapter assumes: rolls back once on an abort while
                    running, on a bad word, and at any beat for the commit
                    guard, commits at each good burst or idle word, and
                    resumes only on ``rr_resume``, skipping the words below
                    ``rr_first``
reverse direction   the receiver's requests and its ``rr_ack_seq`` in an
                    ordered queue of two messages, each delayed or lost
link manager        link up from the cycle after reset. In the ``halts``
                    proof a retrain can drop the link for one or more cycles
                    at any time, which empties both queues, and a freeze can
                    stop both retry units at any time. There is no peer
                    reset.
registers           RETRY_TIMEOUT 0 to 63, ACK_TIMEOUT 0 to 127 and
                    UNACK_LIMIT 0 to 15, chosen in reset
==================  ==========================================================

Once the link turns calm it loses nothing more, every beat enable is taken and
both queues deliver in the next cycle. Both accumulations restart at link-up,
as :doc:`link_format` requires.

Every data word carries zero except two tracked words, marked 1 and 2, which
the packer places at any two points of the stream. Because the retry units
pass data words through without looking at them, two words at free positions
stand for any two words sent (the data-independence argument of Wolper), so
the properties below cover every word.

==================  ==========================================================
Property            Statement
==================  ==========================================================
a_once_one,         each tracked word is committed at most once
a_once_two
a_order             the second tracked word is never committed before the
                    first, so no word is lost ahead of a later one and words
                    are committed in order
a_resume_point      a beat with ``rr_resume`` starts at the commit point
a_consecutive       the commit stage receives consecutive numbers from a
                    resume
a_no_link_word      no link word reaches the commit stage
a_progress          with a calm link from reset, RETRY_TIMEOUT of 24 or more
                    and ACK_TIMEOUT off, the first tracked word is committed
                    within 11 cycles of leaving the packer
==================  ==========================================================

The properties sit in ``dv/formal/azd_replay_chk.sv`` both as the immediate
assertions that SymbiYosys takes and as concurrent assertions, which the
``replay`` bench runs in Verilator. There the environment runs 200 to 1000
episodes per test with random losses, retrains and freezes up to a random
calm point, and a_progress holds the word to 250 cycles after the calm
point (the longest wait seen is about 90 cycles). Timers are random, and an
episode in which either unit raises a retrain request is left out of the
progress check, because no link manager answers it. Test
``replay_env_spec`` keeps the timers within the rules of :doc:`retry`
(RETRY_TIMEOUT 40 to 63, ACK_TIMEOUT above it) and fails on any retrain
request.

``replay/safety`` holds the first six properties with no retrain or freeze,
and ``replay/halts`` holds them with both. ``replay/cover`` reaches each
tracked word committed, and the second after a rollback and a replay (step
18), so the safety depth spans one full recovery. With the skip of the
words below ``rr_first`` removed from the commit stand-in, ``replay/safety``
fails at step 23 with a tracked word committed twice. The same recovery
around a retrain or a freeze, with the first word in flight, first
completes at step 30 (task ``cover_halts``, 4 minutes, outside the target),
so at the depth of ``replay/halts`` a retrain or freeze is checked only when
it comes early. The progress bound is tight for the depth, since a bound of
10 fails at step 38. It holds for traces of 40 cycles from reset, not for a
link that has run longer.

Every replay result is bounded, because no unbounded attempt has closed.
abc pdr ran on the safety properties for 23 minutes at a 2-word beat, and
task ``safety_pdr`` for 15 minutes at the 4-word beat of the proofs (frame
17), both without a result. At the smallest widths that the environment
allows (a 2-word beat, a 3-bit sequence number and a replay buffer of 8
beats, set by hand in the include) abc pdr was stopped after 20 minutes of
wall-clock time, about 4 minutes of it on a processor, at frame 17 without a
result. Task ``safety_kind``, a k-induction of depth 12 without
strengthening, passes its base case and fails its induction step on
``a_once_one`` within a minute, from a state that 12 cycles of the
properties do not exclude. A k-induction would need invariants that tie the tracked words in the replay
buffer, the transmitter's FIFO, the forward queue and the commit stand-in to
the sequence numbers they carry, and those numbers to the transmitter's
``rt_ack`` and ``rt_ns``, the receiver's ``rr_exp`` and the commit point.
None is written yet.

Commit guard
~~~~~~~~~~~~

``dv/formal/azd_commit_room_fv.sv`` drives ``azd_rx_commit`` (D2D build, full
widths) from free inputs and proves the rule of :doc:`flow_control` for the
slice pools: a segment of words for a packet channel reaches the commit bus
only if its slice pool (bit 0 of the channel) had room in the previous
cycle. It also proves that ``cm_guard`` comes only with ``cm_rollback``. For
the bit-level engine the unit's x constants are made free values and its
unreset registers, including the memory, start at zero. Without the second
step abc pdr did not finish within 10 minutes. The AXI request and doorbell
buffers (``pb_room``) are not covered. The concurrent forms are ``a_room``
and ``a_guard_is_rollback`` of the unit's bound checker.

Row pool
~~~~~~~~

``dv/formal/azd_rowpool_fv.sv`` drives ``azd_rx_rowpool`` and its two
release queues at a pool of eight rows (a 3-bit row number) from a stand-in
client. The client allocates an available row together with one to seven
segments, adds segments only to a row it owns, and releases only segments
that are there, one or two per cycle, as the reassembly unit does. A row is
owned from its allocation until the pool releases it. The proof shows that
no owned row is given out or waits at the head of a release queue, that the
rows never given out, the rows in the two queues and the owned rows add up
to eight, so that no row is lost, and that the used count equals the number
of owned rows. It is a k-induction of depth 2, strengthened by assertions
that an owned row's reference count is the client's count plus its
decrements in flight, that a row not owned has no count, and that the free
rows are distinct and not owned. Task ``cover`` reaches all eight rows owned
at once and a row given out again after a release. With the fault of mutant
M14 in the pool, a bounded run from reset fails ``a_none_lost`` at step 6.

Reassembly lists
~~~~~~~~~~~~~~~~

``dv/formal/azd_rx_lists_fv.sv`` drives ``azd_rx_lists`` from free inputs at
2 channels and a pool of 2 rows, so that the lists share 8 entries (a row
and a slot each). On each beat up to three append ports add entries to any
channels, closes and ready bits are free, and a burst is taken from ``bf``
whenever one is offered. The stand-in for the reassembly unit appends only
entries that are on no list, each once per beat. An entry that has been
popped and not yet taken at ``bf`` can be appended again, which the
reassembly unit never does, so the proof covers more than the unit can
produce. The harness keeps a reference of the lists: each entry on a list
has its channel and its place counted from the head, and each channel its
length. A pop in ``e1`` takes an entry off its list, and the bursts popped
and not yet taken are kept in order.

==================  ==========================================================
Property            Statement
==================  ==========================================================
a_pop_pushed        every entry that a pop takes was appended to that
                    channel, is still on its list and is its oldest
a_out_valid,        every burst offered at ``bf`` is the oldest popped and
a_out_close,        not yet taken, with its channel, close flag and row
a_out_ch,
a_out_row
count, head, tail   the count of each list equals the number of entries
                    appended to the channel and not yet popped. The head
                    that the next pop of the channel reads (``ls_e2_next``
                    while a pop of the channel is in ``e2``) and the tail
                    are its first and last entry, so no entry is lost
link                the link of every entry but the last of a list, read
                    from the bank that the live-value table names, is the
                    next entry of the same list, so an entry is on at most
                    one list and at most once
==================  ==========================================================

The proof is a k-induction of depth 1, strengthened by assertions that the
places of the entries of a list are distinct and below its length, that a
pop in ``e1`` that is not a close job finds its list non-empty, that the
burst queue leaves room for the pops in flight, and that ``e2`` and the
queue entries hold the bursts of the reference. The bound of 8 entries on a
list is assumed as well as implied by the append rule, so that the induction
does not have to count entries. Task ``cover`` reaches three appends to one
channel in one beat, back-to-back pops of one channel, a full burst queue, a
close job taken at ``bf``, a list that holds all 8 entries and an entry
appended again after it left. With the head update of ``e2`` changed to the
popped entry (``ls_e2_id``) in a copy, the induction fails on the head
assertion.

The same rules run at full size in ``azd_rx_lists_chk``, bound to every
instance in the ``reasm`` bench and both top-level benches. The checker
keeps its own reference of the lists and checks ``a_pop_pushed``,
``a_count``, ``a_head``, ``a_tail``, ``a_out_valid`` and ``a_out_entry`` as
concurrent assertions. It checks a link where it is written
(``a_link``: the predecessor is the last entry of the channel or an entry
appended by a lower port in the same beat) and where it is read (through
``a_head``). It also checks the append rule that the proof assumes
(``a_append_free``, ``a_append_distinct``). With the fault above in a
copy, ``a_head`` fails in ``reasm_mix``.

On the loaded machine the same induction did not finish in 4 minutes at 4
rows (16 entries) and 2 channels, nor in 10 minutes at 2 rows and 4
channels. At 8 rows and 4 channels a bounded run from reset took more than
two minutes for its third cycle, so a bounded proof at that size does not
fit the target either. The lists at their shipped size (2048 entries, 32
channels) are checked only by the checker in simulation.

Results
~~~~~~~

Times are wall-clock times of one ``make formal`` run, two proofs at a
time, on a shared machine with a load of about 38 on 8 cores, beside a
top-level bench compile of two jobs. The whole run took 12 minutes 42
seconds of wall-clock time and 6 minutes 5 seconds of processor time in its
own processes. The list proof alone, at a similar load and with nothing else
of its own running, took 146 s.

=================  ================  ===============  ========  ======
Proof              Engine            Depth            Result    Time
=================  ================  ===============  ========  ======
replay/safety      smtbmc bitwuzla   25 cycles        pass      332 s
replay/halts       smtbmc bitwuzla   24 cycles        pass      162 s
replay/cover       smtbmc bitwuzla   24 cycles        pass      302 s
replay/progress    smtbmc bitwuzla   40 cycles        pass      144 s
guard/prove        abc pdr           unbounded        pass      93 s
guard/cover        smtbmc bitwuzla   12 cycles        pass      40 s
rowpool/prove      smtbmc bitwuzla   unbounded (k=2)  pass      107 s
rowpool/cover      smtbmc bitwuzla   24 cycles        pass      14 s
lists/prove        smtbmc bitwuzla   unbounded (k=1)  pass      298 s
lists/cover        smtbmc bitwuzla   16 cycles        pass      24 s
=================  ================  ===============  ========  ======

These are not proved:

* replay safety beyond 25 cycles (24 with retrains and freezes), and so a
  full recovery around a retrain or a freeze, and progress after a lossy
  phase, which only the bench checks;
* a row inserted (repeated) by the lane layer, the split fold of a beat that
  holds two numbers, and loss inside a beat (in the 8-lane map a beat is two
  rows);
* peer reset, freezes that start at different times on the two sides, and
  the other data direction;
* the parser, the stamp and the commit stage themselves, which are
  stand-ins;
* the row pool at its shipped 512 rows, and the per-channel lists
  (``azd_rx_lists``) beyond 2 channels and 8 entries, and their descriptor
  and next-row fields.

The transmitter builds a link word by concatenating its fields at their
widths, so with a 4-bit sequence number the type and sequence fields sit
lower than :doc:`link_format` places them. The environment reads them there.
At the shipped 8-bit width the positions match.

Mutants
-------

``dv/mutants.tsv`` holds 31 one-line faults. Rows M01 to M30 were drawn by
``scripts/mutants.py draw``, which shuffles the candidate lines of a unit
with shuf and takes its share once the unit's own tests pass, and half of
them change control logic. Row M31 was written by hand. It negates the bit
range test of the group sums in the lane receiver's scrambler-state
distance. Each row gives the file, line, old text, new text and the bench
and test that must fail with the fault. Rows are only appended.

``make mutants`` first runs every named test on the unchanged design, and a
row whose test does not pass there fails. Each fault is then written into a
copy of the tree, and its test is compiled and run with the flags of
``make test``. When another change has moved a row's line, the one line of
the file that holds the old text is used and the run reports the move. A
row fails when its old text is neither at its line nor on exactly one other
line.

A fault is caught when its test fails, an assertion fires or the cycle
watchdog expires. A build error or a wall-clock time-out is never a kill. A
fault that survives must be proved equivalent by the SymbiYosys script named
in its row, and every ``make mutants`` run repeats that proof, which must pass
within the run's limit of 600 s. At most two rows may be waived instead, each
with its reason. No row is waived.

Every proof is an unbounded k-induction (smtbmc with bitwuzla) over a miter
of the original and the faulty copy after a common reset, with the
registers that have no reset at zero in both copies. The miter asserts
every output equal. As the strengthening that lets the induction close, it
also asserts every register of the two copies equal, except for the
difference that the fault leaves and that no output shows. A hand-written
miter that leaves an input of its unit open fails to build, because the
proof scripts make slang's ``unconnected-input-port`` warning an error, so an
input added to the unit later cannot become a free input of each copy.

====  ====================  =============================================  =====  ============
Row   Unit                  Difference allowed by the strengthening        Depth  Time
====  ====================  =============================================  =====  ============
M02   lane transmitter      a keystream stage not marked scrambled         2      128 s
M04   lane receiver         the faulty register, which copies its input    2      43 s
                            in every cycle out of reset
M11   link manager          the peer-fresh flag while the manager is off,  1      11 s
                            because entering lock clears it
M13   receive egress        a keep count or keep mask whose valid bit is   1      21 s
                            clear (tdata and tkeep compared while tvalid)
M21   receive commit stage  the tail bits of a held entry whose segment    2      127 s, 167 s
                            is invalid, in the D2D and C2C builds
M25   scheduler engine      the active and write-back flags and the        1      130 s
                            finished slots for three cycles after reset,
                            then a round count two behind
====  ====================  =============================================  =====  ============

Times are wall-clock times of one ``scripts/mutants.py run`` of the six rows,
two rows at a time, on a shared machine at a load of about 20 on 8 cores.
The run took 25 minutes with the twelve bench builds, and every proof
passed. Tasks of one script run side by side. The M04 miter is built by
Yosys (``expose -dff`` makes every register but the faulty one an output of
both copies), and the others are written out in ``dv/formal/mutants``.

The M13 proof replaces the next-row RAM of the egress unit in both copies
by a stand-in whose read returns a free value, assumed equal in both
copies. Both RAMs take the same writes from the same state, so a read of one
address returns the same row, and the miter asserts the read enable and
address equal. Task ``strict`` compares tkeep also while tvalid is low and is
expected to fail: the faulty copy's first transfer after reset carries a
different keep mask with tvalid low.

The M25 proof takes one scheduler engine and its faulty copy, with three
assumptions. The queues show no record during reset and in the first cycle
after it, because the record outputs of ``azd_tx_queue`` and
``azd_proto_txq`` are registers reset to zero in the scheduler's reset
domain. The configuration registers of ``azd_tx_sched`` hold their nonzero
reset values in that cycle. The peer engine counts rounds as the proof
asserts of this one (one round per cycle for three cycles after reset, the
faulty copy behind by 0, 1 and then 2). The round count leaves a register,
so this circular assumption holds cycle by cycle for the two engines of
``azd_tx_sched``. With the fault an engine leaves reset active on slot 0,
finds nothing eligible and closes that slot, which delays its first round
wrap by two cycles. Both engines trail by the same amount, so the round
barrier, which compares the two counts, decides as in the original. Task
``cover`` shows a burst issued under these assumptions.

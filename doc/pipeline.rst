Pipeline
========

The core runs on one 360 MHz clock (2.778 ns) and moves one 16-word beat per
cycle in each direction. At the slow corner of ASAP7 a stage holds at most
two 32-bit adds, so the CRC trees, the rotators and the priority encoders
are spread over several stages. The transmit path from the packer to the
lane map has no valid bits and advances on the registered beat enable
``map_tx_adv``, which is low in the cycles in which the lanes take no block.

Latency budgets
---------------

The budgets, in core cycles, are the plan's. The last column gives the
latency of the RTL. The flow-control arithmetic of :doc:`flow_control` is
built from the paths as measured, not from the budgets.

==================  ===========================================  ======  =======
Unit                Span                                         Budget  RTL
==================  ===========================================  ======  =======
azd_tx_queue        transfer accepted to length seen by the      2       2
                    scheduler
azd_tx_sched        ``fc_xon`` sampled to queue words out        4       2
azd_burst_pack      words in to beat out                         3       3, more
                                                                         while beats
                                                                         wait at the
                                                                         output
azd_retry_tx        beat in to beat out, replay buffer written   2       1
azd_ctrl_stamp      beat in to stamped beat out, CRC24 filled    4       6
azd_lane_map_tx     beat to lane words                           1       1
azd_lane_tx         payload word to PHY word                     5       9 to 10
azd_lane_rx         PHY word to descrambled word                 6       5 to 6
azd_deskew          latest lane's word to beat out, plus the     3       3
                    skew, up to 32
azd_rx_parse        beat in to CRC24 results                     4       7
azd_retry_rx        checked beat to accepted beat                2       1
azd_rx_commit       accepted beat to commit bus                  3       4, plus
                                                                         the wait
                                                                         for the
                                                                         closing
                                                                         word
azd_rx_reasm        commit bus to egress TVALID                  4       8
azd_rx_reasm        commit to rows held updated                  2       2
azd_fc              rows held to calendar vector                 2       1
azd_fc              checked calendar word to ``fc_xon``          2       2
azd_regs            APB access                                   0       0
==================  ===========================================  ======  =======

The stamp, lane transmitter, parser and commit stage exceed their budgets by
11 cycles in each direction of the flow-control loop. The budgets are
therefore replaced by the paths measured at the top level below, and every
threshold and the reset unacknowledged limit are derived from those. Every
row runs with 32 blocks of skew in both directions at the reset
configuration, metaframe 2048 blocks included, and each row names its test
of ``make test``. The same tests at a metaframe of 256 blocks (the test
names without ``_mf2048``) measured the figures of the last column.

=================================================  ==========  ==========  =============================  =============
Path                                               Budget      Measured    Test                           At 256 blocks
=================================================  ==========  ==========  =============================  =============
retry transmitter to commit at the far side        69 cycles   86 cycles   top_fc_loop_mf2048             88 cycles
commit to the far scheduler's XOFF, last channel   79 cycles   88 cycles   top_fc_loop_mf2048             87 cycles
flow-control loop, D2D                             150 cycles  174 cycles  top_fc_loop_mf2048             175 cycles
acknowledge round trip, 16-lane map                130 beats   159 beats   top_ack_window_mf2048          159 beats
acknowledge round trip, 8-lane map                 130 beats   89 beats    top_ack_window_map8_mf2048     89 beats
acknowledge round trip, retimers four blocks late  130 beats   167 beats   top_ack_window_retimer_mf2048  167 beats
acknowledge round trip, far side replaying         130 beats   161 beats   top_ack_window_reverse_mf2048  161 beats
=================================================  ==========  ==========  =============================  =============

The acknowledge round trip of a beat runs from its first send to the cycle in
which its own transmitter takes the acknowledge, with 1518-byte packets on
every channel in both directions. It is counted in the new
beats that the transmitter numbers meanwhile, which is what the window must
hold, and the figure is the largest over both directions and every beat of a
40,000-cycle window. In cycles the longest were 170 in the 16-lane map, 178
with the retimers and 189 in the 8-lane map, where a beat takes two cycles
and the same path therefore holds fewer beats. In the retimer row every lane
of both directions gains one skip word per metaframe until it carries four
extra blocks, the net limit of the lane PHY model, so every lane arrives
four blocks later. In the last row the lanes from b to a carry random errors
at 2e-6 per bit, so side b replays while side a is measured.

RETRY.UNACK_LIMIT resets to 184, 17 beats above the longest error-free round
trip (167 beats, ``top_ack_window_retimer_mf2048``), and no error-free run
waited for the window. Every ``top_ack_window`` run fails if a full window
holds a transmitter for one cycle while its link is error-free. The limit
stays below the 255 beats that the 256-entry replay buffer can hold
(:doc:`retry`). A larger limit would buy margin at the cost of headroom in
every receive buffer, because the window term sets the headroom
(:doc:`flow_control`). While the far side replays, side a measured 161
beats (170 cycles) and was not held either. The replaying side numbers no
beat while it resends, so its own round trips reach 506 cycles but only 159
beats.

Other path figures built from the unit budgets:

==============================================  ==========================
Path                                            Budget
==============================================  ==========================
stamp to CRC24 check, 32 blocks of skew         56 cycles
replay round trip                               140 cycles
flow-control loop, C2C                          380 cycles
stuck lane to traffic resumed                   8 metaframes
doorbell at the packer to its control word out  BurstMax / 8 + 1 words
==============================================  ==========================

The doorbell figure counts the words that leave the packer between the
cycle in which ``pk_mg_ready`` takes a message and its burst control word,
while channel 66 is at XON. The message is merged at the packer output, so it
goes ahead of every burst already packed that has not started, and waits only
for the rest of the burst being sent, at most BurstMax / 8 data words and that
burst's control word. The packer takes a message only in a cycle in which its
output advances, and the message can leave in the next beat, one cycle later.
The merge places the message burst (its control word, the message and a
closing idle word with EOP_Format 1000) in front of the first control word of
the output beat that may open a burst, pads it with idle words, and sends the
rest of that beat whole beats later in its own word positions. A message
therefore costs one beat while BurstShort is below 16 words, two up to 31
words and three at 32, and no word changes its position within a beat. Two
messages never share a beat.

The replay round trip runs from the error to the first replayed beat
checked. At one error per 977 cycles, which is
1e-6 errors per bit on 16 lanes, it costs about 14% of goodput against a 20%
allowance.

Throughput
----------

Sixteen lanes carry ``16 x 64 / 67 = 15.28`` words per cycle after
64b/67b framing, and the metaframe takes 4 of every 2048 blocks. With 64-byte
packets each packet is a burst word and 8 data words, so at most 88.9% of
the capacity carries data. With uniform packets of 64 to 1518 bytes,
BurstMax 256 and BurstMin 64, the budget is about 95%. These figures assume
traffic spread over both slices. One ingress port takes at most one packet
per cycle, so 64-byte packets on one slice alone reach 9 words per cycle,
59% of the capacity.

One channel alone is limited by the transmitter bound of
:doc:`flow_control`. The scheduler keeps at most 128 data words of a channel
between issue and the packer output, and a burst takes about 8 cycles from
issue until the scheduler learns that its last word left the packer, so one
channel of 1518-byte packets can fill about 90% of the beats. A channel of
64-byte packets is taken once per cycle, since the scheduler sizes the next
packet of a channel from the queue's second record while the head record
still shows the packet just taken. On the receive side each reassembly pool
forwards one burst per cycle to its egress port, also when consecutive
bursts belong to one channel, because the list walk starts the next pop of
that channel from the successor that the previous pop read from the link
memory, one cycle before the channel's head register holds it. The
``reasm`` bench checks this rate (``reasm_one_channel_rate``, an egress
transfer in at least 95% of the cycles with a backlog).

Memories
--------

Every memory is built from ``azd_ram_1rw`` or ``azd_ram_1r1w``. Sizes are
parameters, and the layout run may use reduced sizes.

=======================  =====  ==========================  =====  =====
Memory                   Count  Words x bits                Ports  Build
=======================  =====  ==========================  =====  =====
replay buffer            1      256 x 1024, 16 banks        1RW    D2D
replay control mask      1      256 x 16                    1RW    D2D
transmit queues          2      512 x 64 per bank,          1R1W   both
                                16 banks
protocol tx queues       2      8 x 64 per bank, 16 banks   1R1W   D2D
reassembly pools         2      512 x 64 per bank,          1R1W   both
                                16 banks
pool row metadata        2      512 x 16                    1R1W   both
deskew FIFOs             lanes  64 x 66                     1R1W   both
AXI request buffer       1      512 x 64 per bank,          1R1W   D2D
                                16 banks
AXI response buffer      1      192 x 64 per bank,          1R1W   D2D
                                16 banks
doorbell buffer          1      512 x 64                    1R1W   D2D
=======================  =====  ==========================  =====  =====

A transmit queue gives each of its 32 channels 16 rows of 16 words. A pool
row's metadata holds its next-row pointer and its segment count. A deskew
entry holds the word, its control flag and its sync flag.

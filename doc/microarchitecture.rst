Microarchitecture
=================

This chapter fixes the units of ``azd_core`` and the buses between them.
Every unit runs on the core clock ``clk`` with the active-low asynchronous
reset ``rst_n`` released through ``azd_reset_sync``. Signal names carry the
prefix of the unit that drives them. Widths and codes come from
``rtl/include/azd_defs.vh``, ``azd_link.vh`` and ``azd_regmap.vh``.

A beat is 16 words of 64 bits. Word ``i`` of a beat is ``data[64*i+63:64*i]``
and word 0 is first in stream order. Byte ``j`` of a word is bits
``[8*j+7:8*j]``, so byte 0 of a packet is bit 0 of its first data word.
The control-word mask of a beat has bit ``i`` set when word ``i`` is a
control word.

Unit map
--------

.. code-block:: text

   s0/s1 axis -> tx_queue x2 -> tx_sched -> burst_pack -> retry_tx -> ctrl_stamp -> lane_map_tx -> lane_tx x16 -> phy
                                   ^ fc_xon                  ^ far ack, requests   ^ calendar, ack
   m0/m1 axis <- rx_reasm x2 <- rx_commit <- retry_rx <- rx_parse <- deskew <- lane_rx x16 <- phy
                      |                                     |
                      +-- occupancy --> fc <-- calendar ----+
   link_mgr (bring-up, lane health, maps, epoch)      regs (apb, configuration, counters, interrupt)

=================  ==========================================================
Module             Contents
=================  ==========================================================
azd_lane_tx        metaframe generator, scrambler, CRC32, disparity, gearbox
azd_lane_rx        gearbox with slip, block lock, metaframe lock,
                   descrambler, CRC32 check, skip removal
azd_lane_map_tx    beat to rows, 16-lane and 8-lane maps, transmit pacing
azd_deskew         per-lane FIFOs, alignment on sync, maps, rows to beats
azd_tx_queue       per-slice stream ingress and per-channel queues
azd_tx_sched       deficit round robin, burst sizing, XOFF gating
azd_burst_pack     beat packing, idle padding, control-word placeholders
azd_retry_tx       numbering, replay buffer, link beats, replay
azd_ctrl_stamp     calendar, acknowledge, sequence and CRC24 fields
azd_crc24_beat     CRC24 engine shared by stamp and parser
azd_rx_parse       decode, CRC24 check, error detection
azd_retry_rx       sequence tracking, duplicate discard, retry requests
azd_rx_commit      commit point, burst tracking, commit guard
azd_rx_reasm       per-slice pool, burst lists, egress stream
azd_fc             calendar send and receive, thresholds, XON state
azd_link_mgr       bring-up, lane health, maps, reset epoch
azd_regs           APB registers, counters, interrupt
=================  ==========================================================

Transmit front end
------------------

Each transmit queue shows the scheduler the packet-length records of its
channels. The protocol queues of channels 64 and 65 show the same head record
on ``axq_rec_*`` and ``axc_rec_*``, and take and read requests on
``sch_axq_*`` and ``sch_axc_*`` mean the same as on a slice queue.

=====================  ======  ===================================================
Signal                 Width   Meaning
=====================  ======  ===================================================
txqS_rec_bytes         32x12   bytes of the head packet queued and not yet taken
txqS_rec_end           32      the head packet's last byte is queued
txqS_rec_sop           32      no burst of the head packet has been taken
txqS_rec2_bytes        32x12   bytes of the next packet queued, 0 when none
txqS_rec2_end          32      the next packet's last byte is queued
schS_take_valid        1       a burst of ``schS_take_bytes`` is taken from
                               channel ``schS_take_chan``
schS_take_last         1       the burst ends its packet, the next record moves
                               to the head
schS_rd_valid          1       read ``schS_rd_words`` (1 to 16) words of channel
                               ``schS_rd_chan``, one read per beat of a burst
txqS_rd_data           1024    the words, two cycles after the request, word
                               ``k`` in bank ``(txqS_rd_start + k) mod 16``
=====================  ======  ===================================================

The scheduler passes each read to the packer as a chunk on ``sch_ck_*``, one
per engine and cycle, with its words, bank of the first word, SOP, last chunk
of the burst, EOP with its byte count, and channel. Each engine holds 8 chunk
credits. The packer returns one on ``pk_ck_pop[2e]`` for every chunk it takes
from its queue, at most one per engine and cycle, and reports on
``pk_done_words`` the data words of each engine in every beat that leaves it.
A burst starts only with credits for all its chunks, so its chunks arrive in
consecutive cycles and the packer may start it when the first has arrived.

Transmit pacing
---------------

Every ``azd_lane_tx`` instance runs the same metaframe and gearbox counters,
so lane 0 stands for all of them. ``ltx_take_nxt`` is high in the cycle
before one in which the lane samples a payload word from its input. In that
following cycle ``azd_lane_map_tx`` drives the row and the lane takes it at
the clock edge.

``azd_lane_map_tx`` turns the take pattern into the beat enable ``map_tx_adv``,
driven straight from a flop. It is high in exactly the cycles in which the
map consumes the beat on its input: every row take in the 16-lane map, and
every second row take in the 8-lane map. Every stage from the packer output
to the map input holds its registers while ``map_tx_adv`` is low and shifts
when it is high, so the pipeline has no valid bits and no bubbles. A beat is
always present at each stage, since the packer fills idle beats.

Transmit beat bus
-----------------

===================  =====  ==================================================
Signal               Width  Meaning
===================  =====  ==================================================
pk_beat_data         1024   packer output beat; control words are
                            placeholders with kind, SOP, EOP_Format and
                            channel set and every other field zero
pk_beat_ctrl         16     control-word mask
pk_beat_empty        1      the beat is all idle control words with
                            EOP_Format none and no burst is open at its end
rt_pk_hold           1      from retry_tx, registered: the packer output is
                            not consumed in this ``map_tx_adv`` cycle
rt_beat_data         1024   beat after the replay multiplexer
rt_beat_ctrl         16     control-word mask, from the replay buffer on a
                            replayed beat
rt_beat_link         1      link beat; its words are complete link control
                            words except calendar and CRC24
rt_beat_seq          8      sequence number of a numbered beat
st_beat_data         1024   stamped beat, every control word complete
st_beat_ctrl         16     control-word mask
===================  =====  ==================================================

The packer advances when ``map_tx_adv & ~rt_pk_hold``. ``azd_retry_tx`` and
``azd_ctrl_stamp`` advance on ``map_tx_adv``. Before ``lm_link_up`` the
retry transmitter sends link beats of type IDLE and holds the packer. In the
C2C build ``azd_retry_tx`` is absent, the packer is never held, and the
sequence and acknowledge fields are stamped as the link format gives for
that build.

``azd_ctrl_stamp`` fills the reset-calendar bit and calendar entries of every
control word from ``fc_tx_cal``, walking a chunk counter 0 to 4 over the
control words in stream order, fills the acknowledge field of burst and idle
words from ``rr_ack_seq``, the sequence field of idle words from
``rt_beat_seq``, and then the CRC24 of every control word.

Lane transmit bus
-----------------

=====================  =====  ===============================================
Signal                 Width  Meaning
=====================  =====  ===============================================
map_lane_word[i]       64     payload word for physical lane ``i``
map_lane_ctrl[i]       1      the word is a control word
ltx_take_nxt           1      lane 0 samples its payload input next cycle
ltx_mf_start_nxt       1      the next payload word taken opens a metaframe
phy_tx_data[i]         64     PHY word; bit 63 is first on the wire
=====================  =====  ===============================================

Lanes outside the active map carry idle control words whose calendar bits
are zero and whose CRC24 is valid for the word alone. A receiver ignores
them.

Lane receive bus
----------------

====================  =====  ================================================
Signal                Width  Meaning
====================  =====  ================================================
lrx_valid[i]          1      a word is presented on lane ``i``
lrx_word[i]           64     descrambled, inversion removed
lrx_ctrl[i]           1      framing bits were 10
lrx_bad[i]            1      framing bits were 00 or 11
lrx_sync[i]           1      the word sits in the sync slot of a metaframe
lrx_blk_lock[i]       1      block lock
lrx_mf_lock[i]        1      metaframe lock
lrx_scr_bad[i]        1      bad scrambler state
lrx_diag_valid[i]     1      a diagnostic word passed CRC32
lrx_diag_fields[i]    26     diagnostic word bits [57:32]
lrx_ev_*[i]           1      one-cycle events for the counters
====================  =====  ================================================

Scrambler-state, skip and diagnostic words are not passed on. The word in
the sync slot is passed with ``lrx_sync`` so that the deskew unit can align
on it. While a lane is metaframe-locked the slot is positional, so a damaged
sync word is still marked and the rows seen by the deskew unit never move.
``lrx_blk_lock`` is delayed by two cycles so that ``lrx_valid`` and
``lrx_mf_lock`` never outlast it.

Receive beat bus
----------------

The deskew unit presents ``dsk_valid``, ``dsk_data``, ``dsk_ctrl`` and
``dsk_bad`` (per word, framing bits invalid). The parser turns these into the
checked beat bus, which ``azd_retry_rx`` and ``azd_fc`` both watch.

===================  =====  ==================================================
Signal               Width  Meaning
===================  =====  ==================================================
pc_valid             1      a checked beat
pc_data              1024   beat as received
pc_ctrl              16     control-word mask
pc_good              16     word is a burst, idle or link control word of a
                            known form whose CRC24 passed (in D2D, bits 23:8
                            for burst and idle words, the fold aside)
pc_bad               16     word has bad framing bits, an unknown control
                            form, or a failing CRC24
pc_link              1      the beat holds a good link control word
pc_link_type         4      link type of the first good link word
pc_link_seq          8      its sequence field
pc_link_id           8      its request id
pc_seq_valid         1      the beat holds a good idle control word
pc_seq               8      sequence field of the first one
pc_ack_valid         1      the beat holds a good burst or idle word
pc_ack               8      acknowledge field of the last one
pc_fold_valid        1      D2D: the beat holds a good burst or idle word
pc_fold              8      sequence fold of the first one
pc_fold_split        1      the good burst and idle words differ in their fold
pc_ev_crc24          1      the beat holds a CRC24 failure
pc_ev_unknown        1      the beat holds an unknown control form
===================  =====  ==================================================

``azd_retry_rx`` drops duplicate and unnumbered beats and forwards the rest
to the commit stage. It also passes the acknowledge on to ``azd_retry_tx``
only when the beat's fold equals its running count.

===================  =====  ==================================================
Signal               Width  Meaning
===================  =====  ==================================================
rr_valid             1      accepted beat
rr_data, rr_ctrl     -      as on the checked bus
rr_good, rr_bad      16     as on the checked bus
rr_seq               8      number of the beat
rr_first             4      first word to process; earlier words were
                            committed before a replay
rr_resume            1      restore the burst state of the commit point
                            before this beat
rr_abort             1      the beat is not the expected one; roll back
                            to the commit point without processing it
===================  =====  ==================================================

``azd_rx_commit`` reports its commit point back.

===================  =====  ==================================================
Signal               Width  Meaning
===================  =====  ==================================================
cm_commit_seq        8      beat of the first uncommitted word
cm_commit_pos        4      its position
cm_rollback          1      an error discarded everything after the commit
                            point
cm_guard             1      the rollback was the commit guard, not an error
cm_ev_place          1      a beat taken by the commit stage held a word out
                            of place
===================  =====  ==================================================

The acknowledge sent to the far side is ``cm_commit_seq``: every beat below
it is committed whole.

Commit bus
----------

The commit stage emits a beat only when each of its words is decided, so the
reassembly pools never see speculative data. A beat holds at most three
segments: the burst that continues from the previous beat and up to two
bursts opened by burst control words in the beat. Segments are listed in
stream order.

====================  =====  ================================================
Signal                Width  Meaning
====================  =====  ================================================
cw_valid              1      committed beat
cw_data               1024   beat, words at their link positions
cw_seg_v[k]           1      segment ``k`` is present
cw_seg_ch[k]          7      its channel
cw_seg_lo[k]          4      position of its first word
cw_seg_n[k]           5      number of words, 0 to 16
cw_seg_first[k]       1      the segment opens a burst
cw_seg_sop[k]         1      that burst opens a packet
cw_seg_last[k]        1      the burst closes with this segment
cw_seg_eop[k]         1      the packet ends with this segment
cw_seg_bytes[k]       3      valid bytes of its last word, 0 meaning 8
cw_seg_err[k]         1      the packet carries the error flag
cw_abort              1      close every open packet with the error flag
rs_room[s]            1      slice ``s`` can take one more beat
====================  =====  ================================================

A segment with ``cw_seg_n`` zero carries only the closing of a burst.

Flow control signals
--------------------

==================  =====  ==================================================
Signal              Width  Meaning
==================  =====  ==================================================
fc_xon              67     per channel, the scheduler may start a burst
fc_tx_cal           80     calendar entries to advertise, 1 for XON
rs_pool_used[s]     10     rows held in slice ``s``
rs_ch_rows[s]       320    row references per channel of slice ``s``, 10 bits
==================  =====  ==================================================

Link manager signals
--------------------

Lane-indexed signals are ``LANES`` wide, 16 in D2D and 8 in C2C.

==================  =====  ==================================================
Signal              Width  Meaning
==================  =====  ==================================================
lm_link_up          1      both directions aligned and in data state
lm_tx_map8          1      the transmitter uses the 8-lane map
lm_tx_lanes         LANES  lanes of that map
lm_rx_map8          1      the receiver uses the 8-lane map
lm_rx_lanes         LANES  lanes of that map
lm_dsk_en           1      the deskew unit may align
lm_diag_fields      26     fields for the diagnostic word
lm_retry_freeze     1      freeze retry attempts and timeouts
lm_peer_reset       1      one-cycle pulse on a new peer epoch
lm_relock           1      one-cycle pulse on entering retrain; every lane
                           receiver drops block lock
lm_link_state       2      own link state as sent in the diagnostic word
lm_peer_state       2      link state last received from the far side
lm_link_fail        1      the link is down and cannot retrain
lm_epoch            3      own reset epoch
lm_peer_epoch       3      last epoch seen from the far side
lm_rx_health        LANES  own receive lanes healthy
lm_peer_health      LANES  far receiver's lane health
lm_ev_*             1      one-cycle events for counters and interrupts
rt_retrain_req      1      eight retry attempts without progress
==================  =====  ==================================================

Retry signals
-------------

The two retry units of one side talk over these signals. The far side's
acknowledges, requests and REPLAY_START words reach them on the checked beat
bus.

==================  =====  ==================================================
Signal              Width  Meaning
==================  =====  ==================================================
rr_req_valid        1      one-cycle pulse, send a RETRY_REQUEST or SEQ_SYNC
                           link beat
rr_req_sync         1      the request is SEQ_SYNC, else RETRY_REQUEST
rr_req_seq          8      next expected number in link numbering
rr_req_id           8      request id
rr_retrain          1      the receive side gave up after eight attempts
rr_attempts         4      receive attempt count
rr_ack_seq          8      acknowledge to stamp into burst and idle words
rt_attempts         4      larger of the two attempt counts, for LINK_STATUS
==================  =====  ==================================================

AXI requester
-------------

``azd_axi_req`` is the requester half on ``s_axi``. It holds two address
queues of four entries (``azd_axi_req_addrq``), the request packer
(``azd_axi_req_pack``), the channel 64 transmit queue (``azd_proto_txq``)
and the response unit (``azd_axi_req_rsp``). The channel 65 receive buffer
(``azd_proto_rxbuf`` with 192 rows, 3072 words) is placed in the core, and
the requester drives its read side.

==================  =====  ===  ===============================================
Signal              Width  Dir  Meaning
==================  =====  ===  ===============================================
lm_link_up          1      in   from the link manager
lm_link_fail        1      in   the link is in FAIL
lm_peer_reset       1      in   one-cycle pulse on a new far epoch
lm_epoch            3      in   own epoch, sent in the request tag
lm_peer_epoch       3      in   far epoch, sent in the request EPOCH field
axq_*, sch_axq_*    \-     \-   protocol slot of scheduler engine 0
pb_rd_avail         5      in   response buffer words readable at the head
pb_rd_data          1024   in   response buffer head words
pb_rd_pop           5      out  words consumed, 0, 1, 9 or 10
pb_flush            1      out  empty the response buffer, on a failure
pb_tag              6      out  own epoch and generation, the only tag the
                                response buffer takes
==================  =====  ===  ===============================================

Protocol transmit queue
~~~~~~~~~~~~~~~~~~~~~~~

``azd_proto_txq`` queues the packets of one protocol channel in 16 word
banks of 8 rows (128 words). The requester uses one for channel 64 and the
completer one for channel 65.

==================  =====  ===  ===============================================
Signal              Width  Dir  Meaning
==================  =====  ===  ===============================================
pq_wr_valid         1      in   write words this cycle
pq_wr_ready         1      out  registered, room for a 16-word write on top of
                                every write already accepted
pq_wr_data          1024   in   words 0 to ``pq_wr_words - 1``, word 0 first
pq_wr_words         5      in   words in the write, 1 to 16
pq_wr_last          1      in   the write ends the packet
pq_rec_bytes        12     out  bytes of the head packet held and not taken
pq_rec_end          1      out  the end of the head packet is held
pq_rec_sop          1      out  no burst of the head packet has been taken
sch_take_valid      1      in   the scheduler takes a burst of the head packet
sch_take_bytes      12     in   its size in bytes
sch_take_last       1      in   the burst ends the packet
sch_rd_valid        1      in   read words, registered by the scheduler
sch_rd_words        5      in   words to read, 1 to 16
pq_rd_data          1024   out  the words read, word 0 first, one cycle later
==================  =====  ===  ===============================================

A write accepted in cycle ``t`` is written to the banks and added to the
packet records in cycle ``t + 1``, so the scheduler sees it in the records
from ``t + 2``. A take in cycle ``t`` shows in the records from ``t + 1``.
The queue keeps eight packet records, and ``pq_wr_ready`` also needs a free
record when the next write may start a packet. A packet longer than the
queue streams through it, since the head record only counts what is held.
A read in cycle ``t`` returns its words in ``t + 1``, rotated so that the
first word read is word 0, because the scheduler places protocol data from
word 0.

Acceptance
~~~~~~~~~~

The requester counts the outstanding transactions and the reserved response
words. Both limits are checked from registers that already include the
transfers of the previous cycle, so AWREADY depends on registers and
``lm_link_fail`` only, and ARREADY adds one comparison of ``9 x ARLEN``
with the registered free room.
A read is checked against the room left after a write taken in the same
cycle, which costs one word of margin. While the link is in FAIL a request
is taken without a reservation.

Every transaction taken is entered into a ring of 64 entries in acceptance
order, with its ID, type, ARLEN and its rank among the open transactions of
its ID and type, and for a write its rank among all writes. Per ID and
type, a count of issued and of completed transactions is kept, and a
transaction is open while its rank has not been passed by the completed
count. Ranks are 7 bits wide, which covers the ring. The oldest entry leaves the ring once it has
completed. AWREADY and ARREADY are also low when the ring is full, which
happens only when one transaction stays open while 63 younger ones complete.

Request packer
~~~~~~~~~~~~~~

The packer starts at most one packet per cycle and writes one queue write
per cycle. A write packet starts with the header, the address and the first
data beat (11 words) in the cycle that beat is taken, and each later beat
is one write of 9 words, so WREADY can stay high for a whole burst. A read
request is one write of 2 words. When a read and a write can both start,
they take turns. The header's EPOCH field is the far epoch latched at the
first link-up after reset and at every peer reset. Its TAG field is the own
epoch and the current generation. No packet starts before the first
link-up.

Response unit
~~~~~~~~~~~~~

The response unit reads one write response or one read beat per cycle from
the response buffer, and writes B and R into output queues of two entries,
so that no pop depends on BREADY or RREADY. The header of the packet that
opens a read is taken with its first beat (10 words), and the header of a
further packet stands in for the response word of its first beat (9 words),
so a read of ``n`` beats takes ``n`` cycles of the buffer however it is
split. The header gives the ID of the packet's beats and, from LEN and
OFFSET, the beats left in the read, so RLAST is set on beat ``LEN + 1``. A
packet ends at the beat whose response word has END set or that carries
RLAST. Responses leave in the order they arrive, which keeps the AXI4 order
per ID, because the completer issues requests in link order, and it keeps
the interleaving of the far memory. The words popped release their
reservation.

A count per ID holds the beats already returned on ``s_axi`` of the oldest
open read of that ID. It advances on every R beat written to the output
queue and clears on RLAST, and the error walk starts from it.

The unit bench ``dv/unit/axi_req`` (``make test``, test ``axi_req_rate``)
measures the requester alone with a scheduler model that reads 16 words per
cycle and a far side that answers after 30 cycles. With 16-beat full-width
INCR bursts on 16 IDs and every ready high, writes take 1.000 W beats per
cycle and reads return 1.000 R beats per cycle.

Channel 64 is the protocol slot of scheduler engine 0 and channel 65 that
of engine 1, each beside the 32 channels of its slice. With equal quanta a
protocol channel therefore gets one of 33 turns of its engine when every
packet channel of that slice has data, about 1.5% of the link. The
top-level test ``top_axi_rate_loaded`` (``make test``) measures 2.49% of one
W beat per cycle and 2.43% of one R beat per cycle for 16-beat full-width
INCR bursts while every packet channel carries uniform 64 to 1518-byte
packets. A larger share is set through the QUANTUM entries of channels 64
and 65.

``make synth SYN_TOP=azd_axi_req`` maps the requester with its queue to
102,437 cells and reports a worst setup slack of 658 ps at the slow corner
before placement. The worst path runs from ``s_axi_arlen`` through the
reservation check to ``s_axi_arready``.

Failures
~~~~~~~~

A failure is a pulse of ``lm_peer_reset`` or the rise of ``lm_link_fail``.
In the cycle of a failure the following happens:

* the generation advances, so responses to earlier requests no longer match
  the tag;
* every request in the address queues is marked to be dropped, and a write
  being packed has its remaining beats taken and dropped, while its packet
  is completed with zero words, so those beats carry WSTRB zero;
* the rest of the read packet being parsed is read and dropped, since its
  tag no longer matches;
* ``pb_flush`` empties the response buffer and the reservation count is
  cleared;
* a read beat queued behind the one presented on ``s_axi`` is taken back
  and the beat count of its ID is rewound to that beat, so no live beat is
  presented after the failure and the walk answers that beat with SLVERR;
* the error walk is started at the oldest ring entry.

The walk waits until the output queues are empty and then visits the ring
entries up to the newest one of the failure cycle, one per cycle. It
answers every entry still open with B SLVERR, once the packer has taken all
the data of that write, or with the read beats of SLVERR and zero data that
it has not yet returned. The first open read of an ID that the walk meets is
the one whose beats the count of that ID holds, so a read cut mid-way gets
``ARLEN + 1`` less that count, and every later read of the ID ``ARLEN + 1``
beats. The beats of one read leave together. While the link stays in FAIL the walk also answers every request
taken in the meantime, and none of them is sent. Responses that match the
current tag wait while the walk runs, so every SLVERR of an ID leaves
before any later response of that ID. Responses with an old tag are read
and dropped at any time.

The generation has three bits, so a response that is late by seven failures
or more would be taken as current. The response unit matches a response to
its transaction by the per-ID order alone, so a completer that answers
a request it should have refused breaks that order.

Configuration and status signals
--------------------------------

``azd_regs`` drives the configuration from its registers. Burst sizes are in
8-byte words and quanta in bytes.

=====================  =====  ===============================================
Signal                 Width  Register field
=====================  =====  ===============================================
reg_link_en            1      CTRL.LINK_EN
reg_retrain            1      one-cycle pulse on a write of CTRL.RETRAIN
reg_burst_min_en       1      CTRL.BURST_MIN_EN
reg_burst_max          6      BURST.MAX
reg_burst_short        6      BURST.SHORT
reg_burst_min          6      BURST.MIN
reg_mf_len             14     METAFRAME.LENGTH
reg_unack_limit        8      RETRY.UNACK_LIMIT
reg_retry_timeout      16     RETRY_TIMEOUT
reg_ack_timeout        16     ACK_TIMEOUT
reg_pool_xoff          10     POOL_THRESH.XOFF, rows
reg_pool_xon           10     POOL_THRESH.XON, rows
reg_share_limit        10     SHARE_LIMIT, rows per channel
reg_proto_xoff         12     PROTO_THRESH.XOFF, words
reg_proto_xon          12     PROTO_THRESH.XON, words
reg_cal_timeout        16     CAL_TIMEOUT, cycles without a good round
reg_quantum            804    QUANTUM table, 12 bits per channel
=====================  =====  ===============================================

Counter increments arrive on ``cnt_inc``, ``AZD_CNT_INC_W`` bits per counter
in the order of ``azd_regmap.vh``, and each counter adds its own every
cycle. Most are a one-cycle event of one unit. FRAMING takes the number of
lanes that report ``lrx_ev_framing``, summed and registered in the core, and
UNKNOWN adds ``pc_ev_unknown`` and ``cm_ev_place``. Interrupt events arrive
on ``int_ev`` in the order of the interrupt sources.

Protocol units
--------------

The AXI4 tunnel and the doorbell exist in the D2D build only. Channels 64 to
66 are filled from the commit bus into receive buffers of their own, so they
never use the slice pools. The far requester's channel 64 feeds the
completer, the far completer's channel 65 feeds the requester, and channel
66 feeds the doorbell.

Protocol receive buffer
~~~~~~~~~~~~~~~~~~~~~~~

``azd_proto_rxbuf`` holds the words of channel 64 or 65 (parameter ``CHANNEL``)
in 16 banks of ``ROWS`` rows, each bank an ``azd_ram_1r1w`` of 64-bit words
with a 1-bit end flag beside it. Word ``a`` of the channel stream is placed
in bank ``a mod 16``, so any 16 consecutive words can be written or read in
one cycle.

======  ====  =============  =============================================
Buffer  Rows  Words          Instance
======  ====  =============  =============================================
64      512   8192           AXI request buffer, inside ``azd_axi_cpl``
65      192   3072           AXI response buffer, in ``azd_core``
======  ====  =============  =============================================

================  =====  ===  ===============================================
Signal            Width  Dir  Meaning
================  =====  ===  ===============================================
cw_*              -      in   the commit bus
pb_room           1      out  from a flop: two more beats of the channel fit
pb_words          14     out  words held, for thresholds
pb_rd_avail       5      out  words at the head, 0 to 16, from a flop
pb_rd_data        1024   out  head words, word 0 the oldest, from a flop
pb_rd_eop         16     out  bit ``i``: head word ``i`` ends its packet
pb_rd_pop         5      in   words taken this cycle, 0 to ``pb_rd_avail``
pb_flush          1      in   drop every word held
pb_tag            6      in   tag of the packets taken, with ``TAG_CHECK``
================  =====  ===  ===============================================

The write side takes the segments of its channel from each committed beat,
up to three, and writes their words in stream order in the same cycle. Each
segment's words are rotated once so that every bank finds its word at its
own index. A burst of a packet is taken only if the packet was opened with
SOP after the last flush, so the tail of a packet cut by a far reset is
dropped.

The channel 65 buffer is built with ``TAG_CHECK`` set. A segment that
opens a packet is then taken only if the TAG field of its first word (the
header) is 0 or equals ``pb_tag``, so a response to a request of an earlier
epoch or generation is never written and takes no room. Its later bursts
have no open packet to join and are dropped as well. Such a response holds
no reservation, because every failure releases them all.

The last word of a burst that is still open at the end of a beat is written
but not yet readable, because only the closing control word says whether it
ends the packet. When the close arrives with no words of its own, the end
flag of that word is written alone. ``pb_room`` is computed from the
occupancy after the writes of the cycle and reserves two beats, the one the
commit stage may emit in the cycle it samples ``pb_room`` and the one still
on the bus.

The read side has two registered stages. A prefetch window of 16 words, one
per bank, holds the words that follow the head, and the head holds up to 16
words shifted so that word 0 is the oldest. In every cycle the head drops
the words popped and refills from the window, and the banks refill the
window positions that were emptied. The read side therefore sustains 16
words per cycle. A word written in cycle ``t`` is at the head in cycle
``t + 3`` at the earliest.

Completer
~~~~~~~~~

``azd_axi_cpl`` contains the channel 64 buffer and turns its packets into
transactions on ``m_axi``. A parser takes from the head either a header
and address (2 words) or one write data beat (9 words) per cycle. Requests
enter a 4-entry request FIFO in link order, and write data a 4-entry data
FIFO.

The head of the request FIFO is issued into the AW or AR output register
when that register is free and fewer than 32 transactions are outstanding.
Requests are presented in link order. Each issued transaction takes one of
32 slots, which records its length and the request tag, and is appended to
the list of its direction and ID. A write's data can leave from the
cycle its address is presented, without waiting for AWREADY, with WLAST set on beat ``AWLEN + 1`` counted from
a FIFO of the issued write lengths.

B and R responses are captured into two-entry buffers, so BREADY and RREADY
come from flops and stay high while the response path keeps up. The head of
the list of the response's direction and ID names its transaction, so the
beats of different reads can arrive in any interleaving. Each slot counts
the beats of its read already sent, which gives OFFSET. An R beat is written
to the channel 65 queue once the next beat is known, either in the second
capture entry or on ``m_axi`` in the same cycle, or once it carries RLAST.
It ends its packet when it carries RLAST or the next beat has another ID.
A beat that opens a read is written with the header (10 words), a beat
that opens a further packet as the header and its data words (9 words),
and any other beat as its data and response word (9 words), so the memory's
beat rate is kept. A write response is one word. A write response waits
while a read packet is open in the queue, because packets of one channel
cannot interleave.

The parser drops a request, with its data beats, when its EPOCH field is not
``lm_epoch`` or the epoch bits of its TAG are not ``lm_peer_epoch``, the
far side's epoch as last seen.

The parser also drops a request whose generation is not ``rr_far_gen``. A
change of ``rr_far_gen`` empties both FIFOs and marks every slot stale, the
rest of a write packet already started is read and dropped, and writes whose
data is not all sent finish with WSTRB zero. While ``rr_fence_pend`` is high
(a new far generation or epoch that the receiver has not taken yet) the
parser and the issue stop, and its first cycle does the same as a change of
``rr_far_gen`` except for the stale marks, so responses keep flowing. The
AW, AR and W registers keep what they present. ``cpl_quiet`` is high when
none of them holds an address, or a W beat with strobes, that is not
accepted in that cycle. It is combinational from the ready inputs of
``m_axi``, so a memory that accepts at once never delays the exchange
(:doc:`retry`, Completer hold).

On ``lm_peer_reset`` the channel 64 buffer, the parser and both FIFOs are
emptied, and every slot in use is marked stale. Transactions in the AW, AR
and W registers and those already accepted run to their end on ``m_axi``.
The writes whose data had not all been sent are finished with WSTRB zero
from the FIFO of issued write lengths. Responses of stale slots are dropped,
except the rest of a read packet already started in the queue, which is
finished because the queue cannot remove half a packet. Its header carries
the old request tag, and the far response buffer drops it on arrival when
the far side was reset.

Doorbell
~~~~~~~~

``azd_msg`` holds one message in a send register. ``db_tx_ready`` is high
while the register is empty, and the register is handed to the packer's
message slot through ``mg_tx_valid`` and ``pk_mg_ready``. A message still in
the send register at a peer reset is sent in the new epoch.

Received messages go through the channel 66 buffer into the ``db_rx``
output register, one per cycle. The buffer is flushed on a peer reset. A
message already presented on ``db_rx`` stays until it is taken, since the
port must not withdraw it.

The channel 66 buffer, ``azd_msg_rxbuf``, holds ``AZD_MSG_DEPTH`` (512)
messages in one ``azd_ram_1r1w`` of 512 x 64 bits, which the ASAP7 build
maps to four 128 x 64 register-file macros. A message is one word and a beat
holds at most one, so the buffer writes at most one word per cycle. It takes
the word of the first channel 66 segment of the beat that opens a packet
with SOP, or continues one opened after the last flush, and the word is
readable as soon as it is written, because a one-word packet needs no end
flag. The read side fetches one word per cycle into a two-entry output
queue, so a fetch never depends on the pop. A message written in cycle
``t`` is at the head in cycle ``t + 3`` at the earliest. The occupancy
``msg_rx_words`` counts the words in the RAM, the fetch in flight and the
queue. ``msg_room`` is registered and reserves two words, the message the
commit stage may emit in the cycle it samples it and the one still on the
bus.

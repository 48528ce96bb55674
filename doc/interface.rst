Interface
=========

The block is delivered as two top modules built from one core.
``azd_d2d_top`` drives 16 lanes and carries the 64 packet channels, the AXI4
tunnel and the doorbell. ``azd_c2c_top`` drives 8 lanes, carries the packet
channels only and exchanges flow control on three out-of-band pins in each
direction. Every port not listed for a build is absent from it.

Widths come from ``rtl/include/azd_defs.vh``. Bit ``i`` of a vector indexed by
lane is physical lane ``i``. Byte ``k`` of a data bus is bits ``[8k+7:8k]``.

Clocks and resets
-----------------

=============  =====  ==========================================================
Port           Build  Meaning
=============  =====  ==========================================================
clk            both   core clock at 360 MHz, which samples and drives
                      every port not named below on its rising edge
rst_n          both   core reset, active low, asserted asynchronously
fc_clk         C2C    out-of-band transmit clock, 90 MHz
fc_rst_n       C2C    reset of the ``fc_clk`` domain
fc_rx_clk      C2C    out-of-band clock received from the far side
fc_rx_rst_n    C2C    reset of the ``fc_rx_clk`` domain
=============  =====  ==========================================================

Each reset input is asserted asynchronously and released through a two-stage
synchronizer on its own clock. The internal reset of a domain therefore ends
at the second rising edge of its clock after the reset input rises, and the
next cycle is the first cycle after reset. The clocks are asynchronous to
each other, and the three resets may be asserted in any combination and
order. What a reset of one domain alone does to the link is given in
:doc:`operation`.

While the logic behind a port is in reset the port accepts nothing. Every
ready and valid output of the block is low, ``chan_space`` vectors are all
zero, and an APB access completes with an error and has no effect. A
transfer held valid across the end of reset is accepted once, when the ready
output rises.

Lanes
-----

=============  ==========  =====  ==============================================
Port           Width       Dir    Meaning
=============  ==========  =====  ==============================================
phy_tx_data    64 x lanes  out    one 64-bit word per lane per cycle, bit 63 of
                                  each word first on the wire
phy_rx_data    64 x lanes  in     received word per lane per cycle, same order
phy_rx_lock    lanes       in     the PHY holds lock on that lane
=============  ==========  =====  ==============================================

``lanes`` is 16 in D2D and 8 in C2C. Lane ``i`` occupies bits
``[64i+63:64i]``. During core reset ``phy_tx_data`` is all zero. The lane
format on these ports is given in :doc:`link_format`.

Packet ingress
--------------

Two AXI4-Stream slaves take packets. Port ``s`` (``s0`` or ``s1``) serves the
channels of slice ``s``, and the channel of a transfer on port ``s`` is
``2 * TDEST + s``.

===================  ====  ===  ===========  ===================================
Port                 Bits  Dir  In reset     Meaning
===================  ====  ===  ===========  ===================================
s<s>_axis_tvalid     1     in   ignored      transfer valid
s<s>_axis_tready     1     out  0            transfer accepted
s<s>_axis_tdata      1024  in   ignored      data, byte ``k`` in bits
                                             ``[8k+7:8k]``
s<s>_axis_tkeep      128   in   ignored      valid bytes, contiguous from byte 0
s<s>_axis_tlast      1     in   ignored      last transfer of the packet
s<s>_axis_tdest      5     in   ignored      channel within the slice
s<s>_chan_space      32    out  0            bit ``i`` is 1 when channel
                                             ``2i + s`` can take one full
                                             transfer
===================  ====  ===  ===========  ===================================

A packet is a sequence of transfers with the same TDEST ending with TLAST.
Transfers of different channels may interleave on a port at any transfer
boundary, and each channel keeps its own order. The rules for TKEEP are:

* TKEEP is contiguous from byte 0 in every transfer.
* A transfer without TLAST carries a whole number of words, so 8 to 128
  bytes in steps of 8. A short non-final transfer is legal.
* The final transfer carries 1 to 128 bytes.
* A packet carries at least one byte. There is no maximum length.

A transfer that breaks these rules is a protocol error of the source. The
bound checker flags it, and what the link then delivers on that channel is
not specified.

``s<s>_chan_space`` is driven from flops. A bit in cycle ``t + 1`` accounts
for every transfer accepted up to cycle ``t``, so a source that sends to a
channel only while its bit is 1 is never refused. The bit keeps room for
one more full transfer in reserve, so it can be 0 while the channel still has
room. TREADY is high when the channel named by TDEST has room for a full
transfer, so it drops only when that channel lacks room. It is combinational
from TDEST, and it is never low while the ``chan_space`` bit of that channel
is 1. Every other output is driven from a flop or is constant. A source may
offer a transfer to a channel whose bit is 0, and it is accepted as soon as
the channel has room. Each channel's queue holds 256 words (16 rows of 16
words), which covers the refill loop of :doc:`flow_control`.

The two ports write separate queues. Transfers accepted on both ports in the
same cycle never interact, and the scheduler may send either first.

Packet egress
-------------

Two AXI4-Stream masters deliver packets. Port ``m<s>`` carries slice ``s``
with the same channel numbering as ingress.

===================  ====  ===  ===========  ===================================
Port                 Bits  Dir  In reset     Meaning
===================  ====  ===  ===========  ===================================
m<s>_axis_tvalid     1     out  0            transfer valid
m<s>_axis_tready     1     in   ignored      sink accepts the transfer
m<s>_axis_tdata      1024  out  0            data, rotated to byte 0
m<s>_axis_tkeep      128   out  0            valid bytes, contiguous from byte 0
m<s>_axis_tlast      1     out  0            last transfer of the packet
m<s>_axis_tdest      5     out  0            channel within the slice
m<s>_axis_tuser      1     out  0            error flag, meaningful with TLAST
m<s>_chan_ready      32    in   ignored      bit ``i`` is 1 when the sink can
                                             take channel ``2i + s``
===================  ====  ===  ===========  ===================================

Egress forwards each burst as soon as it is committed, so packets of
different channels interleave by TDEST at burst boundaries. A sink must
reassemble per TDEST. The transfers of a burst are formed as follows:

* A burst of ``n`` words leaves as ``ceil(n / 16)`` transfers. Every transfer
  but the last of the burst carries 16 words.
* The last transfer of a burst carries the remaining words. If the burst
  closes its packet, its last word holds the packet's final 1 to 8 bytes and
  TLAST is set.
* A burst that does not close its packet can end in a short transfer without
  TLAST. Its missing bytes are null bytes with TKEEP low.
* A packet that is closed with the error flag after its last data has left
  ends with a transfer whose TKEEP is all zero, with TLAST and TUSER set.
* TUSER is 1 on the last transfer of a packet that carries the error flag and
  0 on every other transfer.

The arbiter of each port starts a burst only for a channel whose
``chan_ready`` bit is 1 and that holds a committed burst. Among such channels
it serves round robin, and the order between channels is not specified. Once
a burst has started it completes whatever ``chan_ready`` does, and only TREADY
stalls it. A ``chan_ready`` bit that falls in the middle of a burst therefore
takes effect at the next burst of that channel.
A burst of channel ``c`` whose first transfer is presented in cycle ``t``
was chosen in a cycle ``p`` in which ``chan_ready[c]`` was 1, where ``t - p``
is at least 6 and at most 15 of the cycles ``p`` to ``t - 1`` are not stall
cycles. A stall cycle is one in which TVALID is 1 and TREADY is 0. With
TREADY held at 1 a burst therefore starts 6 to 15 cycles after a cycle in
which its bit was 1, and a sink that clears ``chan_ready[c]`` sees no new
burst of that channel start after 15 further cycles that are not stall
cycles. A fixed figure would need the final choice at the output register,
where a sink that drops its ready would block every other channel of the
port. Data of a channel whose bit
stays low remains in the reassembly pool and is limited by the flow control
of :doc:`flow_control`. TVALID and the transfer do not change while TVALID is
high and TREADY is low.

With the error flag set the packet differs, or may differ, from what was
sent. In D2D this happens only around a peer reset. In C2C it is the normal
report of a receive error. The cases are listed in :doc:`operation`.

AXI4 tunnel
-----------

The D2D build carries AXI4 between the dies. Local masters use the slave
port ``s_axi`` (the requester half), and the far side's requests leave on
the master port ``m_axi`` (the completer half). Both ports have 6-bit IDs,
48-bit addresses and 512-bit data and support every AXI4 burst type and size
with AXI4 lengths up to 256 beats. ``AxLOCK``, ``AxCACHE``, ``AxPROT`` and
``AxQOS`` are carried to the far side unchanged. Exclusive access is passed
through and its EXOKAY response returns unchanged. ``AxREGION`` and the user
signals are not provided.

Requester port
~~~~~~~~~~~~~~

================  ====  ===  ========  =========================================
Port              Bits  Dir  In reset  Meaning
================  ====  ===  ========  =========================================
s_axi_awvalid     1     in   ignored   write address valid
s_axi_awready     1     out  0         write address accepted
s_axi_awid        6     in   ignored   write ID
s_axi_awaddr      48    in   ignored   write address
s_axi_awlen       8     in   ignored   beats minus one
s_axi_awsize      3     in   ignored   bytes per beat, log2
s_axi_awburst     2     in   ignored   burst type
s_axi_awlock      1     in   ignored   exclusive access
s_axi_awcache     4     in   ignored   memory type
s_axi_awprot      3     in   ignored   protection
s_axi_awqos       4     in   ignored   quality of service
s_axi_wvalid      1     in   ignored   write data valid
s_axi_wready      1     out  0         write data accepted
s_axi_wdata       512   in   ignored   write data
s_axi_wstrb       64    in   ignored   byte strobes
s_axi_wlast       1     in   ignored   last write beat
s_axi_bvalid      1     out  0         write response valid
s_axi_bready      1     in   ignored   write response accepted
s_axi_bid         6     out  0         write response ID
s_axi_bresp       2     out  0         write response
s_axi_arvalid     1     in   ignored   read address valid
s_axi_arready     1     out  0         read address accepted
s_axi_arid        6     in   ignored   read ID
s_axi_araddr      48    in   ignored   read address
s_axi_arlen       8     in   ignored   beats minus one
s_axi_arsize      3     in   ignored   bytes per beat, log2
s_axi_arburst     2     in   ignored   burst type
s_axi_arlock      1     in   ignored   exclusive access
s_axi_arcache     4     in   ignored   memory type
s_axi_arprot      3     in   ignored   protection
s_axi_arqos       4     in   ignored   quality of service
s_axi_rvalid      1     out  0         read data valid
s_axi_rready      1     in   ignored   read data accepted
s_axi_rid         6     out  0         read ID
s_axi_rdata       512   out  0         read data
s_axi_rresp       2     out  0         read response
s_axi_rlast       1     out  0         last read beat
================  ====  ===  ========  =========================================

The requester accepts a request only when both of these hold:

* fewer than 32 transactions, reads and writes together, are outstanding;
* room for every response word of the transaction is free in its response
  buffer, and it reserves that room in the cycle the request is accepted.

Otherwise AWREADY or ARREADY stays low. The reservation is what keeps the
response channel free of flow control, so responses keep flowing when every
packet channel is at XOFF. Its size per transaction is given in
:doc:`link_format`. The room is released as responses are read from the
buffer into the B and R output queues of two entries each, ahead of BREADY
and RREADY. ARREADY depends on ARLEN, because the reservation of a
read does. A transaction stays outstanding until its last response beat has
been accepted on ``s_axi``. WREADY stays low until the write address of that
data has been accepted, which AXI4 allows. A write address and a read
address offered in the same cycle are both taken when two transactions are
free, and in alternate cycles when one is. AXI4 gives no order between reads
and writes, and none is promised.

Requests are sent only once the link has been up after the requester's own
reset, so addresses taken before that wait, and WREADY stays low until then
unless the link has failed. A read request waits while the data of a write
is being sent, so a master that holds back write data delays its later
reads. AWREADY and ARREADY also stay low while the requester's table of 64
transactions in acceptance order is full, which needs one transaction to
stay open while 63 younger ones complete.

Responses with the same ID return in request order, separately for reads
and writes, as AXI4 requires. The tunnel keeps requests in order on one
channel, the completer issues them in that order, and responses return in
the order the completer's AXI master receives them. Responses with different
IDs can return in any order.

Read data returns on ``s_axi`` beat for beat in the order in which the far
memory returned it on ``m_axi``. The requester therefore interleaves the
read data of different IDs exactly where the far memory did, and never
elsewhere. A master that talks to a memory without read data interleaving
sees none. Beats of one ID are in order, and RLAST is on beat ``ARLEN + 1``
of every read.

A transaction ends with SLVERR in these cases:

* The far side is reset while the transaction is outstanding. Every
  outstanding transaction ends with SLVERR, whether or not the far side had
  issued it.
* The link has failed on either side (LINK_STATUS.LINK_FAIL): this side has
  fewer than eight healthy lanes, or the far side reports STATE down in its
  diagnostic words, which it does in FAIL and after its own reset. Every
  outstanding transaction ends with SLVERR, and every new one is answered
  with SLVERR without being sent until LINK_FAIL clears. While LINK_FAIL is
  set a request needs no reservation.

A write ended with SLVERR still takes all its write data beats before the
response. A read ended with SLVERR returns ``ARLEN + 1`` beats with RRESP
SLVERR and RDATA zero. A read whose first beats have already been returned
completes its remaining beats with SLVERR, and this holds for every read
of every ID that was cut mid-way. Responses still held in the response
buffer when the failure is seen are replaced by SLVERR too. SLVERR responses
leave in the order the requests were accepted, the beats of one read
without a beat of another read between them, and live responses wait until
all of them have left.

A side that enters FAIL starts ending its transactions in the next cycle.
The far side sees STATE down in the next diagnostic word that passes CRC32,
at most two metaframes later (4,288 cycles at the reset metaframe of 2048
blocks) plus the lane and capture pipeline of 100 cycles, and starts ending
its own transactions in the cycle after that. No transaction waits for the
link to return. The SLVERR responses then leave at one beat per cycle at
most, so with BREADY and RREADY high every transaction that was open at the
failure has ended within that time plus one cycle per response beat it still
owes (a write owes its remaining write data beats and one B beat). At a
metaframe of 256 blocks the far side raised LINK_FAIL 294 cycles after the
failing side, and ended its open transactions within 235 cycles of its
LINK_FAIL (``make test``, top_far_fail_axi seeds 1 to 3).

A failure takes effect for the requester in the cycle in which the
requester sees it: for a reset of the far side, the cycle in which the new
far epoch is seen (the event that PEER_RESET counts), and for a link
failure, the cycle in which LINK_FAIL rises. A read beat that is presented
on ``s_axi`` in that cycle and not accepted stays on the port until it is
accepted, as AXI4 requires, and it is the last beat of its read that can
carry RRESP OKAY. After that cycle no beat with RRESP OKAY leaves ``s_axi``
for a read that was outstanding at the failure. The last live beat of such
a read is therefore the beat presented in that cycle or the last one
accepted before it, and its SLVERR fill starts on the next beat. At most two
write responses that were queued for ``s_axi`` when the failure took effect
leave with the response the far side gave.

At a failure, requests not yet placed in the channel 64 transmit queue are
dropped, and a write being placed completes its packet with WSTRB zero.
Every request carries the far epoch it was meant for, and the requester's
own epoch and failure generation in its tag (:doc:`link_format`). Every
failure (a peer reset or LINK_FAIL rising) advances the generation. A
completer refuses a request whose far epoch is not its own epoch, whose tag
names a requester epoch other than the last one it has seen, or whose
generation is not the far requester's present one. The completer learns
the generation in the exchange of link beats that precedes every replay
(:doc:`retry`), before the first replayed beat and before any request packed
after the failure.

A request ended with SLVERR at a failure is therefore executed at most
once, and never after the link is up again and the exchange has completed:

* not at all, when the far side had not received it before the failure.
  This covers every request still waiting for, or in, the channel 64
  transmit queue and every request in the replay buffer that the far side
  had not committed.
* before the far completer takes the new generation, when the far side had
  received it. The completer takes it in the cycle after its receiver
  accepts the REPLAY_START, before the first replayed beat, and every
  request of the old generation that it has not presented on ``m_axi`` by
  then is dropped. The completer presents no further request of the old
  generation once the IDLE link beat that carries the new one has arrived.
  A request already presented cannot be withdrawn, so the receiver accepts
  the REPLAY_START only in a cycle in which no address and no W beat with
  nonzero strobes of the old generation waits on ``m_axi`` for its ready
  signal. The remaining beats of a write whose address was presented are
  sent with WSTRB zero from that IDLE link beat on.

The exchange therefore completes within one request round trip after the
later of two events, the link being up again on both sides and the far
memory accepting the last address and W beat with strobes that the
completer presented of the old generation, plus one retry timeout per
exchange beat lost to an error. The request round trip is 158 beats at 32
blocks of skew (``make test``, top_fc_loop_mf2048). A memory that never holds a
ready signal low adds no cycle. While the exchange waits, the link direction
toward the completer carries no packet, doorbell or request, which wait in
the far transmitter and are delivered once and in order afterwards. The wait
is bounded by the memory's AXI4 obligation to raise the ready signals, it
counts no retry attempt and it starts no retrain (:doc:`retry`, Completer
hold).

Packet channels and doorbells are replayed across the failure without loss,
and requests accepted after the link is up again carry the new generation
and execute normally. A write that was being placed in the queue when the
link failed can execute with only its first beats, its remaining beats
being issued with WSTRB zero, so no byte that was not sent is written.

A failure empties the response buffer and releases every reservation.
Response packets whose tag is not the requester's present tag (those of a
request executed before the failure, or of an earlier epoch of the
requester side) are dropped where they enter the response buffer, so they
take no room in it and never reach ``s_axi``. So is the remainder of a
response packet whose header was not received. The response buffer
therefore holds only words the requester reserved and never overflows. A
generation comes round again after seven failures, so a request or response
that outlived seven failures in a replay buffer, with no exchange completed
between them, would be taken as current.

While the link is down for a retrain or a degrade, requests are accepted up
to the limits above and wait, and none is lost.

Completer port
~~~~~~~~~~~~~~

The completer port carries the signals of the requester port with the
opposite direction. All its outputs, BREADY and RREADY included, are 0 in
reset.

================  ====  ===  ========  =========================================
Port              Bits  Dir  In reset  Meaning
================  ====  ===  ========  =========================================
m_axi_awvalid     1     out  0         write address valid
m_axi_awready     1     in   ignored   write address accepted
m_axi_awid        6     out  0         write ID of the far requester
m_axi_awaddr      48    out  0         write address
m_axi_awlen       8     out  0         beats minus one
m_axi_awsize      3     out  0         bytes per beat, log2
m_axi_awburst     2     out  0         burst type
m_axi_awlock      1     out  0         exclusive access
m_axi_awcache     4     out  0         memory type
m_axi_awprot      3     out  0         protection
m_axi_awqos       4     out  0         quality of service
m_axi_wvalid      1     out  0         write data valid
m_axi_wready      1     in   ignored   write data accepted
m_axi_wdata       512   out  0         write data
m_axi_wstrb       64    out  0         byte strobes
m_axi_wlast       1     out  0         last write beat
m_axi_bvalid      1     in   ignored   write response valid
m_axi_bready      1     out  0         write response accepted
m_axi_bid         6     in   ignored   write response ID
m_axi_bresp       2     in   ignored   write response
m_axi_arvalid     1     out  0         read address valid
m_axi_arready     1     in   ignored   read address accepted
m_axi_arid        6     out  0         read ID of the far requester
m_axi_araddr      48    out  0         read address
m_axi_arlen       8     out  0         beats minus one
m_axi_arsize      3     out  0         bytes per beat, log2
m_axi_arburst     2     out  0         burst type
m_axi_arlock      1     out  0         exclusive access
m_axi_arcache     4     out  0         memory type
m_axi_arprot      3     out  0         protection
m_axi_arqos       4     out  0         quality of service
m_axi_rvalid      1     in   ignored   read data valid
m_axi_rready      1     out  0         read data accepted
m_axi_rid         6     in   ignored   read ID
m_axi_rdata       512   in   ignored   read data
m_axi_rresp       2     in   ignored   read response
m_axi_rlast       1     in   ignored   last read beat
================  ====  ===  ========  =========================================

The completer issues requests in the order they arrive on the link, with the
far requester's ID. It has at most 32 transactions outstanding, which is
never more than the far requester allows. Write data follows its address in
order. WVALID of a write rises in a cycle after the one in which its AWVALID
rises, and it never waits for AWREADY, so a memory may wait for write data before
it accepts the address. BREADY and RREADY are high while the response
transmit queue has room.

The memory may interleave the read data of different IDs at any depth, up
to the 32 outstanding reads, with the beats of each ID in order as AXI4
requires. RREADY does not depend on the interleaving. Each run of beats of
one ID leaves on the link as its own packet (:doc:`link_format`), so no
read is held back for another. The completer keeps the latest R beat until
the next one arrives, unless it carries RLAST, because the ID of the next
beat decides whether the packet ends. A write response waits while a read
packet is open.

The completer tags every response with the epoch and tag of its request.
When the far side is reset, the completer drops the requests of the old
epoch that it has not issued, and the request words still in its input
buffer. When it learns of a new generation of the far requester, it drops
the requests it has not issued in the same way but keeps reading the link,
and the rest of a write packet already started is read and dropped. After a
peer reset, and from the IDLE link beat that announces a new generation, the
completer presents no new address until its receiver has taken the new epoch
or generation, and its receiver takes it only once no address and no W beat
with strobes of the old one waits on ``m_axi`` (Requester port). A request
of an earlier generation of the far requester is read from the link and
dropped with its data beats, without a response. Requests already issued are
finished on ``m_axi`` and their responses are discarded. A write whose data
had not all been sent on ``m_axi`` is finished with the remaining beats sent
with WSTRB all zero, so no byte is written that was not sent. From then on
the completer refuses every request whose EPOCH is not its own epoch, whose
tag names a far epoch other than the one the far side now sends, or whose
generation is not the one its receiver took with the last accepted
REPLAY_START, without issuing it.

Doorbell
--------

================  ====  ===  ========  =========================================
Port              Bits  Dir  In reset  Meaning
================  ====  ===  ========  =========================================
db_tx_valid       1     in   ignored   message to send
db_tx_ready       1     out  0         message accepted
db_tx_data        64    in   ignored   message
db_rx_valid       1     out  0         message received
db_rx_ready       1     in   ignored   message taken
db_rx_data        64    out  0         message
================  ====  ===  ========  =========================================

Each message accepted on ``db_tx`` is delivered once on the far side's
``db_rx``, in the order accepted. ``db_tx_ready`` is high while the doorbell
register is empty. A message bypasses the packet queues and joins the stream
at the packer output, in front of the first control word that may open a
burst, ahead of every burst that has not started on the link. At most one
message is placed per beat. The packer takes a message only in a cycle in
which its output beat leaves, and the message's burst control word can leave
in the next beat, one cycle later. While channel 66 is at XON, the words that
leave the packer after it takes a message and before that burst control word
are at most the rest of the burst being sent and the burst's own control
word, BurstMax / 8 + 1 words.
Messages in flight when the far side is reset are lost, and the PEER_RESET
interrupt reports the event. In flight means placed in a beat that the far
side had not committed, or received and not yet presented on ``db_rx``. A
message still waiting in the doorbell register is sent after the link comes
back, and one already presented on ``db_rx`` stays until it is taken.

Out-of-band flow control
------------------------

The C2C build sends its receive flow-control state on three pins and
receives the far side's on three more.

============  ====  ===  ===========  ==========================================
Port          Bits  Dir  In reset     Meaning
============  ====  ===  ===========  ==========================================
fc_tx_clk     1     out  toggles      FC_CLK, forwarded from ``fc_clk``
fc_tx_data    1     out  0            FC_DATA, two calendar bits per period
fc_tx_sync    1     out  0            FC_SYNC, marks the period of entry 0
fc_rx_clk     1     in   not reset    FC_CLK from the far side
fc_rx_data    1     in   ignored      FC_DATA from the far side
fc_rx_sync    1     in   ignored      FC_SYNC from the far side
============  ====  ===  ===========  ==========================================

FC_CLK is ``fc_clk`` forwarded through the clock wrapper and toggles whenever
``fc_clk`` runs, also in reset. FC_DATA and FC_SYNC change after each edge of
FC_CLK and are sampled by the receiver on the following edge. The bit
launched after a rising edge is the even entry of a pair and the bit launched
after the following falling edge is the odd entry.

Both directions are timed against one pin budget, which applies to every
edge of FC_CLK. The transmitter is signed off to its launch window and the
receiver to the launch window widened by the board skew and the sampling
margin, so two adapters joined pin to pin that each pass sign-off work as a
pair with the sampling margin to spare. The board skew is a requirement on
the board that joins them.

==========================  =================================================
Budget item                 Value
==========================  =================================================
launch window               FC_DATA and FC_SYNC change 125 to 1,300 ps after
                            the FC_CLK edge, at the transmitting pins
board skew                  at most 50 ps either way between FC_CLK and
                            FC_DATA or FC_SYNC
valid window                FC_DATA and FC_SYNC are stable at the receiving
                            pins from 1,350 ps after a received FC_CLK edge
                            to 75 ps after the next edge, which samples them
sampling margin             25 ps at each end of the valid window
receiver sign-off window    stable from 1,375 ps after the edge to 50 ps
                            after the next edge
==========================  =================================================

A round is 34 periods. Period ``k`` for ``k`` from 0 to 31 carries entries
``2k`` and ``2k + 1``, entry ``c`` being the XON state of channel ``c``
(1 for XON). Periods 32 and 33 carry the CRC4 bits 3, 2, 1 and 0 in that
order. FC_SYNC is 1 in both halves of period 0 and 0 in every other period.
Rounds follow each other without gaps. The CRC4 is defined in
:doc:`link_format`.

The transmitter takes the 64 states of a round from the core at the start of
its period 0 and keeps them for the whole round. Each of the core's states
reaches the ``fc_clk`` domain through its own synchronizer, so the states sent
are at most 3 ``fc_clk`` periods older than the start of the round. Two
states that change in the same core cycle can therefore be sent in different
rounds. While the core is in reset every state sent is XOFF. While ``fc_clk`` is in reset FC_DATA and
FC_SYNC are 0, and the first round after the reset starts with the first
period after it.

The receiver checks each period against its round count:

* After its own reset, and after a failure that leaves it without a round,
  the receiver searches. A period with FC_SYNC 1 in both halves starts a
  round, and nothing is reported while searching.
* In a round, FC_SYNC must be 1 in both halves of period 0 and 0 in both
  halves of periods 1 to 33.
* FC_SYNC 1 in both halves of a period other than period 0 is out of place.
  The round is a failure, and a new round starts at that period.
* FC_SYNC 0 in either half of the period where period 0 is due is missing,
  and FC_SYNC 1 in one half only of any period is out of place. The round is
  a failure and the receiver searches.
* A round whose FC_SYNC was in place is good when its CRC4 matches, and a
  failure otherwise.

A good round is handed to the core, where it sets the transmit XON state of
channels 0 to 63 at most 3 periods of ``fc_rx_clk`` and 8 core cycles after
the rising edge that ends its period 33. Each failure reaches the core within
the same bound, counts OOB_CRC4 and holds every packet channel at XOFF until a
good round has reached the core. Results reach the core in the order of the
rounds, and failures that follow each other within 8 periods can count once. An assertion of ``fc_rx_rst_n``
of any width counts as one failure, and no round is accepted until the
receive domain has left reset. The
calendar age rule of :doc:`flow_control` applies as well, so a stopped
``fc_rx_clk`` forces XOFF after CAL_TIMEOUT cycles.

Registers
---------

The registers are reached through an APB slave on the core clock.

============  ====  ===  ===========  ==========================================
Port          Bits  Dir  In reset     Meaning
============  ====  ===  ===========  ==========================================
psel          1     in   ignored      slave selected
penable       1     in   ignored      access phase
pwrite        1     in   ignored      write
paddr         12    in   ignored      byte address
pwdata        32    in   ignored      write data
prdata        32    out  0            read data
pready        1     out  1            always 1, no wait states
pslverr       1     out  0            error response
irq           1     out  0            interrupt, level, active high
============  ====  ===  ===========  ==========================================

Every access completes in its first access-phase cycle. PSLVERR is 1 for an
access to an address not in the map, for an address with ``paddr[1:0]``
nonzero, for a write of a metaframe length below 72, and for any access whose
access phase falls while the core is in reset. Such an access has no effect
and reads 0. A write to a read-only
register is ignored without an error, except that a write to a counter
clears it. An access in the first cycle after reset is served normally and
sees the reset values.

The register offsets and field positions are those of
``rtl/include/azd_regmap.vh``. Reset values that differ between builds are
given as D2D / C2C. Fields not listed read 0 and ignore writes. RO registers
are read only, RW registers read back what was written, W1C bits are cleared
by writing 1, and RC counters are cleared by a write of any value.

============  ==================  ====  ==================================
Offset        Register            Type  Contents
============  ==================  ====  ==================================
0x000         ID                  RO    0x415A4432
0x004         BUILD               RO    build and lane count
0x008         CTRL                RW    link enable, retrain, BurstMin enable
0x00C         BURST               RW    BurstMax, BurstShort, BurstMin
0x010         METAFRAME           RW    metaframe length
0x014         RETRY               RW    unacknowledged limit
0x018         RETRY_TIMEOUT       RW    retry request timeout
0x01C         ACK_TIMEOUT         RW    acknowledge timeout
0x020         POOL_THRESH         RW    pool XOFF and XON thresholds
0x024         SHARE_LIMIT         RW    per-channel share limit
0x028         PROTO_THRESH        RW    AXI request buffer thresholds
0x02C         CAL_TIMEOUT         RW    calendar age limit
0x040         LINK_STATUS         RO    link state, maps, epochs
0x044         LANE_STATUS         RO    lane health, both directions
0x048         LANE_LOCK           RO    block and metaframe lock
0x04C         POOL_STATUS         RO    rows held per pool
0x050         XON_STATUS0         RO    transmit XON, channels 0 to 31
0x054         XON_STATUS1         RO    transmit XON, channels 32 to 63
0x058         XON_STATUS2         RO    transmit XON, channels 64 to 66
0x060         INT_STATUS          W1C   interrupt status
0x064         INT_ENABLE          RW    interrupt enable
0x100-0x154   counters            RC    22 event counters
0x400-0x508   QUANTUM[0..66]      RW    deficit round robin quanta
============  ==================  ====  ==================================

Configuration fields
~~~~~~~~~~~~~~~~~~~~

==================  =======  ===========  ======================================
Field               Bits     Reset        Meaning
==================  =======  ===========  ======================================
BUILD.C2C           0        0 / 1        1 in the C2C build
BUILD.LANES         12:8     16 / 8       lanes of the build
CTRL.LINK_EN        0        1            1 brings the link up, 0 holds it down
CTRL.RETRAIN        1        0            a write of 1 starts a retrain, reads 0
CTRL.BURST_MIN_EN   2        1            use the BurstMin sizing rule
BURST.MAX           5:0      32           BurstMax in words: 8, 16, 24 or 32
BURST.SHORT         13:8     8            BurstShort in words, 8 to BURST.MAX
BURST.MIN           21:16    8            BurstMin in words, a multiple of 4,
                                          BURST.SHORT to BURST.MAX / 2
METAFRAME.LENGTH    13:0     2048         blocks per metaframe, even, 72 to
                                          8192; a write below 72 is refused
RETRY.UNACK_LIMIT   7:0      184          unacknowledged beats, 1 to 255
RETRY_TIMEOUT       15:0     512          cycles before a retry request is
                                          repeated
ACK_TIMEOUT         15:0     1024         cycles without acknowledge progress
                                          before a replay from the oldest beat
POOL_THRESH.XOFF    9:0      284 / 315    rows held at which a slice goes XOFF
POOL_THRESH.XON     25:16    256 / 256    rows held below which it returns XON
SHARE_LIMIT         9:0      24           row references one channel may hold
                                          in its slice pool
PROTO_THRESH.XOFF   11:0     4064 / 0     AXI request buffer XOFF, words
PROTO_THRESH.XON    27:16    3584 / 0     AXI request buffer XON, words
CAL_TIMEOUT         15:0     64 / 288     cycles without a good calendar round
                                          before forced XOFF
QUANTUM[c]          11:0     256          quantum of channel ``c`` in bytes,
                                          1 to 4095
==================  =======  ===========  ======================================

QUANTUM[c] is at ``0x400 + 4c`` for channels 0 to 66. In C2C the RETRY,
RETRY_TIMEOUT, ACK_TIMEOUT and PROTO_THRESH registers hold their values and
have no effect. Values outside the ranges above are reserved. BURST.MIN is
ignored while CTRL.BURST_MIN_EN is 0, and CTRL.BURST_MIN_EN must be 0 while
BURST.SHORT is above BURST.MAX / 2, since no BurstMin is legal then. The
derivation of every threshold and its reset value is in :doc:`flow_control`.

Writes to configuration take effect as follows:

* BURST, CTRL.BURST_MIN_EN and QUANTUM apply from the next burst boundary of
  each channel. A burst already sized keeps the values it was sized with.
* Thresholds, SHARE_LIMIT and timeouts apply from the cycle after the write.
* A write to METAFRAME whose bits 13:1 give a length below 72 ends with
  PSLVERR and leaves the register unchanged. The minimum is the shortest
  metaframe that the deskew unit aligns unambiguously for 32 blocks of skew
  (:doc:`link_format`).
* METAFRAME.LENGTH and RETRY.UNACK_LIMIT read back what was written at once,
  but the link uses the values they held when CTRL.LINK_EN was last 0 or
  when reset ended. Both sides must use the same metaframe length.
* A write of 1 to CTRL.RETRAIN starts a retrain when CTRL.LINK_EN is 1 and
  is ignored otherwise.
* Clearing CTRL.LINK_EN takes the link down as a retrain does, keeping the
  epoch, sequence numbers and replay buffer. It counts no RETRAIN and raises
  no RETRAIN interrupt. Setting it brings the link up.

Status fields
~~~~~~~~~~~~~

=========================  =====  ==============================================
Field                      Bits   Meaning
=========================  =====  ==============================================
LINK_STATUS.STATE          1:0    own link state: 0 down, 1 aligned, 2 up,
                                  3 retrain (FAIL reads 0)
LINK_STATUS.PEER_STATE     3:2    link state in the far side's diagnostic words
LINK_STATUS.TX_MAP8        4      the transmitter uses the 8-lane map
LINK_STATUS.RX_MAP8        5      the receiver uses the 8-lane map
LINK_STATUS.LINK_FAIL      6      the link is down and cannot retrain: own
                                  FAIL, or in D2D the far side reports
                                  STATE down after its epoch was seen
LINK_STATUS.EPOCH          10:8   own reset epoch
LINK_STATUS.PEER_EPOCH     14:12  last epoch seen from the far side
LINK_STATUS.ATTEMPTS       19:16  consecutive retry attempts without progress
LANE_STATUS.HEALTH         15:0   own receive lanes healthy
LANE_STATUS.PEER_HEALTH    31:16  far receiver's lane health, so the health of
                                  own transmit lanes
LANE_LOCK.BLOCK            15:0   block lock per lane
LANE_LOCK.METAFRAME        31:16  metaframe lock per lane
POOL_STATUS.POOL0          9:0    rows held in the slice 0 pool
POOL_STATUS.POOL1          25:16  rows held in the slice 1 pool
XON_STATUS0/1              31:0   XON state the scheduler uses, channels
                                  0 to 31 and 32 to 63
XON_STATUS2                2:0    the same for channels 64 to 66
=========================  =====  ==============================================

Every status field reads 0 in reset. Lane vectors have bits 15:8 zero in
C2C, and LINK_STATUS.TX_MAP8 and RX_MAP8 read 1.

Counters
~~~~~~~~

Counter ``n`` is at ``0x100 + 4n``. Each is 32 bits and saturates at all
ones. FRAMING counts blocks, so it adds every lane that reports a block with
framing bits 00 or 11 in a cycle. UNKNOWN adds one for a beat that holds a
control word of unknown form and one for a beat that holds a word out of
place (:doc:`operation`), which are found at different stages, so a beat
with both counts 2. The other counters 0 to 18 count the cycles in which
their event occurs, and for a per-lane event a cycle counts once however
many lanes report it. Counters 19 to 21 count packets: each adds the number
of ports that report the event in a cycle, up to two. A write of any value
clears a counter. If events occur in the cycle of the clearing write, the
counter reads their number afterwards, so no event is lost. RX_PKTS and
ERR_PKTS take a packet end in the cycle after it leaves the port, so a
clearing write in that next cycle keeps it. Every counter resets to 0.

SEQ_GAP counts a numbered beat whose sequence number does not match while
the receiver forwards beats, or while it discards beats ahead of its resume
point after a REPLAY_START. Beats dropped while the receiver waits for a
REPLAY_START are not counted, and neither is a damaged beat met while it
discards.
ALIGN_LOSS counts once when an aligned deskew unit loses alignment (an
aligned row with a sync word on some active lanes and not on others, a lost
half row in the 8-lane map, or an overflow of an active lane's FIFO) and
once for each hunt that ends without a common sync word.
A burst, idle or link word that fails CRC24 counts CRC24 alone, whatever its
form. UNKNOWN counts a word of unknown form that passes CRC24, and every word
with bit 63 clear.

===  ===================  ======================================================
n    Counter              Event
===  ===================  ======================================================
0    CRC24                a control word failed CRC24
1    FRAMING              a block had framing bits 00 or 11 on a block-locked
                          lane
2    UNKNOWN              a control word of unknown form, or a word out of
                          place in its beat
3    SEQ_GAP              a beat's sequence number did not match (D2D)
4    REPLAY               a replay started (D2D)
5    ACK_TIMEOUT          the acknowledge timeout expired (D2D)
6    RETRAIN              a retrain started
7    POOL_GUARD           a beat was refused by the commit guard (D2D)
8    BLOCK_LOCK_LOSS      a lane lost block lock
9    MF_LOCK_LOSS         a lane lost metaframe lock
10   SCRAM_BAD            a lane entered bad scrambler state
11   CRC32                a diagnostic word failed CRC32
12   ALIGN_LOSS           the deskew unit lost alignment
13   PHY_LOCK_LOSS        ``phy_rx_lock`` fell on a lane
14   CAL_TIMEOUT          the calendar age limit forced XOFF
15   PEER_RESET           the far side's epoch changed
16   DEGRADE              a direction switched to the 8-lane map
17   OOB_CRC4             an out-of-band calendar failed CRC4 or lost FC_SYNC
                          (C2C)
18   SKIP_DROP            a skip word was removed
19   RX_PKTS              a packet left an egress port with TLAST
20   TX_PKTS              a packet's last transfer was accepted on an ingress
                          port
21   ERR_PKTS             a packet left an egress port with TUSER set
===  ===================  ======================================================

Two packets that end in one cycle on ``m0_axis`` and ``m1_axis`` (or are
accepted in one cycle on ``s0_axis`` and ``s1_axis``) add 2. The DEGRADE count
of a degrade that a retrain cuts short is free, from 0 to 2.

Interrupts
~~~~~~~~~~

INT_STATUS bit ``k`` is set by source ``k`` and stays set until software
writes 1 to it. If the source fires in the cycle of the clearing write, the
bit stays set. INT_ENABLE has one enable per source, and ``irq`` is high
while any enabled bit of INT_STATUS is set. Both registers reset to 0.

===  ============  =============================================================
Bit  Source        Set when
===  ============  =============================================================
0    LINK_DOWN     the link leaves the up state
1    LINK_UP       the link enters the up state
2    DEGRADE       either direction switches to the 8-lane map
3    RETRAIN       a retrain starts
4    PEER_RESET    a new far-side epoch is seen
5    LINK_FAIL     the link stays down because fewer than eight lanes are
                   healthy, or in C2C because a lane failed, or in D2D
                   the far side reports STATE down after its epoch was
                   seen (LINK_STATUS.LINK_FAIL rising)
6    COUNTER       any of counters 0 to 18 counts
===  ============  =============================================================

Concurrent requests
-------------------

The table gives the outcome wherever two requests can meet on one resource.

==========================  ====================================================
Case                        Outcome
==========================  ====================================================
two ingress transfers       Both ports accept in the same cycle. The queues are
                            separate, and which channel is sent first is free.
two scheduler visits        The two visits of one cycle read different channels
                            (one per slice, or one protocol channel). The packer
                            places them in an order the scheduler picks, and
                            which is first is free.
doorbell and bursts         The doorbell goes first at the next burst boundary.
live configuration write    Applies as listed under configuration fields. A
                            burst already sized is not changed.
counter event and clear     The counter reads the number of that cycle's
                            events, 1 for counters 0 to 18. RX_PKTS and
                            ERR_PKTS also keep the packet ends of the cycle
                            before (Counters).
interrupt event and clear   The status bit stays set.
AXI same ID                 Responses return in request order, per AXI4.
AXI request and link fail   A request ended with SLVERR by a link failure is
                            executed at most once, as listed under the
                            requester port.
AW and AR together          Taken in either order. No order is promised.
``chan_ready`` mid-burst    The burst completes, and the channel's next burst
                            waits for the bit.
retrain during degrade      The retrain starts at once and the degrade is
                            abandoned. Bring-up then chooses the map.
reset of one domain         As given in :doc:`operation`.
first cycle after reset     An APB access is served with reset values. Ready
                            outputs may still be low, and a source waits for
                            them.
==========================  ====================================================

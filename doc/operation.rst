Operation
=========

The link manager of each side brings its receive direction up, exchanges
its state with the far side in diagnostic words and starts data once both
directions are aligned. It then watches lane health, degrades a direction to
an 8-lane map when a lane fails, and retrains when alignment is lost or
replay makes no progress. Each side runs its own copy, and the two meet only
through the diagnostic fields of :doc:`link_format`.

Bring-up
--------

===========  ==============  ===================================================
State        STATE sent      Action and exit
===========  ==============  ===================================================
OFF          down or         In reset or while CTRL.LINK_EN is 0. The
             retrain         transmitter sends metaframes on every lane of the
                             build, with link IDLE beats in D2D and idle words
                             in C2C. Left when CTRL.LINK_EN is 1.
LOCK         down or         Every lane acquires block lock and metaframe lock.
             retrain         Left when every lane of the build is locked, or
                             after 16 metaframes with the lanes that are.
DESKEW       down or         The receive map is chosen and the deskew unit
             retrain         aligns its lanes on a common sync word.
EXCHANGE     aligned         The epoch is settled and the side waits for the
                             far side. Left for UP.
UP           up              Data flows. The receiver commits and the
                             transmitter sends numbered beats.
RETRAIN      retrain         Every lane's block lock is dropped, and the side
                             returns to LOCK keeping its link state.
FAIL         down            Too few lanes are healthy. Left for LOCK when
                             enough lanes are healthy again.
===========  ==============  ===================================================

STATE is sent as down until the side has settled an epoch after its own
reset, and as retrain after that, in every state where the table gives both.

At the end of LOCK the side chooses its receive map from the lanes that are
healthy. The 16-lane map is chosen when all 16 lanes are healthy, and
otherwise the 8-lane map of the lowest eight healthy lanes. A retrain that
was not requested through CTRL.RETRAIN never widens an 8-lane map. In D2D
fewer than eight healthy lanes, and in C2C any unhealthy lane, lead to FAIL
and the LINK_FAIL interrupt. In D2D a side also sets LINK_STATUS.LINK_FAIL
and raises LINK_FAIL while the far side reports STATE down after its epoch
has been seen, which the far side does in FAIL and after its own reset. Its
own state machine is not changed by that, so it waits in EXCHANGE as for any
far side that is not aligned, and the packet path retrains and degrades as
before. The tunnel ends its transactions on both sides (:doc:`interface`). The side sends MAP_REQ 1 for the 8-lane map and
0 for the 16-lane map. The far transmitter follows MAP_REQ at its next
metaframe boundary and reports the map it sends in MAP_ECHO.

In EXCHANGE the side reads the first good diagnostic word from the far side.
If it has been reset since it last settled an epoch, it adopts the far
side's PEER field plus one, modulo 8, as its own epoch. At first bring-up the
far side has seen no epoch and sends PEER 0, so both sides adopt 1. The side
then sends STATE aligned with its epoch. It enters UP when a good diagnostic
word from the far side holds all of these:

* STATE aligned or up;
* PEER equal to its own epoch;
* MAP_ECHO equal to its own MAP_REQ.

In D2D the two sides then exchange their next expected sequence numbers with
SEQ_SYNC link beats before any replay or new beat, as described in
:doc:`retry`. Both ends restart the CRC24 accumulation at link-up.

In D2D a lane that is dead at bring-up keeps the side that receives on it in
LOCK for the full 16 metaframes. That side then requests the 8-lane map and
leaves LOCK only once the far transmitter echoes it, and the far side cannot
enter UP before then. With one to eight lanes dead, both sides are in UP at
most 23 metaframes and 500 cycles after both have CTRL.LINK_EN set (it is
set at the end of reset), provided every live lane is locked when the wait
ends. The first of these metaframes is the one then in progress, which can
still have the previous length (2048 blocks after reset), and the cycles
cover four passes through the lane and capture pipeline and the deskew hunt.
With 256-block metaframes after reset and one lane dead each way, UP came
7,527 cycles after CTRL.LINK_EN against a bound of 8,540 (``make test``,
top_ack_window_map8). In C2C a dead lane keeps the link down, because LOCK
ends in FAIL after its 16 metaframes.

A side in UP whose far side reports STATE down or retrain returns to
EXCHANGE and stops sending numbered beats. Its own receive direction keeps
its lock and alignment.

Reset epoch
~~~~~~~~~~~

Each side sends its own 3-bit epoch in EPOCH and the last epoch it has seen
from the far side in PEER. The first epoch seen after a side's own reset is
recorded without further action. Any later change of the far side's EPOCH in
a good diagnostic word with STATE aligned or up is a peer reset. The side
then leaves UP, and the peer reset takes effect only once its own link is
down, so no beat of the old epoch is accepted after the new epoch is known. A retrain
keeps the epoch, so it is never mistaken for a reset.

On a peer reset the surviving side does the following:

* counts PEER_RESET and raises the PEER_RESET interrupt;
* flushes its replay buffer and restarts its sequence numbers, as described
  in :doc:`retry`;
* ends every outstanding requester transaction with SLVERR, empties the
  response buffer and drops the requests not yet sent;
* drops the completer requests of the old epoch not yet issued, finishes
  those already issued on ``m_axi`` and discards their responses, and from
  then on refuses requests whose tag names an earlier far epoch. Its
  receiver takes the new epoch in the exchange only once no address and no
  W beat with strobes of the old epoch waits on ``m_axi``, so the memory
  accepts none of them after the exchange (:doc:`interface`, Requester
  port);
* closes every partial packet on its egress ports with the error flag;
* discards doorbell messages in flight.

The surviving packer is not stopped at a burst boundary. The burst it was
sending when its link went down goes on in the first numbered beats of the
new epoch, so beat 0 can start with data and no burst word. From its own
reset or a peer reset until the first burst or idle word passes, a D2D
receiver takes data with no burst open as the rest of such a burst and drops
it. These words are checked by the CRC24 of the word that closes them, and
the beats that hold them are committed when that word passes, so a damaged
word among them is replayed as any other. They never count as an error, and
traffic toward the reset side resumes after the exchange with the rest of
the cut burst dropped. Once a burst or idle word has passed, data with no
burst open at the start of a beat discards the beat and asks for a replay.

Bursts of a packet that was partly sent before the reset reach the reset
side without their SOP, and that side starts a packet with the error flag
from them, which ends at that packet's EOP. Whole AXI request packets still
in the transmit path carry the old far epoch, and the reset side's completer
discards them. Response packets still in the transmit path carry a tag of
the old epoch of the reset side, which drops them before they enter its
response buffer.

Degrade
-------

Each direction degrades on its own. A lane is unhealthy when ``phy_rx_lock``
is low, block lock or metaframe lock is lost, or its scrambler state is bad.
When a lane of the active 16-lane receive map becomes unhealthy, the
following happens, with R the receiving side and T the far transmitter:

#. R stops committing and discards everything after its commit point.
#. R sends MAP_REQ 1 in its next diagnostic words. While MAP_REQ is 1 the
   HEALTH field carries the eight lanes of the requested map, frozen when the
   request is made, so a lane that recovers or fails while the request is
   pending cannot change the map T adopts.
#. T adopts the 8-lane map of the lowest eight healthy lanes of that HEALTH
   vector. The diagnostic word that closes T's last metaframe in the 16-lane
   map carries MAP_ECHO 1, and the next metaframe is sent in the 8-lane map.
#. R switches its deskew set at the boundary that follows the diagnostic
   word with MAP_ECHO 1. Lanes that kept lock keep their lock and alignment.
#. R asks for a replay, and traffic resumes from the commit point.

While any active lane is unhealthy or a map change is pending, both sides
freeze their count of retry attempts and their retry and acknowledge
timeouts, so a degrade is never overtaken by a retrain. A receiver that
misses the diagnostic word with MAP_ECHO 1 switches at the boundary after the
next good one, and the metaframe between is lost and replayed.

A receiver drops a pending request when a lane of the requested map fails
too. It then sends MAP_REQ 0 and makes no new 8-lane request for six
metaframes, so that T sees the drop before a request with another HEALTH
vector. Without the wait, T could adopt the old map after the new HEALTH was
already on the wire, and the two sides would use different lanes.

T adopts a new HEALTH vector only when MAP_REQ rises, because MAP_ECHO is one
bit and cannot tell two 8-lane maps apart. A retrain leaves MAP_REQ and the
requested map as they are until LOCK decides. LOCK then keeps a pending
request when every lane of its map is healthy and the retrain was not
requested through CTRL.RETRAIN, and drops it otherwise. A move from one
8-lane map to another therefore passes through MAP_REQ 0, T's return to the
16-lane map and the six-metaframe wait before the new request.

A stuck lane is detected within 64 blocks by its block lock, the report and
the adoption take at most two metaframes, and the switch happens at the
third boundary at most. With one replay round trip traffic resumes well
inside eight metaframes. The replay buffer, sequence numbers and commit
point are kept, so no beat and no AXI transaction is lost.

The fields of the far side can come from a lane outside the receive map
(:doc:`link_format`), so the exchange goes on when every lane of an old map
has failed.

An alignment loss in UP does not retrain at once. A stuck lane can overflow
the deskew FIFOs within about 30 cycles, before its block lock drops after
16 invalid headers, so the side waits up to 128 cycles for an active lane to
turn unhealthy and degrades if one does. Only when none does within 128
cycles does it retrain. After a retrain, LOCK decides no earlier than 255
cycles after it is entered, so lane status from before the relock is never
used. T holds its retry freeze until the second metaframe start after it
adopts a new map, which covers a receiver that switches one boundary late.

The map widens again only on a retrain requested through CTRL.RETRAIN. A
lane that fails in an 8-lane map leads to a retrain, which chooses a new
8-lane map or ends in FAIL.

C2C has only the eight lanes of its build and no degrade. A lane that becomes
unhealthy in UP starts a retrain on the same eight lanes. The receiver stops
committing as soon as the link leaves UP, closes every open packet with the
error flag and flags the next packet to end on every channel, since whole
packets can be lost while the link is down. When LOCK ends with all eight
lanes healthy the link comes back through DESKEW and EXCHANGE. Otherwise the
side enters FAIL, sets LINK_STATUS.LINK_FAIL and raises the LINK_FAIL
interrupt, and it leaves FAIL for LOCK once all eight lanes are healthy
again. The flow control holds every channel at XOFF while the link is not
up, so only the bursts already past the XOFF gate are lost.

Retrain
-------

A retrain starts on any of these:

* the deskew unit loses alignment;
* eight consecutive retry attempts make no progress (D2D);
* a lane of an 8-lane receive map becomes unhealthy;
* a write of 1 to CTRL.RETRAIN.

A retrain counts RETRAIN and raises the RETRAIN interrupt. The side drops
block lock on every lane and runs LOCK, DESKEW and EXCHANGE again. The
epoch, the replay buffer, the sequence numbers and the commit point are
kept, and outstanding AXI transactions complete after the link is up again.
A retrain request during a degrade starts the retrain at once.

Receive errors
--------------

Every receive error is counted. In D2D an error in the beat stream discards
everything after the commit point and leads to a replay, as described in
:doc:`retry`. In C2C it is contained by the error flag.

======================  ==========  ================  ==========================
Error                   Detected    Counter           Action
======================  ==========  ================  ==========================
PHY loss of lock        lane rx     PHY_LOCK_LOSS     lane unhealthy
block lock loss         lane rx     BLOCK_LOCK_LOSS   lane unhealthy
metaframe lock loss     lane rx     MF_LOCK_LOSS      lane unhealthy
bad scrambler state     lane rx     SCRAM_BAD         lane unhealthy
framing bits 00 or 11   lane rx     FRAMING           beat error
unknown control form    parser      UNKNOWN           beat error
word out of place       commit      UNKNOWN           beat error
CRC24 failure           parser      CRC24             beat error
sequence mismatch       retry rx    SEQ_GAP           replay (D2D)
no acknowledge          retry tx    ACK_TIMEOUT       replay from the oldest
                                                      beat (D2D)
diagnostic CRC32        lane rx     CRC32             the word's fields ignored
alignment loss          deskew      ALIGN_LOSS        retrain
lost reset calendar     flow ctrl   CRC24             states held until the next
                                                      reset calendar
no good calendar round  flow ctrl   CAL_TIMEOUT       forced XOFF until a good
                                                      round
out-of-band CRC4        oob rx      OOB_CRC4          forced XOFF until a good
                                                      calendar (C2C)
buffer full at commit   commit      POOL_GUARD        commit guard
new peer epoch          link mgr    PEER_RESET        peer reset handling
EOP with error          parser      ERR_PKTS          packet carries the flag
======================  ==========  ================  ==========================

An unhealthy lane leads to a degrade or a retrain as described above. A fall
of ``phy_rx_lock`` also drops the lane's block lock and metaframe lock, which
count BLOCK_LOCK_LOSS and MF_LOCK_LOSS when the lane held them.
FRAMING counts blocks on every block-locked lane of the build, outside the
receive map too (:doc:`link_format`), and a framing error outside the
payload stream is not a beat error. A word out of place is data between an
idle word and the next burst word, or a third burst word in one beat.
Neither is ever sent, so either one shows a control word changed into
another one that still passes CRC24, and it is counted in UNKNOWN with the
control words of a form the link does not use. The commit stage counts it
once per beat that it takes, and in D2D it takes only the beats that the
retry receiver forwards. A beat error in D2D discards everything after the
commit point and asks for a replay. The calendar bits of the failing word
are ignored until the next good word with the reset-calendar bit set.

In C2C a beat error is handled as follows, so that every packet that differs
from what was sent carries the error flag, and every packet that is lost is
followed by a flagged packet on its channel:

* The words of the beat from the first error on are discarded, and every open
  packet on every channel is closed with the error flag.
* Every good burst word among the discarded words names a channel, and so
  does the acknowledge field of every good burst or idle word among them. The
  next packet to end on each channel named is flagged.
* After the error, the data before the first good burst or idle word is
  discarded, and the next packet to end on the channel named in that word's
  acknowledge field is flagged. When the field is 0 no channel is named.
* Two errors with no good burst or idle word between them flag the next
  packet to end on every channel, because the burst opened by the first
  cannot be named.
* After that, a burst without SOP on a channel with no open packet starts a
  packet that carries the error flag, and a burst with SOP on a channel with
  an open packet first closes that packet with the error flag.

An error is any word that fails CRC24, has an unknown form or bad framing
bits, data between an idle word and the next burst word, and a third burst
word in one beat. Data that opens a beat after an idle word at the end of an
earlier beat is an error too. Its words are discarded up to the first good
burst or idle word as after any error, and every open packet is closed with
the error flag. Data with no burst open is discarded without a further error
after a reset, after a link drop and after a beat with an error, until the
next good burst or idle word, because the burst it belongs to is unknown
then. The acknowledge rules cover a damaged burst word whose whole packet
follows it, which would otherwise vanish without a flag. A beat that the
commit guard refuses is handled as an error that names every channel. Skip
words are removed and counted by SKIP_DROP, and they are not errors.

Reset of one domain
-------------------

===============  ===============================================================
Domain           Effect
===============  ===============================================================
core, D2D        The side's ports accept nothing and its lanes send zero. The
                 far side loses lock on every lane and retrains. When reset
                 ends the side brings the link up, adopts a new epoch, and the
                 far side handles a peer reset.
core, C2C        As in D2D. The out-of-band transmitter keeps running and sends
                 every channel XOFF, because the states it takes from the core
                 are XOFF in reset.
``fc_clk``       FC_DATA and FC_SYNC stay 0 while FC_CLK runs. The far receiver
                 sees no FC_SYNC, forces every channel to XOFF and counts
                 OOB_CRC4. The first good round after the reset restores the
                 states. No data is lost, and the lanes are not affected.
``fc_rx_clk``    The core sees the reset through a synchronizer, counts one
                 OOB_CRC4 and forces every channel to XOFF, however short the
                 assertion of ``fc_rx_rst_n``. The receiver
                 searches for FC_SYNC after the reset, and the first good round
                 restores the states. No data is lost.
===============  ===============================================================

A side whose core is reset loses everything it held. What its far side does
is the peer reset handling above.

Flow control
============

Each receive buffer advertises one XON or XOFF state per channel, and the far
transmitter starts a burst on a channel only while that channel is at XON.
XOFF is honoured at the next burst boundary of the channel, so a buffer must
keep room for everything that can still arrive after it decides to turn a
channel off. That room is the buffer's headroom, and each XOFF threshold is
the buffer's depth minus its headroom. In D2D the states travel in the
calendar bits of control words. In C2C they travel on the out-of-band pins.

The AXI response channel (65) is the exception. The requester reserves room
for every response before it sends a request, so the channel is never
flow controlled and responses keep flowing while every packet channel is at
XOFF.

Receive buffers
---------------

=====================  ===========  =====  =========  =========  =========
Buffer                 Depth        Unit   Headroom   XOFF       XON
=====================  ===========  =====  =========  =========  =========
slice pool, D2D        512          rows   228        284        256
slice pool, C2C        512          rows   197        315        256
AXI request buffer     8192         words  3200 min   4064       3584
doorbell buffer        512          words  299 max    212        160
AXI response buffer    3072         words  reserved   none       none
=====================  ===========  =====  =========  =========  =========

A pool row is 16 words, and a beat takes at most one row in each slice. The
pools, AXI request buffer and doorbell buffer exist in D2D, the pools alone
in C2C. The pool and AXI request thresholds are the registers POOL_THRESH and
PROTO_THRESH, and their reset values are the figures above. The AXI request
buffer holds up to 8192 words, and the amount compared with the 12-bit
PROTO_THRESH fields is held at 4095 above that value, so the buffer stays
at XOFF however full it is. The doorbell
thresholds are fixed and hold for every unacknowledged limit.

A buffer turns XOFF when the amount it holds reaches its XOFF threshold and
returns to XON when the amount falls below its XON threshold. A slice pool at
XOFF turns every channel of its slice XOFF. The AXI request buffer controls
channel 64 and the doorbell buffer channel 66. The amount held counts only
committed data, because the commit stage passes on no speculative words.

Headroom
--------

The headroom of a buffer is counted in beats and multiplied by the most the
buffer can take from one beat. Let beat ``b0`` be the commit that takes the
buffer to its XOFF threshold, at cycle ``t0``. Every beat that the buffer can
still take was numbered by the far retry transmitter after ``b0`` and left the
far XOFF gate before the gate saw the new state, or had already passed the
gate. The terms are these, in D2D:

* ``L``, the calendar path: from the commit to the far scheduler sampling the
  new state, including the wait for the entry's chunk.
* ``F``, the forward path: from the numbering of a beat by the far retry
  transmitter to its commit here. ``T = F + L`` is the flow-control loop.
* ``A``, the acknowledge path: from a commit here to the far retry
  transmitter taking its acknowledge. ``Δ = L - A`` is how far the calendar
  lags the acknowledge of the same commit.
* ``H``, the beats past the gate and not yet numbered: the scheduler read
  pipeline, the packer and the rest of the bursts in progress.
* ``U``, the unacknowledged limit (RETRY.UNACK_LIMIT).
* ``C``, one calendar round lost to a reverse-direction error. After a word
  that fails CRC24 the receiver ignores calendar bits until the next good
  word with the reset-calendar bit, while acknowledges resume at the next good
  word.

Two bounds hold for the beats numbered after ``b0`` before the gate closes at
``t0 + L``:

* Rate. At most one beat is numbered per cycle. When ``b0`` was committed on
  its first transmission it was numbered at ``t0 - F`` or later, so at most
  ``F + L = T`` beats follow it.
* Window. While ``b0`` is unacknowledged the transmitter numbers at most
  ``U - 1`` beats after it. Its acknowledge reaches the transmitter at
  ``t0 + A`` at the earliest, and from then until ``t0 + L`` at most
  ``L - A`` more beats are numbered, so at most ``U + Δ`` follow it. This bound
  holds with or without errors.

After a receive error ``b0`` can be committed long after it was numbered, in
a replay that commits the whole window at once, and only the window bound
applies. Without errors both apply. The worst case is therefore

``headroom = H + C + max(T, U + Δ)``

The sum ``U + H + T`` counts the beats numbered while the acknowledge of
``b0`` travels twice, since a transmitter with a full window numbers no beat
until that acknowledge arrives. The larger of ``U`` and ``T`` plus ``H``
misses ``Δ``: the beats numbered between the acknowledge of the replayed
window and the XOFF arriving. ``C`` covers one reverse-direction error in a
loop. More errors in one loop can delay the calendar further, up to the
calendar age limit (CAL_TIMEOUT), and that case is left to the commit guard.

In C2C there is no replay and no acknowledge, so only the rate bound applies,
with ``T`` the out-of-band loop at one beat per two cycles in the 8-lane map.

D2D loop
~~~~~~~~

The loop as built is measured by ``make test`` (``top_fc_loop_mf2048``):
slice 0 of side b fills with every sink stalled while side a sends to slice 0
alone, with 32 blocks of skew in both directions, the 16-lane map and the
reset configuration, metaframe 2048 blocks included. ``top_fc_loop`` runs
the same at a metaframe of 256 blocks (column At 256). The calendar path
``L`` is taken for every channel of the slice, and the last channel to see
XOFF is judged, because the chunks of one round carry the channels of a
slice up to one round apart. The test prints
each path and fails when the loop exceeds the figures that the thresholds
below are derived from.

=======================================================  ========  ========  ============
Path                                                     Measured  At 256    Used
=======================================================  ========  ========  ============
``L``, commit to the far scheduler's XOFF, channel 0     82        79
``L``, the same for the last channel of the slice        88        87
``F``, beat numbered to its commit at the far side       86        88
``A``, commit to the acknowledge at the far transmitter  79 to 85  79 to 86
``T = F + L``, the loop, channel 0                       168       167       176
``T``, the loop of the last channel                      174       175       188
``Δ = L - A``, channel 0, with the shortest ``A``        3         0         8
``Δ``, the last channel                                  9         8         20
``H``, gate closed to the last row, beyond ``F``         8         6         12
``C``, one calendar round                                                    12
beats numbered and not acknowledged, at most             158       158       ``U`` = 184
=======================================================  ========  ========  ============

``H`` is measured as the cycles from the gate closing to the last row gained,
beyond the longest forward path. By design at most ``2 x BurstMax / 8`` words
of a channel (four beats) leave the packer after the scheduler samples XOFF,
and the scheduler and packer hold up to four beats more, which the measured
figure exceeds by the pacing stalls of the lanes. ``C`` is a round of five
control words at most 33 words apart, 11 beats plus pacing stalls. The used
figures round the measured ones up. The last channel of a slice can see a
new state up to one round ``C`` after channel 0, so its used ``T`` and ``Δ``
are those of channel 0 plus 12. An earlier run of the design measured 84
cycles for ``L`` of channel 0 and 11 for ``H``, so the used figures keep
their margin over every run. The acknowledge round trip of every case that
lengthens it is measured by ``top_ack_window`` (:doc:`pipeline`).

With the reset ``U = 184`` the headroom is ``12 + 12 + max(188, 184 + 20)
= 228`` beats. The window term is the larger one, so the headroom grows
with ``U``, and ``U`` is set from the acknowledge round trip (:doc:`pipeline`).

Thresholds
~~~~~~~~~~

Every D2D reset threshold follows from the headroom ``228``:

* a slice pool takes at most one row per beat, so POOL_THRESH.XOFF is
  ``512 - 228 = 284`` rows. POOL_THRESH.XON is 256 rows, above the loop
  of 188 rows that the egress can drain while a new XON travels, so the pool
  does not run dry at the return to XON.
* the AXI request buffer takes up to 16 words per beat and needs
  ``16 x 228 = 3648`` words of headroom, so its XOFF may be as high as
  ``8192 - 3648 = 4544``. PROTO_THRESH has 12-bit fields and the buffer's
  amount is held at 4095 above that, so the reset XOFF is 4064 and XON 3584.
* a beat holds at most one doorbell, and the doorbell buffer holds 512
  messages in one RAM of 512 x 64 bits. Its thresholds are fixed and hold
  for every ``U`` up to 255: ``512 - (12 + 12 + 255 + 20) = 213``, so XOFF
  is 212 words and XON 160. They are ``AZD_MSG_XOFF`` and ``AZD_MSG_XON``
  in ``azd_defs.vh``, computed there from the depth ``AZD_MSG_DEPTH`` and
  the headroom of 299 beats, and ``sw/azd_regs.h`` gives the same figures.

When RETRY.UNACK_LIMIT is changed, the pool and AXI request thresholds must
follow: POOL_THRESH.XOFF is ``512 - (24 + max(188, U + 20))`` rows and
PROTO_THRESH.XOFF at most ``8192 - 16 x (24 + max(188, U + 20))`` words,
within its 12-bit field.

C2C loop
~~~~~~~~

The C2C thresholds come from the loop as built. The out-of-band part, from a
change of the states offered to ``azd_oob_fc_tx`` to the good round that
carries it reaching the far core, is measured by the ``oob_fc`` bench
(``oob_loop`` and ``oob_loop_b``, 40 random changes each with ``fc_clk``
drifting by up to 3000 ppm). Its worst case over seeds 2, 3, 11 to 14, 21
and 22 of the loop test was 293 cycles (seed 12). The other steps are the
pipeline figures of :doc:`pipeline`, with the 11 cycles by which the forward
path exceeds its budget.

==========================================================  =======
Step                                                        Cycles
==========================================================  =======
pool count updated and compared                             3
out-of-band part, measured worst case                       293
calendar entry to ``fc_xon`` and sampled by the scheduler   3
stamp for beats past the gate                               4
stamp to CRC24 check, 8-lane map, as built                  69
commit and pool write                                       5
total, against a budget of 380                              377
==========================================================  =======

The out-of-band part holds up to 3 ``fc_clk`` periods for the states to
reach the transmitter through their synchronizers, up to one round of
waiting for the next round start, the round itself, and the check and
crossing on the far side. The first pair of a round leaves on the edge that
takes its snapshot, and the receiver queues the result of a round in the
period after its last pair, so a good round enters the result handshake two
``fc_rx_clk`` periods after the edge that ends it. At one beat per two cycles
the loop brings 189 beats, and with ``H`` the headroom is 197 rows, so
POOL_THRESH.XOFF is 315.

A good round waits one ``fc_rx_clk`` period in the same queue as a failed round
before it enters the result handshake, so a failure in the next period goes
with it. A shorter path that let it enter at once delayed a following
failure past the XOFF bound of the top-level out-of-band fault tests.

The ``top_c2c_fc_loop`` test measures the loop at the top level. Slice 0 of
side b fills with its sinks stalled while side a sends 1518-byte packets to
that slice alone, four times in one run so that the XOFF meets the round at
different points. The test fails when the loop exceeds 380 cycles or the
rows gained after the threshold exceed the headroom. The figures above
come from the unit bench, and the top-level tests have not been run with this
out-of-band path.

The ``top_c2c_sink_stall`` test checks the result under mixed traffic: with
every sink of one side stalled under uniform 64 to 1518-byte traffic on all
channels, the pools peaked 121 rows past a threshold of 298 (``make test``,
seed 1). The figure is below the headroom
because a beat carries words of both slices only part of the time, so this
run is bounded by its sources and does not measure the loop itself.

Transmitter
-----------

The scheduler gates each burst start with ``fc_xon[c]``. A burst that has
started is finished. The scheduler counts the data words of each channel that
it has issued and that have not yet left the packer, and it starts a burst
only while that count plus the burst is at most ``16 x H``, 128 words with the
budget ``H = 8``. The bound does not depend on BurstMax.

The testbench checks it as follows. Take a rising edge of ``clk`` at which
``fc_xon[c]`` is low, so that the scheduler samples XOFF there. The data words
of channel ``c`` in the beats that leave the packer at later edges (edges
with ``map_tx_adv & ~rt_pk_hold``), up to the next edge at which
``fc_xon[c]`` is sampled high, number at most 128. Control words are not
counted. Replayed beats leave the retry transmitter and not the packer, so
they are not counted either.

In-band calendar
~~~~~~~~~~~~~~~~

The receiver takes calendar bits from every burst, idle and link word that
passes CRC24, including words in beats that are discarded as duplicates or
that follow an error. It counts chunks the same way the transmitter does. A
good word with the reset-calendar bit set carries chunk 0, and each good word
after it carries the next chunk. A word's 16 entries take effect as soon as
the word is checked.

After any word that fails CRC24 or has an unknown form, the receiver ignores
calendar bits until the next good word with the reset-calendar bit set and
holds the previous states meanwhile. A lost reset-calendar bit is therefore
recovered at the next round.

Calendar age
~~~~~~~~~~~~

A transmitter keeps its last calendar states only for a bounded time. A
round is complete and good when chunks 0 to 4 arrive in order and each
passes CRC24. Every channel except 65 is treated as XOFF while either holds:

* no complete good round has arrived in the last CAL_TIMEOUT cycles;
* its own receiver is not aligned.

The forced XOFF ends with the next complete good round. The reset value of
CAL_TIMEOUT exceeds two round times. In D2D a round takes at most 24
cycles in the 8-lane map, and the reset value is 64. In C2C a round is 136
cycles, and the reset value is 288. The good rounds on either side of one
failed out-of-band round reach the core two rounds (272 cycles) plus the
crossing apart, so one failed round can also count CAL_TIMEOUT once. The
CAL_TIMEOUT counter counts each cycle in which the
forced XOFF starts.

Share limit
~~~~~~~~~~~

A channel is advertised XOFF on its own while it holds references in more
rows of its slice pool than SHARE_LIMIT (24 after reset). A row is freed only
when every word in it has left, so a channel whose sink is stalled keeps
whole rows that it shares with other channels, and the limit therefore
counts rows rather than words. Each burst segment written to a row is one
reference, so the count is an upper bound of the rows the channel keeps from
being freed, and with short bursts packed into one row the limit can act at
a third of SHARE_LIMIT.

The channel's own XOFF travels the same loop as the pool's, so after it
passes its limit a channel gains at most the headroom, with or without
receive errors. A stalled channel therefore holds at most
``SHARE_LIMIT + 228`` rows in D2D, and it stays below POOL_THRESH.XOFF when
``SHARE_LIMIT <= 284 - 228 - 1 = 55``. The reset value of 24 leaves room for
two stalled channels in one slice (``2 x 24 + 228 = 276``) before the slice
turns XOFF, so the other channels of a slice keep flowing while one or two of its
sinks are stalled, before and after a replay. In C2C the headroom is 197 rows
and the bound is ``24 + 197 = 221`` against 315. The limit is a fairness
measure, and the pool threshold alone guarantees that no pool overflows.

Commit guard
~~~~~~~~~~~~

The commit stage never writes a beat that a buffer cannot take. It checks
both slice pools and, in D2D, the AXI request buffer and the doorbell buffer
for every beat that holds words of their channels. The AXI response buffer
is not checked, because the reservation keeps room for every response. In D2D it
discards the beat and everything after the commit point and asks for a
replay, as for a receive error. This counts POOL_GUARD but not as a failed
attempt toward a retrain. LINK_STATUS.ATTEMPTS does not move, and refusals
alone never retrain the link, however long the buffer stays full
(:doc:`retry`). The request of each refusal restarts the far replay and its
acknowledge timer within the request round trip that the retry timeout
covers, so refusals alone cause no acknowledge timeout either. In C2C the
beat is dropped, every open packet is closed with the error flag and the
next packet to end on every channel is flagged. With the thresholds above
the guard acts only when more than one reverse-direction error delays the
calendar within one loop (term ``C``), and the testbench expects the
POOL_GUARD counter to stay zero, except in ``top_guard_no_attempt``, which
sets POOL_THRESH.XOFF to 500 rows so that the guard acts. Every top-level test also checks that no pool holds more than its XOFF
threshold plus the headroom of its unacknowledged limit.

Out-of-band calendar
--------------------

In C2C each side sends the 64 packet-channel states of its own pools on
FC_DATA. The receiver samples FC_DATA and FC_SYNC on the incoming FC_CLK,
checks the CRC4 of each round, and passes each good calendar into the core
clock through a handshake synchronizer. The transmitter's ``fc_xon`` takes
the new states when they arrive.

A round that fails CRC4, or whose FC_SYNC is missing or out of place, forces
every channel to XOFF until a good calendar arrives, and counts OOB_CRC4. The
receiver's rules and the crossing delays are given in :doc:`interface`. A
stopped FC_CLK delivers no calendar at all, and the calendar age rule forces
XOFF after CAL_TIMEOUT cycles.

AXI response reservation
------------------------

The requester's response buffer is 3072 words, which holds the responses of
one read of 256 beats with room to spare. Before accepting a request the
requester reserves the response size of :doc:`link_format` in that buffer,
one word for a write and ``1 + 9n`` words for a read of ``n`` beats. The
reserved words are released as the response unit reads them from the buffer
into its B and R output queues of two entries each. A
request whose reservation does not fit waits with its ready signal low. The
buffer therefore cannot overflow, and the far completer sends responses
without flow control.

Transmit queues
---------------

Each channel's transmit queue holds 256 words. It must cover the lookahead
of ``BurstMax + BurstMin`` (40 words with the reset values) plus the refill
loop, so that one channel of large packets can keep its port busy at 16
words per cycle. The refill loop budget is 5 cycles: ``chan_space`` updated,
the source responds, the queue write, the new length seen by the scheduler,
and the read. That is 80 words, and ``40 + 80 = 120`` words fit in 256.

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
slice pool, D2D        512          rows   318        194        128
slice pool, C2C        512          rows   198        314        256
AXI request buffer     8192         words  5088       3104       2560
doorbell buffer        512          words  413 max    96         64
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

The headroom of a buffer in D2D is the sum of three terms, each counted in
beats and multiplied by the most the buffer can take from one beat:

``headroom = U + H + T``

* ``U`` is the unacknowledged limit (RETRY.UNACK_LIMIT, 160 after reset).
  After a receive error no commit happens and so no XOFF is raised, while the
  transmitter keeps sending until ``U`` beats are unacknowledged. After the
  replay every one of them commits.
* ``H`` is what is held between the XOFF gate and the retry transmitter: the
  scheduler read pipeline, the packer and the bursts already past the gate.
  Its budget is 8 beats.
* ``T`` is the flow-control loop below, in beats at one beat per cycle.

In C2C there is no replay, so ``U`` is zero, and ``T`` is the out-of-band
loop at one beat per two cycles in the 8-lane map.

With the budgets ``H = 8`` and ``T = 150`` the D2D sum is ``U + 158`` beats.
A pool takes at most one row per beat, so its headroom is 318 rows in D2D
and 198 rows in C2C. The AXI request buffer takes up to 16 words per beat,
so its headroom is ``16 x 318 = 5088`` words. A beat holds at most one
doorbell, so the doorbell buffer needs ``U + 158`` words, at most 413 with
``U = 255``.

When RETRY.UNACK_LIMIT is changed, the D2D thresholds must follow:

* ``POOL_THRESH.XOFF = 512 - (U + 158)``;
* ``PROTO_THRESH.XOFF = 8192 - 16 x (U + 158)``.

Both stay positive for every ``U`` up to 255.

D2D loop
~~~~~~~~

The loop runs from the commit that takes a buffer to its threshold to the
arrival of the last beat that passed the XOFF gate before the gate saw the
new state. The beats held past the gate are counted in ``H`` and their
pipeline is left out here. The figures are budgets that the RTL must meet,
at 360 MHz.

=====================================================  =======
Step                                                   Cycles
=====================================================  =======
pool or buffer count updated after the commit          2
threshold compare to the calendar vector               2
wait for the entry's chunk, one calendar round         12
calendar stamped and CRC24 computed                    4
stamp to CRC24 check on the far side                   56
calendar entry to ``fc_xon``                           2
scheduler samples ``fc_xon``                           1
retry transmitter and stamp for beats past the gate    6
stamp to CRC24 check on the near side                  56
sequence check, commit and buffer write                7
total, budget 150                                      148
=====================================================  =======

The calendar round is 12 cycles at most because consecutive control words
are at most ``BurstMax / 8 + 1 = 33`` words apart, so five chunks take at
most 165 words, or 11 beats plus pacing stalls. In the 8-lane map every step
takes the same or more cycles, but a beat takes two rows, so fewer beats
arrive in the loop and the 16-lane figures cover it.

C2C loop
~~~~~~~~

==========================================================  =======
Step                                                        Cycles
==========================================================  =======
pool count updated and compared                             4
handshake into the ``fc_clk`` domain, 3 periods             12
wait for the next round and send it, 68 periods             272
CRC4 check and handshake into the core clock                11
calendar entry to ``fc_xon`` and sampled by the scheduler   3
stamp for beats past the gate                               4
stamp to CRC24 check, 8-lane map                            58
commit and pool write                                       5
total, budget 380                                           369
==========================================================  =======

The out-of-band transmitter samples the states at the start of each round. A
change that just misses one start waits a round and is then sent in the
next, and the receiver accepts a calendar only after its CRC4, so the worst
case is two rounds. At one beat per two cycles the loop brings 190 beats,
and with ``H`` the headroom is 198 rows.

Transmitter
-----------

The scheduler gates each burst start with ``fc_xon[c]``. A burst that has
started is finished. After the scheduler samples ``fc_xon[c]`` low, at most
``2 x BurstMax / 8`` data words of channel ``c`` (64 words with the reset
BurstMax) leave the packer: the rest of the burst in progress and one burst
already read. Replayed beats are not counted, since they were sent before.
This is the bound the testbench checks.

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

The forced XOFF ends with the next complete good round. CAL_TIMEOUT covers
two round times with margin. In D2D a round takes at most 24 cycles in the
8-lane map, and the reset value is 64. In C2C a round is 136 cycles, and the
reset value is 288. The CAL_TIMEOUT counter counts each cycle in which the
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

Without receive errors a channel gains at most ``H + T`` rows after it
passes its limit (158 in D2D, 198 in C2C). With the reset values a single
stalled channel therefore stays below POOL_THRESH.XOFF (182 against 194 in
D2D, 222 against 314 in C2C), and the other channels of its slice keep
flowing. After a replay it can take its slice past the threshold until its
sink resumes. The limit is a fairness measure, and the pool threshold alone
guarantees that no pool overflows.

Commit guard
~~~~~~~~~~~~

The commit stage never writes a beat that a buffer cannot take. It checks
both slice pools and, in D2D, the AXI request buffer and the doorbell buffer
for every beat that holds words of their channels. The AXI response buffer
is not checked, because the reservation keeps room for every response. In D2D it
discards the beat and everything after the commit point and asks for a
replay, as for a receive error. This counts POOL_GUARD but not as a failed
attempt toward a retrain. In C2C the beat is dropped and every open packet
is closed with the error flag. With the thresholds above the guard never
acts, and the testbench expects the POOL_GUARD counter to stay zero.

Out-of-band calendar
--------------------

In C2C each side sends the 64 packet-channel states of its own pools on
FC_DATA. The receiver samples FC_DATA and FC_SYNC on the incoming FC_CLK,
checks the CRC4 of each round, and passes each good calendar into the core
clock through a handshake synchronizer. The transmitter's ``fc_xon`` takes
the new states when they arrive.

A round that fails CRC4, or a period of more than one round without FC_SYNC,
forces every channel to XOFF until a good calendar arrives, and counts
OOB_CRC4. A stopped FC_CLK delivers no calendar at all, and the calendar age
rule forces XOFF after CAL_TIMEOUT cycles.

AXI response reservation
------------------------

The requester's response buffer is 3072 words, which holds the responses of
one read of 256 beats with room to spare. Before accepting a request the
requester reserves the response size of :doc:`link_format` in that buffer,
one word for a write and ``1 + 9n`` words for a read of ``n`` beats. The
reservation is released word by word as responses leave on ``s_axi``. A
request whose reservation does not fit waits with its ready signal low. The
buffer therefore cannot overflow, and the far completer sends responses
without flow control.

Transmit queues
---------------

Each channel's transmit queue holds 128 words. It must cover the lookahead
of ``BurstMax + BurstMin`` (40 words with the reset values) plus the refill
loop, so that one channel of large packets can keep its port busy at 16
words per cycle. The refill loop budget is 5 cycles: ``chan_space`` updated,
the source responds, the queue write, the new length seen by the scheduler,
and the read. That is 80 words, and ``40 + 80 = 120`` words fit in 128.

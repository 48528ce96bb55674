Link retry
==========

In the D2D build every beat that the packer emits is numbered, kept in a
replay buffer and acknowledged by the far receiver once all of its words are
committed. A receiver that finds an error discards everything after its
commit point and asks the far transmitter to go back to the first beat it
has not committed. The transmitter answers with a REPLAY_START link beat and
sends the beats again from its buffer, then continues with new beats. The
rules of this chapter were settled in the Murphi models described at the
end, and each counterexample the models found is listed there with the test
that reproduces it.

The transmit side is ``azd_retry_tx`` and the receive side is
``azd_retry_rx``. Both are absent in C2C.

Numbering and acknowledges
--------------------------

Each numbered beat carries an 8-bit sequence number, counted modulo 256. The
number travels in the sequence field of the idle control words of the beat
and in the CRC24 of every burst and idle word (the sequence fold of
:doc:`link_format`), so every beat with a burst or idle word checks it. The
receiver keeps its own count and checks it against every sequence field and
every fold it sees. A data run is at most 63 words, so a row lost or repeated
without a bit error is seen at the first burst or idle word after it, before
anything behind it is committed.

The acknowledge field of every burst and idle word is the sender's receive
side next expected number: every beat below it has been committed whole.
It is taken from the commit point (``cm_commit_seq``) when the word is
stamped, so a replayed beat carries a fresh acknowledge. A transmitter takes
the acknowledge of every burst or idle word that passes CRC24 with the fold
of the receiver's running count, in duplicate and discarded beats alike, and
the request number of every RETRY_REQUEST and SEQ_SYNC is taken as an
acknowledge too. The running count (``rr_count``) follows every numbered beat
in every state outside a halt and is loaded from every REPLAY_START, so it
equals the forwarding count in LIVE and DISCARD. An acknowledge is therefore
checked by all 24 bits even in a beat that is dropped, and after a slip
acknowledges are ignored until the next REPLAY_START. A value outside the window (below
the oldest unacknowledged beat or above the next number) is ignored.

The transmitter holds at most ``RETRY.UNACK_LIMIT`` unacknowledged beats
(default 184, at most 255). The limit stops at 255 because the window is
kept as the difference of two 8-bit numbers, so 256 outstanding beats would
read as none. At most 255 of the 256 replay buffer entries are in use.
The default covers the longest acknowledge round trip of an error-free link
with a margin (:doc:`pipeline`). Values below 8 act as 8, because a window must
hold a longest run of data words (63 words of BurstMax, five beats) and the
beat with its closing word, or the last beats can never be committed. With
the window full the transmitter holds the packer and sends IDLE link beats.
Beats that the packer marks empty are numbered and sent like any other, so
the closing words of a burst are never held back.

Commit point
------------

The commit point is the position just after the last burst or idle word
that passed CRC24 in the accepted stream. It is kept by the commit stage
and reported as a beat number and word position. The acknowledge is that
beat number, so a partly committed beat stays unacknowledged. Link words
never move the commit point: they are dropped by the retry receiver and are
transparent to the CRC24 accumulation, so the next burst or idle word after
a link beat covers the data on both sides of it.

Link beats
----------

A link beat is unnumbered and made of 16 copies of one link control word,
each with its own calendar chunk and CRC24. The receiver uses the first copy
that passes CRC24, so a link beat is lost only when every copy fails. A beat
whose words all fail cannot be told from a damaged numbered beat and is
treated as one.

==============  ===================  ===========  =====================================
Type            Sequence field       Request id   Sent
==============  ===================  ===========  =====================================
IDLE            next number          generation   before link-up, before the exchange,
                                                  with the window full, in a gap of the
                                                  replay read-ahead, and directly
                                                  before every REPLAY_START
RETRY_REQUEST   next expected        new id       after a rollback or a retry timeout
REPLAY_START    first replayed beat  echoed id    in answer to a request, or on an
                                                  acknowledge timeout
SEQ_SYNC        next expected        new id       after link-up and after a degrade
==============  ===================  ===========  =====================================

The transmitter sends a link beat in place of the next beat, in this
priority: a request of its own receiver, a pending REPLAY_START, a replayed
beat, a new beat. RETRY_REQUEST and SEQ_SYNC are handled alike by the far
transmitter. They differ in that only a RETRY_REQUEST counts a replay on the
REPLAY counter and can be a retry attempt.

Transmitter
-----------

A request or an acknowledge timeout starts a replay. The transmitter first
takes the request number as an acknowledge, then latches its oldest
unacknowledged beat as the first beat to replay, sends REPLAY_START with that
number and the request id, and sends every beat from there up to the last
one numbered. New beats follow. An acknowledge timeout uses the id of the
last request received. The first replayed number is never above the far
commit point, because acknowledges never are, and every beat from it is
still in the buffer, because no new beat is written from the request until
the replay ends.

A request that arrives during a replay, or before its REPLAY_START is sent,
restarts it. The beat being sent is finished first, the read-ahead is
flushed and a new REPLAY_START follows. Requests carry no state at the
transmitter beyond the id to echo.

Receiver
--------

The receiver has four states. It forwards beats to the commit stage only in
LIVE, and the first beat forwarded after a replay carries ``rr_resume``.

=======  ===================================================================
State    Meaning
=======  ===================================================================
LIVE     the commit stage is running and the count is right
SETTLE   an abort was sent, and the final commit point is awaited; the
         retry timeout moves it to WAIT if no rollback comes
WAIT     the commit stage has stopped, a request is pending or outstanding
DISCARD  a REPLAY_START was accepted, beats below the commit point are
         being counted and dropped
=======  ===================================================================

Every message has a defined effect in every state. A beat that does not
fit the state is an error and leads to a new request, never to a silent
change of the count.

====================  ============  ======  =======  ====================
Beat                  LIVE          SETTLE  WAIT     DISCARD
====================  ============  ======  =======  ====================
numbered, good,       forward,      drop    drop     below the commit
count matches         count                          point drop and count,
                                                     at it resume and go
                                                     LIVE
numbered, damaged     forward (the  drop    drop     request, WAIT
                      commit stage
                      rolls back)
sequence field or     abort,        drop    drop     request, WAIT
fold off the count    SETTLE
REPLAY_START with an  abort,        drop    accept,  restart the count
id of ours, after an  SETTLE                DISCARD
IDLE link beat, not
held by the
completer
the same, held by     abort,        drop    drop     request, WAIT
the completer         SETTLE
REPLAY_START with     abort,        drop    drop     request, WAIT
another id, or with   SETTLE
no IDLE before it
other link beat       ignore        ignore  ignore   ignore
====================  ============  ======  =======  ====================

A rollback of the commit stage (``cm_rollback``, after a damaged word, an
abort or the commit guard) moves LIVE and SETTLE to WAIT, and a request is
sent once the commit stage has stopped. The commit point is then final and
stays put until the resume, so the discard in DISCARD is exact. An
unexpected REPLAY_START in LIVE (an acknowledge-timeout replay, or the
answer to a request already answered) cannot be followed inline, because
beats still inside the commit pipeline may move the commit point. The
receiver aborts instead and asks again.

The discard counts beats from the first replayed number and drops each one
until the count reaches the commit point. The beat at the commit point is
forwarded with ``rr_first`` set to the commit position, so its committed
words are skipped, and ``rr_resume`` makes the commit stage restore the
burst state of the commit point. The comparison is modulo 256 and exact,
since the replay starts no more than the window below the commit point.

Request ids
-----------

Each request (RETRY_REQUEST or SEQ_SYNC) takes the next 8-bit id. The
receiver accepts a REPLAY_START whose id is one of the requests it has sent
since the link last came up or the last degrade ended. Older ids are
stale: they answer requests sent before rows could have been lost, and the
beats after them may be incomplete. An answer to an earlier request of the
same interval is safe, because its first number is not above the commit
point and every beat after it was sent after the interval began. An id comes
round again only after 256 requests, far longer than an answer can stay in
flight.

Requester generation
--------------------

The tunnel requester of each side counts its failures in a 3-bit generation
(:doc:`link_format`, TAG), and the far completer refuses requests of any
other generation. The generation reaches the far completer in the link
beats of the exchange, in stream order ahead of the replay. The link
control word has no spare field, so the generation travels in the
request-id field of IDLE link beats, and the transmitter sends an IDLE link
beat directly before every REPLAY_START. Only link beats (a request of its
own receiver) may come between the two.

The receiver keeps the generation of the last good IDLE link beat and
forgets it at every numbered or damaged beat and at every halt. It accepts a
REPLAY_START (in WAIT or DISCARD) only while it holds a generation, and in
that cycle it passes the generation to the completer (``rr_far_gen``). Every
beat forwarded after that acceptance was sent after the REPLAY_START, so it
reaches the completer behind the new generation. A REPLAY_START whose IDLE
beat was lost is dropped like one with a stale id, the retry timeout asks
again, and the transmitter sends a new pair. The completer's value changes
at no other time, in particular not at a failure of its own side.

The pair is safe because the generation of a side changes only while its
link is down for a failure or a peer reset, which takes the far link down
too (the far side sees RETRAIN, DOWN or a new epoch in the diagnostic words
before its own link can come up again), and a halt of the far receiver
forgets the generation it holds. An IDLE beat sent before a change can
therefore never pair with a REPLAY_START sent after it.

Completer hold
--------------

A new far generation or epoch is pending from the IDLE link beat whose
generation differs from ``rr_far_gen``, and from every ``lm_peer_reset``,
until the receiver accepts a REPLAY_START. While it is pending
(``rr_fence_pend``) the completer presents no new request on ``m_axi`` and
sends the remaining beats of writes already presented with WSTRB zero. A
request already presented cannot be withdrawn, because AXI4 keeps VALID and
the payload until the handshake, so the completer reports ``cpl_quiet``
when no address and no W beat with nonzero strobes waits for its ready
signal, counting a handshake in the same cycle as done. A REPLAY_START that
would take a pending generation or epoch while ``cpl_quiet`` is low is held:
it is dropped in WAIT, and in DISCARD it ends the discard with a request. The
generation pair and the far transmitter are unchanged, so every beat after
the held REPLAY_START is replayed later.

Every request sent from a hold until the completer is quiet again is a
SEQ_SYNC. It counts no attempt and no REPLAY, and it makes the far transmitter
restart its replay, which restarts its acknowledge timer. The retry timeout
keeps running and sends such a SEQ_SYNC on expiry, so the far acknowledge
timeout, which must be longer, never fires during a hold and the far side
counts no attempt either. When ``cpl_quiet`` rises the receiver sends a
SEQ_SYNC at once instead of waiting for the timeout, and the exchange
completes one request round trip later. Nothing is committed during a hold,
so the far transmitter keeps every beat of the window and the packet
channels, doorbells and requests behind the hold lose and repeat nothing.
With RETRY_TIMEOUT 0 only the rise of ``cpl_quiet`` asks again, and a hold
longer than eight acknowledge timeouts then ends in a retrain of the far
transmitter.

A memory that accepts every address and W beat in the cycle it is presented
never holds the exchange, because the completer stops presenting in the
cycle after the IDLE link beat and the REPLAY_START comes at the earliest in
that cycle.

=================  =====  ===  ==============================================
Signal             Width  Dir  Meaning
=================  =====  ===  ==============================================
rr_fence_pend      1      out  a new far generation or epoch is pending, from
                               flops
cpl_quiet          1      in   the completer presents no address and no W
                               beat with strobes that waits for its ready
                               signal, from ``m_axi`` in the same cycle
=================  =====  ===  ==============================================

Timeouts and attempts
---------------------

======================  ========================  ==========================
Timer                   Runs                      On expiry
======================  ========================  ==========================
retry timeout           in SETTLE, WAIT and       RETRY_REQUEST with a new
(RETRY_TIMEOUT)         DISCARD, restarted by     id
                        every
                        request, accepted
                        REPLAY_START and
                        discarded beat
acknowledge timeout     while beats are           replay from the oldest
(ACK_TIMEOUT)           unacknowledged,           unacknowledged beat
                        restarted by progress
                        and every replay
======================  ========================  ==========================

Both count core cycles, and 0 switches the timer off. The retry timeout
must exceed the request round trip plus the discard of a full window, and
the acknowledge timeout must exceed the retry timeout, so that normal
recovery is never cut short. A shorter retry timeout still makes progress,
because the answer to any recent request is accepted.

A receive attempt is a RETRY_REQUEST, and a SEQ_SYNC is never one. Nor is
a request that follows a refusal of the commit guard. The commit stage marks
such a rollback with ``cm_guard``, and the request it leads to moves neither
the count nor the retrain decision, because the beat was refused for want of
room and not damaged (:doc:`flow_control`, Commit guard). A retry timeout
while that request is unanswered is an attempt as for any other request. A
transmit attempt is an acknowledge timeout. Each count is cleared by
progress (the commit point or the far acknowledge moving on) and at link-up.
When a ninth attempt without progress would start, the unit raises
``rt_retrain_req`` instead, which makes eight failed attempts force a
retrain. Replays, acknowledge timeouts and sequence gaps are counted in
REPLAY, ACK_TIMEOUT and SEQ_GAP.

Degrade, retrain and reset
--------------------------

While ``lm_retry_freeze`` is high (an active lane is unhealthy or a map
change is pending, on either side) the receiver stops: it aborts if it was
LIVE, drops every beat and sends no request. Both timers and both attempt
counts hold. Rows lost or damaged during the switch are therefore
harmless. When the freeze ends, the receiver sends SEQ_SYNC and resumes from
its commit point. The transmitter keeps sending and answering requests
during the freeze, since the other direction may be healthy.

A retrain drops ``lm_link_up``. Beats in flight are lost. The replay
buffer, the numbers and the commit point are kept. The transmitter sends
IDLE link beats until it has received a SEQ_SYNC or RETRY_REQUEST after
link-up, and then answers it with REPLAY_START. Each receiver sends SEQ_SYNC
when the link comes up, so the two sides exchange their next expected
numbers before any replay or new beat.

A peer reset is a new epoch. The surviving transmitter empties its replay
buffer and restarts its numbers at 0. The surviving receiver restarts its
link numbering at 0 as well. The commit stage keeps its own count, and
``azd_retry_rx`` maps between the two with an offset taken in the cycle after
``lm_peer_reset``. A commit point inside a beat moves to the start of the
next beat in that cycle. Beats in flight and beats not yet acknowledged are
lost, as every transfer of the old epoch is.

Assumptions about the link
--------------------------

The protocol relies on these properties of the lane layer and the link
manager. The models assume them, and a unit that breaks one can lose or
duplicate data.

* While ``lm_link_up`` is high and ``lm_retry_freeze`` is low, a row lost or
  inserted is whole (all lanes of the map together). Damage is flagged per
  word (bad framing, unknown form, CRC24), and a whole row lost or repeated
  is caught by the sequence fold of the next burst or idle word. A slip of
  exactly 256 rows would pass, which a lane layer that slips at most one row
  at a time cannot produce between two burst or idle words.
* ``lm_peer_reset`` is pulsed while ``lm_link_up`` is low, before the rise
  that ends that bring-up.
* A retrain holds ``lm_link_up`` low for at least one cycle.
* The commit stage rolls back once for an abort while it is running, ignores
  an abort while stopped, and commits nothing after a rollback until a beat
  with ``rr_resume``. Its commit point is final when ``cm_rollback`` is seen.

Signals between the retry units
-------------------------------

The two units of one side talk through these signals, besides the buses of
:doc:`microarchitecture`.

==================  =====  ===================================================
Signal              Width  Meaning
==================  =====  ===================================================
rr_req_valid        1      send a request link beat
rr_req_sync         1      the request is SEQ_SYNC, else RETRY_REQUEST
rr_req_seq          8      its next expected number
rr_req_id           8      its id
rr_retrain          1      the receive side gave up after eight attempts
rr_attempts         4      receive attempts since progress
rr_peer_ack_valid   1      the parser's acknowledge passed the fold check of
                           ``rr_count``, to the transmitter
==================  =====  ===================================================

Transmit pipeline
-----------------

The slot of the next ``map_tx_adv`` cycle is planned a cycle ahead and
registered, which also gives the registered ``rt_pk_hold``. Acknowledges and
requests from the checked bus pass one register stage and take effect on
the following plan. The replay buffer is one 256-entry single-port RAM for
the data and one for the control-word masks. A new beat is written in the
cycle it is sent. During a replay the RAM is read ahead into a queue of two
beats whenever the queue and the read in flight leave room, and never in a
cycle that writes. A restart flushes the queue and drops the read in
flight. A replayed beat is planned only when the queue will hold it, so
there is exactly one IDLE gap after a REPLAY_START when beat enables come
back to back, and none otherwise.

Models
------

``make -C model`` builds and runs the five checks below with rumur, and fails
if one reports an error or runs past five minutes. Every check holds
invariants and asserts for no loss, no duplication and order (each word that
reaches the commit point is the next one sent, checked through ghost numbers
that count modulo twice the sequence space) and a liveness property: from
every reachable state, a state with every sent beat acknowledged and the
receiver live can be reached. This rules out deadlock and lasting
starvation once the link stops failing. The bounded SymbiYosys proofs of
:doc:`verification` check the same loss, duplication and order properties
on the RTL of both units.

=============  ==================================================================
Model          Covers
=============  ==================================================================
retry_link     one data direction between two ends: damaged beats in either
               direction (any beat, including RETRY_REQUEST and REPLAY_START),
               reverse beats without an acknowledge (acknowledge loss alone),
               retry and acknowledge timeouts at any moment, request ids, the
               window limit, partial commits and the skip of committed words,
               retrain after exhausted attempts
retry_degrade  freezes during which rows are lost in both directions, with the
               exchange at the end of each
retry_resets   either end reset at any moment (new epoch, flush of the
               survivor) and retrains at any moment
retry_tx_pipe  the transmit pipeline cycle by cycle: slot plan, input stage,
               RAM write and read-ahead, queue, restarts, window
tunnel_fence   tunnel requests of one direction across link failures, retrains
               and returns: the requester generation, the IDLE and REPLAY_START
               pair, damaged beats of every kind, lost requests, the completer's
               refusal of old generations, a request that the completer presents
               and its memory accepts at any later moment, the completer hold
               of the exchange, and the responses of executed requests
=============  ==================================================================

Sizes: sequence space 4, window 2, 2 words per beat, data runs of at most 2
words, 2 request ids, a retrain after 1 attempt without progress, 2 beats in
flight in each direction. The pipeline model uses a sequence space of 4, a
window of 3 and a read-ahead queue of 2. The four runs take 198 s, 129 s,
13 s and 5 s on 8 threads (6.6 million, 5.3 million, 0.4 million and 57
thousand states).

The fence model checks that a request fenced at a failure (one not yet
delivered to the completer when the requester ended it with SLVERR) never
executes, that the completer presents only requests of the generation it
holds, that its memory never accepts a request of an older generation than
the completer holds, and that from every state a state with every accepted
request answered can be reached. The last property shows that the hold ends
once the memory accepts. A request executes when the memory accepts it, and
a write with its data is one request. The completer queues the requests it
takes, presents the oldest as soon as ``m_axi`` is free and no newer
generation is pending, and drops the queued ones of an older generation when
it takes a new one. Its sizes are 3 requests, 3 generations, 2 failures and
1 retrain, a window of 2 and 3 beats in flight. It took 90 s on 8 threads of
a shared machine (6.5 million states, ``make model``). It leaves out packet
channels, the sequence fold, request ids (every REPLAY_START answers a
current request), peer resets and epochs (whose hold is the same rule),
generation wrap (no request outlives seven failures), freezes, in which one
receiver halts while the far transmitter stays up, a completer slower to
present than the model, W beats with zero strobes and the counting of
attempts. A failure takes the link of both sides down at once. After a
freeze the far transmitter may send a REPLAY_START without a new IDLE beat,
and the receiver still holds a generation then, because every beat it
receives in the round trip of its SEQ_SYNC is an IDLE link beat or a
numbered beat, and a numbered beat makes the transmitter send an IDLE beat
before the REPLAY_START. With the switch ``ANY_IDLE`` (the completer takes
the generation from any IDLE link beat and every REPLAY_START is accepted)
it fails, and with ``HOLD`` false (the receiver takes a new generation while
the completer presents a request of the old one) it fails too. The
counterexamples are in the table below.

The models leave out the following:

* the data direction from the other end, which is symmetric, and calendar
  bits;
* the sequence field of idle words and the sequence fold: model beats carry
  neither, so the count is checked only through the ghost numbers, and the
  SEQ_GAP path (which acts like a damaged beat) is not exercised. Lost and
  repeated rows are covered by the unit test (``retry_slip``) and the
  top-level test ``top_row_slip``;
* the latency of the commit stage, which SETTLE covers in the RTL and the
  unit test covers with a commit stand-in of several cycles;
* word damage and premature timeouts in the degrade and reset variants, which
  fire timeouts only on an empty link to stay inside five minutes;
* beats with two closing words, which behave as a beat with one;
* time: a timeout may fire at any moment, so ids wrap at once, and states
  that reuse an id still in flight are excluded by an assumption (an id comes
  round only after 256 requests). A retry timeout shorter than the round trip
  therefore shows up only in the unit test.

Counterexamples
---------------

The first six rows and the last three are counterexamples of the models, and
the others were found by the unit test.
Each was fixed by the rule given, and the models or the test now pass.

======================================  ======================================  ===================
Case found                              Rule that fixed it                      Test
======================================  ======================================  ===================
retry_link: a damaged beat during the   a damaged or unknown beat in DISCARD    retry_discard
discard was skipped, the count went     ends the replay with a new request
off by one and a beat was lost
retry_link: a replay resumed at word 0  the resumed beat carries the commit     retry_errors
of a partly committed beat and          position in ``rr_first``
delivered its words twice
retry_link: a window of one beat held   limits below 8 act as 8                 retry_window
a data run whose closing word was
never sent, and nothing progressed
retry_degrade: a REPLAY_START sent      only ids sent since the last halt are   retry_freeze_start
before a freeze was accepted after it,  accepted, and a halt ends with a
while beats behind it had been lost     SEQ_SYNC under a new id
retry_resets: a survivor that learnt    the survivor flushes before the link    retry_peer_reset
of the new epoch after link-up          comes up (an assumption on the link
expected its old numbers and misplaced  manager)
the first beats of the new epoch
retry_tx_pipe: a read in flight during  a restart empties the queue together    retry_restart
a restart was queued into the new       with the read in flight
replay
unit test: the survivor took the        the offset is taken a cycle after the   retry_peer_reset
numbering offset in the cycle in which  pulse
the commit stage left a partial beat,
and dropped beat 0 of the new epoch
unit test: a retry timeout shorter      the answer to any request since the     retry_stale
than the round trip made every answer   last halt is accepted
stale, and nothing progressed
unit test: a resumed beat lost by a     the retry timeout also runs in SETTLE   retry_resume_loss
stopped commit stage left the receiver
in SETTLE for good, and the far
transmitter replayed forever
tunnel_fence, generation from any IDLE  the generation is taken only from the   top-level link
beat: the IDLE beat of the new          IDLE beat directly before the accepted  failure tests
generation was damaged, the replay was  REPLAY_START (retry_retrain,
accepted under the old generation and   retry_peer_reset check every forwarded
a queued request ended with SLVERR      beat against the far generation)
executed after the return
tunnel_fence, generation from any IDLE  as above                                top-level hang
beat: a request accepted after the                                              test of the
return reached the completer before                                             verification plan
any IDLE beat of the new generation,
was refused without a response and
stayed outstanding for good
tunnel_fence without the hold: a        the receiver takes a new generation     top_cpl_held_fence,
request presented and held by the       only while the completer presents       axi_cpl
memory, a failure that ended it with    nothing of the old one, and the         cpl_gen_change_hold
SLVERR, the exchange completed, and     completer presents nothing more once
the memory accepted the request         the new one is pending
afterwards
======================================  ======================================  ===================

The pipeline model also showed that a replayed beat must be planned only
when the queue will hold it in the next cycle, and that the read-ahead
credit must count the beat leaving in the same cycle or a replay gets a
second gap. In the RTL the credit rule keeps a read in flight whenever the
queue is about to run dry, so the first of these cannot fail in simulation.
The bound checker asserts that a replayed beat is never planned on an empty
queue.

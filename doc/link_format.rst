Link format
===========

The link carries one stream of 64-bit words in each direction. The stream is
cut into beats of 16 words, striped over the lanes of the active map, framed
into 67-bit blocks per lane and grouped into metaframes. The format follows
the channelized protocol of the reference documents (protocol layer, burst
structure and framing layer chapters) with the house additions fixed here:
the control-word table, the CRC24 and CRC32 polynomials, the sync and skip
patterns, the diagnostic fields, sequence numbers and acknowledges. The
link conforms to no standard.

Values are given in hexadecimal with bit 63 on the left. The codes and field
positions are those of ``rtl/include/azd_link.vh``.

Stream and lanes
----------------

Word ``i`` of a beat is ``data[64i+63:64i]``, and word 0 is first in stream
order. Byte ``j`` of a word is bits ``[8j+7:8j]``, so byte 0 of a packet is
bits ``[7:0]`` of its first data word.

In the 16-lane map word ``i`` of a beat is sent on logical lane ``i``, and a
beat is one row. In the 8-lane map words 0 to 7 are sent on logical lanes 0
to 7 in one row and words 8 to 15 in the next row. Logical lane ``j`` of the
16-lane map is physical lane ``j``. Logical lane ``j`` of an 8-lane map is
the physical lane of that map that is ``j``-th in ascending order, counting
from 0. Physical lanes outside the
active map still run their own metaframes, and their payload is the idle
control word ``800000000029C245`` (EOP_Format none, calendar zero, its CRC24
over itself). A receiver ignores lanes outside its map.

Blocks
------

==========  ============================================================
Bits        Meaning
==========  ============================================================
66          inversion, 1 when bits 63:0 are sent inverted
65:64       framing, 01 data word and 10 control word, 00 and 11 invalid
63:0        payload
==========  ============================================================

Bit 66 is first on the wire. Each lane's 67-to-64 gearbox packs blocks
MSB first into its 64-bit PHY words, bit 63 of a PHY word being first on the
wire. Every 67 cycles the gearbox takes 64 blocks, and in the other 3 cycles
it takes none. All lanes of one side run the same gearbox and metaframe
counters, so they take blocks in the same cycles.

Metaframe
---------

A metaframe is ``L`` blocks per lane, where ``L`` is METAFRAME.LENGTH (even,
72 to 8192, 2048 after reset). Every lane sends the same positions in the
same row:

==============  ============================================================
Position        Word
==============  ============================================================
0               sync
1               scrambler state
2               skip
3 to L-2        payload, ``L - 4`` words
L-1             diagnostic
==============  ============================================================

Because ``L`` is even, a beat never straddles a metaframe in the 8-lane map.
METAFRAME.LENGTH is taken as 8192 when it is above 8192, and bit 0 is
ignored. A write below 72 is refused (:doc:`interface`), because the deskew
unit tells the sync words of consecutive metaframes apart by their spacing
alone. On the receive side a metaframe is ``L - 1`` words, or
``(L - 1) x 67 / 64`` cycles, from sync to sync. A lane is aligned with the
first lane to hold its sync word if it holds its own within the hunt window of
40 cycles, and the lanes of one metaframe differ by at most 34 cycles (32
blocks). The sync of the next metaframe on the earliest lane therefore comes
at least ``(L - 1) x 67 / 64 - 34`` cycles after the first one, which exceeds
40 only for ``L`` of 72 or more.

Retimers may add or drop skip words anywhere on a lane. The receiver removes
a block as a skip when its 67 bits differ in at most one bit from either form
of the skip block, which is inversion bit 0, framing 10 and the skip word, or
inversion bit 1, framing 10 and the inverted skip word. A skip block with a
single bit error anywhere is therefore still removed, and FRAMING does not
count it, even when the bit in error is a framing bit. Payload and diagnostic
words are scrambled, so one of them comes that close only by chance, and
sync and scrambler-state words differ from both forms in at least three bits.
A single bit error cannot turn an idle control word into a skip word, since
the idle word is scrambled on the wire.

The receiver counts metaframe positions in the words that remain, so a
metaframe is ``L - 1`` words from sync to sync on the receive side, with the
diagnostic word at position ``L - 2``. Up to four skip words, the
metaframe's own included, are removed in one metaframe with no other effect,
so a retimer may add three. The fifth counts as one miss of the
metaframe lock, the count restarts, and the sync slot of that metaframe then
counts neither as a hit nor as a miss.

Framing words
~~~~~~~~~~~~~

Framing words are control words with bit 63 clear and the type codes of the
reference documents (framing layer chapter) in bits 63:58.

===============  ======  ==================================================
Word             63:58   57:0
===============  ======  ==================================================
sync             011110  ``2F6A35CD4E19B07``, so the word is ``7AF6A35CD4E19B07``
scrambler state  001010  scrambler state
skip             000111  ``21E1E1E1E1E1E1E``, so the word is ``1E1E1E1E1E1E1E1E``
diagnostic       011001  fields in 57:32, CRC32 in 31:0
===============  ======  ==================================================

The diagnostic fields are:

=====  ========  =====================================================
Bits   Field     Meaning
=====  ========  =====================================================
57:42  HEALTH    receive health of physical lanes 15 to 0, 1 healthy
41:40  STATE     link state: 0 down, 1 aligned, 2 up, 3 retrain
39     MAP_REQ   the receiver requests the 8-lane map
38     MAP_ECHO  the transmitter sends the 8-lane map from the next
                 metaframe
37:35  EPOCH     sender's reset epoch
34:32  PEER      last epoch the sender has seen from its peer
=====  ========  =====================================================

Every lane of a side sends the same fields in the same row. The receiver
takes them from the lowest-numbered lane whose diagnostic word passed CRC32,
in the receive map or not, and ignores a row in which none did. HEALTH bits
15:8 are 0 in C2C. The use of the fields is described in :doc:`operation`.

Scrambler
---------

Each lane has an additive scrambler with the polynomial x^58 + x^39 + 1 and
a 58-bit state ``s``. Each keystream bit is ``k = s[57] ^ s[38]``, after which
the state shifts left with ``k`` entering ``s[0]``. A scrambled word is XORed
with 64 keystream bits, the first keystream bit going to bit 63.

Payload and diagnostic words are scrambled, and each advances the state by
64 bits. Sync, scrambler-state and skip words are sent unscrambled and do
not advance it. Framing bits and bit 66 are never scrambled. The
scrambler-state word carries the state that will scramble the next scrambled
word. The seed of lane ``i`` is ``0DEAD5EED123457 ^ (i << 50)``, loaded at
reset and never again.

===============  ===================  ====================  ====================
Lane             Seed                 First keystream word  State after it
===============  ===================  ====================  ====================
0                ``0DEAD5EED123457``  ``8A7173D3EB99F705``  ``27173D3EB99F705``
1                ``0DAAD5EED123457``  ``8B7173D3EB9BF705``  ``37173D3EB9BF705``
15               ``0E2AD5EED123457``  ``857173D3EB87F706``  ``17173D3EB87F706``
===============  ===================  ====================  ====================

The receiver compares each scrambler-state word with its running
descrambler state. A word whose framing bits are not 10 or whose type is not
the scrambler-state type is never loaded and counts as a mismatch.
Otherwise the word is loaded when
the lane is not metaframe-locked, when the lane's bad scrambler state is set,
or when the word differs from the running state in more than four bits. A
word that differs in one to four bits is taken as a damaged copy of the
running state, so it counts as a mismatch and is not loaded. Three
consecutive metaframes whose scrambler-state word mismatches set the lane's
bad scrambler state. A word equal to the running state clears the mismatch
count and the bad state. Bad state set by a word applies from the next
state word. A single corrupted state word therefore never sets bad state.

Disparity
---------

For each block the transmitter computes ``d``, the number of ones minus the
number of zeros over all 67 bits with bit 66 zero. When the running
disparity ``RD`` and ``d`` are both nonzero with the same sign, bits 63:0 are
inverted and bit 66 is set, which makes the block's disparity ``-d``. ``RD``
then adds the disparity of the block as sent. ``RD`` starts at 0 after reset.
Every word type may be inverted. Because the framing bits always hold one
1, ``|d|`` is at most 65 and ``|RD|`` never exceeds 65, inside the bound of
96 of the reference documents. The receiver removes inversion before any
other step.

Receive lock
------------

A header is valid when bits 65:64 are 01 or 10.

* Block lock is gained after 64 consecutive valid headers. Before lock, each
  invalid header slips the gearbox by one bit and restarts the count.
* Block lock is lost when 16 or more of the last 64 blocks have invalid
  headers. The window slides by one block with every block.
* Metaframe lock is gained after four sync words, each ``L - 1`` words after
  the previous one. A sync word matches on all 64 bits with framing 10. While
  the lane is not locked, a sync word at any other position restarts the
  count from that word.
* Metaframe lock is lost after four consecutive metaframes whose sync slot
  does not hold the sync word.
* While the lane is locked the sync slot is positional. The word in it is
  passed on, marked as the sync word, even when it is damaged, and it counts
  as a miss, so a bit error in a sync word never moves the rows seen by the
  deskew unit.
* A skip block damaged in two or more bits is not removed and puts one word
  too many into its metaframe. When the word after a missed sync slot is the
  sync word, the slot moves onto it and counts as a hit. That metaframe's
  CRC32 check fails and its payload after the extra word is wrong on this
  lane, and the next metaframe is received correctly.
* A relock command from the link manager, given on entering retrain, drops
  block lock at once and metaframe lock with it. The lane then acquires both
  again from its present gearbox position. A relock is not counted as a lock
  loss.
* Scrambler-state, skip and diagnostic words are not passed on from the lane.
* Every block with framing bits 00 or 11 that arrives while the lane holds
  block lock counts FRAMING, whatever its position in the metaframe and
  whether or not the lane belongs to the receive map. A block removed as a
  skip is not counted, so a skip block whose one bit in error is a framing
  bit counts nothing.

The deskew unit aligns the lanes of the receive map on a common sync word.
Its FIFOs are 64 words deep and absorb skew of up to 32 blocks between the
earliest and the latest lane, measured after skip removal. Skew of exactly
32 blocks must align. The unit reports alignment loss when an aligned row
holds a sync word on some active lanes and not on others, and when no common
sync word is found within two metaframes of being enabled.

CRC32
-----

The diagnostic word of each lane carries a CRC32 over that lane's metaframe.

==================  ========================================================
Property            Value
==================  ========================================================
polynomial          ``1EDC6F41`` (CRC-32C)
initial value       ``FFFFFFFF``
bit order           MSB first, bit 63 of each word first, no reflection
final XOR           none
coverage            bits 63:0 of every word from the sync word to the
                    diagnostic word inclusive, descrambled, in order,
                    excluding skip words, with bits 31:0 of the diagnostic
                    word taken as zero
==================  ========================================================

A failing CRC32 is counted and that word's fields are ignored. Nothing else
is discarded.

Example. Lane 0 sends its first metaframe with ``L = 64`` after reset. The
words covered are the sync word ``7AF6A35CD4E19B07``, the scrambler-state
word ``28DEAD5EED123457``, 60 data words of zero, and the diagnostic word
``67FFFE0900000000`` (HEALTH ``FFFF``, STATE up, no map request or echo,
EPOCH 1, PEER 1). The CRC32 is ``E914BCE9``, so the diagnostic word is sent
as ``67FFFE09E914BCE9`` before scrambling.

Control words
-------------

Burst, idle and link control words have bit 63 set.

==============  =====  ==========  ===  ========  ========  ==========  =====
Word            63:61  60:57       56   55:40     39:32     31:24       23:0
==============  =====  ==========  ===  ========  ========  ==========  =====
burst with SOP  111    EOP_Format  RC   calendar  channel   acknowl.    CRC24
burst           110    EOP_Format  RC   calendar  channel   acknowl.    CRC24
idle            100    EOP_Format  RC   calendar  sequence  acknowl.    CRC24
link            101    link type   RC   calendar  sequence  request id  CRC24
==============  =====  ==========  ===  ========  ========  ==========  =====

RC is the reset-calendar bit. A burst control word opens a burst on its
channel (0 to 66), and SOP marks the first burst of a packet. EOP_Format
describes the burst that the word closes, which is the burst before it.

==========  ================================================================
EOP_Format  Meaning
==========  ================================================================
0000        no EOP, also used when the word closes no burst
0001        EOP with error, the burst's words delivered whole and the
            packet flagged
1nnn        EOP, ``nnn`` valid bytes in the last word, 000 meaning 8
other       reserved, an unknown form
==========  ================================================================

The transmitter never sends EOP_Format 0001. A receiver honours it.

=============  ====  ==============  =========================================
Link type      Code  Sequence        Use
=============  ====  ==============  =========================================
IDLE           0001  see retry       unnumbered filler
RETRY_REQUEST  0010  next expected   asks the far side to replay
REPLAY_START   0011  first replayed  announces a replay
SEQ_SYNC       0100  next expected   exchange of numbers after bring-up
=============  ====  ==============  =========================================

Link types are used in D2D only. The numbering of beats, the link beats and
the sequence and request-id fields of link words are defined in
:doc:`retry`. In an IDLE link word the request-id field carries the
sender's tunnel requester generation in bits 26:24, with bits 31:27 zero. In a numbered beat, idle control words carry the beat's
sequence number, and every burst and idle word folds it into its CRC24. The
acknowledge field of burst and idle words is the
sender's receive-side next expected beat number.

C2C has no sequence numbers. There the acknowledge field of a burst or idle
word is ``{1, channel}`` of the burst that the word closes, the channel in
bits 30:24, or 0 when it closes none, and the sequence field of idle words is
0. After a word that fails CRC24, the next good word therefore still names
the channel of the data it covers, which the receiver uses as described in
:doc:`operation`.

A control word has an unknown form when any of these holds:

* bit 63 is clear in the payload stream;
* a burst word names a channel above 66;
* EOP_Format is reserved;
* a link word's type is not in the table above, or any link word arrives in
  C2C.

Calendar
~~~~~~~~

The calendar is a round of 80 entries sent in five chunks of 16. The control
word carrying chunk ``k`` (0 to 4) carries entries ``16k`` to ``16k + 15``,
entry ``16k + j`` in bit ``55 - j``, and chunk 0 has the reset-calendar bit
set. Entry ``c`` is the receive state of channel ``c``, 1 for XON. Entries 67
to 79 are sent 0 and ignored, and entry 65 is sent 1 and ignored. Chunks
advance by one per control word in stream order, over burst, idle and link
words alike, and a replayed beat gets the chunks of the time it is sent. How
the receiver uses the calendar is described in :doc:`flow_control`.

In C2C the reset-calendar bit and the calendar are sent 0 and ignored, since
flow control travels out of band.

CRC24
~~~~~

==================  ========================================================
Property            Value
==================  ========================================================
polynomial          ``328B63``
initial value       ``FFFFFF``
bit order           MSB first, bit 63 of each word first, no reflection
final XOR           burst or idle word of a numbered D2D beat: the beat's
                    sequence number in bits 7:0; otherwise none
coverage            burst or idle word: the data words after the previous
                    burst or idle word, in stream order, then the word
                    itself with bits 23:0 zero; link word: the word itself
                    with bits 23:0 zero
==================  ========================================================

A block with framing bits 00 or 11 enters the accumulation as a data word, so
a framing error on a control word also fails the next burst or idle word.
Link words are transparent to the accumulation, so the next burst or idle
word covers the data before and after them. A link word of type REPLAY_START
that passes its CRC24 restarts the accumulation, and the next burst or idle
word covers only the data after it. Both ends also restart at link-up,
except the C2C transmitter, whose accumulation runs on from its reset. The
D2D transmitter restarts with the first beat it sends after link-up and not
while the link is down, so the numbered beat that was planned before a drop
and is sent after it carries the running accumulation. The
receiver starts a new accumulation after every burst or idle word whether or
not it passed.

The final XOR (the sequence fold) makes every burst and idle word check the
number of the beat it is in, which the word does not carry otherwise. A
receiver that has lost or repeated a whole row without a bit error counts the
following beats wrongly. The first burst or idle word after the slip then
fails its check whatever the data, and so does every later one until a replay
restarts the count. Since the commit point moves only at a word that passed,
nothing after a slip is committed. The parser checks bits 23:8 of the
remainder and passes bits 7:0 on, and the retry receiver compares them with its
count (:doc:`retry`). A word whose bits 23:8 match but whose fold differs from
the count is a sequence gap, not a CRC24 error. Link words, unnumbered beats
and every word in C2C have no fold.

Example 1. Two data words ``0706050403020100`` and ``0F0E0D0C0B0A0908`` are
closed by an idle word with EOP_Format 1000, reset calendar 1, calendar
``FFFF``, sequence ``05`` and acknowledge ``03``, which is
``91FFFF0503000000`` with its CRC field zero. The CRC24 over the three words
is ``BF391E``. The word is in the beat numbered ``05``, so the field is
``BF391E ^ 000005 = BF391B`` and the idle word is sent as
``91FFFF0503BF391B``.

Example 2. A REPLAY_START link word with calendar zero, sequence ``2A`` and
request id ``07`` is ``A600002A07000000`` with its CRC field zero. Its CRC24
is ``596A4D``, and it is sent as ``A600002A07596A4D``.

Example 3. A burst word with SOP on channel 3, EOP_Format 0000, reset
calendar 1, calendar ``FFFF`` and acknowledge ``12`` opens the first beat after
a REPLAY_START, so no data precedes it. With its CRC field zero it is
``E1FFFF0312000000``, and its CRC24 is ``E82602``. In the beat numbered ``A7``
the field is ``E826A5``, and the word is sent as ``E1FFFF0312E826A5``.

Bursts
------

Packets are cut into bursts on their channel. Three parameters bound them.

==========  ======================================  ===========  =====
Parameter   Range                                   Register     Reset
==========  ======================================  ===========  =====
BurstMax    64 to 256 bytes in steps of 64          BURST.MAX    256
BurstShort  64 bytes to BurstMax in steps of 8      BURST.SHORT  64
BurstMin    a multiple of 32 bytes from BurstShort  BURST.MIN    64
            to BurstMax / 2
==========  ======================================  ===========  =====

BurstMin is used when CTRL.BURST_MIN_EN is 1, as it is after reset.
With BurstMin enabled, each burst of a packet is sized from the bytes ``R``
that remain of the packet:

* BurstMax while ``R >= BurstMax + BurstMin``;
* ``BurstMax - BurstMin`` while ``BurstMax < R < BurstMax + BurstMin``;
* ``R`` otherwise.

Without BurstMin a burst is BurstMax while ``R > BurstMax`` and ``R``
otherwise. A burst that needs the packet's length waits until
``BurstMax + BurstMin`` bytes or the end of the packet are queued. Every burst
but the last of a packet is a whole number of words.

Example. A 513-byte packet with BurstMax 256, BurstShort 64 and BurstMin 64
is sent as three bursts of 256, 192 and 65 bytes. On the link these are a
burst word with SOP and 32 data words, a burst word with EOP_Format 0000 and
24 data words, a burst word with EOP_Format 0000 and 9 data words, and then
the next control word with EOP_Format 1001, since the last word holds one
byte. Without BurstMin the same packet would be 256, 256 and 1 bytes, and the
last burst would need 7 idle words of padding.

Consecutive burst control words are separated by at least BurstShort / 8
words. When a burst is shorter, the packer closes it with an idle word that
carries its EOP_Format and adds idle words up to the spacing. So a beat holds
at most two burst control words, and a beat can close up to three bursts (for
example packets of 64, 8 and 8 bytes with BurstShort 64).

Scheduling
~~~~~~~~~~

Channels are served by deficit round robin over every channel that holds a
burst ready to send and is at XON. Each channel ``c`` has a deficit in bytes
and a quantum QUANTUM[c] (256 after reset). When a channel is visited its
quantum is added to its deficit, and it sends whole bursts while the next
burst fits in the deficit, subtracting each burst's data bytes. The visit
ends at the first burst that does not fit, when no burst is ready or at
XOFF. A channel whose queue is empty at the end of a visit has its deficit
cleared. Between two visits of a backlogged channel at XON, every other
channel is visited at most once.

The round is kept by two engines, one for the channels of each slice. The
engine of slice 0 also serves channel 64 and that of slice 1 channel 65, the
packer takes bursts from the two in turn, and neither engine runs more than
one round ahead of the other. A channel that is the only one ready in its
engine opens the next round itself as its deficit runs low, so a channel
alone is served without gaps.

Under full load every backlogged channel gets its quantum once per round, so
a channel's share of the data sent is its quantum over the sum of the quanta
of the backlogged channels. With the reset quanta and channels 0 to 65
backlogged, the AXI request channel 64 gets 1/66 of the link, about 0.22 data
words per cycle or 2.5% of one write beat of 9 words per cycle. With
QUANTUM[64] at its maximum of 4095 its share is 4095 / (4095 + 65 x 256),
about 20%.

Each engine visits at most one channel per cycle, and a visit sends at most
what the deficit allows, so under full load the two engines send at most
twice the mean quantum of the backlogged channels per cycle. Quanta below
64 bytes therefore cannot fill the link, and the rate falls in proportion,
to about 13% of the link with every quantum at 8 bytes, because a channel
then needs several visits to gather the deficit for one burst.

XOFF stops a channel at its next burst boundary. Channel 66 (doorbell) is
not in the round. A pending message is placed at the next burst boundary
of the packer output at XON, at most one per beat. Channel 65 (AXI responses) is never
stopped by flow control.

Protocol channels
-----------------

Channels 64 to 66 carry D2D protocol traffic as packets in the same bursts.
A request, a write response and a message are one packet each. A read
response is one or more packets, each carrying a run of consecutive beats of
that read.

=====================  ======================================================
Channel                Packet
=====================  ======================================================
64 AXI write           header, address, then per data beat 8 data words and
                       1 strobe word
64 AXI read            header, address
65 write resp          header with BRESP
65 read resp, first    header with OFFSET 0, then per data beat 8 data words
                       and 1 response word
65 read resp, further  header with OFFSET above 0 and the RRESP and END of
                       its first beat, then the 8 data words of that beat,
                       then per later beat 8 data words and 1 response word
66 doorbell            the 64-bit message as one word
=====================  ======================================================

===========  =================================================================
Word         Layout
===========  =================================================================
header       63 write, 61:56 ID, 55:48 LEN, 47:45 SIZE, 44:43 BURST, 42 LOCK,
             41:38 CACHE, 37:35 PROT, 34:31 QOS, 30:28 EPOCH, 27:22 TAG,
             21:14 OFFSET, 2 END, 1:0 RESP
address      47:0 address
data         word ``j`` of a beat is ``xDATA[64j+63:64j]``
strobe       63:0 WSTRB
response     2 END, 1:0 RRESP
===========  =================================================================

Header bits not named are 0. In a response SIZE to QOS are 0, and LEN is 0
for a write. In every packet of a read response LEN is the ARLEN of the read.
OFFSET, END and RESP are 0 in a request and in a write response, except that
RESP is BRESP in a write response.

The completer ends a read response packet after the beat with RLAST and
after a beat that the memory follows with a beat of another ID. A read whose
beats arrive on ``m_axi`` with no beat of another ID between them is
therefore one packet, and a split happens only where the memory interleaves.
OFFSET is the number of the packet's first beat within the read, counted
from 0. The packet with OFFSET 0 opens the read, and its header carries no
beat, so its RESP and END are 0. In a further packet the header takes the
place of the response word of its first beat and carries that beat's RRESP
and END. END is 1 in the beat that ends its packet and 0 in every other
beat, so it is 1 on the beat with RLAST.

For example, a read of ID 5 with ARLEN 3, whose memory returns beats 0 and 1,
then a beat of ID 9, then beats 2 and 3, is sent as two packets. The first is
the header with OFFSET 0 and beats 0 and 1 (19 words, END 1 in the response
word of beat 1). The second is the header with OFFSET 2 and END 0, the data
words of beat 2, and beat 3 with END 1 in its response word (18 words).

EPOCH and TAG keep requests and responses of one epoch or generation from
being taken for those of another. In a request, EPOCH is the completer
side's reset epoch as the requester last saw it, and TAG is the requester's
own epoch in bits 27:25 followed by its failure generation in bits 24:22.
The generation runs from 1 to 7 and advances on every peer reset and every
tunnel failure (LINK_FAIL rising on the requester's side, see
:doc:`interface`), so TAG is never 0. The completer discards a request
without issuing it when its EPOCH differs from the completer's own epoch,
its TAG bits 27:25 differ from the last epoch the completer has seen from
the far side, or its TAG bits 24:22 differ from the far requester's
generation. The completer learns that generation from the IDLE link word
that precedes the REPLAY_START its receiver accepts (:doc:`retry`), so it
is in place before the first beat of the replay. It copies EPOCH and TAG
from the request into every response packet of that request. A response
whose TAG differs from the requester's current tag is dropped where it
enters the response buffer, so it takes no room, and so are the words of a
response packet whose first burst (the one that carries its header) was not
received. A response with TAG 0 is taken as current.

A write of ``n`` beats is ``2 + 9n`` words and a read request 2 words. A
write response is 1 word and a read response of ``n`` beats ``1 + 9n`` words
however it is split, which is the room the requester reserves for it.

Out-of-band calendar
--------------------

The C2C out-of-band round carries 64 entries and a CRC4. The pin timing is in
:doc:`interface`.

==================  ========================================================
Property            Value
==================  ========================================================
polynomial          x^4 + x + 1
initial value       ``F``
bit order           entry 0 first, CRC bit 3 sent first
final XOR           none
coverage            entries 0 to 63 of the round
==================  ========================================================

Examples. Every entry XOFF gives CRC4 ``2``. Entries 0 to 31 XON and 32 to 63
XOFF give ``5``. Every entry XON gives ``0``.

Delivery protocol
=================

The delivery protocol moves the packets of each QP's Writes from the
requester to the responder over many paths and planes, and tells the
requester what arrived and what reached memory. It is decoupled from RDMA
semantics: every packet carries its own RETH and can be placed on arrival,
while completions stay in PSN order. The mechanisms follow the reference
paper on the Multipath Reliable Connection transport, sections II.A to II.E;
the header layouts and the congestion law are this project's own.

PSN arithmetic
--------------

PSNs are 24 bits wide and compared in serial arithmetic: ``a`` is below ``b``
when bit 23 of ``a - b`` (modulo 2^24) is set. Windows never exceed 1,024
PSNs, far below half the PSN space, so the comparison is always decided.
Each QP context holds a starting PSN per direction, written by software
before the QP is made ready (QP context words 13 and 14 of the interface
chapter). Making the QP ready loads, on both sides, the next PSN, the
cumulative ack and the placed-through PSN from the starting PSN, clears the
SACK sequence and the pending mask, and sets the edge directly to the start of
the starting PSN's block plus the initial MPR. A QP whose context has not
been written since reset starts at PSN 0. A window that crosses 2^24 is
handled by the same arithmetic and needs no special case.

The comparison is also applied to packets, SACKs and NACKs that were delayed
in the fabric, so each must arrive or be lost before its QP's next PSN has
moved 2^23 past it. At the full packet rate of all planes this takes more
than 60 ms, far longer than any packet stays in a fabric.

Blocks and the edge
-------------------

Received state is kept in blocks of 64 PSNs aligned to multiples of 64. The
maximum PSN range (MPR) is a number of blocks from 1 to 16, advertised by the
responder. Both sides compute the edge the same way:

``edge = max(previous edge, start of the cumulative ack's block + 64 * MPR)``

with ``max`` in serial arithmetic. Starting from the block keeps every window
inside 16 blocks, so the slot of a PSN in a QP's block map (PSN bits 9:6) is
never shared by two live blocks. The edge never moves back, so lowering the
MPR takes effect only as the cumulative ack advances, and no PSN sent under
the old edge is ever beyond the new one.

The requester sends a PSN, new or retransmitted, only while it is below the
edge. The scheduler checks this at commit against its own copy of the edge,
which the tracker updates as SACKs arrive. The initial edge is the start of
the starting PSN's block plus 64 times the QP context's maximum MPR, set
directly and not through the larger-of rule, so the edge of an earlier
connection on the same QP never carries over; the responder starts with the
same MPR advertised. Within one connection the edge never moves back, and both
sides assert that it lies at most 1,024 PSNs past the start of the cumulative
ack's block.

The requester takes a block by a credit in the scheduler when it commits the
first PSN of a block, or its first PSN after it gave its last block back. An
idle QP (cumulative ack equal to the next PSN) gives its last block back
through a release request that the scheduler confirms only if the QP's next
PSN still equals the request's and the QP still holds a block. A request that
a racing commit has overtaken is dropped. The tracker repeats the request on
every SACK that finds the QP idle with its block, so the block check is what
keeps a second request from being confirmed.

Responder
---------

A QP's blocks always form one run that starts at its cumulative ack's block.
An arrival in a block above the run allocates every missing block up to its
own, or is answered with a resource NACK when the pool cannot supply them
all. A QP that holds any block therefore always holds the one its cumulative
ack needs, and the pool cannot deadlock. Blocks are freed as the cumulative
ack passes them; a block holding any received bit is never freed before that.

Each data packet is classified in this order:

.. list-table::
   :header-rows: 1

   * - condition
     - outcome
   * - trimmed (codepoint or short frame)
     - NACK trimmed, nothing placed
   * - its payload could not be buffered
     - NACK resource
   * - PSN below the cumulative ack, or its bit already set
     - duplicate: not placed again, an immediate SACK is requested
   * - PSN at or beyond the edge, or its block cannot be allocated
     - NACK resource
   * - RETH address range outside the QP's access window, or rkey mismatch
     - NACK access
   * - otherwise
     - new: the bit is set, the cumulative ack advances over every received
       PSN, and the payload is written to memory

Because the buffer check comes first, a duplicate that finds no receive
buffer is answered with a resource NACK, not a SACK, and the requester
retransmits it once more if the NACK's attempt is still the packet's current
one.

NACKs carry the packet's attempt count and entropy value.

Placement writes use one AXI ID, so their responses return in order. Each
write has a sequence number. When the cumulative ack moves, the pair (new
cumulative ack, current write sequence number) enters a FIFO, and when the
write-response count reaches that number the placed-through PSN becomes that
cumulative ack. The placed-through PSN does not pass a Write with immediate
until the work engine has accepted that message's completion record, so a
record slot is never reused while its completion is waiting.

A placement write that returns an error puts the responder QP in error and
sends a NACK with reason remote error for its PSN. The placed-through PSN
never passes that PSN.

Dynamic MPR
~~~~~~~~~~~

The responder grants one more block to a QP when arrivals reach the top block
of its window and the pool holds more free blocks than the reserve register
gives, up to the QP context's maximum. It lowers the advertised MPR of a QP
that has been idle for the MPR idle time, and an idle QP whose window is
empty releases all its blocks, so many QPs can share a small pool. Every MPR
change causes an immediate SACK.

SACKs
-----

The responder sends a SACK for a QP after a set number of data packets or
bytes since the last SACK, or the coalescing timeout after the first change
not yet reported (an arrival or a move of the placed-through PSN), and at
once on a duplicate, a reliability probe or an MPR change. A new hole is no
trigger, because spraying reorders neighbouring PSNs all the time. A SACK
carries the cumulative ack, the placed-through PSN, a 64-bit bitmask with its
base, the advertised MPR, the WriteIMM limit, a per-QP sequence number and
the congestion state. The congestion state names one path: the entropy value
and METH path index of the latest ECN-marked data packet since the previous
SACK, with the marked flag set, or, when none was marked, those of the
newest data packet with the flag clear. A count of marks alone cannot name a
path, because with a SACK every 16 packets sprayed over many paths every
SACK covers every path about equally.

The bitmask covers one block of 64 PSNs of the responder's current window,
which need not be the cumulative ack's block. The responder keeps per QP a
pending mask of the window blocks that hold received bits not yet reported.
A new packet marks its block pending, and so does a duplicate whose block is
still in the window, so the duplicate's immediate SACK reports the block the
requester is missing. A SACK reports the lowest pending block at or above the
cumulative ack's block and clears its bit. While bits remain pending, the
responder treats them as an unreported change, so further SACKs follow under
the coalescing rules until the mask is clear. A SACK sent with nothing
pending (a placed-through move) reports the next block of the window in
rotation, and so does every fourth SACK of the QP while blocks are pending.
The bits of a lost SACK are therefore sent again within 64 SACKs of the QP
(16 with nothing pending), whether or not steady traffic keeps blocks
pending. A QP that goes quiet after its last SACK was lost sends no further
SACK on its own. The requester's ACK timer and probe recover it. A probe
marks every block of the window that holds received bits pending, and the
SACKs that report them follow the probe's own at once, up to 31 of them.
The per-packet timeout is longer than the ACK timeout, the coalescing
timeout and a round trip together (interface chapter, Timer defaults), so
these SACKs arrive before a per-packet timer of a delivered PSN expires. Pending bits are cleared as the cumulative ack passes and frees
their blocks, and the whole mask is cleared when the QP releases its window
when idle, enters error or is reset. In the cumulative ack's block the bits
below the cumulative ack are set. The sequence number of a QP starts at 0 when the QP
becomes ready and counts every SACK sent. SACKs of one QP can leave on
different planes and pass each other, so the first SACK that the requester
receives after the QP became ready may carry a later number than 0; the
requester applies the fields of the first SACK it receives whatever its
number. A QP in error or reset decides no SACK, not even for placements that
complete after the error, so every SACK decided after a QP became ready
belongs to that connection. A placement write of the old connection that
completes after the QP is made ready again can make it send a SACK of the new
connection, which carries the new connection's fields.

The requester applies a SACK by these rules, which make stale and reordered
SACKs harmless:

- the cumulative ack and the placed-through PSN only move forward;
- bitmask bits at or above the cumulative ack always apply, because received
  state is monotone;
- the MPR, the WriteIMM limit and the congestion fields apply only when the
  SACK's sequence number is newer (16-bit serial) than the last applied one.

The responder's cumulative ack never moves back, so a SACK that moves the
requester's cumulative ack was sent after every SACK already applied and is
always newer. The sequence rule needs the requester's last applied number to
stay less than 2^15 behind every SACK it receives. While no SACK of a QP
reaches the requester, its responder sends at most four SACKs for each PSN
of the window (its arrival, its placement, the pending block it marked and
an MPR grant), two for each duplicate, and for each probe its own SACK and
up to 31 that follow it. The retry limit bounds the duplicates and the
probes, which number at most 16. With 1,024 PSNs and a retry limit of 15
this is under 26,000 SACKs, within the bound.

Every newly acknowledged PSN frees its in-flight entry and returns its
credits. A message completes at the requester only when the placed-through
PSN passes its last PSN, so a successful CQE means that the data reached the
responder's memory.

NACKs
-----

A trimmed or resource NACK applies only when its attempt count equals the
packet's current attempt, so a NACK for an older transmission does nothing.
A trimmed NACK puts the packet straight into the retransmit queue. A resource
NACK schedules the retransmit after the QP's backoff and counts against the
resource retry limit, which is separate from the retry limit.

An access NACK puts the requester QP in error. A remote-error NACK puts the
requester QP in error whenever its PSN is below the QP's next PSN, even when
the packet's in-flight entry was already freed by the cumulative ack, because
the placement failed after the responder had acknowledged the packet.

Loss, timers and retransmission
-------------------------------

Loss is found by trimmed NACK, resource NACK, the per-packet timer (enabled
per QP) and the per-QP ACK timer. A lost PSN is marked pending, and the QP's
pending PSNs are retransmitted lowest first. A retransmit uses a path other
than the original where one is selectable, carries the rtx bit and the
retransmit DSCP, and increments the attempt count. A packet reaching the
QP's retry limit puts the QP in error instead.

A retransmit commit reaches the tracker in commit order with the other
commits, and it updates its in-flight entry only if the entry's generation
still equals the one its offer carried. A per-packet timer expiry is matched
the same way. An entry can be freed and reallocated while a retransmit commit
or an expiry is on its way, so the generation must count more reallocations
than can happen in that time. The tracker serves its sources round robin
and queues at most four expiries, which bounds the wait to a few commits,
well within its 4-bit generation.

The ACK timer runs while the QP has a PSN not yet acknowledged or a placed-
through PSN below its next PSN. Its timeout starts at the QP context's value,
grows linearly for the set number of expiries, then doubles up to the cap,
and returns to the start on progress (a move of the cumulative ack or the
placed-through PSN). On expiry the requester sends a reliability probe, which
the responder answers at once with a SACK, and retransmits the oldest
unacknowledged PSN if there is one. Consecutive expiries without progress
count toward the retry limit whether or not a retransmit could be sent, so a
QP whose peer has gone reaches error within a bound.

The ACK timer staying armed until the placed-through PSN reaches the next PSN
covers the loss of the last SACK of a transfer. Without it, a requester
whose every packet was acknowledged, but whose final placed-through move was
lost, would never learn of it and would never complete the Write.

Retransmitted payload
~~~~~~~~~~~~~~~~~~~~~

Sent payload stays resident in the payload buffer until the buffer needs the
space again. Lines are not pinned while a retransmit waits in the queue. When
the scheduler commits a retransmit, it checks whether the packet's lines are
still resident; if so it pins them until the framer has read them, and
otherwise it allocates new lines and the payload is read from host memory
again. A retransmit that waits for a backoff or for a path therefore holds no
buffer space.

Error and flush
---------------

A QP enters error once. The control interface records the error and
broadcasts it; the scheduler closes the QP and sends an error marker down the
command path behind every packet already committed. The tracker, congestion
controller and work engine release the QP's entries, blocks, credits and
messages only when the marker reaches them, and from then on ignore SACKs,
NACKs and timers for that QP. This holds for an error that the tracker raises
itself, because commits of the QP made before the scheduler closed it are
still on their way to the tracker. The work engine writes an error CQE for the
oldest uncompleted WQE and flush CQEs for every later WQE posted before the
flush reads the producer index, then posts a QP-flushed event. A WQE posted
after that read gets no CQE. A reset of the QP is applied after that flush,
and if the reset comes before the marker has reached the tracker, the work
engine flushes the QP itself, with the error's code. The tracker applies the QP's
next move to ready only after the marker has reached it, so a late marker
never closes the next connection. Such a marker still frees the old
connection's entries and blocks in the tracker, which then sends no flush
request. A later error request
for a QP already in error does nothing.

A QP in error drops every packet that reaches it without an answer, so its
peer's requester sees only losses until software puts the peer's QP in error
too. Responder completions of WriteIMM messages that the work engine has not
yet written when the QP enters error may be lost, and those it writes keep
their order.

Paths and planes
----------------

A packet may be sent only on a GOOD path whose plane is up locally and in the
peer's port mask. SKIP is entered when a path's score exceeds its threshold
and is left after a number of rotations; a QP with no GOOD path on a usable
plane but some SKIP paths there returns its lowest-scored SKIP path to GOOD
at once, because rotations only pass when a path is selected. Losses found by
timer make a path ASSUMED_BAD after a set count; EV probes return it to GOOD
on a reply. DENIED is set and cleared only by software.

On every local link change, up or down, the endpoint sends a port status
update carrying its full current port mask and a sequence number to every
known peer, on a surviving plane, and repeats it to each peer until that peer
replies. A receiver applies a mask only when its sequence number is newer
than the last one applied for that peer, so a lost or delayed update cannot
leave a recovered plane masked.

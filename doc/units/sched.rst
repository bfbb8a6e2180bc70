Transmit scheduler
==================

The scheduler (``lug_sched``) decides what the transmit path sends next. It
forwards control frame requests to the framer, commits retransmits offered by
the tracker, and cuts new data into packets by deficit round robin over the
QPs whose gates are all open. It is the only unit that assigns PSNs, and it
checks the MPR edge and the WriteIMM limit at commit against its own copy of
them, so both rules are exact. Every commit leaves as one ``tx_cmd_t`` on
``cmd_o`` in commit order, together with release confirmations and error
markers.

Work is organized in decision slots of two cycles. The cursor table is a
single-port RAM that is read on even cycles and written on odd cycles, so one
operation on a QP (a data turn, a retransmit, an event) is admitted per slot
and its row is written back in the odd half of the slot that finishes it. A
QP has at most one operation in flight between admission and write-back, so
no row is ever read stale.

.. list-table:: Module files
   :header-rows: 1

   * - module
     - contents
   * - ``lug_sched``
     - cursor table, busy QPs, connections of the stages
   * - ``lug_sched_gate``
     - gate store, active ring, pending turns, operations raised by gate
       events
   * - ``lug_sched_admit``
     - admission choice (A0, A), path-closed bits and retransmit declines
   * - ``lug_sched_read``
     - read stage, in-flight entry reads, message request and response
       queues, turn queue
   * - ``lug_sched_tq``
     - turn queue
   * - ``lug_sched_ctrl``
     - control frame arbitration and queue
   * - ``lug_sched_cfg``
     - configuration bus and lane
   * - ``lug_sched_back``
     - prepare and commit stages with their credits, owner tags, command
       and done queues
   * - ``lug_sched_prep``
     - prepare stage (P)
   * - ``lug_sched_half``
     - first half of a commit slot (C1)
   * - ``lug_sched_commit``
     - commit stage registers and the second half of a commit slot (C2),
       in-flight entry rereads
   * - ``lug_sched_credits``
     - in-flight, block and line credits, pins and the pin headroom
   * - ``lug_sched_tags``
     - owner tags of the payload lines
   * - ``lug_sched_stats``
     - unit counters, counted one cycle after the commit
   * - ``lug_sched_pkg``
     - unit-internal types

Normal operation
----------------

The gate stage keeps eight gate bits per QP. Its four event channels (QP
state, work, window and pacer, path) are granted one cycle ahead: in each
cycle at most one channel that offers an event and was not taken in that
cycle is granted for the next, in the order QP, work, congestion, path, and
its ready is the registered grant. No channel is granted when a feedback entry
can go next or a ring pop is due, so pops and events still alternate. A
channel is taken at most every other cycle. A QP is in the active ring
while all of ready, has-work, window, pacer and path are set and hold is
clear. When an event sets the last missing bit, the gate stage appends the QP
to the ring. A closing event only clears its bit: the QP stays in the ring
and leaves when it reaches the head and the gate stage finds a gate closed.
The ring is a FIFO of QP numbers as deep as there are QPs, and the in-ring
bit keeps every QP in it at most once, so nothing is ever searched.

Popping the ring head makes a turn. Admission takes one operation per even
cycle in this order: a configuration request that has waited eight slots,
operations raised by the gate stage (head, init, error, reset, poll),
retransmits, edge events, WriteIMM completions, release requests, a
configuration request, and last a data turn. A data turn is admitted only when
no other operation can go in that slot. A configuration request does not enter
the pipeline. It takes the slot's cursor table port for the configuration lane
(below), and it also takes a slot in which the turn queue or the message
request queue has no room for an operation. The operation is chosen in the odd
cycle before, from what the channels offer then and the QPs that will still be
in flight, and the readies of the retransmit, edge, WriteIMM completion and
release channels are that registered choice. An offer is therefore taken two
cycles after it first appears in an odd cycle at the earliest, and operations
the gate stage raises in the odd cycle wait for the next slot. The read stage
reads the QP's row, sends a message read (``msg_req_o``) for the QP's current
message or for the retransmitted one, and queues the operation in the
six-entry turn queue. Message responses come back in order and pair with the
oldest entry that asked for one. The prepare stage takes the message's
addresses, length and the offset, computes the message's packet count and the
effective deficit, and the remaining length is computed as the operation
moves to C. The commit stage then works on the operation two cycles per
packet, and its first half adds the bytes done to the message addresses for
each packet.

.. list-table:: Pipeline
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - G0, G1
     - any
     - take the gate event granted in the cycle before, or a feedback entry
       or a ring pop, read and update the gate store, append to the ring,
       mark in-flight operations of a closed QP
   * - A0
     - odd
     - choose one operation for the next cycle, check that its QP will not
       be in flight then, register the choice and its QP
   * - A
     - even
     - take the chosen operation, read the cursor table
   * - R
     - odd
     - take the row (a row never written reads as zeros), push the message
       read, push the turn queue
   * - TQ
     - any
     - wait for the message response, six entries
   * - P
     - any
     - message addresses, length and offset, packet span of the message,
       deficit; the remaining length on the move to C
   * - C1
     - even
     - packet length and addresses, lines, first and last, remaining length
       after the packet, new block, edge and WriteIMM checks, pin headroom,
       residency
   * - C2
     - odd
     - credit checks, commit, row write-back, feedback to the gate stage
   * - L1
     - even
     - configuration lane: read the QP's row in a slot that admits nothing
   * - L2
     - odd
     - answer, and for a ``TblQpc`` write, write the row and the in-flight
       copies of the QP's row; C2 waits for the next slot

Deficit round robin
~~~~~~~~~~~~~~~~~~~

The quantum is ``TblQpc.quantum`` times 64 bytes, or one MTU when it is 0.
When a turn starts with a deficit of zero or less, the quantum is added. The
turn then commits packets while the deficit stays above zero, subtracting
each packet's length, and the QP goes back to the ring tail when the deficit
is used up. A turn also ends at the end of a message, because the next
message's fields are read at the next turn, and it yields after at least one
packet when another operation is waiting for admission or sits in the turn
queue, so that retransmits and events never wait behind a long turn. A turn
waiting in C for room in the done queue holds the stage only while nothing
else waits for admission or in the turn queue. It yields to any such
operation, because that may be the error marker whose flush drains the queue,
or a work event that the work engine must hand over before its full event
queue lets it take done events again. A turn that ends with
deficit left keeps it and gets no new quantum next time, so a QP's bytes
follow its quantum over many rounds, and the deficit never exceeds one
quantum.

Commit of new data
~~~~~~~~~~~~~~~~~~

The packet length is the smaller of the MTU and the bytes left in the
message, and a message of length zero is one packet of length zero. The PSN
is the QP's next PSN, which starts at the QP's starting PSN when the QP
becomes ready. The commit
needs ``psn < edge`` in 24-bit serial order and, for the first packet of a
WriteIMM message, fewer WriteIMM messages in flight than the limit. The
message numbers run from 0 per QP, and a message counts as in flight from
its first packet until ``imm_cpl_i`` reports its completion. If either check
fails, the turn ends with the QP held (the edge or WriteIMM wait flag in the
row and the hold bit in the gate store), and the edge event or completion
that clears the condition releases it.

A data commit also needs one in-flight credit, a block credit when the PSN
starts a block (``psn[5:0] == 0``) or the QP's last block was released, and
line credits for every ``DpBytes``-aligned host line that the payload's
address range touches (none for a zero-length packet). Without credits, or
without room in the ``msg_done`` queue, the commit waits. A turn that waits
this way ends at once and goes back to the ring tail when another operation
is waiting, even before its first packet. That operation can be the error
marker whose flush returns the blocks the turn waits for, or the work engine
can hold back ``msg_done`` until such a flush, so a marker never waits behind
the turn. Lines are allocated in commit order from a ring position whose
low ``LineW`` bits are the line and whose next ``LapW`` bits are the lap.

The command carries kind ``CmdData``, the PSN, the message's last PSN (its
first PSN plus the packet count less one), first and last flags, the WriteIMM
fields, message handle, offset, local address and remote address (message
address plus offset), rkey, message length, packet length, attempt 0, the new
block flag, line, lap, line count and ``ts = now_i``. The path fields, ``ift``
and ``gen`` are zero. After the last packet of a message the scheduler sends
``msg_done_o`` with its first and last PSN and moves to the message's next
link. If that link was empty when read, the QP's row is marked waiting for a
link and the QP is held; a poll operation reads the finished message again
while the has-work gate stays open, and the next link found or a new head from
the work engine releases the QP. An empty link therefore never closes the
has-work gate, which only the work engine moves. When the gate operation
queue is full as the poll request reaches the gate stage, the QP is not held
but goes back to the ring, and its next turn reads the link instead. The
feedback queue therefore never waits for the operation queue, whose head can
itself wait for an operation that needs the feedback queue to finish.

Retransmits and pinned lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A retransmit has strict priority over new data at admission. It reads its
message for the addresses, and it is dropped (and counted) when its QP is not
ready or its PSN is not below the edge. It takes no in-flight or block
credit. Its command is ``CmdRtx`` with the tracker's attempt, ``ift``,
``gen`` and WriteIMM number, ``avoid_valid`` set and ``avoid_path`` the
original path.

A retransmit whose in-flight entry has been freed or reallocated since the
tracker queued it is dropped at commit. Its entry is read from the tracker
(``ift_rd_en_o``, ``ift_rd_idx_o``) as it leaves R, in an odd cycle, and the
answer (``ift_rd_i``) arrives exactly one cycle later, while the retransmit
is in the turn queue or entering P. The entry is stale unless it is live and
its generation and PSN equal the retransmit's, and the result is registered
with the queue entry. While the retransmit waits in C, the entry is read
again in every even cycle and the registered answer decides the following
slots. The answer is never used in the cycle it arrives, because it comes
late in that cycle. A stale retransmit sends no command, takes no credit or
pin, and is counted in the unit status row. An entry freed in the last two
cycles before the commit is not seen, and its retransmit goes out as a
duplicate.

.. list-table:: In-flight entry read
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``ift_rd_en_o``
     - out
     - read the entry of a retransmit leaving R (odd cycles) or waiting in C
       (even cycles)
   * - ``ift_rd_idx_o``
     - out
     - in-flight index (``IftW`` bits)
   * - ``ift_rd_i``
     - in
     - ``ift_state_t`` (live, generation, PSN), valid in the cycle after the
       enable and never stalled

Every payload line has an owner tag: a valid bit, a QP and a PSN. A commit
that allocates lines clears the valid bit of each of them, in the cycle of the
commit. The framer reports each packet whose last line it has read
(``tag_valid_i``, ``tag_i`` of type ``line_tag_t``) with the packet's first
line, the lap that the command carried for that line, and the packet's QP and
PSN. The report writes the tag into the first line and sets its valid bit only
if the line has not been allocated again since that commit, which is the case
exactly when the report's lap equals the lap of the line's latest allocation.
A report arrives within a few cycles of the read, so the line has been
allocated again at most once and the lap test is exact. An allocation in the
same cycle as a report wins.

The owner is the QP and PSN, not the in-flight index and generation, because
the scheduler assigns both at commit while the tracker allocates the in-flight
entry later, so a new-data command carries no entry. The pair is exact: a QP
never has two packets with one PSN inside its window, a retransmit is only
made while its PSN is inside the window, and every allocation clears the
tags of the lines it takes, so a valid tag with the retransmit's QP and PSN
can only have been written by a framing of that packet's own payload.

Residency rule: a retransmit is framed from resident lines only when it has
at least one line, the tag of its first line is valid and equal to its QP
and PSN, a pin slot is free, and that line was allocated at most
``PbufLines/2`` lines of allocation ago. The age is the allocation line less
the first line, modulo ``PbufLines``, where 0 counts as a whole lap. An
older packet's lines lie close ahead of the allocation, and its pin would
stop every allocation until the framer had read all earlier packets, some
of which wait for host reads, so such a retransmit reads the host instead.
Because lines are allocated in order, none of the packet's later lines can
have been allocated again either. The retransmit is then committed with ``resident = 1``, its
first line and that line's current lap, takes no line credit, and pins the
lines from that commit until the framer has read them. Pins are released one
per ``pin_release_i`` pulse in commit order, and there are four pin slots.
The pin rule: while a pin with start S is held, an allocation of n lines is
allowed only if ``A + n <= S + PbufLines`` for the allocation position A, so
no pinned line is overwritten before the framer has read it. A queued
retransmit pins nothing. A retransmit that is not resident allocates new
lines like new data and is committed with ``resident = 0``, so the fetch unit
reads its payload from the host again. No position or lap counter decides
residency, because any such counter wraps.

An offer that cannot be taken in its decision is declined on
``retx_decline_o`` rather than left waiting. That is the case while its QP is
in the pipeline (read stage, turn queue, prepare or commit) or while the QP's
path gate is closed, since a retransmit without a path would only come back
from the path manager. The scheduler keeps one path-closed bit per QP from the
path gate events for this. ``retx_decline_o`` is asserted in the even cycle
after the odd cycle that made the decision, where ``retx_ready_o`` would have
been, so the two are never asserted together and a decline is given only
while ``retx_valid_i`` is high. The tracker puts a declined offer at the tail
of its queue and offers the next one. The declining decision goes on to the
next operation in the admission order, or to a data turn, and the turn in the
commit stage keeps sending. A declined offer of a busy QP still makes that
QP's data turn yield, as an offer that is taken does, so the QP leaves the
pipeline and a later offer of it can be taken. An offer of a QP without a
path does not make data yield.

Because the offer arrives late in its cycle, the path-closed bit is looked up
with the offer's QP of the cycle before. An offer in its first cycle therefore
counts as having a path, unless its QP is the one last declined for a closed
path and that QP's gate is still closed. A retransmit taken this way goes to
the path manager, which returns it to the tracker.

Release handshake
~~~~~~~~~~~~~~~~~

A release request from the tracker is an operation like any other, so it
meets the QP's commits in order. It is confirmed when the QP is ready, still
holds a block, and its next PSN equals the request's. The confirmation is a
``CmdRelease`` command for the QP with the next PSN in ``psn``, and the next
data commit of the QP takes a block credit. Any other request is dropped and
counted, and the tracker asks again later.

QP states and errors
~~~~~~~~~~~~~~~~~~~~

``QpReady`` sets the ready gate and initializes the row for a new
connection: next PSN ``tx_psn`` of the event, WriteIMM counters 0, WriteIMM
limit ``1 << imm_ring_log2``, edge the start of ``tx_psn``'s block plus
``max(1, min(16, mpr_max_blocks)) * 64``, deficit 0, and a block needed for
the first commit. The edge is set directly, not through the larger-of rule,
so an edge of an earlier connection is never kept. Within a connection the
edge only moves forward, and the commit stage asserts that the edge lies at
most 1,024 PSNs past the next PSN. It keeps the message cursor, so a head that the work engine
sent just before the ready event is not lost. ``QpError`` clears the ready
gate and, if the row is not in error yet, sends one ``CmdErr`` marker for the
QP behind every packet of it already committed. The marker carries the event's
error code in ``imm_msn``, which a marker does not otherwise use. Later retransmits and turns of
the QP are dropped. The marker and ``msg_done_o`` leave through separate
queues, and the work engine can hold back ``msg_done``, so reports of the QP
can still leave after its marker. Such a report is only ever for a message
whose last packet was committed before the marker, and every such message is
reported exactly once, in commit order and with the fields it would have had
without the error. A report that reaches the work engine after the QP's
flush is ignored there, because the flush has freed the message. ``QpReset`` returns every gate bit of the QP to its reset
value except ring membership, which stays until the QP leaves the ring, and
clears the message cursor. Reset values: window, pacer and path open;
ready, has-work and hold closed.

Advisory gates
~~~~~~~~~~~~~~

The window, pacer and path gates are advisory. A close event taken at cycle
t reaches the gate store at t+1 and marks every operation of the QP in
flight. The QP commits at most one more data packet after the event is
taken, in the slot that ends at t+1; a marked turn commits nothing more.
Counting the two-entry command queue, at most three data packets of the QP
leave ``cmd_o`` after the close is taken, plus whatever later stages hold.

Control frames
--------------

The three control request inputs (feedback engine, tracker, path manager)
are served round robin and forwarded to ``ctrl_o`` through a two-entry
queue. A control request takes the whole decision slot: in an odd cycle in
which a control request is forwarded, the commit stage commits nothing. The
winner is granted in the even cycle before, from the requests offered then,
and the readies are the registered grant. A request therefore waits at most
two cycles plus one slot per other active control source.

Per-QP hazards
--------------

.. list-table::
   :header-rows: 1

   * - state
     - pipeline
     - rule
   * - cursor row
     - read in A, written in C2
     - stall: in A0 an operation is chosen only if its QP is not in R, the
       turn queue, P or C, except a C that finishes in that cycle; the write
       in an odd cycle is seen by a read in the next even cycle
   * - gate row (eight QPs)
     - read in G0, written in G1
     - forward: G1 uses the row written in the previous cycle when the row
       matches, since the store returns old data for a row written in the
       read cycle
   * - ring membership
     - gate stage only
     - single owner: pops, events, turn ends and holds are all gate stage
       operations, one per cycle, so an open event and a departure cannot
       cross
   * - commit feedback
     - C2 to G0
     - ordered: turn ends, holds, releases and polls of a QP travel in one
       queue, so a release never overtakes the hold it clears
   * - context fields (``mtu``, ``quantum``, ``mpr_max_blocks``,
       ``imm_ring_log2``)
     - read in L1, written in L2
     - forward: L2 writes the new fields into the row copy of every
       operation of the QP in the turn queue, P and C (and into one entering
       P or C in that cycle), since that copy is written back later. R is
       empty in L2 because L1 took the slot's read. An operation already past
       A keeps using the fields it read, and the next one uses the new ones

RAMs
----

.. list-table::
   :header-rows: 1

   * - table
     - depth x width
     - port use
     - large build
     - small build
   * - cursor rows
     - ``NumQp`` x 336 (334 small)
     - single port; one read and one write per operation, reads on even and
       writes on odd cycles; a configuration request takes one even cycle
       and, for a write, the odd cycle after it
     - 18 x ``fakeram7_2048x39``
     - 2 x ``fakeram7_256x256``
   * - gate store
     - ``NumQp/8`` x 64
     - one read and at most one write per cycle
     - 4 x ``fakeregfile_128x64``
     - flops
   * - active ring
     - ``NumQp`` x ``QpW`` FIFO
     - one push and one pop per cycle
     - 2 x ``fakeram7_2048x39`` in two banks
     - flops
   * - owner tags
     - ``PbufLines`` x (``QpW`` + ``PsnW``)
     - one read per retransmit entering C, one write per kept report
     - register file
     - register file

A row is valid once written. A per-QP valid bit in flops (``NumQp`` bits)
makes an unwritten cursor row read as zeros, and a valid bit per gate row
(``NumQp/8`` bits) makes an unwritten gate row read as reset values, so no
RAM is cleared at reset. The owner tag valid bits (``PbufLines`` bits) and
the path-closed bits (``NumQp`` bits) are flops and are cleared at reset.

The owner tags stay in register files at the small build's 1,024 lines,
where ``lug_ram_1r1w`` would otherwise use two single-port banks. Resident
retransmits write tags at any line, up to one per cycle, and the write buffer
of the banked form can hold only one write that meets a read of its bank.

Configuration tables
--------------------

Requests to rows of the cursor table are served by the configuration lane,
which shares only the table's port with the pipeline. In an even cycle that
admission leaves to it, the lane reads the QP's row. In the odd cycle after
it, the lane answers, and a ``TblQpc`` write writes the row back with the new
fields. The commit stage writes nothing in that cycle and finishes its
operation one slot later. A configuration request never waits for the
operation of its QP or for a commit that waits for credits. It is answered
at most 22 cycles after it is accepted, because it takes the port of every
slot once it has waited eight slots. A per-QP statistics read returns the
counts as the QP's last finished operation wrote them back.

The scheduler keeps ``mtu``, ``quantum``, ``mpr_max_blocks`` and
``imm_ring_log2``, and a ``TblQpc`` read returns those fields in the
``qpc_t`` layout with zeros elsewhere. The context is expected before
``QpReady``, which uses it.

.. list-table:: ``TblStats`` rows
   :header-rows: 1

   * - index
     - bits
     - field
   * - QP index
     - 31:0
     - data packets committed since the QP became ready
   * -
     - 79:32
     - payload bytes committed
   * -
     - 127:96
     - retransmits committed
   * - 0x10000
     - 31:0
     - data packets
   * -
     - 79:32
     - payload bytes
   * -
     - 127:96
     - retransmits
   * -
     - 159:128
     - control frames
   * -
     - 191:160
     - releases confirmed
   * -
     - 223:192
     - releases dropped
   * -
     - 255:224
     - error markers
   * -
     - 287:256
     - retransmits dropped
   * -
     - 319:288
     - resident retransmits
   * -
     - 351:320
     - stale retransmits dropped
   * -
     - 383:352
     - retransmits taken while their QP had no path
   * - 0x10001
     - 15:0
     - in-flight credits free
   * -
     - 31:16
     - line credits free
   * -
     - 47:32
     - block credits free
   * -
     - 63:48
     - pins held
   * -
     - 79:64
     - QPs in the active ring

Requests are served one at a time. Any other table or index is answered with
``err`` in the cycle after it is accepted, as is a write to rows 0x10000 and
0x10001. A write to a per-QP statistics row is ignored and answered without
error.

Assertions
----------

The unit carries concurrent assertions on its output handshakes
(``cmd_o``, ``ctrl_o``, ``msg_req_o``, ``msg_done_o``), on every input offer
being held until taken, on every granted channel still offering when it is
taken and every chosen operation still waiting with the chosen QP, on the
queue room predicted in A0 and in the control grant, on the single port
of the cursor table (admission, write-back and the configuration lane), on
the lane reading only in even cycles and writing only while R is empty, on
admission only in even cycles and only of QPs not in flight, on every queue push having room (message responses are never
refused), and on the credit counters staying within their totals. The commit
stage asserts that it leaves the port to a context write, that every data
commit and every retransmit is below the edge, that the first packet of a WriteIMM message is within the limit, that
no command is committed in a slot taken by a control frame, that pin
releases match held pins, that no stale retransmit and no retransmit without
a matching owner tag on resident lines is committed, that every row written
back for a ready QP has its edge at most 1,024 PSNs past its next PSN, and
that an edge event never moves a ready QP's edge back. The owner tag store
asserts that a framer report is at most one lap of allocation late. The gate stage asserts that pops and turn ends
find their QP in the ring and that the ring never refuses a push. Covers
mark resident retransmits, yielding turns, edge holds, gates closing on
QPs in flight, stale drops, nonzero starting PSNs, kept and dropped owner
reports, and retransmits held or taken without a path.

Verification
------------

``dv/unit/sched`` holds a testbench with models of the work engine (message
lists, the has-work rule, message reads with 1 to 5 cycles of latency,
completions a round trip after the last packet), the tracker (edge events,
retransmit offers, acknowledgments with outages that drive QPs into their
edges, credit returns, release requests), the gate owners, three control
sources, a framer model that returns lines and pin releases and reports each
packet's owner a few cycles after its lines are returned, an in-flight table
that answers the entry reads, and random backpressure on every output. It checks every command against the model:
PSNs in order per QP, message, offset, length, flags, addresses, WriteIMM
number and limit, ``psn < edge``, new block, line position, credits never
overdrawn, residency and the pin rule, release confirmations against the
QP's next PSN, that a resident retransmit's first line was reported for its
own entry and not allocated again since (by absolute line position), that no
retransmit is committed on a stale entry answer, one error marker, and no data after a close beyond the bound
above. A ``msg_done`` that leaves after its QP's marker must be the next one
of the reports the QP owed at the marker (messages whose last packet went
before the marker and that were not yet reported), with the same message,
last PSN and WriteIMM flag, and the model then ignores it. Any other report
of a QP in error fails. At quiescence every owed report must have left, the
credit row reads back at full, and every QP's statistics row is read. The random test includes a QP error with a repeated error
event, a reset of the unit in mid-traffic, message posts racing the last
packet of a list (the has-work race) and release requests racing commits.
The rate test runs 16 QPs with every gate open and measures one decision per
two cycles over 2,000 cycles (decisions counted as data commits, retransmits
and admitted events), byte fairness of deficit round robin within one quantum
plus two MTUs, control requests served within 6 cycles and at most
``TurnQueueDepth + 3`` data packets committed between a retransmit's
acceptance and its commit, with configuration reads under the full data load.
Every mode checks that each configuration request is answered within 64
cycles of its acceptance.

The work engine model follows the scheduler contract of the work engine
chapter: a message posted while the has-work gate is closed starts a new
chain and is never linked from the old tail. In the close test, a read of
the old tail accepted more than four cycles after the close was taken is
answered as the entry would be once it is freed and reused, with a link to a
message of another QP (the decoy), so following it fails the message checks.

The close test (``+mode=close``) gives QPs a quantum of 64,000 bytes and
16-packet messages, so one turn covers the whole message when nothing else
waits. It closes the window, pacer or path gate, or puts the QP in error,
after one to seven of the message's packets have left, and checks that at
most one data packet of the QP is committed after the close is taken and that
the message was cut short. It then reopens the gate or resets the QP and
checks the rest of the message. Its second part runs 60 rounds in which a
QP's only message is sent, its ``msg_done`` is held back 0 to 11 cycles so
that the has-work close meets the poll of the finished message at different
points, and the next message is posted as a new chain 0 to 14 cycles later.
It checks that no data of the QP is committed after the close and that the
decoy is never read or sent.

The configuration stall test (``+mode=cfgstall``) stops line returns until
the line credits run out, then offers a retransmit whose lines are no longer
resident, so it waits in C for line credits. Two other QPs get new heads that
queue behind it. While it waits, the test writes ``TblQpc`` of the
retransmit's QP and of both other QPs (which are in P and the turn queue),
reads them back and reads statistics rows, and checks every answer time. After
line returns resume and traffic drains, it reads the three contexts again, so
a write lost to a later write-back of an in-flight copy is caught.

The owner tag test (``+mode=tags``) checks that a retransmit whose first line
holds its reported tag is framed from the lines and holds its pin until the
framer has read them, that one whose first line was allocated again (the
ring wrapped on another QP) is read from the host, and that a report that
arrives after its line was allocated again is ignored, while the same
packet's later report counts.

The old lines test (``+mode=oldlines``) lets the allocation run on another
QP to four lines short of a reported packet's first line one lap on, stops
the framer model as if it waited for a host read, and offers the packet's
retransmit. The retransmit must be committed from new lines, and a message
posted next on a third QP must be sent within 200 cycles while the framer
model is still stopped. On the RTL before the age limit, both checks failed
on both builds (the retransmit was resident, and the message waited for its
pin).

The stale test (``+mode=stale``) answers the entry read of three retransmits
with a changed generation, a freed entry and another PSN, checks that none is
committed and that none takes a credit or pin, checks the count of 3 in the
unit status row, and checks that a current retransmit is still committed.

The flush test (``+mode=flush``, small build only, since it needs eight QPs
of 16 blocks) lets eight QPs take every block credit with their first packet
never acknowledged and every other entry freed, as after a lost PSN with the
rest of the window SACKed. Three new QPs then post messages and wait for a
block, one of them in C, and the eight holders are put in error together.
Every marker must leave within 100 cycles per holder, and the new QPs must
send once the modelled flush has returned the blocks. With ``+done_full=1``
the case starts with one more QP whose turn waits in C for room in the done
queue, because the work engine model takes no ``msg_done``, and another QP's
marker must then leave within 400 cycles. Both cases fail on copies of the RTL in which the
waiting turn does not yield: the first when a turn yields only after it has
sent a packet (no marker leaves and the new QPs never send), the second with
the RTL before a turn waiting for the done queue could yield.

The backoff test (``+mode=backoff``) holds ``cmd_ready_i`` low for about
1,100 cycles, as when the tracker's command input is busy, and offers a
retransmit while it is held, as the tracker does when a resource NACK's
backoff has run out. The offer must be taken, the retransmit must not leave
while the port is held, and it must leave within 12 cycles once the port is
free (4 cycles on both builds), so the scheduler adds no delay of its own to
the backoff.

The poll storm test (``+mode=pollstorm``) lets twelve QPs each send a
one-packet message while the work engine model takes no ``msg_done``, so
four of them poll their finished message and the others wait in the turn
queue and C for room in the done queue, and then puts all twelve in error at
once. Every marker must leave within 4,000 cycles (54 to 99 cycles seen).
On the RTL before polls could go back to the ring, seed 3 stopped with the
feedback queue full behind a poll, the operation queue full behind the
error of a QP whose turn sat in the turn queue, and a turn in C waiting for
feedback room, and no marker left.

The starting PSN test (``+mode=start``) makes a QP ready at PSN 0xFFFFBA
with an MPR of four blocks, so its window wraps through zero to an edge of
0x80, and checks every PSN and that the QP stops at that edge after 198
packets. It then runs a second QP to an edge above 1,000, resets it, makes it
ready at PSN 10, and checks that it stops at its new edge of 256 rather than
at the old one.

The no-path test (``+mode=nopath``) closes the path gate of a QP with a
packet in flight, offers that packet's retransmit over and over (the
testbench puts a declined offer at the tail of its queue, as the tracker
does), and checks that another QP's data rate over 4,000 cycles stays at
three quarters or more of its rate over the 4,000 cycles before, that the
offer is declined, that at most one retransmit of the path-less QP (an offer
in its first cycle) is committed, and that declining decisions go to data.
The framer model returns lines within six cycles in this test, so the rates
depend on the scheduler. Seed 1 on the large build gave 1,121 of 1,242
packets with 1,999 declines and no retransmit committed.

The decline test (``+mode=decline``) sends long messages on five QPs and, 20
times, offers a retransmit of the first QP as that QP's turn enters the
commit stage. Each offer must be declined or taken, and committed within 400
cycles, and at least one decline must fall in a decision whose commit sent
data or that admitted a turn. Seed 1 on the large build gave 19 declines,
all of them in decisions that went to data. In every mode the testbench
checks that a decline comes only with an offer, never together with
``retx_ready_o``, only for a QP that was in the pipeline or had its path gate
closed at the decision, and that no offer waits 64 cycles without being
taken or declined (5 cycles at most in ``sched_random``).

What was run on the present RTL: the 28 tests of ``dv/unit/sched/tests.txt``
in the simulator, all passing, lint with Verilator ``-Wall`` and slang on
both builds (``make lint``), clean, and at top level ``top_smoke``,
``top_smoke_large``, ``top_random_writes``, ``top_trimmed_retransmit``,
``top_rtx_pin_race``, ``top_resource_retry``,
``top_resource_retry_overlap`` (retransmits 1,391 to 1,933 cycles after
their NACKs), ``top_throughput_256_small`` and
``top_throughput_4096_small``, all passing. ``top_nack_latency`` (62 cycles)
was run before the age limit. The earlier runs listed in the rest of this
paragraph were made before the decline and were not repeated: ``sched_random`` and
``sched_close`` on seeds 4 to 9 of both builds, synthesis lint (``make
elab``), the commit-stage proof (``sched_commit``, bound to
``lug_sched_back``) and its properties in simulation (``formal_sva_sched``,
``formal_sva_sched_cfg``), and at top level ``top_smoke``,
``top_smoke_large``, ``top_random_writes``, ``top_random_writes_large``,
``top_trimmed_retransmit``, ``top_resource_retry``,
``top_resource_retry_error_all``, ``top_backpressure``,
``top_reset_midtraffic``, ``top_random_init``, ``top_rtx_pin_race``,
``top_mass_error``, ``top_mass_error_64``, ``top_imm_stall`` and
``top_cq_overflow``.

Deliberate faults, each planted in a copy of the repository at an earlier
revision of these changes: with the stale
check removed, the stale test fails; with the lap test of owner reports
removed, the owner tag test fails (a late report makes reallocated lines
resident); with the QP ready edge kept through the larger-of rule, the
starting PSN test fails on the edge window assertion. With the path hold
removed, the no-path test fails as given above.

Deliberate test bugs, each planted in a copy of the repository and never in
the RTL itself: the mutant table's row that ignores a close arriving while a
turn is in C is caught by the close test (data committed after the close).
Its row on the gate store forwarding is caught by the random test. Its row
on the last-packet flag left the table when the first half of the commit slot
moved to ``lug_sched_half``. In the configuration lane, dropping the write into the C
copy, the P copy or the turn queue copies is each caught by the configuration
stall test on every seed tried (1 to 3, both builds).

The large build was synthesized (``make synth SYNTH_TOPS=lug_sched``), as
listed under known limits. What was not run: coverage measurement, layout,
and synthesis of the small build.

Known limits
------------

* Under the work engine's contract, a has-work close can meet only a poll
  or a link check of the QP's finished message in C, and that message's
  response was read while it was still the chain's tail. Ignoring the close
  there changes nothing visible but one extra poll, so that fault cannot be
  caught through the has-work gate alone. The close test catches it through
  the window, pacer and path gates.
* A ``TblQpc`` write does not change an operation of the QP that is already
  past admission. That operation keeps the MTU and quantum it read, and the
  next operation uses the new ones.
* A path-less QP's retransmit is declined every decision while the tracker
  keeps offering it, which costs the tracker's queue a round trip per offer
  but no decision slot. The tracker keeps such QPs out of its queue.
* A QP whose message list ran empty reads its last message again to find
  the next link. This is safe only while that message has not completed and
  been freed, which takes at least a round trip; the poll runs within a few
  slots of the last packet and repeats while the has-work gate stays open.
  A retransmit taken just before its packet is acknowledged may likewise
  read a message that the work engine has already freed.
* The turn queue covers about eight cycles of message read latency at full
  rate. A longer latency lowers the decision rate of single-packet turns.
* A turn ends at every message end, so QPs whose messages are shorter than
  their quantum get one message per round and their byte share falls below
  their quantum.
* A retransmit whose PSN is not below the edge is dropped and counted. The
  edge never moves back, so this cannot happen with a tracker that follows
  the edge rule.
* The large build meets 425 MHz in the synthesis estimate with 111 ps of
  slack (``make synth SYNTH_TOPS=lug_sched``), with 28 macros, 113,624
  cells and an area of 86,638 um2, worst path from the control queue's read
  pointer to ``ctrl_o``. The estimate of the decision paths varies by tens
  of picoseconds between small changes: the same RTL with the no-path mark
  of a taken retransmit looked up in the even cycle instead of registered
  gave -23 ps, on a path from the prepare stage into the remaining length in
  C, and a version whose decline output was gated by ``retx_valid_i`` gave
  -37 ps on that input-to-output path.
* The status row's count of retransmits taken while their QP had no path
  stays at zero, because such an offer is now declined at the decision. An
  offer in its first cycle that is taken before its QP's close is seen is
  not counted there.
* A retransmit in C that waits for line credits or pin headroom does not
  yield. Those credits come back as the framer reads earlier packets, which
  needs nothing from later operations.
* New-data commands leave the scheduler with ``ift`` and ``gen`` zero, since
  the tracker allocates the entry from the commit copy. An owner report of a
  first transmission must carry the entry that the tracker allocated, or no
  first retransmit can be resident.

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
     - admission, cursor table, read stage, turn queue, message request and
       response queues, control frame arbitration, configuration bus
   * - ``lug_sched_gate``
     - gate store, active ring, pending turns, operations raised by gate
       events
   * - ``lug_sched_commit``
     - prepare stage, commit stage, credits, pins, command and done queues,
       unit counters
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
cycle in this order: operations raised by the gate stage (head, init, error,
reset, poll), a configuration request that has waited eight slots,
retransmits, edge events, WriteIMM completions, release requests, a
configuration request, and last a data turn. A data turn is admitted only
when no other operation can go in that slot. The operation is chosen in the
odd cycle before, from what the channels offer then and the QPs that will
still be in flight, and the readies of the retransmit, edge, WriteIMM
completion and release channels are that registered choice. An offer is
therefore taken two cycles after it first appears in an odd cycle at the
earliest, and operations the gate stage raises in the odd cycle wait for the
next slot. The read stage reads the QP's
row, sends a message read (``msg_req_o``) for the QP's current message or
for the retransmitted one, and queues the operation in the six-entry turn
queue. Message responses come back in order and pair with the oldest entry
that asked for one. The prepare stage adds the message offset to the local
and remote addresses, computes the remaining length, the message's packet
count and the effective deficit, and the commit stage then works on the
operation two cycles per packet.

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
     - addresses, remaining length, packet span of the message, deficit
   * - C1
     - even
     - packet length, lines, first and last, new block, edge and WriteIMM
       checks, pin headroom, residency
   * - C2
     - odd
     - credit checks, commit, row write-back, feedback to the gate stage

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
that ends with deficit left keeps it and gets no new quantum next time, so a
QP's bytes follow its quantum over many rounds, and the deficit never exceeds
one quantum.

Commit of new data
~~~~~~~~~~~~~~~~~~

The packet length is the smaller of the MTU and the bytes left in the
message, and a message of length zero is one packet of length zero. The PSN
is the QP's next PSN, which starts at 0 when the QP becomes ready. The commit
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
address range touches (none for a zero-length packet). Without credits the
commit waits. Lines are allocated in commit order from a ring position whose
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
has-work gate, which only the work engine moves.

Retransmits and pinned lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A retransmit has strict priority over new data at admission. It reads its
message for the addresses, and it is dropped (and counted) when its QP is not
ready or its PSN is not below the edge. It takes no in-flight or block
credit. Its command is ``CmdRtx`` with the tracker's attempt, ``ift``,
``gen`` and WriteIMM number, ``avoid_valid`` set and ``avoid_path`` the
original path.

Lines are kept as linear positions modulo ``PbufLines << LapW``. A
retransmit whose lines start at position S (its line and lap) is resident
when it has at least one line, the allocation position A satisfies
``A - S <= PbufLines`` and a pin slot is free. It is then committed with
``resident = 1`` and the original line and lap, takes no line credit, and
pins its start. Pins are released one per ``pin_release_i`` pulse in commit
order, and there are four pin slots. The pin rule: while a pin with start S
is held, an allocation of n lines is allowed only if ``A + n <= S +
PbufLines``, so no pinned line is overwritten before the framer has read it.
A retransmit that is not resident allocates new lines like new data and is
committed with ``resident = 0``, so the fetch unit reads its payload again.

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

``QpReady`` sets the ready gate and initializes the row: next PSN 0,
WriteIMM counters 0, WriteIMM limit ``1 << imm_ring_log2``, edge
``max(1, min(16, mpr_max_blocks)) * 64``, deficit 0, and a block needed for
the first commit. It keeps the message cursor, so a head that the work engine
sent just before the ready event is not lost. ``QpError`` clears the ready
gate and, if the row is not in error yet, sends one ``CmdErr`` marker for the
QP behind every packet of it already committed. Later retransmits and turns of
the QP are dropped. ``QpReset`` returns every gate bit of the QP to its reset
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
       writes on odd cycles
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

A row is valid once written. A per-QP valid bit in flops (``NumQp`` bits)
makes an unwritten cursor row read as zeros, and a valid bit per gate row
(``NumQp/8`` bits) makes an unwritten gate row read as reset values, so no
RAM is cleared at reset.

Configuration tables
--------------------

``TblQpc`` rows are written and read through the pipeline. The scheduler
keeps ``mtu``, ``quantum``, ``mpr_max_blocks`` and ``imm_ring_log2``, and a
read returns those fields in the ``qpc_t`` layout with zeros elsewhere. The
context is expected before ``QpReady``, which uses it.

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
``err``, as is a write to rows 0x10000 and 0x10001. A write to a per-QP
statistics row is ignored and answered without error. A configuration
request gets priority after it has waited eight slots, so it is answered
well within 64 cycles unless its QP is in a long wait for credits.

Assertions
----------

The unit carries concurrent assertions on its output handshakes
(``cmd_o``, ``ctrl_o``, ``msg_req_o``, ``msg_done_o``), on every input offer
being held until taken, on every granted channel still offering when it is
taken and every chosen operation still waiting with the chosen QP, on the
queue room predicted in A0 and in the control grant, on the single port
of the cursor table, on admission only in even cycles and only of QPs not
in flight, on every queue push having room (message responses are never
refused), and on the credit counters staying within their totals. The commit
stage asserts that every data commit and every retransmit is below the
edge, that the first packet of a WriteIMM message is within the limit, that
no command is committed in a slot taken by a control frame, and that pin
releases match held pins. The gate stage asserts that pops and turn ends
find their QP in the ring and that the ring never refuses a push. Covers
mark resident retransmits, yielding turns, edge holds and gates closing on
QPs in flight.

Verification
------------

``dv/unit/sched`` holds a testbench with models of the work engine (message
lists, the has-work rule, message reads with 1 to 5 cycles of latency,
completions a round trip after the last packet), the tracker (edge events,
retransmit offers, acknowledgments with outages that drive QPs into their
edges, credit returns, release requests), the gate owners, three control
sources, a framer model that returns lines and pin releases, and random
backpressure on every output. It checks every command against the model:
PSNs in order per QP, message, offset, length, flags, addresses, WriteIMM
number and limit, ``psn < edge``, new block, line position, credits never
overdrawn, residency and the pin rule, release confirmations against the
QP's next PSN, one error marker, and no data after a close beyond the bound
above. At quiescence it reads the credit row back at full and every QP's
statistics row. The random test includes a QP error with a repeated error
event, a reset of the unit in mid-traffic, message posts racing the last
packet of a list (the has-work race) and release requests racing commits.
The rate test runs 16 QPs with every gate open and measures one decision per
two cycles over 2,000 cycles (decisions counted as data commits, retransmits
and admitted events), byte fairness of deficit round robin within one quantum
plus two MTUs, control requests served within 6 cycles and at most
``TurnQueueDepth + 3`` data packets committed between a retransmit's
acceptance and its commit.

What was run on the present RTL: the five regular tests of
``dv/unit/sched/tests.txt`` in the simulator, passing, and its known-issue
test, failing as listed, plus seeds 3 to 12 of the random test, 2 to 6 of
the rate test and 4 to 90 of the small random test by hand; the same
testbench built with Verilator (``--binary --timing --assert``) and run in
both modes; lint with Verilator ``-Wall`` and slang on both builds; the
synthesis elaboration lint; synthesis of the large build
(``make synth SYNTH_TOPS=lug_sched``). Five seeds of the small random test
(7, 13, 18, 31 and 32) fail on the configuration answer time, as described
under known limits, and seed 7 is listed as a known issue. Six deliberate test
bugs were planted by hand in copies of the RTL before admission was moved to
the odd cycle, never in the RTL itself (WriteIMM check removed, edge check
removed, block credit after a release missed, residency window widened by
eight lines, stop flag ignored, release confirmed without the PSN check); the
random test caught each on at least one of two seeds, and the widened
residency window on one seed only. They were not planted again. What was not
run: formal proofs, coverage measurement, layout.

Known limits
------------

* A configuration request can be answered later than 64 cycles. The stages
  after admission run in order, and a retransmit that waits in C for line
  credits or pin room holds every operation behind it, whatever its QP. The
  small random test shows this on 5 of the 88 seeds 3 to 90
  (``sched_cfg_wait_small`` is listed as a known issue), and the RTL before
  the timing changes showed it on 4 of the 83 seeds 7 and 9 to 90.
* The lap is ``LapW`` (12) bits wide, so a retransmit whose lines were
  allocated 4,096 or more laps ago (4,096 times ``PbufBytes`` of later
  allocation) aliases and can be taken as resident with lines that were
  overwritten.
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
* The large build meets 425 MHz in the synthesis estimate with 28 ps of
  slack, on the add of the message's local address and offset in the prepare
  stage (``make synth SYNTH_TOPS=lug_sched``). The offset is chosen in the
  read stage and kept beside the turn queue for this add.

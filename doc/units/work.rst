Work and completion engine
==========================

The work engine (``lug_work``) turns send queue doorbells into messages for
the scheduler and turns acknowledged messages and responder records into
completion queue entries. It prefetches WQEs from host memory, validates them,
links them per QP into the shared message table in SQ order, owns each QP's
has-work gate, and writes CQEs in order per CQ through the descriptor master.
On a QP error it writes one error CQE and a flush CQE for every later WQE and
releases the QP's messages.

Every per-QP and per-CQ table sits in single-port RAM. Each table is worked by
one pipeline that reads a row, decides, and writes it back before the next
operation on that table starts, so no pipeline needs forwarding.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``lug_work``
     - configuration router, merge of error requests, unit totals
   * - ``lug_work_sq``
     - SQ contexts, doorbells, round robin of QPs with posted WQEs, read requests
   * - ``lug_work_rd``
     - descriptor reads, read tags per AXI ID, WQE assembly and validation
   * - ``lug_work_list``
     - per-QP message lists, has-work gate, completion walks, requester CQE jobs
   * - ``lug_work_msg``
     - message body and link RAMs, free list, the scheduler's read port
   * - ``lug_work_cq``
     - QP to CQ map, CQ contexts, CQE writes, overflow, flushed events
   * - ``lug_work_qpctl``
     - QP state events, flush and reset sequences, the per-QP live bits
   * - ``lug_work_stats``
     - per-QP counters and unit totals

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Description
   * - ``glb_i``
     - in
     - global settings, of which only ``qpn_base`` is read
   * - ``now_i``
     - in
     - not used
   * - ``cfg_req_*``, ``cfg_rsp_*``
     - in, out
     - configuration bus, tables below
   * - ``qp_evt_*``
     - in
     - QP state events, taken with a one-cycle ready once applied
   * - ``sq_db_*``, ``cq_db_*``
     - in
     - SQ producer and CQ consumer doorbells
   * - ``work_evt_*``
     - out
     - has-work gate events to the scheduler
   * - ``msg_req_*``, ``msg_rsp_*``
     - in, out
     - message reads by the scheduler, answered in order two cycles after the read is served
   * - ``msg_done_*``
     - in
     - message fully committed, with its first and last PSN
   * - ``imm_cpl_*``
     - out
     - a WriteIMM message completed at the requester
   * - ``placed_evt_*``
     - in
     - placed-through PSN from the tracker, or a flush when ``flush`` is set
   * - ``resp_cpl_*``
     - in
     - responder WriteIMM completion from the delivery layer
   * - ``err_*``
     - out
     - error requests to the control interface
   * - ``evt_*``
     - out
     - controller events (``EvtCqError``, ``EvtQpFlushed``)
   * - ``m_axi_*``
     - master
     - descriptor master: WQE reads on ``ar``/``r``, CQE writes on ``aw``/``w``/``b``

The ready of every input channel is a register, so none depends on a valid
input, and every ready and valid output is low in reset.

Normal operation
----------------

Doorbells and prefetch
~~~~~~~~~~~~~~~~~~~~~~

A doorbell carries the QP index and the new 16-bit producer index. A doorbell
for a QP that is not live (no ``QpReady`` since reset or the last ``QpReset``)
is dropped and counted. Otherwise the producer index is stored, and a QP with
posted WQEs that is not already queued joins the fetch ring, a FIFO of QP
indexes with one place per QP. A per-QP flag in flops records that the QP is in
the ring.

The SQ pipeline takes one operation every three cycles: the context row is
read, the next read is decided from the row, and the row is written back. A
fetch takes the QP at the head of the ring and reads up to eight consecutive
WQEs in one burst. The count is the smallest of eight, the posted WQEs not yet
fetched, the WQEs left before the ring end, the WQEs left before the 4 KB page
end, and the free message credits. WQE ``i`` lies at ``sq_base + 64 * (i mod
2^sq_log2)``. A QP with more to fetch goes back to the ring tail, so QPs are
served round robin. Credits are taken when the read is issued and return when a
message is freed or a fetched WQE is dropped, so the message table never
overflows.

The SQ base must be 64-byte aligned and ``sq_log2`` is 0 to 15. Software must
not post more WQEs than the ring holds beyond the completion index, which the
unit does not check.

Descriptor reads
~~~~~~~~~~~~~~~~

Reads use the AXI ID ``qp mod 16``, so reads of one QP return in order while
reads of different QPs may return out of order and interleaved. Each ID has a
ring of four read tags, so up to 64 reads are outstanding. A burst is ``2n``
beats of 32 bytes for ``n`` WQEs. The first beat of a WQE is held per ID until
the second arrives.

A WQE is valid when its opcode is Write (0x01) or WriteImm (0x02) and its
length is below 2^31. A valid WQE becomes a link request. A malformed WQE
becomes a halt request and an error request with ``ErrLocalWqe``. A WQE whose
read returned SLVERR or DECERR becomes a halt request and ``ErrWqeRead``.
Halt and link requests pass one FIFO in SQ order, and a halted QP drops every
later WQE and returns its credit, so nothing at or after the bad WQE reaches
the scheduler.

Message table
~~~~~~~~~~~~~

The table has ``MsgEntries`` messages. Handles come from a free list. Handles
never used since reset come from a counter, so reset needs no loop over a RAM.
Each message is kept in four RAMs: the body the scheduler reads, the next link,
the completion fields (work request ID, length, WriteIMM flag) and the last PSN.
The first PSN is not stored because no completion rule reads it.

A link request allocates a handle, writes the body and completion fields, and
appends the message to the QP's list. If the QP's gate is closed it opens with
the new message as head. The scheduler reads a message with ``msg_req``. The
response carries the body and the next link, and ``next_valid`` is set when the
message is not the list tail and belongs to the current chain. A message linked
while the gate was closed starts a new chain (a per-QP epoch bit toggles), so a
late read of the old tail never shows the new message, which reaches the
scheduler only as the head of the open event.

Has-work gate
~~~~~~~~~~~~~

The work engine alone opens and closes the gate. It opens when a message is
linked to a QP whose gate is closed, and the event carries that message as
head. ``msg_done`` reports a message whose packets are all committed, and the
gate closes only if that message is still the list tail. Events leave in the
order they are decided, so a close and a following open can never swap.

Requester completion
~~~~~~~~~~~~~~~~~~~~

``placed_evt`` carries the placed-through PSN of a QP. The list row keeps the
largest one seen and the count of committed messages at the head of the list.
A placed-through PSN that moves, or a ``msg_done`` for a message already below
it, starts a walk. A walk step completes the head message when it is committed
and ``psn_lt(last_psn, placed_psn)`` holds: it sends a requester CQE job
(``CqeReqWrite`` or ``CqeReqWriteImm``, status OK, work request ID, SQ index,
length), advances the completion index, and for a WriteIMM message sends
``imm_cpl`` with the QP. The walk continues while committed messages remain.

The scheduler may read the last message it reported done once more to find
its next link. That message is therefore not freed at completion while it is
the last committed one: with the gate open it is held in the list row and
freed when the next ``msg_done`` of the QP arrives, and with the gate closed it
waits in a retire queue until the QP's close event has been taken by the
scheduler and four more cycles have passed.

Responder completion
~~~~~~~~~~~~~~~~~~~~

A ``resp_cpl`` record enters a four-entry FIFO whose ready is registered, and
becomes a ``CqeRespImm`` CQE with the record's immediate data, length and
status, an SQ index and work request ID of zero, in the QP's responder CQ.

CQE writes
~~~~~~~~~~

The CQ pipeline takes one job every two cycles from the requester, flush and
responder job queues in round robin, with CQ doorbells and configuration ahead
of jobs. A job reads the QP's CQ number, then the CQ context. The CQE goes to
``base + 32 * producer`` with the CQ's current phase, and the producer
advances modulo the ring size. The phase is 1 on the first pass and flips
each time the producer wraps. A CQ doorbell sets the consumer index (taken
modulo the ring size). The ring is full when the producer plus one equals the
consumer, so a ring of ``2^log2`` entries holds ``2^log2 - 1`` CQEs.

Every CQE is one 32-byte beat (``awsize`` 5, ``awlen`` 0, all strobes) on AXI
ID 0, and address and data are offered together, so CQEs reach memory in the
order they were decided. The unit keeps up to eight writes awaiting their
response. Write responses pass a two-entry skid buffer, so ``bready`` comes
from a flop and a response is matched one cycle after it is taken. The CQN in a CQE is ``qpn_base + QP index``.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Action
   * - malformed WQE
     - QP halted, ``ErrLocalWqe`` requested
   * - SLVERR or DECERR on a WQE read
     - QP halted, ``ErrWqeRead`` requested for each WQE of the read
   * - CQE for a CQ that is full, disabled or in error
     - CQE dropped. The first drop sets the CQ's error bit and posts
       ``EvtCqError`` (info 1 full, 3 disabled). A dropped requester success
       CQE or responder CQE requests ``ErrCqOverflow`` for its QP.
   * - CQE for a CQ never configured, or a CQ number not below ``NumCq``
     - CQE dropped, ``ErrCqOverflow`` requested, no event
   * - SLVERR or DECERR on a CQE write
     - ``EvtCqError`` with info 2, and the CQ keeps running
   * - ``qp_evt`` ``QpError``
     - fetching stops for the QP, and nothing is released
   * - ``placed_evt`` with ``flush``
     - flush sequence below
   * - ``qp_evt`` ``QpReset``
     - the QP is no longer live, and its messages are freed with no CQE

A CQ in error stays in error until its context is written again. The rule for
the other QPs of an overflowed CQ is therefore simple: each QP whose next CQE
is dropped is put in error, and its flush CQEs aimed at that CQ are dropped
too. Software recovers a CQ by writing its context, which restarts the ring.

Flush
~~~~~

A flush request (``placed_evt`` with ``flush`` set, sent by the tracker when
the error marker reaches it) runs in the QP control, one QP at a time:

1. It waits until every ``msg_done`` taken before the flush request has been
   applied and no completion walk of the QP is queued or in flight, so every
   message the tracker reported placed completes with status OK.
2. A flush start passes the link FIFO behind any WQE of the QP still in it,
   marks the list flushed, closes the gate, frees a held message and pushes a
   fence into the requester job queue.
3. Each message still in the list is freed, with no CQE.
4. The SQ pipeline stops fetching for the QP and reports the WQEs from the
   completion index to the producer index (at most one ring).
5. Once the fence has left the requester job queue, those WQEs are read again
   from the SQ ring. The first gets the status of the error code, every later
   one ``CqeStatusFlush``, each with its own work request ID, length and kind.
6. When every re-read has returned, a marker follows the flush CQEs. When the
   marker reaches the head of the write-response queue, all of the QP's CQEs
   have been answered, and ``EvtQpFlushed`` is posted with the error code in
   ``info``.

.. list-table:: Status of the error CQE
   :header-rows: 1
   :widths: 40 60

   * - Error code
     - CQE status
   * - ``ErrRetryExc``
     - ``CqeStatusRetryExc``
   * - ``ErrRnrExc``
     - ``CqeStatusRnrExc``
   * - ``ErrRemAccess``
     - ``CqeStatusRemAccess``
   * - ``ErrRemOp``
     - ``CqeStatusRemOp``
   * - ``ErrLocalWqe``
     - ``CqeStatusLocalWqe``
   * - ``ErrWqeRead``, ``ErrPayloadRead``
     - ``CqeStatusLocalRead``
   * - ``ErrPlacement``
     - ``CqeStatusLocalWrite``
   * - ``ErrCqOverflow``
     - ``CqeStatusCqOverflow``
   * - any other
     - ``CqeStatusFlush``

A re-read that fails gives that WQE a CQE with work request ID 0, length 0 and
status ``CqeStatusLocalRead`` (the error status if it is the first). A second
flush of a QP already flushed does nothing. A flushed WriteIMM message sends no
``imm_cpl``.

Reset
~~~~~

``QpReset`` clears the QP's live bit at once, so later doorbells are dropped.
The reset then waits until no read tag of the QP is outstanding, passes a
reset start through the link FIFO and frees the messages left in the list. A
``QpReady`` for a QP whose reset has not finished is held (its ready stays low)
until it has. It waits only for a reset of the same QP, never for the flush of
another QP. ``QpReady`` writes the QP's SQ
context (keeping the SQ base and size), list row and counters to their initial
state.

Scheduler contract
------------------

The scheduler starts at the head of each open event and follows next links
while ``next_valid`` is set. It may read again the last message it reported
done, to find its next link, until it reports a later message of the QP or
takes a close event. Responses to reads it issued before taking a close event
belong to the closed chain and must be ignored. A ``msg_done`` must reach the
work engine before the QP's error marker reaches the tracker. One arriving
after the flush is ignored.

Per-QP hazards
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Pipeline
     - Rule
   * - SQ context
     - one operation at a time over three cycles (read, decide, write)
   * - message list
     - one operation at a time over two cycles (read, write). A walk step
       re-enters through the walk queue, so steps on one QP are serialized
   * - CQ context
     - a job reads the CQ row in one cycle and writes it in the next, and the
       next job reads it two cycles later
   * - counters
     - read and written back over two cycles per RAM
   * - message store
     - the list pipeline has the body, link and tail RAMs when it asks, and a
       scheduler read waits for a free cycle, at most two

Throughput
----------

The list pipeline does one operation every two cycles. A message costs a link,
a ``msg_done``, one completion step and part of a placed-through event and of
a failed step. With one placed-through event per message, about 4.3 operations
per message, the ``work_rate`` test measured 0.112 completions per cycle (47 M
messages per second at 425 MHz) with the pipeline busy every cycle, against the
43.2 M per second target (0.1016 per cycle). The test fails below the target.
SACK coalescing sends far fewer placed-through events, which lowers the cost to
about 3.3 operations. The SQ pipeline needs at most a doorbell and a fetch per
message (six cycles). With 64 reads outstanding, 64 QPs that each post one WQE
at a time keep about one WQE per eight cycles in flight at 510 cycles of read
latency, and the same test ran at that latency.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 34 20

   * - Table
     - Large
     - Small
     - Access
     - Macros, large build
   * - SQ context
     - 4,096 x 95
     - 256 x 95
     - read and written per SQ operation
     - 6 of 2048x39
   * - list row
     - 4,096 x 112
     - 256 x 102
     - read and written per list operation
     - 6 of 2048x39
   * - message body
     - 4,608 x 226
     - 1,152 x 226
     - written at link, read by the scheduler
     - 18 of 256x256
   * - next link
     - 4,608 x 13
     - 1,152 x 11
     - written at link, read by steps, frees and the scheduler
     - 18 of 256x32
   * - list tail and epoch
     - 4,096 x 14
     - 256 x 12
     - written at link, read by the scheduler
     - 2 of 2048x39
   * - completion fields
     - 4,608 x 97
     - 1,152 x 97
     - written at link, read by a step
     - 54 of 256x34
   * - last PSN
     - 4,608 x 24
     - 1,152 x 24
     - written at ``msg_done``, read by a step
     - 18 of 256x32
   * - CQ context
     - 1,024 x 98
     - 64 x 98
     - read and written per CQ operation
     - 12 of 256x34
   * - QP to CQ map
     - 4,096 x 22
     - 256 x 14
     - read per CQE job, written by ``TblQpc``
     - 2 of 2048x39
   * - WQEs fetched
     - 4,096 x 32
     - 256 x 32
     - read and written per WQE
     - 2 of 2048x39
   * - CQEs and errors
     - 4,096 x 48
     - 256 x 48
     - read and written per CQE or error
     - 4 of 2048x39
   * - fetch ring
     - 4,096 x 12
     - 256 x 8
     - FIFO
     - two banks, 2 of 2048x39
   * - free list
     - 4,608 x 13
     - 1,152 x 11
     - FIFO
     - two banks, 18 of 256x32

In the small build the list tail, the QP to CQ map and the fetch ring are
flops, being 4,096 bits or less.

The per-QP live and fetch-ring flags (``NumQp`` bits each), the CQ configured
flags (``NumCq`` bits), 64 read tags and the first beat of a WQE per AXI ID
are flops.

Configuration tables
--------------------

Every table answers within 64 cycles. Each pipeline takes a configuration
operation when its datapath has nothing to do, or after it has waited eight
cycles. Writes to ``TblSqCtx`` and ``TblStats``, unknown tables and indexes
out of range are answered with ``err``.

``TblQpc`` (index: QP). The unit keeps ``sq_base`` (bits 63:6), ``sq_log2``,
``req_cq`` and ``resp_cq``, and a read returns them in the ``qpc_t`` layout and
zeros elsewhere. A CQ number not below ``NumCq`` is kept as absent, reads back
as 0xFFFF, and the write is answered with ``err``.

.. list-table:: ``TblSqCtx`` (index: QP), read only
   :header-rows: 1
   :widths: 14 18 68

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - SQ producer index
   * - 0
     - 31:16
     - SQ fetch index
   * - 1
     - 15:0
     - SQ completion index
   * - 1
     - 16
     - fetching stopped
   * - 1
     - 17
     - in the fetch ring
   * - 1
     - 18
     - has-work gate open
   * - 1
     - 19
     - halted (bad WQE seen)
   * - 1
     - 20
     - flushed
   * - 1
     - 21
     - live
   * - 1
     - 22
     - chain epoch
   * - 1
     - 23
     - a completed message is held
   * - 2
     - 13:0
     - messages in the list
   * - 3
     - 13:0
     - committed messages in the list
   * - 4, 5
     - 12:0
     - head and tail message
   * - 6
     - 23:0
     - placed-through PSN
   * - 7
     - 12:0
     - held message

.. list-table:: ``TblCqCtx`` (index: CQ)
   :header-rows: 1
   :widths: 14 18 68

   * - Word
     - Bits
     - Field
   * - 0, 1
     - 63:0
     - ring base address, 32-byte aligned (bits 4:0 ignored)
   * - 2
     - 3:0
     - log2 of the ring size, 1 to 15
   * - 2
     - 8
     - enable
   * - 3
     - 15:0
     - producer index (read only)
   * - 3
     - 31:16
     - consumer index (read only)
   * - 4
     - 0
     - phase of the current pass (read only)
   * - 4
     - 1
     - error (read only)
   * - 4
     - 2
     - configured since reset (read only)

A write sets the base, size and enable and restarts the ring: producer and
consumer 0, phase 1, error clear.

Statistics
~~~~~~~~~~

``TblStats`` index ``q`` below ``NumQp`` returns the QP's counters, cleared
when the QP becomes ready: word 0 the WQEs fetched, word 1 the CQEs written
for the QP (requester, responder and flush), word 2 bits 15:0 the error
requests raised for it. Index 0x10000 returns the unit totals, 32 bits each,
cleared only by reset.

.. list-table:: ``TblStats`` index 0x10000
   :header-rows: 1
   :widths: 14 86

   * - Word
     - Count
   * - 0
     - WQEs fetched (first reads only)
   * - 1
     - requester CQEs written with status OK
   * - 2
     - responder CQEs written
   * - 3
     - requester CQEs written with an error or flush status
   * - 4
     - CQEs dropped
   * - 5
     - doorbells dropped for QPs that are not live
   * - 6
     - error requests taken by the control interface
   * - 7
     - CQs put in error
   * - 8
     - CQE writes answered with an error
   * - 9
     - QPs flushed
   * - 10
     - malformed WQEs
   * - 11
     - WQEs read with an error response
   * - 12
     - free message credits now

Assertions
----------

Each module carries concurrent assertions (``lug_assert.svh``): the
handshake rule on every valid/ready output, room in every internal FIFO at each
push, one operation in flight per pipeline, a read tag available for every
issued read and ``rlast`` on the last beat of each read, a message handle
available at each link, links in SQ order (``sq_idx`` equal to completion
index plus list length), ``msg_done`` only for a QP with uncommitted messages,
committed count never above the list length, a held message only while a later
message waits, credits and handles conserved, CQE writes and responses on ID
0, a response only while a write is outstanding, the list pipeline leaving the
message RAMs free at least one cycle in three, and the fence seen before any
flush re-read. Cover points mark a gate closed by ``msg_done``, a
``msg_done`` that is not the tail, a completion step, an overflow, a phase
flip and a ``QpReady`` held behind its reset.

Verification
------------

The testbench (``dv/unit/work/tb_lug_work.sv``) drives every port with random
traffic and backpressure. A behavioural AXI memory serves the descriptor
master with latency, jitter, out-of-order and interleaved read data,
backpressure on every channel and injected SLVERR. The testbench models
software (SQ rings with random WQEs, doorbells, CQ consumers), the scheduler
(gate events, message reads following next links and polling an empty one,
``msg_done`` with random delay), the tracker (placed-through PSNs, flushes), the
delivery layer (responder records) and the control interface (tables, QP state
events, error requests, the error, flush, reset and ready cycle). Every CQE is
checked on the write channels against the model: slot order and phase per CQ,
no write into a full ring, per-QP SQ order, work request ID, length, kind and
status, and success only after the placed-through PSN passed the message. The
scheduler model checks that every message it receives matches the next WQE in
SQ order exactly once. At the end the testbench checks the totals row, the
per-QP counters, the SQ context of every QP and the return of every message
credit. A cycle watchdog ends a hung run.

The testbench also reads tables at random during traffic and checks that
every configuration request is answered within 64 cycles, and that every ready
and valid output is low in reset.

The following was run, with the results given.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Run
     - Result
   * - the 22 tests of ``dv/unit/work/tests.txt`` in the simulator, both
       builds (random traffic, the has-work race, flush, flush under load with
       16 QPs, malformed WQE, WQE read error, CQ overflow, CQE write error,
       reset in mid-traffic with a doorbell and a table read in the first
       cycle after reset, mixed errors, the hold window, the rate test)
     - 22 passed
   * - eleven scenarios over eight further seeds (large build) and three
       (small build)
     - 121 passed
   * - random initial state of the unit (``--two-state=random``), three seeds
     - 3 passed
   * - the testbench built with Verilator (``--binary --timing --assert``),
       eleven scenarios
     - 11 passed
   * - Verilator ``-Wall`` and slang ``-Werror``, both builds
     - clean
   * - slang elaboration of ``lug_top`` with this unit, other units ignored
     - clean

Deliberate test bugs were applied to copies of the RTL, never to the RTL
itself. Each was run on seeds 1 to 3 of the scenario named.

.. list-table::
   :header-rows: 1
   :widths: 44 22 34

   * - Deliberate test bug
     - Scenario
     - Result
   * - gate closed on any ``msg_done``
     - has-work race
     - caught 3 of 3
   * - chain epoch ignored in ``next_valid``
     - has-work race
     - caught 2 of 3
   * - last committed message freed at completion
     - hold
     - caught 3 of 3 (0 of 3 in the has-work race)
   * - flush does not wait for due walks
     - flush under load
     - caught 3 of 3
   * - flush does not wait for ``msg_done`` reports ahead of it
     - flush under load
     - caught 1 of 3
   * - flush re-reads do not wait for the fence
     - flush
     - caught 1 of 3, by an assertion only
   * - phase never flips
     - random
     - caught 3 of 3
   * - ring never full
     - overflow
     - caught 3 of 3
   * - halted WQE keeps its credit
     - malformed
     - caught 3 of 3
   * - flush CQE status not taken from the code
     - flush
     - caught 3 of 3
   * - completion at ``psn_le`` instead of ``psn_lt``
     - random
     - caught 3 of 3
   * - CQE write error not reported
     - CQE write error
     - caught 3 of 3
   * - stopped QP keeps fetching
     - flush
     - caught 3 of 3
   * - message read ready high in reset
     - reset in traffic
     - caught 3 of 3

What was not run: synthesis and timing, formal proofs, coverage measurement,
and any test with the real scheduler, tracker or delivery layer.

Known limits
------------

* Timing at 425 MHz is unmeasured. The list and CQ pipelines go from RAM read
  data through a 24-bit serial compare and count updates to the RAM write in
  one cycle, which is the path most at risk.
* The list pipeline has about 9% margin at one placed-through event per
  message (see Throughput).
* The fence before flush re-reads could not be observed to matter, because a
  re-read takes far longer than any job ahead of it. Only the assertion
  checks it.
* The wait for ``msg_done`` reports ahead of a flush was added after a sweep
  seed of an earlier testbench gave an error CQE to a message the tracker had
  reported placed. The final testbench reaches that window rarely: the
  deliberate removal of the wait is caught on one seed of three.
* A ``msg_done`` that reaches the unit after the flush request of its QP
  was taken is ignored, and its message is flushed. If it arrives after a
  reset and a new ``QpReady`` of the QP, it is taken for the new life of the
  QP. The scheduler sends ``msg_done`` before the error marker, so this needs
  the ``msg_done`` channel to stall for the whole path of the marker.
* A flush reads every uncompleted WQE again from host memory, even those
  held in the table, so host memory must keep them until their CQE.
* No QP is capped in the message table, so a QP with a deep SQ can take
  every free credit while others wait their turn in the fetch ring.
* ``TblSqCtx`` of a QP that was never made ready returns RAM contents that
  were never written.
* The error CQE status for ``ErrPlacement`` and ``ErrCqOverflow`` (local write
  and CQ overflow) goes beyond the minimum mapping, which gives them
  ``CqeStatusFlush``.

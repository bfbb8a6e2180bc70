Work and completion engine
==========================

The work engine (``lug_work``) turns send queue doorbells into messages for
the scheduler and turns acknowledged messages and responder records into
completion queue entries. It prefetches WQEs from host memory, validates them,
links them per QP into the shared message table in SQ order, owns each QP's
has-work gate, and writes CQEs in order per CQ through the descriptor master.
On a QP error it writes one error CQE and a flush CQE for every later WQE and
releases the QP's messages.

Every pipeline takes one operation per cycle. A per-QP or per-CQ row is read
when its operation starts and written back in the next cycle, and an operation
that follows on the same row is given the row as written back (see Forwarding
below). The message list of a QP is split by field into a link side, which
owns the tail, the chain and the has-work gate, and a completion side, which
owns the head of the committed messages, the placed-through PSN and the
completion index. Each side is a pipeline of its own.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``lug_work``
     - connects the stages, counts unit totals
   * - ``lug_work_in``
     - input registers of ``msg_done`` reports and placed-through PSNs, the
       flush queue, flush ordering behind earlier reports
   * - ``lug_work_cfg``
     - configuration router, table reads and writes of every stage, and the
       statistics behind them
   * - ``lug_work_err``
     - merge of the error requests of the read and completion engines
   * - ``lug_work_sq``
     - SQ contexts, doorbells, round robin of QPs with posted WQEs, read requests
   * - ``lug_work_rd``
     - descriptor reads, read tags per AXI ID, WQE assembly and validation
   * - ``lug_work_list``
     - link and completion sides, fill stage, message store, and the split of
       QP control requests between the sides
   * - ``lug_work_link``
     - link side: links, ``msg_done`` reports, has-work gate, halts, flush and reset starts
   * - ``lug_work_cpl``
     - completion side: committed messages, placed-through PSNs, completion steps
   * - ``lug_work_fill``
     - completion fields of each message, requester CQE jobs, ``imm_cpl``, frees and retires
   * - ``lug_work_rmw``
     - banked row table with a write-back buffer and forwarding, used by every pipeline
   * - ``lug_work_msg``
     - message body, link and tail RAMs, free list, the scheduler's read port
   * - ``lug_work_cq``
     - QP to CQ map, CQ contexts, ring state, overflow, error requests
   * - ``lug_work_cq_write``
     - CQE address and entry, CQE writes and their responses, flushed and CQ
       error events
   * - ``lug_work_qpctl``
     - QP state events, flush and reset sequences, the flush tail, the per-QP
       live bits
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
     - QP state events, applied from a register copy one cycle after they
       appear at the earliest, and taken with a one-cycle ready once applied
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

The ready of every input channel is a register, so none depends
combinationally on a valid input, and every ready and valid output is low in
reset.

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

The SQ pipeline takes one operation per cycle: the context row is read, the
next read is decided from the row and written back in the following cycle, and
the read request leaves a cycle later. A fetch takes the QP at the head of the ring and reads up to eight consecutive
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
Each message is kept in four RAMs: the body the scheduler reads, the
scheduler's next link, the completion fields (work request ID, length,
WriteIMM flag), and the next committed message with its last PSN. The first
PSN is not stored because no completion rule reads it.

A link request allocates a handle and writes the body and completion fields.
If the QP's gate is open, the message is appended to the current chain by
writing the old tail's next link. If the gate is closed, the gate opens with
the new message as head and a new chain starts, and no link is written, so a
tail that may already be freed is never touched. The scheduler reads a message with ``msg_req``. The
response carries the body and the next link, and ``next_valid`` is set when the
message is not the list tail and belongs to the current chain. A message linked
while the gate was closed starts a new chain (a per-QP epoch bit toggles), so a
late read of the old tail never shows the new message, which reaches the
scheduler only as the head of the open event.

Has-work gate
~~~~~~~~~~~~~

The work engine alone opens and closes the gate, on the link side. It opens
when a message is linked to a QP whose gate is closed, and the event carries
that message as head. ``msg_done`` reports a message whose packets are all
committed. It passes the link side first, and the gate closes only if that
message is still the list tail. The report then goes on to the completion side
in order with the flush and reset starts, marked with whether it closed the
gate. Events leave in the order they are decided, so a close and a following
open can never swap. ``msg_done`` reports of a QP must arrive in list order.

Requester completion
~~~~~~~~~~~~~~~~~~~~

``placed_evt`` carries the placed-through PSN of a QP. The completion row keeps
the largest one seen, the committed messages not yet completed (their count,
the head and its last PSN, and the last one), and the completion index. Each
``msg_done`` appends its message to the QP's chain of committed messages, whose
next links and last PSNs are kept in a RAM of their own, so completion never
waits for a link written by the link side.

A message completes when it is the head of the committed messages and
``psn_lt(last_psn, placed_psn)`` holds. The completion sends a requester CQE
job (``CqeReqWrite`` or ``CqeReqWriteImm``, status OK, work request ID, SQ
index, length), advances the completion index, and for a WriteIMM message
sends ``imm_cpl`` with the QP. The completion fields are read after the
decision, in order, by ``lug_work_fill``, which also frees the message.

.. list-table:: Completion triggers
   :header-rows: 1
   :widths: 32 68

   * - Operation
     - Completion
   * - ``msg_done`` for a message already placed, no other committed message
     - the message completes in the same operation
   * - placed-through PSN that moves, one committed message
     - the message completes in the same operation
   * - placed-through PSN that moves, two or more committed messages
     - a walk starts at the head
   * - walk step
     - the head completes, and the next step starts in the next cycle while
       the next committed message is placed

A run of placed messages thus completes at one message per cycle. A walk step
that cannot start at once (another operation was chosen, or its bank is full)
waits in an eight-entry walk queue, and a step that finds the head already
completed does nothing.

The scheduler may read the last message it reported done once more to find
its next link. That message is therefore not freed at completion while it is
the last committed one. If its ``msg_done`` did not close the gate, it is held
in the completion row and freed with the next ``msg_done`` of the QP. If it
closed the gate, it waits in a retire queue until the QP's close event has
been taken by the scheduler and four more cycles have passed.

Responder completion
~~~~~~~~~~~~~~~~~~~~

A ``resp_cpl`` record enters a four-entry FIFO whose ready is registered, and
becomes a ``CqeRespImm`` CQE with the record's immediate data, length and
status, an SQ index and work request ID of zero, in the QP's responder CQ.

CQE writes
~~~~~~~~~~

The CQ pipeline takes one job per cycle from the requester, flush and
responder job queues in round robin, with CQ doorbells and configuration ahead
of jobs. A job reads the QP's CQ number, then the CQ context, and writes the
context back in the next cycle, so two CQEs of one CQ can be decided in
consecutive cycles. The CQE goes to
``base + 32 * producer`` with the CQ's current phase, and the producer
advances modulo the ring size. The phase is 1 on the first pass and flips
each time the producer wraps. A CQ doorbell sets the consumer index (taken
modulo the ring size). The ring is full when the producer plus one equals the
consumer, so a ring of ``2^log2`` entries holds ``2^log2 - 1`` CQEs.

Every CQE is one 32-byte beat (``awsize`` 5, ``awlen`` 0, all strobes) on AXI
ID 0, and address and data are offered together, so CQEs reach memory in the
order they were decided. The unit keeps up to 256 writes awaiting their
response, in a RAM FIFO, which covers 0.31 CQEs per cycle at a write response
latency of 510 cycles with room to spare. Write responses pass a two-entry skid buffer, so ``bready`` comes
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
     - fetching stops for the QP, its error code is kept in the SQ context, and
       nothing is released
   * - ``placed_evt`` with ``flush``
     - flush sequence below
   * - ``qp_evt`` ``QpReset``
     - the QP is no longer live, it is flushed unless it was flushed already,
       and its messages are freed with no CQE

A CQ in error stays in error until its context is written again. The rule for
the other QPs of an overflowed CQ is therefore simple: each QP whose next CQE
is dropped is put in error, and its flush CQEs aimed at that CQ are dropped
too. Software recovers a CQ by writing its context, which restarts the ring.

Flush
~~~~~

A flush request (``placed_evt`` with ``flush`` set, sent by the tracker when
the error marker reaches it) is taken at once into a flush queue of one entry
per QP, which cannot fill (see Reset). A flush request is taken in the cycle
it reaches the head of the input register, so flushes never hold the
placed-through PSNs of other QPs or the tracker's output queue behind them.
The QP control takes the requests in order and runs steps 1 to 5 for one QP at
a time. A flush that has issued its re-reads then waits in a tail of seven
entries for step 6 while the next request starts, so up to eight flushes have
re-reads in flight and a burst of flushes costs about one descriptor read round
trip per eight QPs. Each re-read carries the tag of its flush, and a marker
waits only for the re-reads of its own flush. Markers leave in request order.


1. It waits until every ``msg_done`` taken before the flush request has been
   applied and no completion walk of the QP is queued or in flight, so every
   message the tracker reported placed completes with status OK.
2. A flush start passes the link FIFO behind any WQE of the QP still in it.
   The link side marks the QP flushed, closes the gate and hands the start to
   the completion side behind every ``msg_done`` it has taken. The completion
   side takes it once no walk of the QP is due, marks the QP flushed and pushes
   a fence into the requester job queue.
3. Each message still in the list is freed, with no CQE: the committed
   messages along the completion chain, then the messages not yet committed
   along the scheduler's links, from the one after the last committed message
   of the current chain (or from the chain head), then the held message. The
   first message not yet committed is found before anything is freed.
4. The SQ pipeline stops fetching for the QP and reports the WQEs from the
   completion index to the producer index (at most one ring).
5. Once the fence has left the requester job queue, those WQEs are read again
   from the SQ ring. The first gets the status of the error code, every later
   one ``CqeStatusFlush``, each with its own work request ID, length and kind.
6. When every re-read of the flush has returned, a marker follows its flush
   CQEs. When the marker reaches the head of the write-response queue, all of
   the QP's CQEs have been answered, and ``EvtQpFlushed`` is posted with the
   error code in ``info``.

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

A QP state event is applied from a copy registered from the port, which
keeps the port off the QP compares and the list, SQ and job writes. The event
must stay on the port until its ready. ``QpReset`` clears the QP's live bit
as it is applied, so later doorbells are dropped.
The reset then waits until no read tag of the QP is outstanding and runs the
flush sequence, with the error code kept in the SQ context. A flush start for
a QP already flushed does nothing, so this flush writes CQEs only when the
reset arrived before the QP's flush request. That request is no longer sent
if the reset reaches the tracker before the error marker, because the reset
closes the QP there. The reset then waits until its flush has left the tail,
passes a reset start through the link FIFO and frees the messages left in the
list. A
``QpReady`` for a QP whose reset has not finished is held (its ready stays low)
until it has. ``QpReady`` and ``QpReset`` of any QP are also held while the
flush queue holds a request, so a reset never overtakes its QP's flush and a
QP never has two requests queued. A reset also waits until no flush is left
in the tail, and, before it ends, until the flush CQE FIFO of the read engine
is empty, so every CQE job of its flush has read the QP to CQ map.
``QpReady`` writes the QP's SQ context (keeping the SQ base and size), list
row and counters to their initial state, with the completion side's
placed-through PSN set to the event's ``tx_psn``, the QP's starting PSN.

A ``TblQpc`` write for a QP with a reset or flush job queued or running is
not taken at the configuration port until that job has ended. The flush of the
old connection therefore reads the old WQEs at the old SQ base and writes its
CQEs to the old requester CQ, whatever context software writes once the QP is
in reset. This cannot deadlock, because the flush depends only on descriptor
reads and CQE writes.

Scheduler contract
------------------

The scheduler starts at the head of each open event and follows next links
while ``next_valid`` is set. It may read again the last message it reported
done, to find its next link, until it reports a later message of the QP or
takes a close event. Responses to reads it issued before taking a close event
belong to the closed chain and must be ignored. A ``msg_done`` must reach the
work engine before the QP's error marker reaches the tracker. One arriving
after the flush is ignored.

Forwarding
----------

Every per-QP or per-CQ row (SQ context, link row, completion row, CQ context,
counters) and the committed-message chain sit in ``lug_work_rmw``. The rows
are banked by the low index bits over single-port RAMs (four banks for rows,
one for the chain). An operation reads its row when it starts and writes it
back in the next cycle. The write waits in its bank's buffer (two entries for
rows, four for the chain) and reaches the RAM in a cycle that does not read
that bank.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Rule
     - Effect
   * - read data
     - a buffered write of the same row replaces the RAM data, so an operation
       right behind another on the same QP or CQ sees its result
   * - write-back
     - a write to a row already buffered overwrites that entry, so one busy row
       never fills its bank
   * - admission
     - an operation whose bank buffer is full, while the operation ahead may
       write the same bank, waits one cycle (a CQ job is held in its read stage)
   * - link and completion sides
     - hold disjoint fields, so they never forward to each other. They meet
       only through the in-order hand-over of ``msg_done`` reports and starts
   * - message store
     - the link side writes body, link and tail RAMs. It starts no link while a
       scheduler read waits, so that read is served within two cycles

Throughput
----------

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Pipeline
     - Rate
     - Operations per message
   * - SQ
     - one operation per cycle
     - a doorbell and a fetch of up to eight WQEs
   * - link side
     - one operation per cycle
     - a link and a ``msg_done``
   * - completion side
     - one operation per cycle
     - a ``msg_done`` and, for each placed-through event, one operation plus
       one step for each further message of a run
   * - completion fields
     - one item per cycle, less the cycles the link side writes the RAM
     - one
   * - CQ
     - one job per cycle
     - one requester CQE (plus one per responder record)
   * - counters
     - one event per cycle in each table
     - one fetch and one CQE event

With 64 QPs and every input offered each cycle, the ``work_rate_cycle`` test
measured 0.388 requester completions per cycle, with responder records at 0.15
per cycle, against the 0.30 it requires (``make test``). The ``work_rate`` test
(64 QPs, 510 cycles of read latency) measured 0.398, and
``work_rate_late_write`` (CQE write responses also at 510 cycles) 0.3975 in
both builds.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 34 20

   * - Table
     - Large
     - Small
     - Access
     - Organization, large build
   * - SQ context
     - 4,096 x 100
     - 256 x 100
     - read and written per SQ operation
     - four banks
   * - link row
     - 4,096 x 61
     - 256 x 55
     - read and written per link-side operation
     - four banks
   * - completion row
     - 4,096 x 120
     - 256 x 112
     - read and written per completion-side operation
     - four banks
   * - committed chain
     - 4,608 x 37
     - 1,152 x 35
     - written at ``msg_done``, read by a step or a flush
     - one bank
   * - message body
     - 4,608 x 226
     - 1,152 x 226
     - written at link, read by the scheduler
     - 18 of 256x256
   * - next link
     - 4,608 x 13
     - 1,152 x 11
     - written at link, read by the scheduler and a flush
     - 18 of 256x32
   * - list tail and epoch
     - 4,096 x 14
     - 256 x 12
     - written at link, read by the scheduler
     - 2 of 2048x39
   * - completion fields
     - 4,608 x 97
     - 1,152 x 97
     - written at link, read after each completion
     - 54 of 256x34
   * - CQ context
     - 1,024 x 98
     - 64 x 98
     - read and written per CQ operation
     - four banks
   * - QP to CQ map
     - 4,096 x 22
     - 256 x 14
     - read per CQE job, written by ``TblQpc``
     - 2 of 2048x39
   * - WQEs fetched
     - 4,096 x 32
     - 256 x 32
     - read and written per WQE
     - four banks
   * - CQEs and errors
     - 4,096 x 48
     - 256 x 48
     - read and written per CQE or error
     - four banks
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

A request is taken at the configuration port one cycle after it appears at the
earliest, and ``TblQpc`` writes wait there as described under Reset. Every
table answers within 64 cycles of taking the request. Each pipeline takes a
configuration operation when its datapath has nothing to do, or after it has
waited eight cycles. Writes to ``TblSqCtx`` and ``TblStats``, unknown tables and indexes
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
handshake rule on every valid/ready output, room in every internal FIFO, walk
queue and write-back buffer at each push, a read admitted only when its bank
allows it, a write-back announced by the operation that makes it, a read tag
and address-channel room for every issued read and ``rlast`` on the last beat
of each read, a message handle available at each link, links in SQ order
(``sq_idx`` equal to the link side's count of links), ``msg_done`` only for a
QP with uncommitted messages, ``msg_done`` reports of a QP in list order, the
gate open only while an uncommitted message exists, a held message never
replaced, one free per completion item, a
flush or reset start taken by the completion side only with no walk of its QP
due, credits and handles conserved, CQE writes and responses on ID 0, a
response only while a write is outstanding, a waiting scheduler read served
within two cycles, both counter tables cleared and read together, and the
fence seen before any flush re-read. Cover points mark a gate closed by
``msg_done``, a ``msg_done`` that is not the tail, a link right behind a link
of the same QP, a completion right behind a completion of the same QP, a
placed-through event right behind a ``msg_done`` of the same QP, a fetch
right behind a doorbell of the same QP, two jobs of one CQ in adjacent stages,
a full write-back bank, a retire waiting for its close event, an overflow, a
phase flip and a ``QpReady`` held behind its reset.

The list order check is made on the link side. The oldest message of a QP not
yet reported has the SQ index ``link_idx - open_count`` of the QP's link row,
and every ``msg_done`` taken for a live, unflushed QP must name that message.
The SQ index of each linked message is kept for this check only, in an array
that synthesis never sees.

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

The hazard tests (``+hazard=1``) run a few QPs that share one CQ, with every
input offered each cycle, ``msg_done`` within two cycles of the message read,
placed-through PSNs every cycle and a read latency of two cycles. The
testbench counts, inside the unit, each of the following and fails when one is
seen fewer times than ``+hazard_min``: a link and a completion of one QP in the
same or adjacent cycles, a placed-through move within a cycle of a link into
an empty list, CQEs of one CQ decided in consecutive cycles, a ``msg_done`` of
the last message in the cycle before or after a link of its QP, and
completions of one QP in consecutive cycles. The hazard runs tests place
messages in batches (``+placed_ppm``) and also fail when fewer than
``+run_min`` runs of three completions of one QP in three consecutive cycles
are seen. The rate tests offer every input
each cycle on 48 or 64 QPs, with responder records at 0.15 per cycle, and fail
when fewer than ``+perf_target_ppm`` requester completions per million cycles
are written in the second half of the run. The late write rate tests
(``work_rate_late_write`` in both builds) answer reads and CQE writes after
510 cycles and require 0.31 requester completions per cycle. They measured
0.0612 per cycle with 32 writes awaiting their response, and fail so. The flush burst tests
(``+flush_burst``) put 64 of 64 QPs (56 of 64 in the small build) in error in
one cycle with a descriptor read latency of 510 cycles, and fail when a
placed-through PSN or flush request waits ``+placed_wait_max`` (64) cycles for
ready. The design before the flush queue fails both.

The first-CQ tests (``+late_cq``) leave the last of the testbench's CQs
unconfigured until every QP is ready, with one QP's responder CQ pointing at
it. The testbench then writes that CQ's context, the first since reset, and
offers a responder record of that QP in the cycle after the write is taken at
the port, so that the record's job reads the CQ in stage B while the write is
in stage C. The tests fail when the CQE is missing or no such job was seen.
The late placed-through tests (``+late_placed_ppm``) hold the placed-through
PSNs of a QP in error until its flush request, and those of half the QPs for
as long as they are ready, so that many committed messages wait. As soon as
the QP control offers the flush start of such a QP, the testbench sends one
more placed-through PSN, up to the QP's last committed PSN, ahead of every
other QP's, together with a read of the QP's ``TblSqCtx`` row. During the long
walk that the PSN starts, the read can wait eight cycles and then take a slot
from the walk, which puts the walk in the walk queue while the start waits.
The WQEs the PSN covers may then complete with status OK or be flushed. The
tests count the cycles in which a start is offered to the completion side
while a walk of its QP is due, and fail when there are fewer than
``+late_min``. The tracker never sends such a PSN, because it ignores the SACKs
of a closed QP.

The early reset tests (``+early_reset_ppm``) send the reset of a QP in error
0 to 20 cycles after the flush request would have been sent, and send no flush
request, or one time in two send it beside the reset, as the tracker does
when the reset closes the QP before or after the error marker. Every WQE must
still get its CQE, and the tests fail when a QP reset this way has no
``EvtQpFlushed`` at the end or when fewer than ``+early_min`` such resets
were made. The design before the reset made its own flush fails all three.

The reuse tests (``+reuse_ppm``) add to the early resets a ``TblQpc`` write
offered as soon as the reset is taken, with a new SQ base and SQ size and
another requester CQ, and make the QP ready once the write has been answered
and the flush has ended. The old WQEs must still get their CQEs in the old
CQ, and the tests fail when fewer than ``+reuse_min`` such writes were
answered.

The CQE hold tests (``+cqe_hold``) run 64 QPs and hold the write address
and data channels of the descriptor master from cycle 2,000 for the given
number of cycles. They fail when a CQE write is taken inside the hold or
when a write waits for fewer than half of its cycles, and the usual end
checks then require every message to be completed and every credit
returned. These tests were added while the hang of ``top_stalled_cqe`` was
investigated, and they pass on this design, as that top-level test now does.
No fault of the work engine was found for them to catch.

The following was run on this design, with the results given.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Run
     - Result
   * - the 47 tests of ``dv/unit/work/tests.txt`` in the simulator, both
       builds (random traffic, the has-work race, flush, flush under load with
       16 QPs, a burst of 64 flushes, malformed WQE, WQE read error, CQ
       overflow, CQE write error, reset in mid-traffic, mixed errors, the hold
       window, the hazard tests, the rate tests with reads and with CQE writes
       at 510 cycles, a random initial state, the CQE hold, the first CQ, late
       placed-through PSNs, resets right behind the error, context writes
       during the reset's flush)
     - 47 passed; the longest wait of ``placed_evt`` in the flush burst
       tests is 8 and 14 cycles, and a context write in the reuse tests
       waited up to 2,654 cycles for ready
   * - the same 34 tests with the list order assertion, and the four added
       tests (first CQ in both builds, late placed-through PSNs on seeds 3
       and 2)
     - 38 passed; in ``work_late_placed`` and ``work_late_placed_s2`` 13 and
       26 late PSNs, and 445 and 290 cycles with a start held behind a walk
   * - ``top_smoke``, ``top_random_writes``, ``top_mixed_1``, ``top_stress_1``
       with the list order assertion
     - 4 passed
   * - hazard counts of ``work_hazard`` (seed 1, 20,000 cycles)
     - 2,836 link and completion pairs, 164 placed-through moves next to a
       link into an empty list, 4,178 CQE pairs of one CQ, 272 ``msg_done``
       and link pairs, 57 completion pairs of one QP
   * - runs of three completions of one QP in three cycles in
       ``work_hazard_runs`` (seed 5)
     - 817
   * - seeds 11 to 16 of four further scenarios: batched placement with
       flushes, back-to-back traffic with flushes, malformed WQEs and read
       errors, flush under load (small build), and reset in back-to-back
       traffic, run before the flush queue was added
     - 24 passed
   * - Verilator ``-Wall`` and slang ``-Werror`` of ``lug_top``, both builds
     - clean

Deliberate test bugs were applied to copies of the RTL, never to the RTL
itself.

.. list-table::
   :header-rows: 1
   :widths: 44 24 32

   * - Deliberate test bug
     - Tests
     - Result
   * - gate closed on any ``msg_done``
     - has-work race, seeds 1 to 3
     - caught 3 of 3
   * - row forwarding removed
     - hazard seeds 1 and 2, random seed 3
     - caught 3 of 3
   * - last committed message freed when a walk step completes it
     - hold seeds 1 and 2, has-work race seed 3, hazard runs seed 5
     - caught 1 of 4 (hazard runs)
   * - last committed message freed when a placed-through event completes it
     - hold seeds 1 and 2, hazard runs seed 5
     - caught 1 of 3 (hazard runs)
   * - completion side takes a flush start while a walk of its QP is due
     - flush under load seeds 2 and 3, hazard with flushes seeds 4 and 5
     - caught 0 of 4
   * - next step started from the walk queue only
     - rate and hazard seed 1, hazard runs seed 5
     - caught 1 of 3 (hazard runs: 1 run of three against 200 required)
   * - CQ context write in stage C not seen by a job in stage B
     - random and overflow, seed 1
     - caught 0 of 2
   * - the same, as mutant row m36
     - first CQ, large build seed 1 and small build seed 2
     - caught 2 of 2 (CQE missing, overflow error requested)
   * - completion side takes a flush start while a walk of its QP is due, as
       mutant row m35
     - late placed-through PSNs, seeds 2 and 3
     - caught 2 of 2, by the assertion ``start_after_walks`` only (3 and 1
       failures); the CQE checks accept either outcome of a late PSN
   * - two adjacent ``msg_done`` reports of one QP swapped, one time in ten
       (a change of the testbench's scheduler model)
     - random, seed 1
     - caught 1 of 1 by the list order assertion, ahead of the CQE checks

Synthesis of the unit alone (``make synth``, large build) met the clock
with 1 ps of slack, at 204,707 um2, 147,685 cells and 321 macros. The worst
path runs from the completion row's read address to the read engine's link
FIFO. With the list order assertion added, which synthesis never sees,
``make synth`` gave 57 ps of slack, 211,679 um2, 148,411 cells and 323
macros, with the worst path from ``m_axi_rid_i`` to a read tag of
``lug_work_rd``. The unit's three formal tasks (``work_rmw`` in two
settings and ``work_cpl``, run by ``make formal``) pass on this design.

Known limits
------------

* Timing at 425 MHz has 1 ps of margin in the synthesis estimate and has not
  been laid out. The paths most at risk start at a row's RAM data, pass the
  forwarding mux, a 24-bit PSN compare and the admission choice, and end at
  the address of the next operation's reads, within one cycle.
* ``msg_done`` reports of a QP must arrive in list order. The completion side
  appends each report to its chain of committed messages, and a report out of
  order is caught only by the link side's assertion in simulation.
* The completion fields RAM is written by the link side and read after each
  completion. Its reader yields to every write, so a long burst of links
  delays completions and frees.
* A write-back bank whose buffer is full stops the next operation for a cycle
  if the operation ahead may write the same bank. No test measures how often.
* A flush start on the completion side that does not wait for the walks of its
  QP (mutant row m35) is caught only by the completion side's assertion, and
  only with a placed-through PSN behind the flush request, which the tracker
  does not send. Within the contract the QP control waits for the walks before
  it sends a flush start, and a reset clears the QP's live bit first, so the
  walk steps then change nothing. This follows from reading the RTL, and no
  equivalence proof was run. Freeing the last committed message at completion
  is caught only by the hazard runs test.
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
* A flush made by a reset takes the code of the ``QpError`` event, and one
  requested by the tracker takes the tracker's code. They differ only when the
  tracker raised its own error for a QP already in error.
* The error CQE status for ``ErrPlacement`` and ``ErrCqOverflow`` (local write
  and CQ overflow) goes beyond the minimum mapping, which gives them
  ``CqeStatusFlush``.

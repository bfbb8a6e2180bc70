Delivery layer
==============

The delivery layer (``lug_deliver``) is the responder side of the delivery
protocol. For every data header from the receive parser it decides whether
the packet is new, a duplicate or refused, keeps each QP's received bitmap,
cumulative ack and edge, writes new payloads into host memory, and reports
every decision to the feedback engine, which turns them into SACKs and NACKs.
Placement responses move each QP's placed-through PSN, which completes
WriteIMM messages through the work engine. The rules it implements are those
of the delivery protocol chapter; this chapter gives the hardware.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``lug_deliver_issue``
     - pending requests and the choice of one operation every other cycle
   * - ``lug_deliver_pipe``
     - the operation pipeline: state, context and bitmap RAMs, forwarding
   * - ``lug_deliver_class``
     - stage 3: classification, block allocation, the new bitmap word
   * - ``lug_deliver_advance``
     - stage 4: cumulative ack, freed blocks, MPR and edge
   * - ``lug_deliver_out``
     - stage 5: placement commands, cumulative-ack marks, arrivals,
       snapshot answers, configuration answers, unit counter increments
   * - ``lug_deliver_pool``
     - free blocks: a 16-entry stash in front of a free list in eight banks,
       and the drain of released windows
   * - ``lug_deliver_write``
     - placement writes: burst split, address channel, payload reads,
       rotation, data channel, buffer line release
   * - ``lug_deliver_placed``
     - write responses, placed-through PSNs, WriteIMM records and completions,
       placement errors
   * - ``lug_deliver``
     - the above, the arrival queue and the unit counters

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Description
   * - ``hdr_*``
     - in
     - data headers (``rx_hdr_t``) from the receive parser; ready is driven
       by a flop
   * - ``rxb_rd_valid_o``, ``rxb_rd_plane_o``, ``rxb_rd_line_o``,
       ``rxb_rd_data_i``
     - out/in
     - reads of the receive buffer, data two cycles after the read
   * - ``rxb_free_valid_o``, ``rxb_free_lines_o``
     - out
     - lines given back, per plane, in the order the headers were taken
   * - ``arrival_*``
     - out
     - ``arrival_t`` reports to the feedback engine
   * - ``snap_req_*``, ``snap_valid_o``, ``snap_o``
     - in/out
     - snapshot requests and answers; every request gets one ``snap_valid_o``
       pulse, in request order. ``snap_req_probe_i`` marks the request made
       for a reliability probe
   * - ``resp_cpl_*``
     - out
     - WriteIMM completions to the work engine
   * - ``err_*``
     - out
     - ``ErrPlacement`` requests to the control interface
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out/in
     - the write half of the host master, ID 0 only
   * - ``qp_evt_*``, ``cfg_*``
     - in/out
     - QP state events and the configuration bus

Responder state
---------------

Each QP has one state row: cumulative ack, edge, one above the highest PSN
received, advertised MPR, the block run, the block map, a full bit, a
touched bit and a pending bit per map slot, the rotation slot, the tick of
the last data packet, an error bit, the QP's mark count and its counters. Map slot ``s`` holds the block of the PSNs whose bits 9:6
equal ``s``. The run is the ``run_len`` slots starting at the cumulative
ack's slot; only they hold allocated blocks. A block's bits live in the
bitmap RAM. A slot whose touched bit is clear reads as empty, so a block
needs no clearing when it is allocated, and a block whose bits are all set,
counting those below the cumulative ack in its own block, has its full bit
set.

``QpReady`` writes the row with the cumulative ack and the highest PSN at
the event's ``rx_psn``, an empty run, no pending block, and the advertised
MPR equal to the context's maximum (0 counts as 1, above 16 as 16). The edge
is set to the start of ``rx_psn``'s block plus ``64 * MPR`` directly, not
through the larger-of rule, so no edge of an earlier connection survives.
The placed-through row is written in S2 with ``rx_psn``, the first WriteIMM
message number 0 and the mark floor (see below). ``QpError`` releases the run, clears the pending bits and
sets the error bit; ``QpReset`` releases what is left and marks the QP not
live. ``QpError`` leaves the placed-through row as it
is, so the placed-through PSN in a later snapshot never moves back, and the
responses to writes issued before the error still move it. Liveness is a flop per QP, so reset touches no RAM.

Classification
--------------

A data header of a live QP without the error bit is classified in this order:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - Outcome
   * - ``trimmed``
     - NACK, trimmed
   * - ``no_buf``
     - NACK, resource
   * - PSN below the cumulative ack, or its bit set
     - duplicate
   * - PSN at or above the edge
     - NACK, resource
   * - the blocks from the end of the run up to the PSN's block are more than
       the stash holds
     - NACK, resource (no block)
   * - ``[va, va + len)`` not inside ``[rx_base, rx_base + rx_len)``, or
       ``rkey`` other than ``rx_rkey``
     - NACK, access
   * - otherwise
     - new

A header of a QP that is not live, or is in error, is dropped without an
arrival; its buffer lines are given back and the unit row counts it.

The stash takes up to eight blocks per cycle, from the free list first and
then from a counter of never-used blocks. The free list is striped over eight
banks in the order blocks come back, so its eight oldest blocks can leave in
one cycle. The stash therefore holds a whole window again two cycles after
any allocation, in time for the next operation, whenever the pool has that
many free blocks. A released block counts as used until the drain, one block
per cycle, has put it back in the list.

A new packet takes the missing blocks of the run from the stash in one cycle,
sets its bit, marks its block pending and writes its word back. A duplicate
whose block is in the run also marks its block pending. When its PSN equals the cumulative
ack, the ack moves to the first clear bit above it in the word; when the word
is full, it moves to the first slot of the run that is not full, where a
second read finds the first clear bit, or to the start of the first slot past
the run. Blocks the ack has passed go back to the pool and their pending bits
are cleared. The edge becomes
``psn_edge(edge, cumulative ack, MPR)``. ``hole`` is set when the PSN is
above the highest PSN received so far.

When a new packet lands in the block just below the edge, the QP holds fewer
than its maximum MPR, and the pool has more free blocks than
``glb_i.mpr_reserve_blocks``, the MPR grows by one and the edge moves with
it. An idle sweep, enabled by a nonzero ``glb_i.mpr_idle_ticks``, visits the
next QP in every issue slot that no other operation takes, and is forced once
fifteen data headers have issued since its last visit. A live QP with no data
packet for that many ticks of ``glb_i.tick_cycles`` cycles drops to MPR 1, and
when nothing is received at or above its cumulative ack it also releases its
whole run and clears its pending bits. Each MPR change is reported at once.

Pipeline
--------

One operation is issued on every even cycle and moves one stage per cycle.
The state row is read on even cycles and written on odd ones, so one
single-port RAM serves both. Operations are, in order of priority: a
configuration request, a QP event (issued only into an empty pipeline and
after any record clearing), a snapshot, a data header, and the idle sweep.
``QpReady`` writes the placed-through row in its S2, so the slot after it
issues no configuration request or snapshot.
Data headers and sweeps are issued only while the command, mark, arrival and
release queues can take everything the operations in flight may produce, so
no stage ever stalls.

The header ready is registered, so it depends on no input and on none of the
issue logic. While the ready is asserted the unit takes a header whether or
not a data slot is free. A header taken in a free data slot issues in the
same cycle, and any other waits in a one-entry buffer that issues ahead of
the input. The ready is deasserted while the buffer is full, so a steady
stream still issues one header every two cycles. The idle sweep takes a slot
only when neither the buffer nor the input holds a header, or when it is
forced. ``glb_i.mpr_idle_ticks`` enables the sweep one cycle after it is
written.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - choose the operation; read the state and context rows; read or write
       the placed-through and ring rows for snapshots, ``QpReset`` and
       context writes
   * - S1
     - capture the rows; start the access window check (``va - rx_base``)
   * - S2
     - finish the access check; read the arrival's bitmap word, at the block
       named by the newest map of the QP; write the placed-through row of
       ``QpReady``
   * - S3
     - take the newest row of the QP; classify, allocate, build the new word;
       choose a snapshot's block; read the second word (the block after a
       completed one, or a snapshot's block)
   * - S4
     - write the new word; move the cumulative ack, free blocks, grant or
       shrink the MPR, compute the edge; write a WriteIMM record
   * - S5
     - write the state row; push the placement command, the cumulative-ack
       mark, the released blocks and the arrival; answer snapshots and
       configuration requests

Read-modify-write hazards
~~~~~~~~~~~~~~~~~~~~~~~~~

- State row, read in S0 and written in S5: an operation two or four cycles
  behind one on the same QP would read a stale row. S3 takes the final row of
  the operation two cycles ahead, else that of the operation four cycles
  ahead, else the RAM's.
- Block map for the S2 read: the operation two cycles ahead may have
  allocated the block in its S3, so S2 takes the map from that operation's S4
  register, else from the newest final row, else from the RAM.
- Bitmap word, written in S4 and read in S2: a read in the cycle of a write to
  the same block returns the old word, so S3 takes the word from the write
  registers when the addresses match.
- Stash: taken in S3, one operation every two cycles, so no hazard.
- Placed-through row: see below.
- Context row: written only by configuration operations in their own S0.

Placement writes
----------------

Every data header that was classified new with a nonzero length, or holds
buffer lines, becomes a command to the write engine. The decode stage splits a
write at the 4 KB boundary into one or two INCR bursts of ``DpBytes`` beats
starting at the address rounded down to a beat; every burst's address and the
packet it belongs to are queued before its data. The sequencer then reads the
packet one beat per cycle, ``RxBanks`` lines at a time, and the data path
rotates the payload to the address in two steps (eight bytes, then one) with a
carry beat, setting the strobes of the first and last beats. The data channel
runs from an eight-beat FIFO, and reads are issued only when the FIFO will have
room for them. A packet's lines are given back with its last read; the lines
of a header that writes nothing are given back when its command reaches the
sequencer, so lines always return in header order. Up to 256 bursts may wait
for their responses.

Placed-through PSN and completions
----------------------------------

Each burst has a sequence number, the count of bursts assigned before it.
When an operation moves a QP's cumulative ack, S5 queues a mark: the QP, the
new cumulative ack, the sequence number of the last burst so far, and the
QP's mark number.
Write responses come back in order on ID 0 and are counted. Once the count
reaches a mark's sequence number, the mark is applied by a pass of the placed
engine, which reads the QP's placed-through row (placed-through PSN, next
WriteIMM message number, failed bit and mark floor) and its WriteIMM ring on
an even cycle, reads the ring slot of the next message number on the odd
cycle after, decides on the next even cycle and writes the row on the next odd
one. A pass starts every other cycle at most, on even cycles that the main
pipeline leaves free.

A pass looks at the record in slot ``imm_ring_base + (next message number mod
2^imm_ring_log2)`` of the record pool. The record was written in S4 when the
last packet of that WriteIMM message was new, and a valid bit per record in
flops says that it is there. When the record belongs to this QP and message
number and its last PSN is below the mark, the pass moves the placed-through
PSN only up to that last PSN, hands the completion (immediate data, the
message length from RETH, status OK) to ``resp_cpl_o``, clears the record and
keeps the mark. No pass starts until the work engine has taken the
completion, so the placed-through PSN never passes a WriteIMM whose completion
was not accepted, and a record slot is never reused before that. Otherwise the
placed-through PSN becomes the mark, the floor moves on by one, an
``ArrPlaced`` arrival is queued if the PSN moved, and the mark is done.

A write response with SLVERR or DECERR stops the response count until a fail
pass has set the QP's failed bit, so no mark after that burst is applied. The
first failure of a QP queues a remote-error NACK arrival for the burst's PSN
(with its attempt, entropy value and plane) and an ``ErrPlacement`` request.
Marks of a failed QP are dropped. ``QpReset`` clears the valid bits of the
QP's ring, one word of 64 records per cycle.

Marks and failed bursts of a QP's earlier life are told apart by mark
numbers. The state row counts the QP's marks, and ``QpReady`` counts as one
(a QP made ready for the first time since reset starts at 0, which a flop
per QP tells). A mark carries the count before it, and so does every burst
of its operation. ``QpReady`` writes its count as the floor of the
placed-through row. A mark is applied only when its number equals the
floor, and a failed burst fails the QP only when its number is at or above
the floor in 10-bit serial arithmetic. The numbers of a QP's outstanding
marks and bursts stay within 260 of its floor, so the compare holds however
long the QP runs.

Hazards of the placed-through row: the pass behind another on the same QP
reads the row before the pass ahead writes it, and takes the row from the
pass ahead in its second cycle. A QP event writing the row in the cycle a pass
decides cancels that pass, which runs again. A pass that hands out a
completion also stops the pass behind it.

Snapshots
---------

A snapshot request is issued ahead of data headers and answered in its S5
with the QP's cumulative ack, placed-through PSN, advertised MPR, WriteIMM
limit (``2^imm_ring_log2``), the bitmap of one block of the run, ``more``
and the backpressure level. The block is the lowest pending slot of the run
counted from the cumulative ack's slot. When no slot is pending, and on every
fourth snapshot of the QP even when slots are pending, it is the rotation
slot if that lies in the run, else the cumulative ack's slot, and the
rotation slot then moves to the slot after the one reported. A 2-bit count
in the QP row, cleared by ``QpReady``, picks the fourth snapshot. The
snapshot clears the reported slot's pending bit and writes the row back, and
``more`` is set when other slots of the run are still pending.

A snapshot requested for a reliability probe first sets the pending bit of
every touched slot of the run, then chooses its block by the same rules. The
feedback engine sends the SACKs for the slots left pending at once, so the
answer to a probe reports every block that holds received PSNs, and a block
whose only report was lost is reported again. The cumulative ack's slot is
included whenever it is touched, even when all of its received bits lie
below the cumulative ack, which costs at most one SACK.

The rotation visits every block of the run within as many rotation
snapshots as the run has blocks, so a block whose SACK was lost is reported
again within 4 x 16 = 64 SACKs of the QP while blocks stay pending, and within
16 when none is (interface chapter, Timer defaults). A later SACK of the
same block carries its whole bitmap, so the lost bits are all sent again.
``bitmap_base`` is the start of the reported block, bit ``i`` is set when PSN
``bitmap_base + i`` was received, and in the cumulative ack's block the bits
below the cumulative ack are set. A QP with an empty run reports the
cumulative ack's block with only those bits. The answer reflects every
operation issued before the request's. A QP that is not live is answered
with zeros in every field but the QP and the backpressure level.

The placed-through row is read in S0 and carried to S5, where the snapshot
takes its placed-through PSN. The placed engine writes a row in the odd
cycle three cycles after its pass starts, queues the ``ArrPlaced`` arrival
of a move in the cycle of the write, and the feedback engine can take that
arrival two cycles later at the earliest. The feedback engine counts every
arrival it has taken up to the cycle the snapshot reaches it (S0 + 6) as
reported by that snapshot. A write of the placed engine to the same QP in
S1 is therefore taken into the carried row. No pass starts in the S0 slot of
the snapshot, whose row read takes the RAM, so no write falls in S3, and a
snapshot reports every row write of the placed engine up to S0 + 4. The
arrival of a later write reaches the feedback engine at S0 + 7 or later,
after the snapshot, and a later SACK reports the move. A statistics read
carries the same row.

The other arrivals need no such forwarding. An arrival of the pipeline, the
``ArrMprChg`` behind a packet's own arrival included, reaches the feedback
engine at S0 + 7 of its own operation at the earliest, so one taken by a
snapshot's return belongs to an operation issued before the snapshot, which
the answer reflects. The remote-error ``ArrNack`` of a failed placement
leaves the placed-through PSN as it is, and the feedback engine builds its
NACK from the arrival alone. The pipeline's own writes of the row, by QP
events, never fall between a snapshot's read and its S5, because a QP event
issues only into an empty pipeline and the slot after ``QpReady`` issues no
snapshot.

The choice of slot uses two lowest-set searches over the 16 pending bits
masked to the run (one over the slots at or above the cumulative ack's slot,
one over all), so it adds no RAM access. Pending bits outside the run are
never set, which an assertion checks on every data and snapshot operation.

Backpressure level
------------------

The unit reports the fill of its receive side as a level from 0 to 3, which
every snapshot and therefore every SACK carries in CC_STATE. The level is
the highest of three parts and is registered once per cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18

   * - Part
     - Level 1
     - Level 2
     - Level 3
   * - free pool blocks, against ``glb_i.mpr_reserve_blocks`` (R)
     - below 4R
     - below 2R
     - R or fewer
   * - placement bursts waiting for their responses (of 256)
     - 192 or more
     - 224 or more
     - 240 or more
   * - data headers waiting at the input
     - meter 64 or more
     - meter 128 or more
     - meter 192 or more, or a header with ``no_buf`` in the last 4,096
       cycles

The meter is an 8-bit count that rises in every cycle a data header is
offered and not taken and falls in every other cycle, so a steady stream of
one header every two cycles keeps it near zero. About 154 bursts are
outstanding at the full 256-byte rate with the host memory at 1.2
microseconds, below level 1.

Arrivals
--------

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Kind
     - Sent for
     - Fields
   * - ``ArrNew``
     - a new packet
     - PSN, ``hole``, attempt, length, ``ecn_ce``, entropy value, METH path
       index, plane, transmit and arrival timestamps
   * - ``ArrDup``
     - a duplicate
     - as ``ArrNew``, ``hole`` clear
   * - ``ArrNack``
     - a refused packet, or a failed placement (``NackRemoteErr``)
     - PSN, reason, attempt, entropy value, plane
   * - ``ArrPlaced``
     - a move of the placed-through PSN
     - the new placed-through PSN
   * - ``ArrMprChg``
     - an MPR grant or shrink, after the packet's own arrival
     - the cumulative ack

Arrivals of the pipeline leave in the order of their operations, ahead of the
engine's, through a 16-entry queue.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Array
     - Size (large; small)
     - Implementation and use
   * - state rows
     - 4096 x 401; 256 x 369
     - ``lug_ram_sp``, 22 macros of 2048 x 39; 2 of 256 x 256. One read and
       one write per operation on alternate cycles
   * - context rows
     - 4096 x 153; 256 x 153
     - ``lug_ram_sp``; read per operation, written by ``TblQpc``
   * - placed rows
     - 4096 x 51; 256 x 51
     - ``lug_ram_sp``; main pipeline on even cycles first, engine reads on
       even and writes on odd cycles
   * - ring rows
     - 4096 x 20; 256 x 20
     - ``lug_ram_sp``, a copy of the ring fields for the engine
   * - WriteIMM records
     - 2048 x 116; 512 x 112
     - ``lug_ram_sp``; written in S4 (even), read by the engine on odd cycles;
       valid bits in flops
   * - bitmap words
     - 512 x 64; 128 x 64
     - ``lug_ram_1r1w`` on register files; two reads and one write per data
       operation
   * - free list
     - 8 banks of 64 x 9; 8 of 16 x 7
     - ``lug_fifo`` in flops, striped in push order; never-used blocks come
       from a counter
   * - marks, bursts
     - 256 entries each
     - ``lug_fifo_ram``
   * - commands
     - 32 entries
     - ``lug_fifo_ram``

Configuration tables
--------------------

Configuration requests take the next issue slot and are answered in their S5,
one at a time. ``TblQpc`` rows keep ``rx_base``, ``rx_len``, ``rx_rkey``,
``imm_ring_base``, ``imm_ring_log2`` and ``mpr_max_blocks``; a read returns
them in the ``qpc_t`` layout with zeros elsewhere. ``TblStats`` row ``q``
(below ``NumQp``) reads the QP's counters and state; a write loads bits 95:0
into the counters. Row 0x80000 is the unit row; a write loads words 1 to 8.
Other rows and tables are answered with ``err``. Counters saturate.

.. list-table:: TblStats row of a QP
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 31:0
     - packets placed, counted when a data packet is classified new, before
       its write, and including packets of zero length
   * - 47:32
     - duplicates
   * - 63:48
     - NACKs, trimmed
   * - 79:64
     - NACKs, resource
   * - 95:80
     - NACKs, access
   * - 119:96
     - cumulative ack
   * - 143:120
     - edge
   * - 167:144
     - one above the highest PSN received
   * - 172:168
     - advertised MPR
   * - 180:176
     - blocks held
   * - 184
     - error
   * - 185
     - live
   * - 215:192
     - placed-through PSN
   * - 231:216
     - next WriteIMM message number to complete
   * - 232
     - placement failed

.. list-table:: TblStats unit row 0x80000
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 31:0
     - blocks in use (not loaded by a write)
   * - 63:32
     - data headers dropped because the QP was not live or in error
   * - 95:64
     - placement bursts issued
   * - 127:96
     - write responses with an error
   * - 159:128
     - WriteIMM completions taken by the work engine
   * - 191:160
     - MPR grants
   * - 223:192
     - MPR shrinks
   * - 255:224
     - runs released by the idle sweep
   * - 287:256
     - resource NACKs for want of blocks

Assertions
----------

The pipeline checks that operations issue on even cycles only and one at a
time, that no pending bit lies outside the run, that a snapshot reports a
block of the run, that a header is taken only while the header buffer is
empty, that state writes fall on odd cycles, that the two bitmap reads never
meet, that every allocation fits the stash and every new PSN its window, that
no state row of a live or newly ready QP is written with its edge more than
16 blocks above the cumulative ack's block, and that a completed block is
never followed by a full one in the ack scan. The unit checks that no write
response arrives without an outstanding burst. The pool checks its counts,
that the free list never overflows and that its banks hold it in order.
The placed engine checks that no mark of a QP that has not failed is ahead
of its floor. A copy of the placed-through rows, written through the row
RAM's port and kept for the checks only, must equal the row that a snapshot
or statistics read carries in its S5. The write engine checks that bursts
fit a 4 KB page, that the data FIFO never overflows and that at most one plane
gets lines back per cycle. The placed engine checks the cycle parity of its
RAM use, that every response has its burst, and that one fail pass runs at a
time. Every output channel carries a handshake assertion.

Verification
------------

The receive parser's testbench (``dv/unit/rx/tb_lug_rxdl.sv``) drives this
unit through ``lug_rx``. Its requester model builds Writes and WriteIMMs of
1 to 4 messages per QP with random lengths and unaligned addresses, keeps to
the edge it computes from the arrivals and to the WriteIMM limit, retransmits
after NACKs and timeouts, and sends beyond the edge now and then. Its
responder model, written from the delivery protocol chapter, classifies every
header that reaches the unit and must agree with each arrival, kind, reason,
``hole`` and fields; it accepts a resource NACK for want of blocks only when
its own count of blocks in use is within 40 of the pool. The host memory model
answers with latency, jitter and backpressure. The testbench checks every
placed byte, that the placed-through PSN never moves back, never passes the
cumulative ack, a failed PSN, or a WriteIMM whose completion was not yet
taken, that completions come in message order with their data, that
snapshots never move back and report a block of the window, and at the end
every QP's counters, block count and the unit row against the models. At the
end it also takes snapshots of each QP until ``more`` is clear, at most 17,
and checks each reported block's bits against the model.

A second testbench (``dv/unit/deliver/lug_deliver_tb.sv``) connects this
unit to the feedback engine, drives directed data headers and reliability
probes, answers placement writes at once, a fixed number of cycles after the
last beat, or not until released, and checks
the SETH and CC_STATE of every SACK frame. It runs with the packet and byte
thresholds off, except in ``deliver_coalesce``, and a 300-cycle coalescing
timeout.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Case
   * - ``deliver_reorder``, ``..._small``
     - eight QPs, reordering up to 200 cycles, drops, trims, duplicates
   * - ``deliver_big_packets``, ``..._small``
     - payloads up to 4,096 bytes, split at 4 KB
   * - ``deliver_back_to_back``, ``..._small``
     - 16-byte payloads on every plane, so operations on one or two QPs
       follow each other every two cycles (exercises every forwarding path)
   * - ``deliver_psn_wrap``, ``..._small``
     - every QP is made ready with an ``rx_psn`` less than 230 PSNs below
       2^24 and crosses it
   * - ``deliver_mpr_1024``, ``..._small``
     - MPR 16, cumulative ack held at 1,000: PSNs up to 1,983 are taken into
       16 blocks and 1,984 on are refused, then the hole is filled (DR-1)
   * - ``deliver_pool_pressure_small``
     - 24 QPs sprayed over their whole windows against 128 blocks; resource
       NACKs for want of blocks occur and every QP completes (DR-2)
   * - ``deliver_spray``
     - the same on the large build with 48 QPs; the 512 blocks are not
       exhausted in this run
   * - ``deliver_placement_error``, ``..._small``
     - SLVERR on one burst: one remote-error NACK, one ``ErrPlacement``, the
       placed-through PSN stays at or below the failed PSN, the other QPs
       complete (DR-8)
   * - ``deliver_imm_stall``, ``..._small``
     - WriteIMMs with the completion port stalled for two thirds of the time
       (R2-5)
   * - ``deliver_mpr_dynamic``, ``..._small``
     - an idle spell shrinks every QP to MPR 1 and releases its blocks, then
       traffic past the old edge earns grants
   * - ``deliver_sack_blocks``, ``..._small``
     - a hole at PSN 0 with arrivals in blocks 0, 1 and 3: no SACK before the
       timeout, then SACKs for blocks 0, 1 and 3 in that order with exact
       bits, then none; each of three probes is answered by SACKs less than
       half a timeout apart that cover blocks 0, 1 and 3 with exact bits
   * - ``deliver_sack_dropped``
     - the SACK that reported block 2 above the hole is discarded; a later
       arrival in block 0 is reported and the QP goes quiet; the answer to
       one probe reports blocks 0 and 2 with exact bits
   * - ``deliver_sack_dropped_busy``
     - the SACK that reported block 2 is discarded while duplicates keep
       block 1 pending; block 2 is reported again with the same bits within
       four SACKs per block of the three-block run. Every arrival and SACK
       must carry the METH path index that the test ties to the entropy value
   * - ``deliver_sack_dup``
     - after the pending blocks are reported, a duplicate in block 1 gets an
       immediate SACK for block 1 while the rotation points at block 0
   * - ``deliver_sack_repaired``
     - PSNs 1 to 149, then 0: at most four SACKs, none below the cumulative
       ack's block, all with cumulative ack and placed-through 150, then no
       SACK for ten timeouts
   * - ``deliver_sack_error_reset``
     - pending blocks, then ``QpError``: SACKs stop within three; reset and
       a new connection at PSN 0x200 report only the new packet; the same
       with a reset straight after traffic
   * - ``deliver_coalesce``
     - no SACK for a new hole before the timeout; immediate SACKs for a
       duplicate and a probe; a SACK at the eighth packet; a move reported
       after the timeout
   * - ``deliver_bp_level``, ``..._small``
     - the level read in probe SACKs: 0 with an empty pool, 3 with all but
       one window of blocks held, 0 once freed, 3 with 250 bursts
       unanswered, 0 once answered, 3 after a ``no_buf`` header and 0 again
       5,000 cycles later
   * - ``deliver_ready_wrap``
     - ``QpReady`` with ``rx_psn`` 0xFFFFF0; 40 packets across the wrap, the
       cumulative ack and placed-through PSN reach 0x000018, a PSN just
       below the edge is new and the edge is refused
   * - ``deliver_wire_share_256``, ``_1024``, ``_4096``
     - the reset coalescing settings, 64 QPs near the line rate of every
       plane, PSNs shuffled within groups of 16: SACK frames of 148 bytes
       must stay within 3% of the wire
   * - ``deliver_imm_record``
     - a ring of four, WriteIMMs 0 to 3 placed with the completion port held
       for 6,000 cycles: the placed-through PSN stays at 0 in every probe
       SACK; once released it reaches 4, WriteIMM 4 follows and the five
       completions carry their own immediate data
   * - ``deliver_placed_long``, ``..._small``
     - four QPs in turn, 70,000 one-byte Writes, every packet new and in
       order: each QP's placed-through PSN stays within 64 PSNs of its next
       PSN throughout, and ends at its cumulative ack in the arrivals and in
       a probe SACK
   * - ``deliver_placed_long_one``
     - the same on one QP, so passes of its marks follow each other every
       other cycle
   * - ``deliver_placed_long_pairs``
     - the same with 140,000 packets arriving in reversed pairs, one move
       per pair
   * - ``deliver_placed_long_imm``
     - the same with 70,000 zero-length WriteIMMs, no placement write at
       all: every message completes once, in order, with status OK
   * - ``deliver_placed_long_error``
     - 50,000 packets in reversed pairs, where the write of the packet after
       the first 40,000 gets SLVERR: its QP raises one ``ErrPlacement`` and
       one remote-error NACK for that PSN, its placed-through PSN stays at or
       below it, and the other QPs go on
   * - ``deliver_pool_refill``, ``..._small``
     - four QPs at MPR 16, one packet each 15 blocks above the cumulative
       ack, 10 cycles apart, first from never-used blocks and again, after a
       reset of the QPs, from blocks back in the free list: every packet is
       new, 64 blocks in use, no refusal for want of blocks
   * - ``deliver_pool_refill_burst``, ``..._small``
     - the same with the four packets back to back
   * - ``deliver_placed_race``, ``..._small``
     - one QP, write responses a fixed 1 to 40 cycles after the last beat.
       For each response time, 161 rounds of a new 64-byte Write, a
       duplicate of the PSN below it 0 to 160 cycles later, which brings a
       SACK at once, and quiet: every placed-through move must be reported by
       a SACK within the coalescing timeout plus 40 cycles of its
       ``ArrPlaced`` arrival

All 45 lines of the unit's test list pass in the simulator (``make test``). Earlier, with the ready taken straight from the issue logic, 64
further runs of the small build and 24 of the large one on other seeds passed
by hand, as did every test in Verilator (``--binary --timing --assert``) on
the seed of its line and runs from a random initial state of ``lug_deliver``
(``--two-state=random:5``). Since the header buffer was added, the
testbench has been built again in Verilator for the large build only, where
``deliver_back_to_back`` and ``deliver_mpr_dynamic`` pass. The other runs
have not been repeated. Verilator ``-Wall`` and slang are clean on
``lug_deliver`` in both builds.

A copy of the RTL outside the repository whose probe snapshots mark no
block pending fails ``deliver_sack_blocks`` and ``deliver_sack_dropped``. A copy without the forwarding of the placed-through row from the pass ahead
fails ``deliver_placed_long_one`` on its assertion that no mark is ahead of
its floor. A copy without the forwarding of the placed engine's row writes
into the carried row fails ``deliver_placed_race`` and
``deliver_placed_race_small`` in 80 of their 6,440 rounds each, and its
check of the carried row fails 24 further lines of the list.

``deliver_mpr_dynamic`` assumes that no header is dropped at the receive
parser's full dispatch queue. Of its seeds 1 to 12 on the large build, run
with the committed testbench, seed 2 drops one header there and fails, and it
dropped two before the header buffer was added. The listed seed 1 passes.

``make synth SYNTH_TOPS=lug_deliver`` on the RTL of cf8b277 meets the clock
by 10 ps in the large build and 50 ps in the small one. The large build's
worst path runs from ``hdr_valid_i`` through the issue logic's select into
the stage 1 operation register, which the forwarding of the placed engine's
row writes does not cross. The RTL of 7837e0c, which also forwarded in S3, met
by 51 ps on the same path. The 41 ps lie in the buffering of the select's
fan-out: one OR2x4 with 114 loads in that netlist, an AND2x2 with 42 loads
and an INVx4 with 25 in this one. The small build's worst path runs from
the context RAM's read data through the access window subtraction of
stage 1. The layout of the small build is in the implementation chapter.

Known limits
------------

- One operation every two cycles gives at most one data header per two
  cycles, above the 0.3 per cycle of the 256-byte budget but below the
  arrival rate of very small packets on all planes.
- While the work engine does not take a completion, no mark of any QP is
  applied. After 256 marks the pipeline stops taking data headers, and the
  receive parser then drops them.
- A pass of the idle sweep over every QP takes ``2 * NumQp`` cycles when no
  header is waiting (8,192 cycles in the large build, 512 in the small one).
  Under a steady header stream the sweep is forced only in every sixteenth
  slot, and a pass takes at least ``32 * NumQp`` cycles (131,072 in the large
  build, 8,192 in the small one), longer when snapshots, QP events or
  configuration requests take slots as well. At the reset ``tick_cycles`` of
  425, the loaded pass of the large build is about 308 ticks, nearly five
  times the reset ``mpr_idle_ticks`` of 64, and that of the small build about
  19 ticks. A QP is checked for idleness only when the sweep reaches it, so
  the drop to MPR 1 and the release of the run can come up to one pass after
  the idle time has run out. In the large build under load with the reset
  settings, the sweep acts on an idle QP between 64 and about 372 ticks after
  its last data packet, and idle QPs give their blocks back most slowly when
  the pool is busiest. These figures follow from the issue rules and have not been
  measured by any test.
- Ticks are 16 bits wide, so a QP idle for more than 65,536 ticks may be seen
  as busy until the count wraps again.
- ``ArrMprChg`` carries the cumulative ack; the feedback engine reads the new
  MPR from a snapshot.
- Pool exhaustion has been reached only on the small build.

Feedback and endpoint engine
============================

The feedback engine (``lug_feedback``) turns the delivery layer's arrival
reports into SACK and NACK requests for the scheduler's control queue,
answers reliability probes with a SACK and endpoint path probes with a
stateless reply, and chooses the plane and entropy value each of its frames
returns on, independently of the forward path.

Every operation (an arrival, a received header, a coalescing timeout, a QP
state event or a configuration access) runs through one in-order pipeline
that reads the QP's row in the even cycle it issues and writes it in the odd
cycle three cycles later, one operation every two cycles. A SACK is decided
by one operation, which requests the delivery layer's snapshot of the QP.
When the snapshot returns, a frame operation takes the QP's counts and newest
packet from the row at the snapshot's place among the arrivals and builds the
frame, so the frame counts and reflects exactly the arrivals taken up to the
snapshot. The frame clears the QP's dirty flag on the strength of that
place, which holds because the snapshot reports every change whose arrival
the engine took up to the snapshot's cycle.

.. list-table:: Module files
   :header-rows: 1

   * - module
     - contents
   * - ``lug_feedback``
     - input registers, slot arbitration, the QP row RAM, the dirty flags,
       the timer list, NACK and reply frames, configuration answers, totals
   * - ``lug_feedback_update``
     - stage 2: counters, triggers, the dirty flag and what a frame takes
       from the row
   * - ``lug_feedback_out``
     - SACK jobs, snapshot requests and answers, SACK frames, the return
       plane and entropy value, the control request queue, the queue of QPs
       left with pending blocks
   * - ``lug_feedback_pkg``
     - unit-internal types, totals rows

Coalescing
----------

Each QP has a row with the counts since its last SACK (data packets, ECN-marked
packets, payload bytes), the cumulative received bytes, the next SACK sequence
number, the transmit timestamp and arrival timestamp of the newest data
packet, a reflected entropy value and path index with a marked bit, and its
SACK and NACK counters. A data packet with ``ecn_ce`` set writes its entropy
value and path into the reflected pair and sets the marked bit. One without
writes them only while the marked bit is clear. A SACK frame carries the pair
and the bit and clears the bit, so the SACK names the latest marked packet
since the previous frame, or, when none was marked, the newest data packet. The data packet and
ECN-marked counts saturate at 65,535, the limit of their CC_STATE fields.
One flop per QP holds whether a change is waiting to be reported (dirty).

.. list-table:: Arrival kinds
   :header-rows: 1

   * - kind
     - effect
   * - ``ArrNew``
     - counts the packet, its ECN mark and its length, adds the length to
       the received bytes, records the packet as the newest; a change; a
       SACK at once when the packet count reaches ``sack_pkt_thresh`` or
       when the byte count reaches ``sack_byte_thresh_kb`` times 1,024, that
       is, with this packet passing from below the threshold to it or above
       (``hole`` is counted but is no trigger)
   * - ``ArrDup``
     - counts the packet and its ECN mark (not its bytes), records it as the
       newest; a SACK at once
   * - ``ArrMprChg``
     - a SACK at once
   * - ``ArrPlaced``
     - a change
   * - ``ArrNack``
     - a NACK request at once; no change
   * - reliability probe (``hdr_i``, ``OpRprobe`` with ``qp_valid``)
     - a SACK at once, whose snapshot request has ``snap_req_probe_o`` set
   * - a SACK frame built from a snapshot with ``more`` set
     - a SACK at once while a probe's answer lasts, else a change

A threshold of 0 disables its rule. A SACK decision clears the dirty flag
and takes the sequence number, which then increments (the first SACK after
``QpReady`` carries 0). The counts keep running until the frame operation
takes them, clears them and the marked bit, and clears the dirty flag
again, because the frame reports every change taken before its snapshot. A
threshold therefore triggers once as the count crosses it, and the packets
that arrive before the frame are counted in that SACK. The first change
after a SACK sets dirty and puts the QP on the timer list. With
``sack_timeout`` 0 every first change is reported at once instead.

A SACK frame whose snapshot has ``more`` set pushes its QP into an
eight-entry queue, and the frame waits while that queue is full. The queue
is a source of the round robin, and its operation marks a change, so the
delivery layer's pending blocks are reported one SACK at a time under the
coalescing rules until its mask is clear. Such an operation never decides a
SACK itself, even with ``sack_timeout`` 0 (it then appends the QP to the
timer list due at once), so it needs no room in the job or control queues.

A probe's answer is the exception. The delivery layer marks every touched
block of the run pending for the probe's snapshot, and each SACK of the
answer carries a count of the SACKs that may still follow, 31 for the
probe's own. When its snapshot has ``more`` set, the queue entry keeps the
count, and the operation decides a SACK at once with the count less one.
It waits for room in the job queue, except when the queue of pending QPs is
full, in which case it only marks a change and the answer goes on under the
coalescing rules. A SACK frame may be waiting for that queue, and the job
queue cannot drain past it, so the queue always drains. A full run of 16
blocks needs at most 22 SACKs, so the count ends an answer only when new
arrivals keep blocks pending.

Timer list
~~~~~~~~~~

The coalescing timer is a doubly linked list that holds exactly the dirty
QPs, each once, in due order. A QP is appended at the tail when it turns
dirty, due ``sack_timeout`` cycles later, and it is unlinked wherever it
stands when it turns clean: by a SACK decision of any trigger, by the frame
operation, by a state event, or by its own timeout. Because the timeout is
one constant, appending keeps the list in due order, and only the head is
examined. When the head is due its timeout operation decides a SACK, which
unlinks it. A timeout SACK is therefore decided no earlier than
``sack_timeout`` cycles after the first change not yet reported and no later
than that plus the time the change's and the timeout's operations wait for
their slots, whatever SACKs came between. The due time is summed one cycle
ahead from the free-running time, so a QP appended in the cycle after a
write of ``sack_timeout`` still takes the old value. Whether the head is due
is found a cycle ahead from the registered copy of the time, so its timeout
issues two cycles after the due time at the earliest, and a cycle that
unlinks the head finds nothing due.

The links are two RAMs indexed by QP, read in stage 0 like the row and
written in stage 3. The next RAM holds the QP behind each QP and that QP's
due time, and the previous RAM the QP ahead of it. Registers hold the head,
its due time, the tail and whether the list holds any QP.

.. list-table:: List updates in stage 3
   :header-rows: 1

   * - update
     - writes
   * - append X to an empty list
     - head and tail registers to X, head due time to X's
   * - append X behind tail T
     - next word of T to X and X's due time, previous word of X to T, tail
       register to X
   * - unlink the head X
     - head register and its due time from X's next word (the list empties
       when X is also the tail)
   * - unlink the tail X
     - tail register to X's previous QP
   * - unlink X from the middle
     - next word of X's previous QP to X's next word, previous word of X's
       next QP to X's previous QP

A timeout operation that finds its QP clean does nothing, because an
operation ahead of it took the QP off the list after it issued. No timeout
issues while another is in stage 2, since the head moves only in stage 3.

QP state
~~~~~~~~

The row holds a ready bit, set by ``QpReady`` and cleared by ``QpError`` and
``QpReset``. Every state event clears the dirty flag, which takes the QP off
the timer list, and ``QpReady`` writes the rest of the row with zeros. While
the ready bit is clear, arrivals, probes and the at-once SACKs of a probe's
answer decide no SACK and mark no change. A QP with blocks left pending
still turns dirty, and its timeout then only clears the flag. An
``ArrNack`` still produces its NACK, because the NACK of a failed placement
can arrive after the error it caused. A QP in error or reset therefore sends
no SACK after the ones already decided, and the first SACK of its next
connection carries sequence 0 and that connection's counts.

An ``ArrPlaced`` for a QP that is already dirty changes nothing, so the
engine consumes it at the input in any cycle without a slot, unless it lies
beyond the place of a snapshot that waits for its frame. A SACK decided for
that QP in the pipeline at that moment still reports the move, because the
delivery layer answers a snapshot with every placed-through move whose
arrival reaches this engine no later than the snapshot (delivery layer
chapter, Snapshots). The fast path keeps the engine at one data
packet every two cycles when every packet also moves the placed-through PSN.

Coalescing settings
~~~~~~~~~~~~~~~~~~~

The reset values are a packet count of 16, a byte count of 64 KB and a
timeout of 12,000 cycles divided by the number of planes, 3,000 cycles
(7.06 microseconds at 425 MHz) in the large build and 6,000 (14.1
microseconds) in the small build. They are sized so that SACK frames, about
148 bytes of wire each, stay within 3% of the wire at every payload size.

With 64 QPs each way at the full rate of four planes, a QP receives one
packet every 0.50 microseconds at 256-byte payloads, every 1.48 at 1,024 and
every 5.4 at 4,096, so the timeout fires before the count or byte limit at
all three sizes and sets the rate. Each QP then sends one SACK per 7.06
microseconds, 9.1 million SACKs per second over 64 QPs, which is 10.7 Gb/s or
2.7% of the 400 Gb/s of four planes whatever the payload size. On two planes
a QP receives half as many packets, the timeout still fires first, and the
doubled timeout halves the SACK rate to the same 2.7% of 200 Gb/s. With
fewer QPs the count sets the rate instead, one SACK per 16 packets, which is
2.4% of the wire at 256 bytes and less at larger payloads in either build.

The delivery layer's tests ``deliver_wire_share_256``, ``_1024`` and
``_4096`` (``make test``) run both units with the large build's reset
settings, 64 QPs and each QP's PSNs shuffled within groups of 16, and fail
above 3%. They measured SACK shares of 2.62%, 2.65% and 1.72% of the wire.
The testbench offers about 80%, 87% and 94% of the line rate at the three
sizes, and a lower rate raises the share under a timeout, so these are upper
figures for the full rate. At top level the small build's control share is
measured by ``top_throughput_4096_small``, ``_1024_small`` and
``_256_small`` (``make test``).

SACKs for pending blocks wait for the same timer, so under sustained traffic
they add none. After a QP's traffic stops, it sends at most one SACK per
pending block, one timeout apart. Immediate SACKs for duplicates, probes and
MPR changes come on top of the figures above.

SACK frames
-----------

A SACK decision pushes a job with the QP, the probe bit, the count of SACKs
that may still follow a probe's and the sequence number, and a snapshot
request for the QP. Both queues hold eight entries, so at most eight
snapshots are outstanding and the snapshot queue, which has no ready, always
has room.

Each snapshot is queued with a 2-bit count of the arrivals taken by the input
skid up to its cycle, that cycle included. The arrivals ahead of the oldest
snapshot issue first. Once the count of arrivals issued equals the
snapshot's, the remaining arrivals, the fast path included, are held, and
the frame operation issues after state events and ahead of every other
source. It reads the row, hands its counts, received bytes and newest packet
to the frame in stage 3, and pops the job and the snapshot. At most one frame
operation is in the pipeline.

An arrival ahead of a snapshot may itself decide a SACK, and it can issue
only before that snapshot's frame frees a job. Every other operation that
may decide a SACK, and the input when it takes a new arrival, therefore
leaves room in the job queue for the jobs already queued, those of
operations in flight and one for each arrival taken but not issued. A
pending-block operation without a follow count holds no job, because it only
marks a change. An arrival offered to the skid stays offered until it is
taken.

.. list-table:: SACK request (``ctrl_o``)
   :header-rows: 1

   * - field
     - value
   * - ``kind``, ``qp``, ``psn``
     - ``CtrlSack``, the QP, the snapshot's cumulative ack
   * - ``to_peer``, ``swap``
     - 0, 0 (addressing from the QP's header context in the framer)
   * - SETH
     - cumulative ack, MPR blocks, placed-through PSN, bitmap base, bitmap
       and WriteIMM limit from the snapshot, reserved bytes zero, the job's
       sequence number
   * - CC_STATE
     - ECN and packet counts and received bytes from the row at the
       snapshot's place, the reflected entropy value, path index and marked
       bit, the newest data packet's transmit timestamp, the snapshot's
       backpressure level,
       service time, the registered time minus the newest data packet's
       arrival timestamp when the frame is built (0 when the QP has received
       no data packet since ``QpReady``)

NACK and endpoint replies
-------------------------

An ``ArrNack`` becomes a ``CtrlNack`` request for its QP with ``psn`` the
arrival's PSN and NETH holding the PSN, the reason, the attempt count and the
arrival's entropy value, reserved bytes zero.

An endpoint request (``OpEpReq``) with ERTH op ``EpPathProbe`` is answered
with ``CtrlEpReply`` with ``swap`` set: plane, entropy value and ``psn`` of
the request, destination MAC and GID the request's sources, destination QPN
0x000002, and EETH with the request's operation, sequence, entropy value and
timestamp, status 0, the local port mask (``plane_up_i`` and the plane
enables) and the service time (the registered time minus the arrival
timestamp). Other headers (port status requests among them, which belong to
the path manager) are dropped and counted.

Both service times are taken from a copy of ``now_i`` registered in the
engine, so each is one cycle less than the time from the arrival to the cycle
in which the frame is built. The copy keeps the fan-out of the control
interface's time counter off the control queue's write data, a path that
missed the clock in the small build.

Return plane and entropy value
------------------------------

SACKs and NACKs rotate over the candidate planes: the planes that are up and
that the framer does not report high, else the planes that are up, else
all planes. A frame takes the lowest candidate at or after a pointer, or the
lowest candidate, and the pointer moves past it. The frame's entropy value
(UDP source port and flow label) is a 16-bit count of the engine's SACK and
NACK frames, so successive acknowledgments spread over the fabric's ECMP
paths whatever the forward path was. The reflected entropy value travels in
CC_STATE and NETH. Endpoint replies return on the plane the request arrived
on.

Pipeline
--------

.. list-table:: Stages
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - 0
     - even
     - choose the operation, read the QP's row and timer links
   * - 1
     - odd
     - register the row, and the links with the writes of the slot ahead
   * - 2
     - even
     - forward the row written one slot earlier, counters, thresholds,
       triggers, flag updates
   * - 3
     - odd
     - write the row, push a NACK, reply or SACK frame, a SACK job and
       snapshot request; write the timer links and move the head and tail;
       answer a configuration request

State events issue first and frame operations second. Configuration,
received headers, arrivals, due timeouts and QPs left with pending blocks
share a round robin. An operation that may push a frame issues only when the
control queue has room for it and the operation ahead of it. Every frame
enters the control queue from stage 3.

Read-modify-write hazards
~~~~~~~~~~~~~~~~~~~~~~~~~

An operation reads the row and its timer links in stage 0, before the
operation one slot ahead writes them in its stage 3. Stage 2 takes the row
write's data when the QP matches, and stage 1, the cycle of that write,
takes the link writes' data when their addresses match. The dirty flops are
written at the end of stage 2 and read in stage 2, and the list registers
are written and read in stage 3, so the next slot sees both. Configuration
requests and received headers are held one at a time until their operation
completes.

Memories
--------

.. list-table:: RAMs (depth x width, large build / small build)
   :header-rows: 1

   * - RAM
     - large
     - small
     - use per operation
   * - QP row
     - 4,096 x 258
     - 256 x 258
     - read in stage 0, written in stage 3
   * - timer next (QP, due cycle)
     - 4,096 x 44
     - 256 x 40
     - read in stage 0, at most one write in stage 3
   * - timer previous (QP)
     - 4,096 x 12
     - 256 x 8
     - read in stage 0, at most one write in stage 3

All three sit behind ``lug_ram_sp``, which builds the small build's previous
RAM (2,048 bits) from flops and the others from SRAM macros. The dirty flags
and the list registers are reset, so reset leaves an empty list, and only
the links of QPs on the list are ever read. The row of a QP is written in
full by ``QpReady``, and every state event reads and writes it.

Configuration tables
--------------------

The engine keeps no field of the QP context. A ``TblQpc`` write is accepted
and a read returns zeros. ``TblStats`` rows 0 to ``NumQp`` - 1 hold a QP's
counters and row ``NumQp`` the unit totals; a write loads them. Every other
table or index is answered with ``err``.

.. list-table:: ``TblStats`` per-QP row
   :header-rows: 1

   * - word
     - content
   * - 0
     - SACKs decided
   * - 1
     - NACKs sent

.. list-table:: ``TblStats`` totals row (32-bit, saturating)
   :header-rows: 1

   * - word
     - content
   * - 0 to 4
     - arrivals ``ArrNew``, ``ArrDup``, ``ArrNack``, ``ArrPlaced`` (fast path
       included), ``ArrMprChg``
   * - 5, 6, 7
     - SACKs, NACKs, endpoint replies
   * - 8 to 14
     - SACK triggers: packet count, byte count, timeout, duplicate, probe
       (the SACKs that follow a probe's at once included), new holes
       (counted only, no trigger), MPR change
   * - 15
     - received headers dropped

Assertions
----------

.. list-table::
   :header-rows: 1

   * - module
     - checks
   * - ``lug_feedback``
     - the registered time one cycle behind ``now_i``; issue in even and row
       and link writes in odd cycles only; an unlink only by an operation
       that read the links; a timeout operation that finds its QP dirty finds
       it at the head and due; the jobs queued, in flight and owed to
       arrivals taken within the job queue's depth; no SACK from a
       pending-block operation without a follow count; a held request ends
       only after it issued; outputs known; handshake stability on
       ``ctrl_o``. Against a count of dirty QPs and a copy of the links kept
       for the checks only: the list holds a QP exactly when some QP is
       dirty; no link of a listed QP and no unlink of an unlisted one; the
       links an unlink reads (after forwarding) are the ones last written,
       and its neighbours point back at it
   * - ``lug_feedback_update``
     - never a SACK and a NACK from one operation
   * - ``lug_feedback_out``
     - room for every job, snapshot, pending-block and control push; each
       snapshot belongs to the oldest job's QP; no snapshot without a job;
       handshake stability on the snapshot request and control outputs

Verification
------------

The testbench ``dv/unit/feedback`` drives arrivals, reliability probes and
endpoint requests over eight QPs with random backpressure on the snapshot
request and control outputs, answers snapshot requests in order after a
random delay with random snapshots, and checks every frame against a model
of the rules above. The run of a SACK is the unreported arrivals taken up to
the cycle in which the engine took its snapshot, and the frame must carry
exactly their counts, bytes and newest packet. The cause of every decision
is read from the pipeline's trigger counters. Every arrival the model finds
to be a trigger must be answered promptly by a SACK decided at once, and
every such SACK needs a trigger. A timeout SACK must be decided no earlier
than the timeout after its run's first change and no later than 128 cycles
past that timeout. The 128 cycles cover the slots that the change's and the
timeout's operations wait for (eight frames and four other sources each),
the skid, the even-cycle alignment and the stages, and seven other QPs
falling due together. The bound grows by every cycle in which the job or
control queue was short of room, and by 70 cycles when the run opens with a
pending block's change, which is dated from its frame and may wait behind
seven other QPs in the pending queue. A pending block dated before the QP's
previous SACK left may have been cleared by that SACK's frame, whose later
snapshot supersedes it, so the bound then starts from the next change. Each
test prints its largest excess over the timeout, at most 27 cycles in the
tests below (``make test``). SETH must carry the request's
snapshot, the next sequence number and the snapshot's backpressure level. In the random
tests one snapshot in ten has ``more`` set, and the model then expects one
more change for the QP, or, after a probe's SACK or one that followed it, a
SACK within the trigger bound. Both are dated from the cycle in which the
pipeline built the frame, not from its exit from the control queue. The
probe bit of every snapshot request must be set exactly for a probe's own
SACK. The arrivals of a QP are held while
its probe is answered. NACKs and endpoint replies are compared field by
field (service times within a range), and the return plane and entropy
value of every SACK and NACK are predicted exactly. A reliability probe is
never sent while its QP has arrivals in flight, so its place among them is
known. At the end every change must have been reported, and the per-QP and
total counters must match.

.. list-table:: Tests (``dv/unit/feedback/tests.txt``)
   :header-rows: 1

   * - test
     - content
   * - ``feedback_directed``, ``feedback_directed_large``
     - packet and byte thresholds, a lone move reported by the timeout,
       duplicate and MPR triggers, a new hole left to the timeout, a
       snapshot with ``more`` followed by one timeout SACK, a probe, a probe
       whose answer leaves blocks pending twice and brings two more SACKs at
       once, NACK formats, endpoint replies, and a change after a SACK that
       overtook the QP's timer, with a 1,500-cycle timeout so that a late
       trigger cannot pass for a timeout
   * - ``feedback_random``, ``feedback_random_small``
     - random traffic in both builds, with plane and egress changes between
       phases; the testbench predicts the reflected entropy value, path index
       and marked bit of every SACK
   * - ``feedback_backpressure``
     - 60% backpressure
   * - ``feedback_reset``
     - reset with traffic in flight, then traffic again
   * - ``feedback_no_timeout``
     - all thresholds and the timeout at 0
   * - ``feedback_no_timeout_1000`` to ``_1025`` (six seeds, one of them
       also on the large build), ``feedback_probe_answers_1027``
     - seeds of ``feedback_no_timeout`` and ``feedback_probe_answers`` in
       which a pending-block operation without a follow count issues while
       the job queue is short of room
   * - ``feedback_saturate``
     - 65,600 CE-marked packets on one QP with the time input held, then a
       probe; both CC_STATE counts must be 65,535
   * - ``feedback_timer_race``, ``feedback_timer_race_large``
     - five QPs with staggered, overlapping timers, 14 rounds with a
       1,500-cycle timeout: a move starts each QP's timer, then a duplicate,
       an MPR change, the packet count, the byte count, a probe or a stop and
       restart of the QP clears it (or nothing does), and a second change
       follows within the first change's timeout, so that QPs leave the list
       at its head, in its middle and at its tail; each second change must be
       reported within the bound above
   * - ``feedback_longest_window``, ``feedback_longest_window_wrap``
     - the longest run with the time input running: a change after a SACK
       decided while the QP's timer ran, then CE-marked packets at the full
       rate with a 65,535-cycle timeout; the timeout SACK must come within
       the bound above, cover at least three quarters of a timeout's worth of
       packets at one per slot and stay short of 65,535 (it covers 32,776 in
       65,561 cycles); the second test starts ``now_i`` 70,000 cycles before
       it wraps
   * - ``feedback_qp_reset``, ``feedback_qp_reset_large``
     - a QP stopped (``QpError``, then ``QpReset`` 100 to 300 cycles later)
       with a timeout SACK pending; one stopped, made ready again and changed
       again within the timeout of its first change; arrivals of every kind
       and a probe after ``QpError``, of which only the NACK goes out; one
       stopped right after a SACK that left blocks pending. No SACK may leave while a QP is
       not ready, and each next connection's first SACK must carry sequence 0
   * - ``feedback_probe_answers``
     - random traffic with a probe in one of five operations, ``more`` in
       half of all snapshots and 60% backpressure, so that answers run on
       over several SACKs
   * - ``feedback_probe_answers_1003`` (also ``_1003_large``), ``_1008``,
       ``_1022``
     - seeds of ``feedback_probe_answers`` in which a SACK of an answer is
       decided before the frame it follows leaves the control queue
   * - ``feedback_more_heavy``
     - ``more`` in nine snapshots of ten and 90% backpressure
   * - ``feedback_snapshot_race``, ``feedback_snapshot_race_large``
     - random traffic without duplicates at the full arrival rate, with
       snapshots whose cumulative ack covers exactly the new packets of the
       QP taken up to the answer, in PSN order; the packet counts of a QP's
       SACKs must add up to the packets its cumulative ack reports, and a
       SACK must reflect the transmit timestamp of the newest of them (20%
       and 50% backpressure)

All 30 tests pass in the simulator. The testbench was built and run in
Verilator (small build) before probe answers were added, and has not been
built there since. Faults put into copies of the RTL outside the repository
(packet threshold off by one, a return plane that ignores the egress mark, a
wrong sequence number, a duplicate treated as a move, probes ignored, ECN
marks not counted, row forwarding removed, either link forwarding removed,
the tail or the head's due time left in place when it leaves, the head
replaced by every append, the head found due in the cycle that unlinks it)
each made at least one test fail. So did a copy in which the SACKs after a
probe's never go out at once, which fails ``feedback_directed``,
``deliver_sack_blocks`` and ``deliver_sack_dropped``.

The case in which a probe's answer goes on under the coalescing rules
because the queue of QPs with pending blocks is full is not reached by any
test. The testbench counts it and printed 0 in every test, and in six further
seeds of ``feedback_probe_answers`` with the budget raised from 3,000 to
20,000.

``make synth SYNTH_TOPS=lug_feedback`` meets the clock in the synthesis
estimate of the layout with 1 ps of slack in the large build, on the service
time's subtraction from the registered time into the control queue, and with
9 ps in the small build (``SYNTH_BUILD=small``), from stage 2 through the
row forwarding and the counters into stage 3.

Known limits
------------

- With a free-running ``now_i`` a timeout SACK always comes before the counts
  can reach 65,535, so ``feedback_saturate`` holds the time input still,
  which is outside its port contract, to reach the saturation.
- Received headers are processed one at a time.
- A change of ``sack_timeout`` while QPs are on the timer list leaves the
  list out of due order until they have left it. After a reduction, a QP
  appended behind them waits for the head to fall due.
- The random test sends few reliability probes (it waits for a QP to be idle
  first); the directed test covers them.
- A SACK counts the arrivals the engine took up to its snapshot's answer. An
  arrival that the delivery layer queued before the snapshot but had not yet
  handed over is reported in SETH and counted only by the next SACK.

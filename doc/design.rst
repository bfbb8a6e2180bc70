Design
======

Lugano-RDMA is the transport engine of an integrated AI NIC. Each instance
is a requester for its own send queues and a responder for its peers, so it
carries data in one direction and acknowledgments in the other at the same
time. It carries Write and Write with immediate over ``NumPlanes`` fabric
planes of 100 Gb/s, sprays every packet over the paths of its QP, and
recovers losses with SACKs, NACKs and timers. The delivery rules are given in
the delivery protocol chapter and the wire format in the interface
specification.

.. code-block:: text

               AXI4-Lite                     descriptor AXI4
                   |                               |
              +---------+  doorbells  +------------------------+
              |  ctrl   |------------>|          work          |
              +---------+             +------------------------+
               |  config bus           | has-work  ^ msg done  ^ placed-through
               v  to every unit        v           |           |
          +---------+  commands   +---------+   +---------+  +-----------+
          |  sched  |------------>|  path   |-->|  fetch  |->|  framer   |--> tx planes
          +---------+             +---------+   +---------+  +-----------+
            ^   ^   ^ gates           |   |   host reads         ^ control frames
            |   |   +-----------------+   +--> tracker, cc       |
            |   +-- tracker (edge, retransmits, credits)         |
            +------ feedback, tracker, path (control requests) --+
          rx planes --> rx --> deliver (placement writes) --> feedback (SACK, NACK)
                          +--> tracker (SACK, NACK), feedback, path (endpoint)

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - owns
   * - control interface
     - ``lug_ctrl``
     - AXI4-Lite decode, registers, doorbells, the QP state machine, the
       configuration bus, the controller event queue, the timestamp
   * - work and completion engine
     - ``lug_work``
     - SQ and CQ contexts, WQE prefetch, the message table, requester and
       responder CQE writes, flush on QP error
   * - transmit scheduler
     - ``lug_sched``
     - the active ring, deficit counters, gates, next PSN, segmentation
       cursor, control queue, retransmit priority, credit counters
   * - payload fetch
     - ``lug_fetch``
     - payload reads, read tags, the payload buffer
   * - framer
     - ``lug_framer``
     - header contexts, header stack, ICRC, plane steering, plane egress
   * - path manager
     - ``lug_path``
     - path profiles, per-QP path states and scores, selection, EV probes,
       port masks and port status updates
   * - reliability tracker
     - ``lug_tracker``
     - requester bitmap pool, PSN slots, in-flight table, SACK and NACK
       processing, retransmit queue, timer wheel, retry limits
   * - congestion controller
     - ``lug_cc``
     - per-QP window, bytes in flight, pacer, RTT, per-path ECN reports
   * - receive parser
     - ``lug_rx``
     - per-plane parsing, ICRC check, trim detection, receive buffers, QP
       lookup, dispatch
   * - delivery layer
     - ``lug_deliver``
     - responder bitmap pool, duplicate detection, MPR grant and shrink,
       placement writes, WriteIMM records, NACK decisions
   * - feedback engine
     - ``lug_feedback``
     - SACK coalescing, congestion telemetry, return-plane choice, probe and
       endpoint replies

Each unit owns the per-QP state it uses, in its own RAMs, and keeps it
consistent with a forwarding or stall rule wherever a pipeline reads a QP's
state and writes it back later. The unit chapters list these rules. The
configuration bus reaches every unit; each serves it at low priority with
guaranteed progress.

Transmit path
-------------

A doorbell gives the work engine a QP's SQ producer index. The work engine
fetches up to eight WQEs in one descriptor read, validates them and links
them into the shared message table in SQ order. It alone opens and closes the
QP's has-work gate: the scheduler reports each message it has fully committed,
and the gate closes only if that message is still the last in the QP's list.

The scheduler serves control requests first, then retransmits, then new data
by deficit round robin over the QPs whose gates are all open, with one
decision every two cycles. For new data its commit stage cuts the next packet
at the MTU, assigns the next PSN, checks it against the edge and the WriteIMM
limit, and takes an in-flight credit, the payload-buffer lines the packet
needs and, at a new block, a block credit. The command it emits carries every
field the later stages need, so nothing after the scheduler reads the
message table.

The path manager chooses the path (entropy value and plane) and forwards the
command to the fetch unit, and a copy to the tracker and the congestion
controller, which record the packet and its bytes in flight. A command that
finds no selectable path is not sent; the tracker marks it pending with its
attempt count unchanged.

The fetch unit reads the payload in bursts split at 4 KB and stores raw beats
by address in the payload buffer, a ring of ``DpW``-bit lines in two banks.
The framer starts a packet as soon as its first line is present, builds the
header stack, aligns the payload behind it with one byte rotator, computes
the ICRC in one pass, and steers the frame to its plane's egress buffer,
which holds a frame until it is whole and gives control frames priority
between frames. Control frames are built in one wide word by a separate
builder and do not use datapath beats.

Receive path
------------

Each plane has its own parser, which extracts the header stack, checks the
ICRC, detects trims, classifies the DSCP and writes the payload to the
plane's receive buffer. A merge stage takes one header per cycle, looks up
the QP and dispatches: data to the delivery layer, SACKs and NACKs to the
tracker, probes and endpoint requests to the feedback engine, endpoint
replies and port status updates to the path manager. Nothing is acted on
before its ICRC result is known.

The delivery layer classifies each data packet against the QP's bitmap and
edge, places new packets in host memory, and reports arrivals to the
feedback engine, which coalesces them into SACKs and turns NACK decisions
into NACK frames. Placement responses move the placed-through PSN, which
completes WriteIMM messages at the responder and, reported in SACKs,
completes messages at the requester.

Credits and ownership
---------------------

The scheduler holds the global credit counters. In-flight credits return from
the tracker when entries are freed, block credits when blocks are freed, and
payload-buffer line credits from the framer as lines are read. An idle QP
releases its last requester block only through a request from the tracker
that the scheduler confirms in its commit stage, so a send racing the release
always finds a block.

The window and pacer gates of the congestion controller are advisory: a
packet already committed when a gate closes is still sent, so a QP may exceed
its window by the packets in the scheduler's pipeline. The edge and WriteIMM
rules are exact, because the scheduler checks them at commit against its own
state.

An in-flight entry carries a generation count that changes on every
allocation. A late write-back to an entry, such as a retransmit's new path
and attempt, is dropped when its generation no longer matches, and an
entry's bytes count once, from its first commit until it is freed.

Memories
--------

The platform's SRAM macros have one port and no write mask, and its register
files have one read and one write port but are small. Every array sits behind
the RAM wrappers, which map arrays over 4,096 bits onto tiles of these
macros. A table that needs a read and a write in one cycle is banked,
duplicated, or made twice as wide and accessed every other cycle. The unit
chapters give each table's size and mapping.

Budgets
-------

A data frame's header stack is 110 bytes including the ICRC, and the wire
adds 24 bytes per frame for FCS, preamble and gap.

.. list-table::
   :header-rows: 1

   * - payload (bytes)
     - frame (bytes)
     - packets per second, 4 planes
     - datapath beats per frame
     - datapath load
   * - 4,096
     - 4,206
     - 11.8 M
     - 33
     - 0.92
   * - 1,024
     - 1,134
     - 43.2 M
     - 9
     - 0.91
   * - 256
     - 366
     - 128.2 M
     - 3
     - 0.90

The datapath has about 8% headroom, so the scheduler, fetch unit and framer
must sustain back-to-back frames with no idle beat between them. With host
memory at 1.2 microseconds (510 cycles), 256-byte packets need about 154 reads
outstanding, and a packet's lines are freed as they are read, so the 512 lines
of the large build's payload buffer cover every packet size. The small build
has 1,024 lines of 64 bytes, because a 4,096-byte packet there takes 65 lines
at once (payload fetch chapter, Payload buffer). Per-packet tables see about
0.3 packets per cycle; a single-port table read and written per packet runs
at about 0.6 accesses per cycle, and any table touched more often is split or
banked. A SACK frame costs about 148 wire bytes, so coalescing sends one per
set number of packets rather than one per packet.

Payload ring at 256 bytes
~~~~~~~~~~~~~~~~~~~~~~~~~

A line is held from the commit that allocates it until the framer reads it.
At 0.9 lines per cycle and 510 cycles of host latency that is about 469 of
the 512 lines, which leaves about 40 lines, or 45 cycles, for every other
wait. The throughput tests count where the time goes with a probe bound into
each instance (``dv/tb/lug_tb_perf.sv``) and print the account beside the
plane figures. The table gives it for ``top_throughput_256`` on seed 14,
before the fetch unit paced its reads (10,000 measured cycles) and after
(40,000 cycles, ``make test``). Slot shares are of the commit stage's
decision slots, the other figures are per cycle.

.. list-table::
   :header-rows: 1

   * - figure, a to b and b to a
     - reads not paced
     - reads paced
   * - aggregate plane busy
     - 0.915, 0.939
     - 0.991, 0.991
   * - plane idle with its egress empty
     - 0.07 to 0.08, 0.05
     - 0.00
   * - slots with a data commit
     - 0.543, 0.547
     - 0.583, 0.582
   * - slots waiting for line credits
     - 0.326, 0.325
     - 0.285, 0.246
   * - slots waiting for the done queue
     - 0.085, 0.081
     - 0.062, 0.082
   * - slots waiting for the command queue
     - 0.000, 0.000
     - 0.024, 0.042
   * - slots taken by control frames
     - 0.041, 0.042
     - 0.041, 0.041
   * - reads outstanding, mean and peak
     - 149 and 185, 153 and 185
     - 159 and 185, 158 and 189
   * - read data beats
     - 0.80, 0.83
     - 0.87, 0.87
   * - lines held, mean
     - 512, 512
     - 503, 495
   * - lines written and not yet read, mean
     - 73, 56
     - 42, 32
   * - framer beats sent
     - 0.81, 0.82
     - 0.87, 0.87
   * - framer waiting for an absent line
     - 0.121, 0.109
     - 0.007, 0.021
   * - framer waiting for a line read in flight
     - 0.065, 0.071
     - 0.049, 0.053
   * - framer waiting for egress room
     - 0.000, 0.000
     - 0.070, 0.053
   * - bank conflicts, per bank
     - 0.19, 0.18
     - 0.19, 0.19

Before pacing, the fetch unit issued a burst per packet as fast as commands
came, so the bursts came due in the host faster than its read data channel
(one beat per cycle) could return them. The memory model, like a host that
reorders across IDs, then picks among the waiting IDs in any order. The
framer takes packets in commit order, so it waited for the oldest packet's
data in 11% to 12% of cycles while 56 to 73 lines of later packets sat
written in the ring. With every line held, the scheduler waited for line
credits and the planes ran dry. Because the stall follows which reads happen
to be due together, any shift of timing moved the figure by points, as the
earlier one-cycle shift of the work engine's QP events at setup did. The
fetch unit now issues no more than one beat per cycle of bursts, so at the
host's fixed latency they return in order. With commands also passed to the framer ahead of
their bursts, the same seed measures 0.992 and 0.991, and
``top_throughput_4096`` measures 0.999 and 1.000 and passes. The line credit waits that remain
are backpressure from full planes, since the planes are busy 99% of the time.
Payload buffer bank conflicts hold back about 0.19 writes per cycle in each
bank. Their write queues stopped the read data channel in about 1% of cycles
before the pacing and in none after it.

The NACK-to-retransmit latency is met because the NACKed packet's lines are
usually still resident and no host read is needed. The approximate split is
receive parser and ICRC 10 cycles, tracker 12, scheduler 4, path manager 3,
buffer read 3, framer 8 and plane egress 10.

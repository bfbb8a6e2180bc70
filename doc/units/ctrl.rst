Control interface
=================

The control interface (``lug_ctrl``) is the AXI4-Lite slave through which
software configures and runs the engine. It holds the global settings and the
local plane addresses, forwards doorbells to the work engine, runs the QP state
machine, masters the configuration bus that reaches every other unit's tables,
and collects controller events into a queue that drives the interrupt.

The unit is built from five modules.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``lug_ctrl_axil``
     - AXI4-Lite channel registers, one write and one read in flight
   * - ``lug_ctrl_regs``
     - address decode, plain registers, doorbells, timestamp, read data
   * - ``lug_ctrl_tbl``
     - staging row, table commands, context write check, configuration bus
       master, own statistics
   * - ``lug_ctrl_qp``
     - QP state and starting PSN RAMs, error request queues, transitions and
       their broadcast
   * - ``lug_ctrl_evtq``
     - controller event queue, overflow and interrupt

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Dir
     - Description
   * - ``s_axil_*``
     - slave
     - AXI4-Lite with 16-bit address and 32-bit data, ``awprot`` and ``arprot`` ignored
   * - ``plane_up_i``
     - in
     - local link status per plane, already synchronized
   * - ``irq_o``
     - out
     - event queue not empty and interrupt enabled
   * - ``now_o``
     - out
     - free-running 32-bit cycle count, zero in reset
   * - ``glb_o``
     - out
     - global settings (``glb_cfg_t``) from the registers below
   * - ``local_addr_o``
     - out
     - MAC and GID of each plane
   * - ``cfg_req_valid_o``, ``cfg_req_ready_i``, ``cfg_req_o``
     - out
     - configuration request, one valid bit per unit (bit 0 unused)
   * - ``cfg_rsp_valid_i``, ``cfg_rsp_i``
     - in
     - one response pulse per accepted request, per unit
   * - ``qp_evt_valid_o``, ``qp_evt_ready_i``, ``qp_evt_o``
     - out
     - QP state event, broadcast to every unit
   * - ``err_valid_i``, ``err_ready_o``, ``err_i``
     - in
     - error requests from the work engine, fetch, tracker and delivery layer
   * - ``evt_valid_i``, ``evt_ready_o``, ``evt_i``
     - in
     - controller events from the work engine and the path manager
   * - ``sq_db_*``, ``cq_db_*``
     - out
     - SQ producer and CQ consumer doorbells to the work engine

AXI4-Lite slave
---------------

The write address and write data channels are taken independently, in either
order, and each is held until the write response has been accepted. The read
address is held likewise until the read data has been accepted. One write and
one read can be in flight at the same time, and neither waits for the other.
All ready outputs come from registers, so none depends on the same channel's
valid, and all are low in reset and in the first cycle after it.

Every register is 32 bits wide. The two low address bits are ignored, so an
access always addresses the whole word. A write to a plain register applies
its byte strobes. Command and doorbell registers act only on a write with all
four strobes set, and any other write to them is refused.

.. list-table:: Responses
   :header-rows: 1
   :widths: 30 70

   * - Response
     - Cause
   * - OKAY
     - every other access
   * - SLVERR
     - A write to a read-only register, a partial write to a command or
       doorbell register, a doorbell or QP command with an index beyond the
       build, a refused QP transition, or a write to the staging words, the
       table index or the table command while a table command is busy.
   * - DECERR
     - address outside the map, including the address slots of planes the build
       does not have

A write with an error response has no effect. A read with DECERR returns zero.
Reads never return SLVERR.

The response to a plain write is valid two cycles after the cycle in which the
later of its address and data was taken, and read data likewise two cycles
after its address (three for ``QP_STATE``, which reads the state RAM). A
doorbell or QP command is answered only after its action has been accepted
downstream (interface specification, section "Ordering").

Register map
------------

The register map, the table access protocol, the ordering of requests that
meet on one resource and the event queue are specified in the interface
specification, section "Registers".

QP state machine
----------------

Every QP is in one of three states, held in ``lug_ctrl_qp``. A transition is
requested by software through ``QP_CMD`` or, for ready to error only, by an
error request on ``err_i``.

.. list-table:: Transitions
   :header-rows: 1
   :widths: 16 16 24 44

   * - From
     - To
     - Requested by
     - Otherwise
   * - reset
     - ready
     - software
     - SLVERR for software
   * - ready
     - error
     - software or ``err_i``
     - SLVERR for software, and a dropped and counted request for ``err_i``
   * - error
     - reset
     - software
     - SLVERR for software

Each error source feeds a two-entry queue whose ready comes from a register.
The four queue heads and the software command are served round robin, one
request at a time. A served request reads the QP's state in one cycle, checks
the transition in the next, and if it is allowed writes the new state and
broadcasts ``qp_evt_o`` with the QP, the new state, an error code and the
starting PSNs. The code is that of the served request for a move to error and
``ErrNone`` for any other move. The starting PSNs (``tx_psn``, ``rx_psn``) are
read from the PSN RAM with the state and are sent only with a move to ready,
zero otherwise. For a move to error the controller then posts an ``EvtQpError`` event (info bits 4:0 the error code,
``ErrNone`` for a software request, index the QP). The software write is
answered once the event has been accepted, or at once with SLVERR if refused.
A refused request holds the state machine for two cycles, an allowed one for at
least three, and a move to error for at least four. The table engine's state
check and a ``QP_STATE`` read take the RAM read port ahead of a new request,
the check first, so a stream of dropped error requests cannot hold them off.

``qp_evt_valid_o`` has one bit per unit. Every bit rises with the event, and
each falls in the cycle after its unit's ``qp_evt_ready_i`` bit was high, so
every unit takes the event exactly once, as on any other channel, and the
readies of different units may come in different cycles. The event stays
unchanged until the last unit has taken it.

Context writes
--------------

A ``TblQpc`` write on unit 0, units 1 to 10 or broadcast, to a row below
``NumQp``, holds its bus requests while ``lug_ctrl_tbl`` reads the QP's state
through the state RAM's read port. The state arrives two cycles after the
command at the earliest. A QP in reset releases the requests and the starting
PSN write in the next cycle. A QP in ready or error ends the command with the
error bit set, and nothing is sent or written. The check cannot go stale,
because a QP command waits for a busy table command and an error request only
moves a ready QP to error.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Array
     - Size
     - Implementation
   * - QP state
     - 256 x 32 (large), 16 x 32 (small)
     - ``lug_ram_1r1w``, sixteen 2-bit states per row. The large build maps to
       two 128 x 64 register-file macros instead of 8,192 flops. The small
       build is flops. A valid bit per row in flops makes a row read
       as all reset until its first write, so nothing is cleared at reset.
   * - starting PSNs
     - 4,096 x 48 (large), 256 x 48 (small)
     - ``lug_ram_sp``, transmit PSN in bits 23:0 and receive PSN in bits
       47:24. A written flag per QP in flops makes a QP read as PSN 0 until
       its context is first written after reset.
   * - event queue
     - 64 x 32
     - ``lug_fifo`` in flops
   * - staging row
     - 16 x 32
     - flops, also the write row on the configuration bus

Each transition is a read-modify-write of one state row. Requests are served
one at a time, so no forwarding is needed. The write comes in the cycle after
the read, and the next request's read comes at least two cycles after the
write. A state check or readback takes the read port in any cycle other than a
request's write cycle, ahead of a new request's read, and the RAM's
no-collision assertion checks that no read meets a write.

The table engine writes the starting PSNs of an accepted ``TblQpc`` write
(unit 0 or broadcast) in the cycle after its state check, and reads them for
a ``TblQpc`` read on unit 0. The write takes the single port ahead of everything else and
a read ahead of a new request, and a request is served only in a cycle where
neither is asked for. A QP command waits for the table command to finish, so
a move to ready always sees the PSNs written before it.

Reset clears every register, the QP row valid bits, the table engine, the
event queue and all counters. RAM contents are not relied on.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Checks
   * - ``lug_ctrl``
     - every ready and valid output low in reset, doorbell handshakes held,
       outputs known
   * - ``lug_ctrl_axil``
     - B and R held until taken, done only when asked, one write and one read
   * - ``lug_ctrl_regs``
     - doorbell and QP command handshakes, one action at a time, requests held
   * - ``lug_ctrl_tbl``
     - start only when idle, no staging write while busy, bit 0 never raised,
       request stable until accepted, valid bits dropped only on ready, no
       unexpected response, answer within 64 cycles of the last acceptance,
       busy during a PSN write or state check, PSN and state answers only when
       asked
   * - ``lug_ctrl_qp``
     - state event held until every unit has taken it, own event handshake,
       no state 3 written, one grant, one RAM reader per cycle, one access of
       the PSN RAM per cycle, PSN accesses within the QPs, PSN read and state
       check requests held until granted
   * - ``lug_ctrl_evtq``
     - pop only when not empty, drop only when full, no event with code 0

Known limits
------------

- QP transitions are served one at a time, each for two or more cycles. This
  suits the rate of software commands and error requests, and no throughput is
  specified for them.
- The 64-cycle answer bound of the configuration bus is checked by an
  assertion only. A unit that never answers leaves the table engine busy until
  reset.
- An event source that sends code 0 trips an assertion, and in a build without
  assertions the event reads as an empty queue.
- Global settings change without regard to traffic in flight.

Verification
------------

The unit testbench (``dv/unit/ctrl``) drives the AXI4-Lite slave with random
channel order, random delays and random B and R backpressure, and keeps its
own register model, QP state model and event source records to predict every
response. Behavioural responders stand in for units 1 to 10 on the
configuration bus, with random ready and in-order answers within 64 cycles
(unit 7 answers after 30 to 60 cycles), and keep the rows written to them.
State event sinks, doorbell sinks and error and event sources are driven with
random backpressure. The steps cover the following.

- identification, build constants, ``NOW`` and ``now_o`` against the
  testbench's own cycle count, and plane status
- every plain register through fixed and random patterns, with ``glb_o`` and
  ``local_addr_o`` checked after each write, then random reads and writes
  with random strobes over mapped, read-only, command and unmapped addresses,
  some with a read and a write in flight together
- doorbells with backpressure, checked to be forwarded exactly once before
  their write response, and refused beyond the build
- table round trips on every unit, statistics rows at indexes up to 0xFFFFF
  on every unit, unknown tables and out-of-range rows,
  writes refused while busy, a doorbell held behind a busy table command,
  broadcast ``TblQpc`` writes read back from every unit, and refused units
- every QP operation from every state, random commands with units holding
  their ready low, and state readback
- starting PSNs written by broadcast and on unit 0 (the last QP, the top of
  the PSN space), read back from unit 0, and checked in every state event; a
  QP never written since reset (after the mid-traffic reset) starting at 0;
  an error request racing a context write
- context writes on unit 0, a random unit and broadcast to a QP in ready and
  in error, refused with no request, the units' rows and the starting PSNs
  unchanged, one of them racing an error request on the same QP, then a write
  in reset with a QP command to ready waiting behind it
- error requests from all four sources in one cycle, two for one QP in one
  cycle, one for a QP in reset, and one racing a software command
- the event queue with interrupt enable, fill past 64 with the drop count
  checked against ``TblStats``, pops of a full queue in the cycle an event
  arrives, overflow clearing, and steady traffic while software pops
- the controller statistics row against the testbench's counts
- reset at a random point in mixed traffic, then a write and a read already
  valid in the first cycle after reset, and every reset value checked.

Monitors check AXI ordering, one write and one read in flight, all ready and
valid outputs low in reset, request stability on the configuration bus, and
that a state event stays offered, unchanged, until every unit has been ready
and drops right after.

.. list-table:: Tests (``dv/unit/ctrl/tests.txt``)
   :header-rows: 1
   :widths: 24 26 50

   * - Test
     - Build
     - Content
   * - ``ctrl_smoke``
     - large
     - all steps, two rounds
   * - ``ctrl_smoke_small``
     - small
     - all steps, two rounds
   * - ``ctrl_long``
     - large
     - all steps, five rounds
   * - ``ctrl_long_small``
     - small
     - all steps, five rounds
   * - ``ctrl_random_init``
     - large
     - all steps, two rounds, from a random two-state start of ``lug_ctrl``
   * - ``ctrl_qpc_guard``
     - large
     - QP commands and the context write step only, four rounds
   * - ``ctrl_qpc_guard_small``
     - small
     - QP commands and the context write step only, four rounds

All seven pass in the simulator. Beyond the list, the 40 further seeds of
five rounds in ``dv/unit/ctrl/seeds.txt`` (``make test
TEST_LISTS=dv/unit/ctrl/seeds.txt``), 14 in the large build, 13 in the small
build and 13 from a random two-state start of ``lug_ctrl``, all pass. As a
check of the testbench, 25 deliberate faults were planted one at a time in
copies of the RTL outside the repository (for example a write response that
ignores the decode, strobes ignored, a broadcast that skips unit 10, an event
dropped in the cycle a full queue is popped, a timestamp that skips a count),
and each made the test fail. That run used the RTL without the context write
check and has not been repeated on the current RTL.

The unit is lint clean under Verilator ``-Wall`` and slang in both builds,
and the synthesis lint finds no latch, loop or undriven net. Formal proofs
have not been done.

The unit's own tests alone cover 477 of its 478 lines and 292 of its 296
branch arms in Verilator (``dv/coverage/run_coverage.py`` given only
``dv/unit/ctrl/tests.txt``). The arms left are two in the answer watchdog
(its saturation needs a unit silent for 255 cycles, which the 64-cycle
assertion forbids), a QP error event that waits for room in the event
queue's own source queue, and the default arm of the plain register writes,
which no address reaches and which the coverage exclusions list.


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
     - staging row, table commands, configuration bus master, own statistics
   * - ``lug_ctrl_qp``
     - QP state RAM, error request queues, transitions and their broadcast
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
downstream (see `Ordering`_).

Register map
------------

Offsets are in bytes. Access RO means read only, RW read and write with byte
strobes, WO a command register that must be written as a whole word and that
reads as zero, and RC read to pop. Fields not listed read as zero and ignore
writes. The software header ``sw/lug_regs.h`` carries the same offsets, shifts
and masks.

.. list-table:: Identification and status
   :header-rows: 1
   :widths: 10 24 8 18 40

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x0000
     - ``ID``
     - RO
     - 0x4C554752
     - fixed identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - major in bits 31:16, minor in bits 15:0
   * - 0x0008
     - ``SCRATCH``
     - RW
     - 0
     - no function
   * - 0x000C
     - ``NOW``
     - RO
     - 0
     - free-running cycle count (``now_o``) at the time of the read
   * - 0x0010
     - ``PLANE_STATUS``
     - RO
     - 0
     - bit p is ``plane_up_i`` of plane p
   * - 0x0020
     - ``CONST_PLANES``
     - RO
     - build
     - fabric planes (4 large, 2 small)
   * - 0x0024
     - ``CONST_DP_WIDTH``
     - RO
     - build
     - datapath width in bits (1024, 512)
   * - 0x0028
     - ``CONST_QPS``
     - RO
     - build
     - queue pairs (4096, 256)
   * - 0x002C
     - ``CONST_BLOCKS``
     - RO
     - build
     - bitmap blocks per direction (512, 128)
   * - 0x0030
     - ``CONST_IFT_ENTRIES``
     - RO
     - build
     - in-flight table entries (4096, 1024)
   * - 0x0034
     - ``CONST_MSG_ENTRIES``
     - RO
     - build
     - message table entries (4608, 1152)
   * - 0x0038
     - ``CONST_CQS``
     - RO
     - build
     - completion queues (1024, 64)
   * - 0x003C
     - ``CONST_PEERS``
     - RO
     - build
     - peers (256, 32)

The global settings are plain RW registers. Each field drives the
``glb_cfg_t`` field of the same name.

.. list-table:: Global settings
   :header-rows: 1
   :widths: 10 20 10 26 10 24

   * - Offset
     - Register
     - Bits
     - ``glb_cfg_t`` field
     - Reset
     - Unit
   * - 0x0100
     - ``GLB_ENABLE``
     - 0
     - ``tx_enable``
     - 0
     -
   * -
     -
     - 1
     - ``rx_enable``
     - 0
     -
   * -
     -
     - 8+p
     - ``plane_enable[p]``
     - 1
     - one bit per plane of the build
   * - 0x0104
     - ``GLB_DSCP``
     - 5:0
     - ``dscp_data``
     - 10
     - codepoint
   * -
     -
     - 13:8
     - ``dscp_rtx``
     - 12
     - codepoint
   * -
     -
     - 21:16
     - ``dscp_ctrl``
     - 46
     - codepoint
   * -
     -
     - 29:24
     - ``dscp_trim``
     - 8
     - codepoint
   * - 0x0108
     - ``GLB_QPN_BASE``
     - 23:0
     - ``qpn_base``
     - 0x000100
     - QPN of QP index 0
   * - 0x010C
     - ``GLB_TICK``
     - 15:0
     - ``tick_cycles``
     - 425
     - cycles per tick
   * - 0x0110
     - ``GLB_SACK``
     - 7:0
     - ``sack_pkt_thresh``
     - 16
     - packets
   * -
     -
     - 31:16
     - ``sack_byte_thresh_kb``
     - 64
     - KB
   * - 0x0114
     - ``GLB_SACK_TIMEOUT``
     - 15:0
     - ``sack_timeout``
     - 512
     - cycles
   * - 0x0118
     - ``GLB_ACK_TIMEOUT``
     - 7:0
     - ``ack_timeout_linear``
     - 4
     - expiries
   * -
     -
     - 31:16
     - ``ack_timeout_cap``
     - 1024
     - ticks
   * - 0x011C
     - ``GLB_MPR``
     - 7:0
     - ``mpr_reserve_blocks``
     - 16
     - blocks
   * -
     -
     - 31:16
     - ``mpr_idle_ticks``
     - 64
     - ticks
   * - 0x0120
     - ``GLB_EGRESS``
     - 7:0
     - ``egress_high_mark``
     - 128
     - as defined by the framer
   * - 0x0124
     - ``GLB_HOP_LIMIT``
     - 7:0
     - ``hop_limit``
     - 64
     - hops

The settings take effect in the cycle after the write and are not
synchronized with traffic in flight. Software changes the DSCP codepoints, the
QPN base and the enables only while the affected traffic is stopped.

Each plane p has a 32-byte slot at 0x0200 + 0x20 p with its local MAC and GID
(``local_addr_o[p]``). All words are RW and reset to zero. Slots of planes
beyond the build, and offsets 0x18 and 0x1C of each slot, answer DECERR.

.. list-table:: Plane address slot
   :header-rows: 1
   :widths: 12 22 66

   * - Offset
     - Name
     - Content
   * - +0x00
     - ``MAC_LO``
     - ``mac[31:0]``
   * - +0x04
     - ``MAC_HI``
     - ``mac[47:32]`` in bits 15:0
   * - +0x08 + 4w
     - ``GID`` w
     - ``gid[32w+31:32w]`` for w = 0 to 3

``mac`` and ``gid`` are in wire order, so the first byte on the wire is
``mac[47:40]`` in ``MAC_HI`` bits 15:8 and ``gid[127:120]`` in ``GID`` 3 bits
31:24.

.. list-table:: Table access, QP state, event queue and doorbells
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Content
   * - 0x0400 + 4w
     - ``TBL_DATA`` w
     - RW
     - staging word w (0 to 15) of the 512-bit row, word 0 in bits 31:0, reset 0
   * - 0x0440
     - ``TBL_INDEX``
     - RW
     - row index in bits 19:0, reset 0
   * - 0x0444
     - ``TBL_CMD``
     - WO
     - Bit 0 go, bit 1 write (0 read), bits 7:4 unit (``unit_e``), bits 15:8
       table id. A write with go clear does nothing. Reads return the last
       started command with go as zero.
   * - 0x0448
     - ``TBL_STATUS``
     - RO
     - bit 0 busy, bit 1 error of the last completed command
   * - 0x0500
     - ``QP_CMD``
     - WO
     - bits 15:0 QP index, bits 17:16 target state (0 reset, 1 ready, 2 error)
   * - 0x0504
     - ``QP_STATE_INDEX``
     - RW
     - QP index for ``QP_STATE`` in as many bits as the build's QP index, reset 0
   * - 0x0508
     - ``QP_STATE``
     - RO
     - bits 1:0 state of the QP named by ``QP_STATE_INDEX`` (0 reset, 1 ready,
       2 error)
   * - 0x0600
     - ``EVT_DATA``
     - RC
     - Oldest event as ``evt_t``, with the code in bits 31:28, info in bits
       27:16 and index in bits 15:0. The read removes it. An empty queue reads
       as zero.
   * - 0x0604
     - ``EVT_COUNT``
     - RO
     - events in the queue, 0 to 64
   * - 0x0608
     - ``EVT_STATUS``
     - RW
     - bit 0 overflow, sticky, write one to clear, reset 0
   * - 0x060C
     - ``EVT_IRQ_ENABLE``
     - RW
     - bit 0 interrupt enable, reset 0
   * - 0x0700
     - ``SQ_DB``
     - WO
     - bits 15:0 SQ producer index, bits 31:16 QP index
   * - 0x0704
     - ``CQ_DB``
     - WO
     - bits 15:0 CQ consumer index, bits 31:16 CQ index

Every event code in ``evt_code_e`` is non-zero, so a read of ``EVT_DATA`` that
returns code 0 means the queue was empty. The code field is the valid
indication, and no separate valid bit is kept, because ``evt_t`` fills all 32
bits.

Table access
------------

Software reaches every unit's tables through one 512-bit staging row. To write
a row it fills ``TBL_DATA`` 0 to 15 and ``TBL_INDEX``, then writes ``TBL_CMD``
with go, write, the unit and the table. To read, it writes ``TBL_INDEX`` and a
command without the write bit, waits until ``TBL_STATUS`` busy is clear, and
reads the row from the staging words.

The write response to ``TBL_CMD`` returns as soon as the request is placed on
the configuration bus, and busy stays set until the answer arrives. While busy,
a write to ``TBL_CMD``, ``TBL_INDEX`` or a staging word is refused with SLVERR,
because the staging words are the write row on the bus and the destination of
the read row. The error bit is cleared when a command starts and records an
error answer or a refused command.

.. list-table:: Command outcomes
   :header-rows: 1
   :widths: 32 68

   * - Unit field
     - Action
   * - 1 to 10
     - Request to that unit. A read loads the returned row into the staging
       words, unless the answer has ``err`` set, which leaves them unchanged.
   * - 15 (``UnitAll``), write
     - Request to units 1 to 10 at once. Each unit's valid drops as that unit
       accepts, busy clears when every unit has answered, and error is the OR
       of all answers' ``err``.
   * - 15, read
     - refused at once with error set and no request
   * - 0 (``UnitCtrl``)
     - served inside the controller in the cycle of the command (see
       `Controller statistics`_)
   * - 11 to 14
     - refused at once with error set and no request

A broadcast write is meant for ``TblQpc``, whose row every unit keeps part of,
but any table can be broadcast. Units that do not know the table answer with
``err``, which sets the error bit.

Controller statistics
~~~~~~~~~~~~~~~~~~~~~

The controller serves ``TblStats`` row 0 on unit 0. Any other table or row on
unit 0 completes at once with the error bit set. A read returns the row below
and a write loads the four counters from staging words 0 to 3, so software can
clear them by writing zeros. Every counter saturates at 0xFFFFFFFF. A count
reaches its counter one cycle after the error, and one that arrives in the
cycle of a write is lost.

.. list-table:: TblStats row 0 of unit 0
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Counter
   * - 31:0
     - write responses with SLVERR or DECERR
   * - 63:32
     - read responses with DECERR
   * - 95:64
     - error requests dropped because their QP was not ready
   * - 127:96
     - controller events dropped because the queue was full
   * - 511:128
     - zero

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
broadcasts ``qp_evt_o`` with the QP and the new state. For a move to error the
controller then posts an ``EvtQpError`` event (info bits 4:0 the error code,
``ErrNone`` for a software request, index the QP). The software write is
answered once the event has been accepted, or at once with SLVERR if refused.
A refused request holds the state machine for two cycles, an allowed one for at
least three, and a move to error for at least four. A ``QP_STATE`` read takes
the RAM read port ahead of a new request, so a stream of dropped error
requests cannot hold it off.

One ``qp_evt_valid_o`` serves every unit. It rises with the event and stays
high, with the event unchanged, until each unit's ``qp_evt_ready_i`` bit has
been high in at least one cycle of the broadcast, and it falls in the cycle
after the last unit's ready. A unit therefore takes the event on valid and its
own ready, as on any other channel, and the readies of different units may
come in different cycles. Because the valid is shared, a unit that was ready
early sees the event again until the last unit has taken it (see
`Known limits`_).

Ordering
--------

The controller serializes software's writes. A write that acts downstream is
answered only after the action has been accepted: a doorbell when the work
engine takes it, a QP command when every unit has taken its state event (and
the error event has been queued), a table command when its request is on the
bus. Doorbells and QP commands also wait until any busy table command has been
answered, so a context written through the table path reaches its unit before
a later doorbell or state change. A plain register write has taken effect by
the time its response is valid.

.. list-table:: Requests that meet on one resource
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - doorbell and QP state change for one QP
     - The controller forwards every doorbell whatever the QP's state, in
       program order with the QP commands. The work engine decides, and drops
       a doorbell for a QP that is not ready.
   * - error request and doorbell for one QP
     - The two take independent paths. The work engine sees them in its own
       arrival order and decides as above.
   * - two error requests for one QP in one cycle
     - Both are queued. The round robin serves one, the QP enters error once
       with that request's code, and the other is dropped and counted.
   * - error request and software "to error" for one QP
     - They are served in round-robin order and the first moves the QP to
       error. A later software command gets SLVERR and a later error request
       is dropped.
   * - error request while software's QP command is in progress
     - waits in its queue until the command has been answered
   * - table command while a QP command is in progress
     - They cannot meet, because the QP command's write is still unanswered
       and only one write is in flight. A transition started by an error
       request and a table command proceed side by side on their own buses.
   * - QP command while a table command is busy
     - waits until the table command has been answered
   * - second table command while one is busy
     - SLVERR
   * - event queue full
     - the event that wins arbitration is dropped, overflow set and counted,
       unless the queue is popped in the same cycle, when it waits one cycle

Event queue
-----------

The queue holds 64 events. Its sources are the controller's own events and the
two units on ``evt_i`` (work engine, path manager), each behind a two-entry
queue with a registered ready, and served round robin, one per cycle. A
source is never held back by a full queue, because events are dropped instead
and the overflow bit is set. Reading ``EVT_DATA`` removes the oldest event.
``irq_o`` is high while the queue is not empty and ``EVT_IRQ_ENABLE`` is set.
It follows the count combinationally from registers.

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
   * - event queue
     - 64 x 32
     - ``lug_fifo`` in flops
   * - staging row
     - 16 x 32
     - flops, also the write row on the configuration bus

Each transition is a read-modify-write of one state row. Requests are served
one at a time, so no forwarding is needed. The write comes in the cycle after
the read, and the next request's read comes at least two cycles after the
write. A state readback from software takes the read port in any cycle other
than a request's write cycle, ahead of a new request's read, and the RAM's
no-collision assertion checks that no read meets a write.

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
       unexpected response, answer within 64 cycles of the last acceptance
   * - ``lug_ctrl_qp``
     - state event held until every unit has been ready, own event handshake,
       no state 3 written, one grant, one RAM reader per cycle
   * - ``lug_ctrl_evtq``
     - pop only when not empty, drop only when full, no event with code 0

Known limits
------------

- QP transitions are served one at a time, each for two or more cycles. This
  suits the rate of software commands and error requests, and no throughput is
  specified for them.
- The state event has one valid for all units, so a unit whose ready was high
  early in a broadcast sees the same event again in every later cycle of it
  where its ready is high. A unit that acts on each valid-and-ready cycle will
  act on the event more than once. A valid bit per unit, dropped by that
  unit's ready as on the configuration bus, removes this, and the state
  machine already tracks the readies per unit.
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
- table round trips on every unit, unknown tables and out-of-range rows,
  writes refused while busy, a doorbell held behind a busy table command,
  broadcast ``TblQpc`` writes read back from every unit, and refused units
- every QP operation from every state, random commands with units holding
  their ready low, and state readback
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

All four pass in the simulator and also build and pass in Verilator
(``--binary --timing --assert``) in both builds. Beyond the list, 40 further
seeds of five rounds were run by hand, a third of them from a random
two-state start of the design, and all passed. As a check of the testbench,
25 deliberate faults were planted one at a time in copies of the RTL outside
the repository (for example a write response that ignores the decode, strobes
ignored, a broadcast that skips unit 10, an event dropped in the cycle a full
queue is popped, a timestamp that skips a count), and each made the test
fail.

The unit is lint clean under Verilator ``-Wall`` and slang in both builds,
and the synthesis lint finds no latch, loop or undriven net. Code coverage,
formal proofs and runs against the real units at the top level have not been
done.


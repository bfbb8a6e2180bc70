Header builder and framer
=========================

The framer (``lug_framer``) turns transmit commands into data frames and
control requests into control frames, and sends each frame on its plane. Data
frames are built in command order from the payload buffer of the fetch unit:
a frame starts as soon as its first line is present and waits on any later
line still outstanding. The header stack is laid over the first datapath beats,
the payload is rotated from its host-address position to follow it, and the
ICRC is computed in one pass over the beats. Control frames carry no payload
and are built whole in one word by a separate builder.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``lug_framer_lookup``
     - command and control queues, one lookup slot per cycle on the QP
       context and peer address RAMs, descriptor and control credits
   * - ``lug_framer_hdr``
     - data header stack, payload geometry, read and beat descriptor queues
   * - ``lug_framer_read``
     - read sequencer, byte rotator, line queue, credit returns
   * - ``lug_framer_beat``
     - beat assembly, ICRC, delay line, egress credits
   * - ``lug_framer_ctrl``
     - control frame builder and its ICRC
   * - ``lug_framer_egress``
     - one per plane: frame queues, frame selection, width conversion, drops,
       statistics
   * - ``lug_framer_backlog``
     - plane backlogs and the high flags for the path manager
   * - ``lug_framer``
     - configuration bus, statistics rows

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 8 56

   * - Port
     - Dir
     - Description
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in
     - commands from the fetch unit, in commit order
   * - ``ctrl_valid_i``, ``ctrl_ready_o``, ``ctrl_i``
     - in
     - control frame requests from the scheduler, ``ctrl_req_t``
   * - ``buf_rd_valid_o``, ``buf_rd_line_o``, ``buf_rd_free_o``
     - out
     - payload buffer read, from registers
   * - ``buf_rd_data_i``
     - in
     - the line, two cycles after the read
   * - ``buf_fill_valid_i``, ``buf_fill_line_i``
     - in
     - per bank, a line written into the payload buffer in the cycle before
   * - ``line_ret_o``
     - out
     - lines freed in the cycle (0 to 3), in ring order
   * - ``pin_release_o``
     - out
     - one pulse per resident retransmit, once all its lines are read
   * - ``tag_valid_o``, ``tag_o``
     - out
     - owner tag of a packet whose last payload line was read,
       ``line_tag_t``, from registers
   * - ``egress_high_o``
     - out
     - per plane, backlog ahead of the least loaded plane by more than
       ``glb.egress_high_mark`` (Plane backlog)
   * - ``tx_tdata_o``, ``tx_tkeep_o``, ``tx_tlast_o``, ``tx_tvalid_o``, ``tx_tready_i``
     - out
     - one AXI4-Stream master of 256 bits per plane, from registers
   * - ``plane_up_i``
     - in
     - local link status, already synchronized
   * - ``now_i``, ``glb_i``, ``local_addr_i``
     - in
     - timestamp, DSCP codepoints and hop limit, plane MAC and GID
   * - ``cfg_req_*``, ``cfg_rsp_*``
     - slave
     - configuration bus
   * - ``qp_evt_*``
     - in
     - QP state events, taken at once (the header context comes from
       ``TblQpc`` writes only)

Lookup
------

Commands wait in a queue of ``ReadTags`` entries, because the fetch unit
passes a command on as soon as its reads are issued and a packet may wait
there for its data as long as the host takes. Markers (``CmdErr``,
``CmdRelease``) leave the queue without a slot. Control requests wait in a
queue of two.

Each cycle one slot goes to a data command, a control request or a
configuration access. Data and control alternate when both are ready, and a
configuration access takes a free slot or, after four cycles of waiting, the
next one. A data command needs room in the read descriptor queue and, unless
it has ``no_path`` set, in the beat descriptor queue. A control request needs
room in its plane's control queue. Room is counted when the slot is taken, so
nothing downstream of the lookup waits.

The slot reads the QP context RAM in its first cycle and the peer address RAM
in its second, at row ``peer`` x 4 + ``plane``. The peer of a data command is
the QP context's. A control request uses ``peer`` from the request when
``to_peer`` is set and skips the peer RAM when ``swap`` is set. In the third
cycle the data header or the control frame is built. The read descriptor of a
data command needs no lookup and enters its queue in the cycle the slot is
taken, so the packet's first lines are read while its header is built.

Data frames
-----------

The header stack is built from the command, the QP's header context, the peer
row and the globals, with ``now_i`` of that cycle as the TSETH timestamp.
Every header is in wire order, most significant byte first, and the first
wire byte goes to lane 0 (``tdata[7:0]``).

.. list-table::
   :header-rows: 1
   :widths: 14 28 58

   * - Header
     - Field
     - Value
   * - Ethernet
     - destination
     - peer MAC on the command's plane
   * - 
     - source
     - ``local_addr_i`` MAC of the plane
   * - 
     - EtherType
     - 0x86DD
   * - IPv6
     - version
     - 6
   * - 
     - DSCP
     - ``glb.dscp_data``, or ``glb.dscp_rtx`` for ``CmdRtx``
   * - 
     - ECN
     - 2'b10 (ECT(0)), so the fabric may mark CE
   * - 
     - flow label
     - {4'b0, ``ev``}
   * - 
     - payload length
     - bytes after the IPv6 header, ICRC included
   * - 
     - next header, hop limit
     - 17, ``glb.hop_limit``
   * - 
     - source, destination
     - plane GID, peer GID on the plane
   * - UDP
     - source, destination port
     - ``ev``, 4791
   * - 
     - length, checksum
     - IPv6 payload length, 0
   * - BTH
     - opcode
     - 0xC0, or 0xC1 when the command has ``imm``
   * - 
     - se, mig, pad, tver
     - 0
   * - 
     - pkey
     - 0xFFFF
   * - 
     - fecn, becn, reserved
     - 0
   * - 
     - destination QP
     - QP context ``dest_qpn``
   * - 
     - ack_req
     - ``last`` of the command, or QP context ``ack_req_all``
   * - 
     - rtx, tsh
     - 1 for ``CmdRtx``, 1
   * - 
     - PSN
     - ``psn``
   * - METH
     - fields
     - ``last_psn``, ``attempt``, ``first``, ``last``, ``imm_msn``
   * - TSETH
     - timestamp
     - ``now_i`` in the cycle the header is built
   * - RETH
     - address, rkey, length
     - ``remote_va`` (this packet's), ``rkey``, ``msg_len``
   * - ImmDt
     - immediate data
     - ``imm_data``, in every packet of a WriteIMM message

The header stack is 106 bytes, 110 with ImmDt. A frame of payload length
*len* is *H* + *len* + 4 bytes long, where *H* is the header length.

Payload geometry
~~~~~~~~~~~~~~~~

The first payload byte sits at lane *a* (the low address bits) of the
packet's first line and leaves at frame byte *H*. Every line is therefore
rotated up by *r* = (*H* - *a*) mod ``DpBytes`` lanes as it arrives from the
buffer, and beat *b* of the frame takes lanes *r* and up from line
*b* + *lead* - 1 and lanes below *r* from the line before it (the carry).
*lead* is 1 - floor((*H* - *a*) / ``DpBytes``), which is 2 in the large build
when *a* is past the header length. In that case the first beat takes two
lines at once, so no beat is lost. Lanes below *H* take the header and lanes
past the payload are zero.

Read sequencer
~~~~~~~~~~~~~~

The read sequencer walks the packet's lines in order, one read per cycle. A
line is read once it is present, or at once for a resident retransmit, and
only while the line queue has a slot for it, counting the reads still in
flight. The first line of the next packet is read in the cycle after the
current packet's last line, so frames follow each other without an idle beat
whenever their lines are present.

The sequencer keeps a presence bit per buffer line. A fill report from the
fetch unit sets it, and the line may be read in the cycle of the report. A
read that frees its line clears it. Every read frees its line unless the
packet is resident.

The owner tag event is sent in the cycle of the buffer read of the packet's
last line. ``tag_o`` carries the command's ``qp``, ``psn``,
``lap``, ``ift`` and ``gen``, the packet's first line as ``line``, and
``rtx`` for a ``CmdRtx``. Resident retransmits send one too. A packet
without lines and a command that leaves without a frame send none, so their
lines never look resident to the scheduler.

Every freed line is added to a return count, from which ``line_ret_o``
returns up to three a cycle, starting in the cycle of the buffer read. The
return is not delayed further, because at 4,096 bytes the ring holds barely
the packets that cover the host read latency. Because lines are
returned as they are read, the first line of a packet may already be
allocated to a later packet when its tag arrives. This happens all the time
once the ring is full. The scheduler must keep a tag only while ``lap`` is
the lap of the line's current allocation, so a late tag never marks a reused
line as resident.

``pin_release_o`` pulses with the last read of a resident retransmit, and a
resident retransmit without lines pulses it without a read.

A command with ``no_path`` set leaves the pipeline here. It is taken from
the read descriptor queue in one cycle without a read. Its lines go to the
return count, in order behind those of the packets ahead of it, and a
resident one pulses ``pin_release_o``. The markers ``CmdErr`` and
``CmdRelease`` hold no lines and leave at the lookup.

.. list-table:: Read pipeline
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Step
   * - 0
     - decide the read from the presence bit of the line, or the fill report
       of this cycle
   * - 1
     - ``buf_rd_*`` from registers, bank read in the fetch unit
   * - 3
     - line arrives, rotated by *r*, into the four-entry line queue

Four entries keep one read per cycle going because the slot that the beat
stage frees is counted in the same cycle.

Beats and ICRC
~~~~~~~~~~~~~~

.. list-table:: Beat pipeline
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Step
   * - 0
     - beat assembly from lines, carry and header, egress room checked and
       counted
   * - 1
     - beat register, ICRC engine input with the masked header bytes, delay
       line written
   * - 1 + *L*
     - delay line read, ICRC laid over its four bytes, line to the plane
       queue

*L* is the latency of ``lug_crc32`` (7 large, 6 small). A beat is issued
whenever its lines are in the line queue and its plane's data queue has room,
so frames follow each other with no idle beat. The first beat of a resident
retransmit with payload also waits for the packet's first line when the beat
is all header (*lead* 0, which occurs in the small build only). Its plane may
start the frame at once, and the header beat alone would run it dry while the
first read is still on its way.

The ICRC follows RoCEv2: eight bytes of 0xFF, then the IPv6 header with
traffic class, flow label and hop limit read as ones, the UDP header with its
checksum read as 0xFFFF, BTH with its FECN, BECN and reserved byte read as
0xFF, and every later byte up to the ICRC. The Ethernet header is not covered.
Its bytes are appended in the order ``lug_crc32`` gives them, ``crc_o[7:0]``
first.

The CRC engine starts its frames at lane 0, that is at the destination MAC.
To make the six MAC bytes drop out, they are replaced in the engine's input by
constant bytes that bring the CRC state back to its initial value (00 00 62 18
00 2C, computed by ``icrc_lead`` in ``lug_framer_pkg``), and the next eight
bytes by ones. The variant fields are forced through an AND and an OR mask
over the first 128 bytes of the frame.

When the ICRC does not fit in the last payload beat it spills into one more
beat that holds only the ICRC bytes.

Control frames
--------------

A control frame is BTH and the extension header of its kind, taken from the
most significant bytes of ``ext``. The builder queues the whole frame (up to
``CtrlFrameBytes``, 128 bytes) on its plane in one cycle, and its ICRC follows
*L* = 7 cycles later into a second queue of the plane. The plane egress lays
the ICRC over its four bytes on the way out.

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 12 44

   * - Kind
     - Opcode
     - Extension
     - Frame
     - Destination, destination QP
   * - ``CtrlSack``
     - 0xC8
     - SETH, CC_STATE, 44
     - 122
     - as below, QP context ``dest_qpn``
   * - ``CtrlNack``
     - 0xC9
     - NETH, 8
     - 86
     - as below, QP context ``dest_qpn``
   * - ``CtrlRprobe``
     - 0xCA
     - PETH, 8
     - 86
     - as below, QP context ``dest_qpn``
   * - ``CtrlEpReq``
     - 0xD0
     - ERTH, 16
     - 94
     - as below, QP 0x2
   * - ``CtrlEpReply``
     - 0xD1
     - EETH, 16
     - 94
     - as below, QP 0x2

The destination MAC and GID are ``dst_mac`` and ``dst_gid`` when ``swap`` is
set, otherwise the peer row of ``peer`` (with ``to_peer``) or of the QP's peer
on ``plane``. The IPv6 header carries ``dscp_ctrl`` and ECN 2'b00, the BTH PSN
is the request's ``psn``, and ``ev`` goes to the flow label and the UDP source
port as for data. ``dst_qpn`` of the request is not used.

Plane egress
------------

Each plane has a data queue of 8 KB (``EgressLines``, 64 lines large, 128
small), a control queue of two frames and an ICRC queue of two. Lines enter
at ``DpW`` bits and leave as 256-bit beats, the last beat of a frame partial
with ``tkeep`` contiguous from lane 0. Beats leave through a port register
with one spare entry behind it, so every ``tx_*`` output comes from a register.

At each frame boundary the egress picks:

1. a queued control frame, waiting for its ICRC if it is still on the way,
2. otherwise the oldest data frame, from the cycle its last line enters the
   queue, or from the cycle its first line is at the head for a resident
   retransmit.

A resident retransmit may start early because its lines are read one per
cycle with no host read to wait for, and the beat stage passes them on at the
same rate from the frame's first beat, which waits for the first line (see
Beats and ICRC). The plane takes a line in four beats (two in the small
build), so the lines stay ahead of the port. Once the frame is at the head,
every line counted against the plane's room is its own, so room never holds
them back.
Every other data frame is held whole, because a host read may leave a gap
between its lines.

A frame whose first beat has reached the port register is finished under the
plane's handshake. While ``plane_up_i`` is low, no frame is started: control
frames are dropped one per cycle and data lines one per cycle, including lines
of a frame still arriving, and each dropped frame is counted. A frame whose
first beat is still in the spare entry behind a stalled port when
``plane_up_i`` falls is taken back and dropped in the same way, and that beat
is not counted in the bytes sent. The shared pipeline therefore never waits on
a plane that is down, unless the MAC stops taking the frame that was at the
port when the link went down.

Plane backlog
~~~~~~~~~~~~~

The path manager picks a command's plane about one host read time before
its frame reaches the plane queue, so the fill of that queue tells it too
late which plane is behind. The framer therefore keeps a backlog per plane
in datapath lines. A data command without ``no_path`` adds its frame's lines
(*H* + *len* + 4 bytes rounded up to whole lines) in the cycle after it is
taken from ``cmd_i``, and every line that leaves the plane data queue, sent
or dropped, takes one away. Markers and commands with ``no_path`` add
nothing, so the backlog returns to zero when the framer is empty.

The floor is the smallest backlog of the planes whose ``plane_up_i`` is
high, registered. ``egress_high_o[p]`` is set when plane *p*'s backlog
exceeds the floor by more than ``glb.egress_high_mark`` units of 64 bytes
(two units per line in the large build, one in the small build), and is low
on every plane while no plane is up. It is registered and reflects a command
three cycles after the command is taken (the floor one cycle later). With
the reset value of the mark, 16 units (1 KB), a plane that has taken one
frame of 1,024 bytes or more beyond the least loaded plane is skipped by the
path manager wherever the QP has a path on another plane, so large frames
reach the planes in turn. Small frames may run up to three deep on one plane,
which its data queue absorbs.

.. list-table:: Aggregate plane busy fraction, one path per plane (``make test``, ``dv/top/tests.txt``)
   :header-rows: 1

   * - Test
     - Without backlog (egress fill, mark 128)
     - With backlog (mark 16)
   * - ``top_throughput_4096``
     - 0.670, 0.648
     - 0.989, 0.996
   * - ``top_throughput_1024``
     - 0.899, 0.938
     - 0.991, 0.991
   * - ``top_throughput_256``
     - 0.541, 0.529
     - 0.558, 0.509

The figures are a to b and b to a against the target of 0.97. The right-hand
column also contains the rotation start of the path manager. The 256-byte
case is limited outside the framer: the work engine accepts a finished
message from the scheduler about once every eight cycles, which holds the
scheduler's commit stage back for most cycles.

With the fill reports and the owner tags, ``top_throughput_1024`` gives
0.991 and 0.991 and passes. ``top_throughput_4096`` gives 0.968 and 0.983
at its listed seed and fails. The 4,096-byte figure moves by about two
percent from seed to seed, because the scheduler has fewer than 40 free lines
for most of the traffic. With the simulator seeds 21 and 22 in place of 12,
the lower direction measured 0.977 and 0.977 with this design, and 0.970
and 0.966 with the presence query. Both were run by hand with the test's
command line.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 20 18 18 44

   * - RAM
     - Large
     - Small
     - Use per packet, mapping
   * - QP header context
     - 4096 x 33
     - 256 x 30
     - one read per data packet or control frame, ``lug_ram_sp`` on two
       2048x39 (one 256x32) macros
   * - peer addresses
     - 1024 x 176
     - 128 x 176
     - one read per data packet or unswapped control frame, ``lug_ram_sp``
       on four 256x256 (three 128x64) macros
   * - command queue
     - 256 x 480
     - 128 x 474
     - one write and one read per command, ``lug_fifo_ram`` on 16 (8)
       128x64 register files
   * - delay line
     - 8 x 1050
     - 8 x 536
     - one write and one read per cycle, ``lug_ram_1r1w`` on 23 (12) 32x46
       register files
   * - plane data queue (per plane)
     - 64 x 1034
     - 128 x 521
     - one write per beat and one read per line, ``lug_fifo_ram`` on 17
       64x64 (9 128x64) register files

Both single-port RAMs see one access per lookup slot, and configuration
accesses take slots of their own. The line queue (4 x ``DpW``), beat
descriptors (4 x 950 bits), the carry, the plane backlogs and the stage
registers are flops.

Per-QP state
------------

The framer reads the QP header context and writes no per-QP state, so there
is no read-modify-write hazard on a QP. A ``TblQpc`` or ``TblPeerAddr`` write
takes a lookup slot of its own and applies to every lookup issued after it.

Configuration tables
--------------------

One request is served at a time. Statistics reads and refused requests are
answered in the next cycle, table accesses when their slot completes (at most
eight cycles).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Table
     - Behaviour
   * - ``TblQpc``
     - index = QP. Keeps ``dest_qpn``, ``ack_req_all`` and the low
       ``PeerW`` bits of ``peer`` (8 large, 5 small), and reads them back in
       the ``qpc_t`` layout with every other field zero.
   * - ``TblPeerAddr``
     - index = peer x 4 + plane, ``NumPeers`` x 4 rows in both builds
   * - ``TblStats``
     - index = plane
   * - others
     - ``err``, as is any index past the table

.. list-table:: ``TblPeerAddr`` row
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 47:0
     - MAC, first wire byte in bits 47:40
   * - 175:48
     - GID, first wire byte in bits 175:168

.. list-table:: ``TblStats`` row of one plane
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Counter since reset
   * - 63:0
     - data frames sent
   * - 127:64
     - control frames sent
   * - 191:128
     - bytes sent, all frames, without FCS
   * - 255:192
     - frames dropped while the plane was down

Assertions
----------

Besides the held payload of every output channel, the framer asserts:

* no cycle without a beat while a frame has its lines and room
  (``no_idle_beat``),
* a beat short of lines always has a read issuing, in flight, waiting on
  presence or a descriptor being skipped (``reads_keep_up``),
* every read of a line that is not resident finds it present, no fill
  report lands on a present line, and a tag event comes with a buffer read,
* markers hold no lines,
* the CRC result arrives with the frame's last data beat, for data and
  control frames alike,
* queues never overflow, every credit counter stays in range and no plane
  backlog passes zero or its maximum,
* a data frame is never chosen while a control frame is queued
  (``ctrl_first``), and a data frame on the plane has no gap,
* command and control planes and control kinds are in range,
* one configuration answer per request.

Covers record back-to-back frames, the two-line first beat, a header beat of
a resident retransmit waiting for its first line, the ICRC spilling into a
beat of its own, a control frame between data frames, a control frame waiting
for its ICRC, a dropped data frame and a first beat taken back from the spare
entry.

Verification
------------

``dv/unit/framer/tb_txdp.sv`` runs the fetch unit and the framer together as
``lug_top`` connects them, with the shared AXI memory model and one sink per
plane. A model in ``tb_txdp_pkg`` rebuilds every expected frame from the
command, host memory and the programmed tables, computes the ICRC one bit at a
time, and compares each frame byte for byte. The TSETH timestamp is checked to
lie between the command's creation and the frame's arrival and then taken
into the expected frame. Payloads of packets whose read failed are not
compared, but their ICRC is. The testbench also acts as the scheduler: it
allocates ring lines against line credits, makes resident retransmits of
packets still in the ring and pins their lines until ``pin_release_o``, and
checks at the end that every line and pin came back, every error request
arrived and the statistics rows match what the sinks saw. It keeps the owner
tags as the scheduler does, by first line, cleared on allocation and set by
``tag_o`` when its lap is the line's current one, and makes a retransmit
resident only when the tag of its first line is the packet's own. It checks
every tag against the packets framed, in order, that every freeing read is
the next line of the ring after the lines of commands sent without a path,
and, in runs without a reset, that the host read beats equal the lines of the
commands with a path. The random mode
resets the block in mid-traffic and reprograms it from the first cycle after
reset.

A plane that goes down drops frames, so its sink matches a frame to the first
one queued for the plane with the same PSN and the same header bytes up to
TSETH, and counts the frames ahead of it as dropped. The header is needed
because a packet and its retransmits share the PSN. The plane-down modes end
with a control frame on that plane, so that dropped frames at the end are
counted too, and the drop counter of the statistics row must equal the count.

.. list-table:: Tests (``make test TESTS=txdp``)
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Content
   * - ``txdp_random``, ``_s2``, ``_small``, ``_small_s2``
     - 300 commands of every kind (data, retransmits resident or not,
       ``no_path``, markers), payloads 0 to 4,096 bytes at unaligned
       addresses, control frames, read errors, memory at 200 or 510 cycles
       with jitter and interleaving, backpressure everywhere, reset in
       mid-traffic
   * - ``txdp_b2b_256``, ``_1024``, ``_4096``, ``_mixed_small``
     - fixed or mixed lengths on all planes in turn, no plane backpressure,
       memory at 60 cycles. The fixed lengths must reach the datapath load
       of the design's budget (below).
   * - ``txdp_b2b_4096_small``
     - 4,096 bytes on the small build with memory at 510 cycles, so the
       payload ring must cover the host latency at the datapath load of the
       budget
   * - ``txdp_planedown``, ``_small``, ``_s33``, ``_s43``, ``_s130``
     - plane 1 down for the middle third of the traffic. On the large build,
       seed 33 drops the first of two resident retransmits of one packet and
       sends the second, seed 43 drops control frames that no other control
       frame follows on the plane, and seed 130 drops a packet and its first
       resident retransmit and sends the second.
   * - ``txdp_nopath``, ``_small``
     - plane 1 fails after a quarter of the commands and returns after three
       quarters. While it is down, its commands carry ``no_path``, and at
       least three rings' worth of lines must be allocated. Each lost packet
       is later sent again as a retransmit read from the host, and its
       payload is compared.
   * - ``txdp_preempt``, ``_small``
     - a slow plane 0 with whole data frames queued as control frames
       arrive. A data frame may not start once a control frame could be
       queued, and some control frame must overtake an older data frame.
   * - ``txdp_linkdrop``, ``_small``
     - two QPs on every plane, with control frames. Eighty times, the MAC of
       plane 1 takes beats with probability 0.3, holds ``tready`` low in
       mid-frame, its link falls 1 to 30 cycles later, and the MAC takes
       beats again 30 to 400 cycles after that with the link still down.
       The sinks of every mode fail a frame whose first beat reaches the
       port after a cycle in which the plane was down, and ``tvalid`` low in
       mid-frame.
   * - ``txdp_rtx_latency``, ``_small``
     - packets of 1 to 4,096 bytes, each sent and then retransmitted from
       the payload buffer alone in the framer. The retransmit's first beat
       must leave within 21 cycles of its command at ``cmd_i``, the buffer
       read, framer and plane egress share of the NACK-to-retransmit split
       in the design document. Measured 15 to 17 cycles at every length.
   * - ``txdp_rtx_skip``, ``_small``
     - 24 rounds, each a packet sent on plane 1 and, once the framer is
       idle, a packet on plane 0 that waits for the host, four commands
       without a path and a resident retransmit of the first packet on
       plane 1, with no plane backpressure. The read sequencer spends a
       cycle on each command without a path, so it reaches the retransmit
       no earlier than the beat stage does. The retransmitted frame must
       have no idle beat, and on the small build at least one retransmit
       must begin with a beat that is all header.

All twenty-four tests pass in the simulator. Before the fill reports and the
owner tags were added, the testbench was built with Verilator (``--binary --timing --assert``) for both builds and passed the
random, planedown, preempt and 256-byte back-to-back modes there. The frames of
one random run of the large build (411 frames) and one plane-down run of the
small build (287 frames) were dumped with ``+dump=`` and passed
``dv/scripts/check_frames.py``, which checks them with scapy's RoCE layer.
These two checks were run by hand and are not part of the test list.

The load is the number of beats per cycle. The steady load leaves out the
first and last tenth of the beats, where the pipeline fills over the memory
latency and drains, and is the figure checked against the budget.

.. list-table:: Measured datapath load (``make test TESTS=txdp_b2b``)
   :header-rows: 1
   :widths: 28 12 16 16 28

   * - Test
     - Packets
     - Whole run
     - Steady
     - Required steady load
   * - ``txdp_b2b_256``
     - 1,500
     - 0.861
     - 0.927
     - 0.90
   * - ``txdp_b2b_1024``
     - 400
     - 0.876
     - 0.973
     - 0.91
   * - ``txdp_b2b_4096``
     - 200
     - 0.924
     - 0.993
     - 0.92
   * - ``txdp_b2b_4096_small``
     - 300
     - 0.975
     - 1.000
     - 0.92
   * - ``txdp_b2b_mixed_small``
     - 300
     - 0.849
     - 0.866
     - none

The remaining idle beats wait for lines. The memory model returns any due
burst first, and its read channel and the planes run at exactly the datapath
rate, so a beat lost to a late line is never made up. In every run the
datapath had no cycle without a beat while a frame had its lines and room.

``make synth SYNTH_TOPS=lug_framer`` gives 70 ps of slack at 2.35 ns on
the large build, from ``plane_up_i`` to a statistics counter, and 108 ps from
register to register, from the beat descriptor queue through the beat stage's
line pop to the read sequencer's return count. The small build
(``SYNTH_BUILD=small``) gives 87 ps, on the same kind of port path. Not run:
layout, formal proofs and coverage. The testbench checks
``egress_high_o`` only at the end of each test, where every plane backlog
must be zero and no flag set. The QP events are not checked beyond their
handshakes. The effect of the backlog flags on plane choice is measured only
by the top-level throughput tests.

Known limits
------------

* The backlog floor takes every plane that is up locally. A plane that no QP
  can use (every path on it DENIED, or masked by every peer) keeps the floor
  at zero, so every other plane with a backlog is reported high and the path
  manager no longer balances the planes. Control frames are not counted in
  the backlog.
* A plane that goes down while a frame is at its port finishes that frame
  under the MAC's handshake. A MAC that then holds ``tready`` low stalls the plane's
  queue and, once it is full, the shared datapath.
* A resident retransmit reads its lines whether or not they were ever
  fetched. It relies on the scheduler, which makes a retransmit resident only
  when the tag of its first line is the packet's own.
* A control frame whose ICRC is still on the way holds its plane idle for up
  to seven cycles at a frame boundary.
* The owner tag event is correct only together with the scheduler's check of
  ``lap`` described under Read sequencer. In the back-to-back tests most tags
  arrive after their first line was allocated again.

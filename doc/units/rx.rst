Receive parser
==============

The receive parser (``lug_rx``) takes the frames of every fabric plane, checks
them, stores the payload of data packets in the plane's receive buffer, and
hands one header per cycle to the unit that acts on it. Each plane has its own
256-bit parser. A merge stage behind the parsers looks up the QP and
dispatches: data to the delivery layer, SACKs and NACKs to the tracker,
reliability probes and path probe requests to the feedback engine, port status
updates and endpoint replies to the path manager.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``lug_rx_parse``
     - one per plane: header capture, line allocation, payload realignment,
       ICRC, drop decision, header queue
   * - ``lug_rx_buf``
     - one per plane: line banks, the datapath-wide read port, the ledger of
       frames holding lines
   * - ``lug_rx_merge``
     - round robin over the planes, QP lookup, dispatch FIFOs, ledger fates
   * - ``lug_rx``
     - the above, the shared read port, statistics and the configuration bus

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Description
   * - ``rx_tdata_i``, ``rx_tkeep_i``, ``rx_tlast_i``, ``rx_tuser_i``,
       ``rx_tvalid_i``
     - in
     - one AXI4-Stream per plane; ``tuser`` on the last beat marks a frame the
       MAC found bad
   * - ``rx_tready_o``
     - out
     - low in reset, high from the first cycle after it
   * - ``dl_hdr_*``, ``trk_hdr_*``, ``fb_hdr_*``, ``path_hdr_*``
     - out
     - ``rx_hdr_t`` to the delivery layer, tracker, feedback engine and path
       manager
   * - ``rxb_rd_valid_i``, ``rxb_rd_plane_i``, ``rxb_rd_line_i``
     - in
     - read of ``RxBanks`` consecutive lines of one plane's buffer
   * - ``rxb_rd_data_o``
     - out
     - ``DpW`` bits, line ``rxb_rd_line_i`` in the low 256 bits, two cycles
       after the read
   * - ``rxb_free_valid_i``, ``rxb_free_lines_i``
     - in
     - per plane, lines given back by the delivery layer, in dispatch order
   * - ``qp_evt_*``
     - in
     - QP state events; ready is high out of reset
   * - ``cfg_*``
     - in/out
     - configuration bus
   * - ``local_addr_i``
     - in
     - not used; destination addresses are not checked

Frame parsing
-------------

The parser keeps the first four beats of a frame (bytes 0 to 127), which hold
every header up to the end of the largest extension header stack (byte 117,
a SACK). On beat 2 the opcode and the tsh bit are known, so the length of the
header stack and of the payload are too. A Write or WriteImm frame that is
well formed, not marked with the trimmed codepoint, and carries 1 to 4,096
payload bytes asks its buffer for ``ceil(len / 32)`` lines at that point. If
the buffer has too few lines, or 64 frames already hold lines, the frame gets
none and its header goes on with ``no_buf`` set, which the delivery layer
answers with a resource NACK.

The payload starts 98, 102, 106 or 110 bytes into the frame, that is 2, 6, 10
or 14 bytes into beat 3. It is written shifted so that payload byte 0 is byte 0
of ``buf_line``, and line ``buf_line + k`` holds payload bytes ``32k`` to
``32k + 31``. Line k is written with beat ``k + 4``, and the last line one
cycle after the last beat when it has not been written yet. Bytes past the
payload in the last line are not defined.

The ICRC stream is eight bytes of ones followed by the frame from byte 14,
which is the frame from byte 6 with bytes 6 to 13 replaced by ones. Each beat
therefore feeds the ``lug_crc32`` engine one beat behind, with the variant
fields masked (traffic class, flow label and hop limit, the UDP checksum, BTH
byte 4) and the last four bytes left out. Every frame of two beats or more is
fed, trimmed ones included, so that results come back in frame order.

In the cycle after the last beat the frame is decided. A frame that is
dropped for a reason known at this point is counted and its lines are
released. A frame that goes on enters a four-entry header queue with its ICRC
value, and waits there for the engine's result. The head leaves in the cycle
its result comes back, or later: with a bad ICRC it is dropped and its lines
released, otherwise it is offered to the merge stage. A frame that finds the
queue full is dropped and counted.

.. list-table:: Decisions, in order
   :header-rows: 1
   :widths: 48 52

   * - Condition
     - Outcome
   * - ``tuser`` on the last beat
     - drop, MAC error
   * - EtherType other than 0x86DD, IP version other than 6, next header
       other than 17, UDP destination port other than 4791, or fewer than 78
       bytes
     - drop, malformed
   * - opcode outside the table of frame kinds, or an endpoint request with an
       operation other than 1 or 2
     - drop, unknown opcode
   * - IPv6 payload length shorter than its header stack, or a data payload
       over 4,096 bytes
     - drop, malformed
   * - trimmed codepoint, or the frame ends before the IPv6 payload length
     - data whose header stack is whole: on, with ``trimmed`` set and no
       lines; other data: drop, malformed; other kinds: drop, trimmed
       control frame
   * - frame longer than the IPv6 payload length
     - drop, malformed
   * - header queue full
     - drop, queue full
   * - bad ICRC (not checked on trimmed frames)
     - drop, bad ICRC
   * - QP check failed in the merge stage
     - drop, QP not ready
   * - dispatch FIFO full
     - drop, dispatch full

``rx_hdr_t.ext`` holds the 44 bytes after BTH, most significant byte first,
with zeros past the opcode's header stack. ``ev`` is the UDP source port,
``len`` the payload length from the IPv6 payload length, ``arrival_ts`` the
timestamp of the first beat, and ``src_qpn`` is zero. The DSCP class is
``ClassTrim``, ``ClassRtx`` or ``ClassCtrl`` when the DSCP equals that
codepoint, in that order of precedence, and ``ClassData`` otherwise.

Merge and dispatch
------------------

A round-robin arbiter takes one header queue head per cycle. In the next cycle
the QP index is the destination QPN minus ``glb_i.qpn_base``. A header of a
QP-addressed kind goes on only when the index is below ``NumQp``, the QP is
ready (a flop per QP, set by ``QpReady`` and cleared by ``QpError`` and
``QpReset``) and the QPN is not 0x000002; ``qp_valid`` is then set. Endpoint
requests and replies go on only when addressed to 0x000002, with
``qp_valid`` clear. The header is pushed into its destination's FIFO, or
dropped and counted when that FIFO is full, so one slow unit never holds up a
plane. The delivery layer's FIFO holds eight headers, the tracker's 32, and
those of the feedback engine and the path manager four each. The tracker
spends a cycle on a SACK's row, one per window block and one per freed PSN,
and can hold its input for many cycles while SACKs keep arriving on every
plane.

The unloaded latency from the first beat of a three-beat NACK at the port to
its header at the tracker's input is 12 cycles (``make test``, test
``rx_mixed``, printed as the shortest first beat to tracker header). Most of
it is the wait for the ICRC result, which comes seven cycles after the last
beat; the merge stage and the dispatch FIFO add one cycle each.

Receive buffer
--------------

Each plane's buffer holds ``RxBufLines`` (512) lines of 256 bits in
``RxBanks`` banks (``DpW / 256``: 4 large, 2 small), line ``L`` in bank
``L mod RxBanks``. A read presents one plane and one line and returns, two
cycles later, the ``RxBanks`` consecutive lines from that line on, rotated
so that the named line is in the low bits; each bank is read at its own row.
The parser writes at most one line per cycle, so the write and the read never
need the same port, and the banks are one-read-one-write register files.

Lines are given out as a ring. A ledger of up to 64 frames records, in
allocation order, each frame's line count and its fate: pending, released by
the receive parser, or owned by the delivery layer. The oldest frame leaves
the ledger, and its lines become free, once it is released, or once the
delivery layer has given back at least its line count on
``rxb_free_lines_i``. The delivery layer gives back the lines of the headers
it takes, in the order it takes them; a header holds
``ceil(len / 32)`` lines unless ``trimmed`` or ``no_buf`` is set, in which
case it holds none. A line may be freed in the cycle its last read is
presented.

.. list-table:: Storage per plane
   :header-rows: 1
   :widths: 22 30 48

   * - Array
     - Size
     - Implementation
   * - line banks
     - 4 x 128 x 256 (large), 2 x 256 x 256 (small)
     - ``lug_ram_1r1w``; 16 register-file macros of 128 x 64 per plane in
       both builds
   * - ledger
     - 64 x 12
     - flops
   * - header queue
     - 4 headers
     - flops
   * - QP ready bits
     - ``NumQp``
     - flops, one set for all planes
   * - dispatch FIFOs
     - 8 and 32 headers (delivery layer, tracker), 4 each (feedback engine,
       path manager)
     - ``lug_fifo_ram`` for the first two, flops for the others; one set for
       all planes

Configuration tables
--------------------

Requests are answered in the cycle after they are taken, one at a time.
``TblStats`` rows 0 to ``NumPlanes - 1`` hold one plane's counters. A read
returns the row; a write loads words 0 to 12 from the row written, so software
clears them by writing zeros. ``TblQpc`` writes are answered without error and
change nothing, and reads return zeros, because this unit keeps no context
fields. Any other table or row is answered with ``err``.

.. list-table:: TblStats row of one plane
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Counter (32 bits, saturating)
   * - 31:0
     - frames that ended on the plane
   * - 63:32
     - bytes of those frames
   * - 95:64
     - headers dispatched
   * - 127:96
     - trimmed data frames taken by the parser
   * - 159:128
     - data headers passed on without buffer lines
   * - 191:160
     - drops, MAC error
   * - 223:192
     - drops, malformed
   * - 255:224
     - drops, bad ICRC
   * - 287:256
     - drops, unknown opcode
   * - 319:288
     - drops, trimmed control frame
   * - 351:320
     - drops, QP not ready
   * - 383:352
     - drops, dispatch FIFO full
   * - 415:384
     - drops, header queue full
   * - 447:416
     - buffer lines in use (not loaded by a write)

Assertions
----------

The parser checks that ``tkeep`` is contiguous from lane 0 and full before
the last beat, that the ICRC tag FIFO never overflows and has a tag for every
result, that at most one line is written per cycle and only into an
allocated frame, and that a header is held until taken. The buffer checks
line and credit counts, that every fate is given once to a pending frame and
that two fates never name one frame in a cycle. The merge stage checks that
at most one FIFO is pushed, that only data headers hold lines, and the
handshake of each output. The common modules add their own.

Verification
------------

One testbench (``dv/unit/rx/tb_lug_rxdl.sv``) drives the receive parser and
the delivery layer together, since the receive buffer interface between them
belongs to this pair. It builds every frame byte by byte with its ICRC
computed bit-serially, sprays data packets of a requester model over every
plane with reordering, duplicates, trims by codepoint and by length, losses
and wrong rkeys, and mixes in SACKs, NACKs, probes, endpoint frames, unknown
opcodes, frames for QPs that are not ready and frames with a MAC error, a bad
ICRC, a wrong EtherType or a wrong UDP port. Every header leaving the unit is
compared field by field with the header expected for its frame, per plane and
destination, and the plane counters are compared with the expected counts at
the end. Consumers see random backpressure. The delivery-side checks are
described in the delivery layer chapter.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``rx_mixed``, ``rx_mixed_s2``, ``rx_mixed_small``
     - data with control and faulty frames on every plane
   * - ``rx_overflow``, ``rx_overflow_small``
     - consumers ready 5% of the time and host writes 5%: dispatch FIFO drops
       and headers without buffer lines, accounted for in the counters
   * - ``rx_flood``
     - back-to-back control frames on all four planes: header queue drops
   * - ``rx_reset``, ``rx_reset_small``
     - reset in mid-traffic, a frame on every plane in the first cycle after
       it, then a fresh run

All eight tests pass in the simulator (``make test``). The testbench also
builds with Verilator (``--binary --timing --assert``) in both builds, and
every test passed there by hand on the seed of its line. Runs by hand from a random initial state of
``lug_rx`` (``--two-state=random:7``) passed and are not in the test list.
Verilator ``-Wall`` and slang are clean on ``lug_rx`` in both builds.
``make synth`` of the large build (``SYNTH_TOPS=lug_rx``) meets the clock by
3 ps, because synthesis spends spare time on area. Run with a copy of the
constraints whose period is 1,700 ps, the same estimate met that clock too
(15 ps). The unit has not been laid out.

Known limits
------------

- The 12-cycle path from first beat to dispatch is two cycles over the ten
  that the NACK-to-retransmit budget gives the parser and ICRC.
- The delivery layer takes one header every two cycles. Data packets with
  payloads under about 200 bytes arriving on all four planes at line rate
  fill its dispatch FIFO; the excess is dropped and counted, not NACKed, and
  is recovered by the requester's timers. The same happens when host write
  backpressure holds the delivery layer for long, unless the packets are large
  enough to fill the receive buffer first, in which case they are NACKed.
- A SACK or NACK that finds the tracker's FIFO full is dropped like any
  other header. When it was the last SACK of a transfer, the requester's
  packets wait for the ACK timeout. No SACK rate is specified for the
  tracker, so no depth is proven to suffice. A monitor bound in by hand, not
  kept in the repository, measured the runs of ``top_throughput_1024`` and
  ``top_throughput_256`` (``make test``). At 1,024 bytes the tracker held its
  input for up to 57 cycles and at most 13 headers waited, with no drop. At
  256 bytes it held its input for up to 123 cycles and the FIFO overflowed,
  dropping 22 and 33 SACKs (a to b and b to a).
- A frame whose beats started before a reset ended arrives partly and is
  dropped as malformed.
- Frames longer than 8,160 bytes are miscounted in length and are dropped.
- Destination MAC and GID are not checked, and ``src_qpn`` is always zero.

Interface specification
=======================

This document specifies what is seen at the ports of ``lug_top``: the
signals, the frames on the fabric planes, the structures in host memory and
the registers. It is complete enough to write a testbench and a reference
model from. Constants named here (``NumPlanes``, ``DpW`` and so on) are those
of the configuration package and take the values of the build.

.. list-table:: Build constants
   :header-rows: 1

   * - constant
     - large build
     - small build
   * - ``NumPlanes``
     - 4
     - 2
   * - ``DpW`` (host data width)
     - 1024
     - 512
   * - ``NumQp``
     - 4,096
     - 256
   * - ``NumBlocks`` (bitmap blocks of 64 PSNs, per direction)
     - 512
     - 128
   * - ``IftEntries`` (in-flight table)
     - 4,096
     - 1,024
   * - ``MsgEntries`` (message table)
     - 4,608
     - 1,152
   * - ``ImmRecords`` (WriteIMM completion records)
     - 2,048
     - 512
   * - payload buffer
     - 64 KB
     - 64 KB
   * - ``ReadTags``
     - 256
     - 128
   * - ``NumCq``
     - 1,024
     - 64
   * - ``NumPeers``
     - 256
     - 32

The small build is selected by the define ``LUG_BUILD_SMALL``.

Clock and reset
---------------

There is one clock, ``clk_i``. ``rst_ni`` is an asynchronous active-low reset
whose release is synchronized inside the block. The ready outputs rise at the
third rising edge of ``clk_i`` after ``rst_ni`` rises, so the fourth edge is
the first at which a transfer can be accepted. Timestamps in frames and
registers count ``clk_i`` cycles in 32 bits and wrap.

The AXI4 slaves and interconnect on ``m_axi_desc_*`` and ``m_axi_host_*`` must
be reset together with ``rst_ni``. A reset of the block alone while a burst
is outstanding is not allowed, and its outcome is undefined.

While the block is in reset, every ready output and every valid output is
low, so no port accepts or offers a transfer. Reset clears all control state,
every queue and every table's valid bits. It leaves the contents of RAMs,
which are never relied on. All registers return to the reset values given in
the register map, every QP returns to the reset state, and every table that
software programs (QP contexts, CQ contexts, path profiles, path states, peer
tables, congestion profiles) must be written again before use. A transfer
offered in the first cycle after the block leaves reset is accepted normally.

Ports
-----

.. list-table::
   :header-rows: 1

   * - group
     - protocol
     - width
     - notes
   * - ``clk_i``, ``rst_ni``
     - clock, asynchronous active-low reset
     - 1
     -
   * - ``s_axil_*``
     - AXI4-Lite slave
     - 16-bit address, 32-bit data
     - registers, tables, doorbells, events; one outstanding read and one
       outstanding write
   * - ``m_axi_desc_*``
     - AXI4 master
     - 64-bit address, 256-bit data, 4-bit ID
     - WQE reads, CQE writes
   * - ``m_axi_host_*``
     - AXI4 master
     - 64-bit address, ``DpW``-bit data, 8-bit ID
     - payload reads (read channels) and placement writes (write channels)
   * - ``tx_plane_*``
     - one AXI4-Stream master per plane
     - 256-bit ``tdata``, 32-bit ``tkeep``, ``tlast``
     - frames without FCS
   * - ``rx_plane_*``
     - one AXI4-Stream slave per plane
     - as transmit, plus ``tuser``
     - ``tuser`` on the last beat marks a frame the MAC found bad
   * - ``plane_up_i``
     - level, one bit per plane, synchronized inside
     - ``NumPlanes``
     - local link status
   * - ``irq_o``
     - level
     - 1
     - controller event queue not empty and enabled

Stream conventions
~~~~~~~~~~~~~~~~~~

The first byte of a frame on the wire is ``tdata[7:0]`` of its first beat.
``tkeep`` is contiguous from lane 0 and only the last beat of a frame may be
partial. Frames carry no FCS. Receive planes are never back-pressured outside
reset: ``rx_plane_tready_o`` is high whenever the block is out of reset. A
frame that cannot be taken is dropped and counted, and a data packet whose
header was taken is answered with a resource NACK.

A transmit plane whose ``plane_up_i`` bit is low is drained at full rate:
frames for it are discarded and counted, and ``tx_plane_tvalid_o`` of that
plane stays low. ``plane_up_i`` passes a two-flop synchronizer, so a new frame
can still start on a plane in the two cycles after its bit falls. A frame
that has started is sent whole. Every data frame is held whole in its plane's
egress buffer before its first beat is offered, except a retransmit framed
from the payload buffer, whose lines follow its first faster than the plane
takes them. Once ``tx_plane_tvalid_o`` rises for a frame, the frame continues
with no idle beat while ``tx_plane_tready_i`` is high.

AXI4 masters
~~~~~~~~~~~~

Both masters issue INCR bursts only, never cross a 4 KB boundary, and use
``*cache`` = 4'b0011 and ``*prot`` = 3'b000. Payload reads may return out of
order across IDs. Placement writes use a single ID, so their responses return
in order. An error response (SLVERR or DECERR) on a WQE read, a payload read
or a placement write puts the QP concerned in error, as given under Errors.

Wire format
-----------

Every frame is Ethernet II, IPv6, UDP and an extended RoCEv2 transport. The
transport headers after BTH are the project's own, in the manufacturer-specific
opcode range 0xC0 to 0xFF, and no interoperability with any other transport is
claimed. Multi-byte fields are big-endian on the wire. In the tables below,
byte 0 is the first byte of the header and bit 7 is the most significant bit
of a byte.

.. list-table:: Frame kinds
   :header-rows: 1

   * - opcode
     - name
     - headers after BTH
     - destination QP
   * - 0xC0
     - Write
     - METH, TSETH (when tsh), RETH, payload
     - the peer QP
   * - 0xC1
     - Write with immediate
     - METH, TSETH (when tsh), RETH, ImmDt, payload
     - the peer QP
   * - 0xC8
     - SACK
     - SETH, CC_STATE
     - the peer QP
   * - 0xC9
     - NACK
     - NETH
     - the peer QP
   * - 0xCA
     - reliability probe
     - PETH
     - the peer QP
   * - 0xD0
     - endpoint request
     - ERTH
     - 0x000002
   * - 0xD1
     - endpoint reply
     - EETH
     - 0x000002

Every frame ends with the 4-byte ICRC. Data packets always carry TSETH in
this design, so a data header stack is 106 bytes (110 with ImmDt) and a data
frame is 110 bytes plus the payload (114 with ImmDt). Every packet of a Write
or Write with immediate carries its own RETH and, for Write with immediate,
its own ImmDt, so any packet can be placed on arrival.

Ethernet, IPv6 and UDP
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - value on transmit
     - checked on receive
   * - destination MAC
     - the peer's MAC on the plane (peer address table), or the request's
       source MAC for an endpoint reply
     - no
   * - source MAC
     - the plane's local MAC
     - no
   * - EtherType
     - 0x86DD
     - yes; other frames are dropped as non-RoCE
   * - IPv6 version
     - 6
     - yes
   * - IPv6 traffic class
     - DSCP of the class (below) in bits 7:2; ECN 2'b10 (ECT(0)) on data, 2'b00
       on control
     - DSCP gives the class; ECN 2'b11 (CE) counts as marked
   * - IPv6 flow label
     - 4'b0000 followed by the 16-bit entropy value
     - no
   * - IPv6 payload length
     - bytes after the IPv6 header, ICRC included
     - a frame that ends before it is trimmed
   * - IPv6 next header
     - 17
     - yes
   * - IPv6 hop limit
     - the hop-limit register
     - no
   * - IPv6 source and destination
     - the plane's local GID, the peer's GID on the plane
     - the source GID identifies the sender of a port status update
   * - UDP source port
     - the 16-bit entropy value
     - reflected in SACK and NACK
   * - UDP destination port
     - 4791
     - yes
   * - UDP length
     - bytes from the UDP header to the end of the ICRC
     - no
   * - UDP checksum
     - 0
     - no

The path of a packet is its plane and its entropy value (EV).

DSCP classes
~~~~~~~~~~~~

Four codepoints are programmed in registers: data (new data packets),
retransmit (data packets with the rtx bit), control (SACK, NACK, probes and
endpoint operations) and trimmed. A switch that trims a data packet keeps its
header stack, drops the payload and the ICRC, sets the trimmed codepoint and
leaves the IPv6 payload length unchanged. The receiver treats a frame as
trimmed when its DSCP is the trimmed codepoint or when it ends before its IPv6
payload length. A trimmed frame's ICRC is not checked.

BTH
~~~

.. list-table::
   :header-rows: 1

   * - byte
     - bits
     - field
     - value
   * - 0
     - 7:0
     - opcode
     - table above
   * - 1
     - 7
     - SE
     - 0
   * - 1
     - 6
     - M
     - 0
   * - 1
     - 5:4
     - pad count
     - 0
   * - 1
     - 3:0
     - TVer
     - 0
   * - 2-3
     -
     - P_Key
     - 0xFFFF
   * - 4
     - 7
     - FECN
     - 0
   * - 4
     - 6
     - BECN
     - 0
   * - 4
     - 5:0
     - reserved
     - 0
   * - 5-7
     -
     - destination QP
     - peer's QPN, or 0x000002
   * - 8
     - 7
     - AckReq
     - 1 on the last packet of a message, or on every packet when the QP
       context's ack-request bit is set
   * - 8
     - 6
     - rtx
     - 1 on a retransmitted data packet
   * - 8
     - 5
     - tsh
     - 1 when TSETH is present (every data packet)
   * - 8
     - 4:0
     - reserved
     - 0
   * - 9-11
     -
     - PSN
     - data: the packet's PSN; NACK: the NACKed PSN; SACK: the cumulative
       ack; endpoint request: a request ID local to the requester; reply:
       the request's ID

The rtx and tsh bits lie in byte 8, which the ICRC covers, unlike byte 4.

METH
~~~~

.. list-table::
   :header-rows: 1

   * - byte
     - bits
     - field
   * - 0-2
     -
     - last PSN of the message
   * - 3
     - 7:4
     - attempt count (0 for the first transmission)
   * - 3
     - 3
     - first packet of the message
   * - 3
     - 2
     - last packet of the message
   * - 3
     - 1:0
     - reserved, 0
   * - 4-5
     -
     - WriteIMM message number (counts the QP's Write with immediate
       messages from 0, modulo 2^16; 0 in a Write)
   * - 6
     - 7:6
     - reserved, 0
   * - 6
     - 5:0
     - path index of this transmission in the QP's path profile, reflected
       in CC_STATE
   * - 7
     -
     - reserved, 0

TSETH, RETH and ImmDt
~~~~~~~~~~~~~~~~~~~~~

TSETH (8 bytes): bytes 0-3 hold the transmit timestamp, bytes 4-7 are
reserved. RETH (16 bytes): bytes 0-7 hold this packet's own remote virtual
address, bytes 8-11 the rkey and bytes 12-15 the message length. ImmDt
(4 bytes) holds the immediate data.

SETH
~~~~

.. list-table::
   :header-rows: 1

   * - byte
     - field
   * - 0-2
     - cumulative ack: every PSN below it was received
   * - 3
     - advertised MPR in blocks of 64 PSNs (1 to 16)
   * - 4-6
     - placed-through PSN: every PSN below it was written to memory
   * - 7
     - reserved
   * - 8-10
     - bitmask base PSN: the start of the window block that the bitmask
       covers, at or above the cumulative ack's block
   * - 11
     - reserved
   * - 12-19
     - bitmask, a 64-bit big-endian value whose bit i is set when PSN
       base + i was received
   * - 20-21
     - WriteIMM limit (the responder's record ring size)
   * - 22-23
     - SACK sequence number, per QP, incremented on every SACK

CC_STATE
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - byte
     - field
   * - 0-1
     - ECN-marked data packets since the last SACK, saturating at 65,535
   * - 2-3
     - data packets since the last SACK, saturating at 65,535
   * - 4-7
     - received payload bytes, cumulative, modulo 2^32
   * - 8-9
     - reflected entropy value: that of the latest ECN-marked data packet
       since the previous SACK of the QP, or, when none was marked, that of
       the data packet that triggered this SACK
   * - 10
     - backpressure level of the responder's receive side, 0 (none) to 3
       (the delivery layer chapter, section Backpressure level, gives the
       levels)
   * - 11
     - bit 7: marked, set when bytes 8-9 and bits 5:0 come from an
       ECN-marked packet; bit 6: reserved, 0; bits 5:0: the METH path index
       of the same packet
   * - 12-15
     - reflected transmit timestamp of the newest data packet
   * - 16-19
     - service time: cycles the responder held that packet before this SACK

A QP that has received no data packet since it became ready sends 0 in bytes
8-9 and 11-19. The requester takes an RTT sample and the reflected path only
from a SACK whose packet count (bytes 2-3) is not 0, because any other SACK
reflects either no packet or one that an earlier SACK already reflected.
Bytes 0-3 and 8-19 cover the data packets that the feedback engine took from
the delivery layer up to the cycle in which it took the SACK's snapshot. A
packet that SETH reports as received is therefore counted by this SACK or an
earlier one, and a SACK that counts it reflects the newest packet it counts,
provided the delivery layer handed the packet's arrival over no later than
that snapshot.

NETH, PETH, ERTH and EETH
~~~~~~~~~~~~~~~~~~~~~~~~~

NETH (8 bytes): bytes 0-2 hold the PSN, byte 3 is reserved, byte 4 holds the
reason in bits 7:4 and the attempt count of the NACKed packet in bits 3:0,
bytes 5-6 the reflected entropy value and byte 7 is reserved.

.. list-table:: NACK reasons
   :header-rows: 1

   * - code
     - reason
     - requester action
   * - 1
     - trimmed
     - retransmit at once
   * - 2
     - resource (beyond the edge, no block, receive buffer full)
     - retransmit after the QP's backoff, counted against the resource retry
       limit
   * - 3
     - access (address window or rkey)
     - QP to error
   * - 4
     - remote error (placement write failed)
     - QP to error

PETH (8 bytes): bytes 0-1 hold the probe sequence, bytes 2-3 are reserved and
bytes 4-7 hold the transmit timestamp.

ERTH (16 bytes): byte 0 holds the operation (1 path probe, 2 port status
update), byte 1 the port mask (bit p set when plane p is up), bytes 2-3 a
sequence number, bytes 4-5 the entropy value, bytes 6-7 are reserved, bytes
8-11 the transmit timestamp and bytes 12-15 are reserved.

EETH (16 bytes): byte 0 holds the operation it answers, byte 1 a status (0),
bytes 2-3 the request's sequence number, bytes 4-5 the request's entropy
value, byte 6 the replier's port mask, byte 7 is reserved, bytes 8-11 the
request's timestamp and bytes 12-15 the service time.

ICRC
~~~~

The ICRC is RoCEv2's invariant CRC: CRC-32 with the Ethernet polynomial,
reflected, initial value all ones and final complement, computed over eight
bytes of 0xFF followed by the IPv6 header, the UDP header and the transport
headers and payload, with the IPv6 traffic class, flow label and hop limit
set to all ones, the UDP checksum set to 0xFFFF and BTH byte 4 set to 0xFF.
The Ethernet header is not covered. The four ICRC bytes are sent least
significant byte of the CRC first, as in RoCEv2.

Host memory structures
----------------------

All multi-byte fields in host memory are little-endian.

WQE
~~~

A send queue is a ring of 64-byte WQEs at the QP's SQ base; WQE i is at
base + 64 * (i mod ring size).

.. list-table::
   :header-rows: 1

   * - byte
     - field
   * - 0
     - opcode: 0x01 Write, 0x02 Write with immediate; anything else is
       malformed
   * - 1-2
     - reserved
   * - 3
     - flags, reserved, 0
   * - 4-11
     - work request ID, returned in the CQE
   * - 12-19
     - local address of the payload
   * - 20-23
     - reserved
   * - 24-27
     - length in bytes, below 2^31 (0 is allowed)
   * - 28-35
     - remote virtual address
   * - 36-39
     - rkey
   * - 40-43
     - immediate data (Write with immediate)
   * - 44-63
     - reserved

Every WQE produces exactly one CQE.

CQE
~~~

A completion queue is a ring of 32-byte CQEs. The phase bit is 1 on the first
pass over the ring and flips on every wrap, so software finds a new CQE by its
phase.

.. list-table::
   :header-rows: 1

   * - byte
     - field
   * - 0
     - bit 0: phase; bits 7:1 reserved
   * - 1
     - kind: 0x01 requester Write, 0x02 requester Write with immediate,
       0x81 responder Write with immediate
   * - 2
     - status (below)
   * - 3-5
     - QPN of the local QP
   * - 6-7
     - SQ index of the WQE (requester), 0 (responder)
   * - 8-15
     - work request ID (requester), 0 (responder)
   * - 16-19
     - byte length
   * - 20-23
     - immediate data (responder Write with immediate), zero in requester CQEs
   * - 24-31
     - reserved

.. list-table:: CQE status
   :header-rows: 1

   * - code
     - meaning
   * - 0x00
     - success: the data reached the responder's memory
   * - 0x01
     - retry limit exceeded
   * - 0x02
     - resource retry limit exceeded
   * - 0x03
     - remote access error
   * - 0x04
     - remote operation error (placement failed)
   * - 0x05
     - malformed WQE
   * - 0x06
     - local read error (WQE or payload read)
   * - 0x07
     - local write error
   * - 0x08
     - flushed: the QP was in error before this WQE completed
   * - 0x09
     - CQ overflow

QP context
----------

Software writes a QP's context as one 512-bit row of table 0x00 to every unit
at once (unit 15), then moves the QP to ready. Word 0 is bits 31:0 of the row.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 23:0
     - destination QPN at the peer
   * - 0
     - 25:24
     - MTU: 0 1,024, 1 2,048, 2 4,096 bytes
   * - 0
     - 28
     - per-packet timer enable
   * - 0
     - 29
     - request an ack on every packet
   * - 1
     - 15:0
     - peer index
   * - 1
     - 20:16
     - path profile
   * - 1
     - 27:24
     - congestion profile
   * - 1
     - 31:28
     - retry limit
   * - 2-3
     -
     - SQ base address
   * - 4
     - 3:0
     - log2 of the SQ ring size
   * - 4
     - 31:16
     - requester CQ
   * - 5
     - 15:0
     - responder CQ
   * - 5
     - 31:16
     - WriteIMM record ring base in the record pool
   * - 6
     - 4:0
     - maximum MPR in blocks (1 to 16)
   * - 6
     - 11:8
     - log2 of the WriteIMM record ring size
   * - 6
     - 31:16
     - DRR quantum in units of 64 bytes, 0 for one MTU
   * - 7-8
     -
     - base of the remote access window (responder)
   * - 9
     -
     - length of the remote access window
   * - 10
     -
     - rkey of the remote access window
   * - 11
     - 15:0
     - per-packet timeout in ticks
   * - 11
     - 31:16
     - ACK timeout in ticks
   * - 12
     - 7:0
     - resource retry limit
   * - 12
     - 31:16
     - initial window in KB, 0 for the congestion profile's
   * - 13
     - 23:0
     - starting PSN of the requester (transmit) direction
   * - 14
     - 23:0
     - starting PSN of the responder (receive) direction
   * - 15
     -
     - reserved, 0

Software writes both starting PSNs before it moves the QP to ready, and any
value in the 24-bit PSN space is allowed. The controller keeps them and sends
them with the QP state event of the move to ready (``tx_psn`` and ``rx_psn``
of ``qp_state_evt_t``), from which every unit loads its PSN state. A QP whose
context has not been written since reset starts at PSN 0 in both directions.
A context can be written only while the QP is in reset. A ``TblQpc`` write to
a QP in ready or error, on unit 0, on any of units 1 to 10 or broadcast, is
refused with the ``TBL_STATUS`` error bit set and no request to any unit, so
every unit keeps the context the QP was made ready with until its next reset.
A write to a QP in reset is taken by the work engine only when the reset's
flush of the QP has read the old WQEs at the old SQ base and chosen the old
requester CQ for their CQEs, so the write can keep busy set for as long as
that flush runs, and doorbells and QP commands wait meanwhile. The
QP-flushed event can still follow the end of the write.
Each unit keeps the fields it uses; a read of table 0x00 from one unit
returns that unit's fields and zeros elsewhere.

Packets and SACKs of an earlier connection on the same QP number can still be
in the fabric after a reset. A QP number is therefore reused only under this
rule: both sides are reset and made ready again with matching starting PSNs
(the requester's transmit PSN equal to the peer's receive PSN), and each new
starting PSN lies at least 2^23 away from the old next PSN of its direction,
unless the fabric's packet lifetime has passed since the old connection's
last packet. Under the rule, a SACK of the old connection acknowledges PSNs
beyond the new next PSN, and the requester drops it whole and counts it
(tracker drop row 0x80001, bits 63:32). A requester reset alone while its peer keeps
the old connection sends PSNs that the peer takes for duplicates; their SACKs
are dropped the same way, so the requester's QP ends by its retry limit and
never completes a Write.

Frames of the old connection can also still leave the block after the QP has
been reset and made ready again, because neither move waits for them. Data
packets and retransmits committed before the QP entered error wait in the
payload fetch unit and the framer only for their payload reads, and SACKs and
NACKs already queued for the framer wait only for their plane. The block sets
no limit on how long this lasts. A data packet leaves once the host has
answered the payload reads issued for it and its plane has taken it. Every
frame is built with the header context the framer holds when the frame's
lookup slot comes, which can be a context written between the reset and the
ready. These frames carry PSNs of the old connection. The 2^23 distance of
the rule above keeps them outside the peer's new window, and the packet
lifetime of the rule counts from the last of them.

Timer defaults
~~~~~~~~~~~~~~

The SACK coalescing count and timeout reset to the values below, and
software gives every QP the context's timer defaults of its build unless it
has a reason to differ (``LUG_QPC_PKT_TIMEOUT_DEFAULT`` and
``LUG_QPC_ACK_TIMEOUT_DEFAULT`` in ``sw/lug_regs.h``, with the suffix ``_2P``
when ``CONST_PLANES`` reads 2). The throughput and lossy-goodput targets are
measured at these settings. The ticks below are those of the reset tick of
425 cycles (1 us). A tick of another length needs the same times, so the
testbench, whose tick is 64 cycles, writes 107 and 186 ticks in the large
build and 186 and 319 in the small build.

.. list-table:: Coalescing and timer defaults
   :header-rows: 1
   :widths: 30 22 24 24

   * - Setting
     - Field
     - Large build (four planes)
     - Small build (two planes)
   * - SACK count
     - ``sack_pkt_thresh``
     - 16 packets
     - 16 packets
   * - SACK timeout *S*
     - ``sack_timeout``
     - 3,000 cycles (7.06 us)
     - 6,000 cycles (14.1 us)
   * - ACK timeout *A*
     - context word 11, bits 31:16
     - 16 ticks (16 us)
     - 28 ticks (28 us)
   * - per-packet timeout *P*, timer enabled
     - context word 11, bits 15:0, and word 0, bit 28
     - 28 ticks (28 us)
     - 48 ticks (48 us)

The values follow three rules. *D* = 2 us is the budget for one way through
the fabric, the framer's queue and the peer's receive path, and *R* = 2 *D*
is a round trip. *G* is the gap between two packets of one QP when 64 QPs
share the build's planes at 4,096 bytes, 5.4 us on four planes and 10.8 us
on two.

1. *S* lies between 6.3 us and 8 us on four planes, and between 12.6 us and
   16 us on two. At the lower bound or above, SACKs stay within 3% of the
   wire at every payload with 64 QPs each way. The bound doubles on two
   planes because the same SACK rate takes twice the share of half the
   wire. Below the upper bound, the time in which such a QP receives its
   16-packet count at 256 bytes, the timeout and not the count sets the SACK
   rate at that load.
2. *A* > *S* + *G* + *D*. A busy QP without loss then sees progress before
   its ACK timer expires (7.06 + 5.4 + 2 = 14.5 us on four planes,
   14.1 + 10.8 + 2 = 26.9 us on two).
3. *P* > *A* + *S* + *R* (16 + 7.06 + 4 = 27.1 us on four planes,
   28 + 14.1 + 4 = 46.1 us on two). A QP that went quiet after its last SACK
   was lost is recovered by the ACK timer and its probe, whose SACKs arrive
   before any per-packet timer of a delivered packet expires.

While blocks stay pending, every fourth SACK of a QP reports the next block
of its run in rotation, so the bits of a lost SACK are reported again within
64 SACKs of the QP (four per block of a 16-block run), and within 16 SACKs
when no block is pending. A reliability probe is answered with one SACK for
every block of the run that holds received PSNs above the cumulative ack,
sent back to back, so after one probe no delivered PSN is left unreported by
a single lost SACK. Because the rotation turn still applies, a full run of 16
blocks may take up to 22 such SACKs.

Registers
---------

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
     - QPN of QP index 0. The QPN of index i is (``qpn_base`` + i) modulo 2^24.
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
     - 3000 (large build), 6000 (small build)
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
     - 16
     - 64-byte units of plane backlog above the least loaded plane (Header
       builder and framer, Plane backlog)
   * - 0x0124
     - ``GLB_HOP_LIMIT``
     - 7:0
     - ``hop_limit``
     - 64
     - hops

The settings take effect in the cycle after the write and are not
synchronized with traffic in flight. Software changes the DSCP codepoints and
the QPN base only while the affected traffic is stopped. ``tx_enable`` and
``rx_enable`` are only stored and read back, and gate no traffic.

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
~~~~~~~~~~~~

Software reaches every unit's tables through one 512-bit staging row. To write
a row it fills ``TBL_DATA`` 0 to 15 and ``TBL_INDEX``, then writes ``TBL_CMD``
with go, write, the unit and the table. To read, it writes ``TBL_INDEX`` and a
command without the write bit, waits until ``TBL_STATUS`` busy is clear, and
reads the row from the staging words.

The write response to ``TBL_CMD`` returns as soon as the command has started,
and busy stays set until the command is done. While busy,
a write to ``TBL_CMD``, ``TBL_INDEX`` or a staging word is refused with SLVERR
and leaves the error bit unchanged, because the staging words are the write
row on the bus and the destination of the read row. The error bit is cleared when a command starts and records an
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
     - served inside the controller (see `Controller tables`_)
   * - 11 to 14
     - refused at once with error set and no request

A broadcast write is meant for ``TblQpc``, whose row every unit keeps part of,
but any table can be broadcast. Units that do not know the table answer with
``err``, which sets the error bit.

A ``TblQpc`` write on unit 0 to 10 or 15 whose row is below ``NumQp`` first
reads the QP's state, which keeps busy set for two cycles or more. If the QP
is not in reset, the command ends there with the error bit set, and no unit
receives a request and the starting PSNs are not written. Otherwise it
proceeds as above.

Controller tables
^^^^^^^^^^^^^^^^^

The controller serves ``TblQpc`` rows 0 to ``NumQp`` - 1 and ``TblStats`` row 0
on unit 0. Any other table or row on unit 0 completes at once with the error
bit set. A ``TblQpc`` write, on unit 0 or broadcast on unit 15, stores words 13
and 14 of the row unless it is refused, and a read on unit 0 returns them with
every other bit zero. A ``TblQpc`` access on unit 0 keeps busy set for at
least three cycles (write) or two (read). A ``TblStats`` read on unit 0
returns the row below, and a write loads the four counters from staging words
0 to 3, so software can clear them by writing zeros. Every counter saturates at 0xFFFFFFFF. A count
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

Tracker statistics
^^^^^^^^^^^^^^^^^^

The tracker (unit 6) serves ``TblStats`` rows 0 to NumQp-1 (per-QP counters),
0x80000 (unit totals) and 0x80001 (drops). The first two are laid out in the
tracker's chapter. The drop row holds 32-bit counters that wrap, and a write
to any statistics row answers with ``err``. Every SACK and NACK the receive
parser hands over is taken, so a drop is always a decision about the header's
content, never a full queue.

.. list-table:: TblStats row 0x80001 of unit 6
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Counter
   * - 31:0
     - SACKs for a QP that is not ready or is closed
   * - 63:32
     - SACKs whose cumulative ack or placed-through PSN is past the next PSN
   * - 95:64
     - NACKs dropped at lookup
   * - 127:96
     - NACKs dropped at apply
   * - 159:128
     - headers with no QP or another opcode
   * - 191:160
     - retransmit packet-done events lost
   * - 223:192
     - cycles a header waited at the tracker's input
   * - 255:224
     - idle-QP releases not sent because their queue was full
   * - 511:256
     - zero

Ordering
~~~~~~~~

The controller serializes software's writes. A write that acts downstream is
answered only after the action has been accepted: a doorbell when the work
engine takes it, a QP command when every unit has taken its state event (and
the error event has been queued), a table command when it has started.
Doorbells and QP commands also wait until any busy table command has been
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
       a doorbell for a QP that is not live (no ready command since reset or
       the last reset command). A QP in error is still live. Its flush
       completes the WQEs up to the producer index that the flush reads, and
       a WQE posted after that read gets no CQE.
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
   * - context write and QP command for one QP
     - The state check of the write sees every QP command answered before
       the ``TBL_CMD`` write, and a later QP command waits for the write to
       finish. A write before the move to ready therefore reaches every unit
       ahead of the state event, and one after it is refused. An error request
       moves only a ready QP to error, so it cannot change the outcome.
   * - second table command while one is busy
     - SLVERR
   * - event queue full
     - the event that wins arbitration is dropped, overflow set and counted,
       unless the queue is popped in the same cycle, when it waits one cycle

Event queue
~~~~~~~~~~~

The queue holds 64 events. Its sources are the controller's own events and the
two units on ``evt_i`` (work engine, path manager), each behind a two-entry
queue with a registered ready, and served round robin, one per cycle. A
source is never held back by a full queue, because events are dropped instead
and the overflow bit is set. Reading ``EVT_DATA`` removes the oldest event.
``irq_o`` is high while the queue is not empty and ``EVT_IRQ_ENABLE`` is set.
It follows the count combinationally from registers.

A QP error event (code 1) carries the QP in its index and the cause in info
bits 4:0 (``LUG_ERR_*`` in ``sw/lug_regs.h``).

.. list-table:: QP error codes
   :header-rows: 1
   :widths: 12 88

   * - Code
     - Cause
   * - 0
     - none, a software command to error
   * - 1
     - retry limit exceeded
   * - 2
     - resource (RNR) retry limit exceeded
   * - 3
     - remote access error
   * - 4
     - remote operation error
   * - 5
     - malformed WQE
   * - 6
     - WQE read error
   * - 7
     - payload read error
   * - 8
     - placement error
   * - 9
     - CQ overflow

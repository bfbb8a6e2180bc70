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
     - 32 KB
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
whose release is synchronized inside the block, so the block leaves reset two
cycles after ``rst_ni`` rises. Timestamps in frames and registers count
``clk_i`` cycles in 32 bits and wrap.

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
plane stays low. Every data frame is held whole in its plane's egress buffer
before its first beat is offered, so once ``tx_plane_tvalid_o`` rises for a
frame the frame continues with no idle beat while ``tx_plane_tready_i`` is
high.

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
   * - 6-7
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
     - bitmask base PSN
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
     - ECN-marked data packets since the last SACK
   * - 2-3
     - data packets since the last SACK
   * - 4-7
     - received payload bytes, cumulative, modulo 2^32
   * - 8-9
     - reflected entropy value of the newest data packet
   * - 10
     - backpressure level, 0 for none
   * - 11
     - reserved
   * - 12-15
     - reflected transmit timestamp of the newest data packet
   * - 16-19
     - service time: cycles the responder held that packet before this SACK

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
     - immediate data (Write with immediate)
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
   * - 13-15
     -
     - reserved, 0

Every QP starts at PSN 0 in both directions when it becomes ready. Each unit
keeps the fields it uses; a read of table 0x00 from one unit returns that
unit's fields and zeros elsewhere.

Registers
---------

The register map, the indirect table access and the tables each unit serves
are given in the control interface chapter and in each unit's chapter, and
the software header ``sw/lug_regs.h`` carries the same offsets.

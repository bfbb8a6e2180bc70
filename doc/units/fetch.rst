Payload fetch
=============

The payload fetch unit (``lug_fetch``) reads each packet's payload from host
memory into the payload buffer and passes every transmit command on to the
framer in commit order. The payload buffer belongs to this unit. The
framer reads it through a read port and learns which lines have arrived from
the fill reports.

Raw AXI beats are stored by address. The scheduler gives every packet a
position in the buffer ring (``line``, ``lap``, ``lines``), where ``lines``
counts the ``DpBytes``-aligned host lines that the payload's address range
touches. Host line *k* of a packet lands in buffer line
(``line`` + *k*) mod ``PbufLines``, so the framer, not the fetch unit, moves the
payload to its place in the frame.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``lug_fetch_issue``
     - command queue, split into page-bounded bursts, read tag allocation,
       read address register, skid buffer to the framer
   * - ``lug_fetch_rdata``
     - read data skid, next buffer line per tag, read errors
   * - ``lug_fetch_pbuf``
     - two buffer banks with write queues, fill reports, read port
   * - ``lug_fetch``
     - configuration bus, statistics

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
     - transmit commands from the path manager, ``tx_cmd_t``
   * - ``fr_cmd_valid_o``, ``fr_cmd_ready_i``, ``fr_cmd_o``
     - out
     - every command, unchanged and in order, to the framer
   * - ``buf_rd_valid_i``, ``buf_rd_line_i``, ``buf_rd_free_i``
     - in
     - framer read of one line, ``free`` when the read is the line's last
   * - ``buf_rd_data_o``
     - out
     - the line, ``BufRdLatency`` (2) cycles after the read
   * - ``buf_fill_valid_o``, ``buf_fill_line_o``
     - out
     - per bank, the line written into the bank in the cycle before, from
       registers
   * - ``err_valid_o``, ``err_ready_i``, ``err_o``
     - out
     - ``ErrPayloadRead`` requests for the control interface
   * - ``m_axi_ar*``, ``m_axi_r*``
     - master
     - host read channels, ``DpW`` data, ``HostIdW`` ID
   * - ``cfg_req_*``, ``cfg_rsp_*``
     - slave
     - configuration bus
   * - ``qp_evt_*``
     - in
     - QP state events, taken at once (the unit keeps no per-QP state)

``now_i`` and ``glb_i`` are not used.

Read issue
----------

A command of kind ``CmdData`` or ``CmdRtx`` is read from the host unless it is
resident, has ``no_path`` set or has no lines. Its line range starts at the
payload address rounded down to a line and is split where it crosses a 4 KB
page. Each piece becomes one INCR burst of full ``DpW`` beats (``arsize``
log2(``DpBytes``), ``arcache`` 4'b0011, ``arprot`` 3'b000) with its own read
tag as the AXI ID. A packet needs at most two bursts.

Bursts are paced to the read data channel: after a burst of *n* beats the
next one is issued no earlier than *n* cycles later, so the unit never asks
for more than one beat per cycle. A host with a fixed latency then returns
the bursts in the order they were issued. Without the pacing, bursts issued
faster than the data channel returns them queue in the host, which may serve
the waiting IDs in any order, and the framer, which takes packets in commit
order, waits for the oldest one while the lines of later packets fill the
ring. At 256 bytes with the memory model at 510 cycles this stall took the
plane rate from about 0.99 down to 0.93 (see the budgets in the design
chapter). The pacing adds no latency at the target loads, because the data
channel runs at 0.9 beats per cycle there. When commands still went to the
framer only with their last burst, a paced 4 KB command reached the framer up
to 33 cycles later, the path manager chose planes on a backlog that missed
it, the framer waited for a full plane egress in 22% of cycles and
``top_throughput_4096`` fell to 0.85.

The length of the next burst and whether it is the command's last are kept
in registers. They are computed from the command as it is taken and again
after each burst, which then starts on a page boundary, so the address step
is an increment of the page number. The command moves on to the framer in
the cycle it is taken, ahead of its bursts, so the framer's plane backlog
counts it while the pacing below holds its reads. The framer waits for the
lines in any case. Markers
(``CmdErr``, ``CmdRelease``) pass through in order like the others. A command
with ``no_path`` set leaves the pipeline at the framer without a frame, so
the unit reads nothing for it. Its lines are freed by the framer.

Tags come from a free vector of ``ReadTags`` bits (256 large, 128 small)
through a lowest-set-bit pick. A tag is freed by the ``rlast`` beat of its
burst. Because the framer waits for lines rather than for the fetch unit, its
command queue holds ``ReadTags`` commands, and the number of reads in flight is
bounded by the tags and by the scheduler's line credits. The back-to-back test
at 256 bytes reached 146 bursts in flight (``make test TESTS=txdp_b2b_256``).
The random test with the memory at 510 cycles (1.2 microseconds) reached 71
(``make test TESTS=txdp_random_s2``), where the testbench's own command gaps
and plane backpressure set the rate.

Read data
---------

Read data enters through a skid buffer, so ``rready`` comes from a register.
The beat's ID selects the tag's next buffer line from a flop array, which is
read, used and incremented in the same cycle, so back-to-back beats of one
burst need no forwarding. Beats of different IDs may interleave in any order.

A burst with a non-OKAY response on any beat reports one ``ErrPayloadRead``
request for its QP when its last beat is taken. The QP comes from a small RAM
written at tag allocation. The lines are written and marked present all the
same, so the framer sends the packet and the pipeline never stalls. The error
queue holds four requests. Every last beat, failing or not, waits while the
queue and the request in flight could not take one more, so the per-tag error
flag stays out of the write handshake. The queue fills only while the control
interface holds ``err_ready_i`` low.

Payload buffer
--------------

The buffer holds 64 KB in both builds, ``PbufLines`` lines of ``DpW`` bits
(512 large, 1,024 small), in two single-port banks interleaved on line bit 0.
A framer read owns its bank for the cycle. A write goes to the queue of its
bank (two entries) and retires in the next cycle that leaves the bank free,
so the buffer sustains a read and a write per cycle whenever reads step
through consecutive lines. Read data comes from the
bank in the cycle after the read and is registered once more.

A write that retires into bank *b* in cycle *t* is reported on
``buf_fill_valid_o[b]`` and ``buf_fill_line_o[b]`` in cycle *t* + 1. The
framer keeps the presence of every line from these reports and may read the
line in that cycle, so the bank read follows the write by two cycles. The
unit keeps its own presence bits in simulation only, for the checks below.

A line is held from the commit that allocates it until the framer reads it,
which takes the host latency plus the line's place in its bursts. At 4,096
bytes a small-build packet takes 65 lines, so the scheduler waits until that
many are free and holds about 32 lines idle on average. With 512 lines of
64 bytes, ``top_throughput_4096_small`` (``make test``) measured 0.964 and
0.962 with the commit stage waiting for line credits in 95% of its slots and
a mean of 475 lines held. The small build therefore has the same 64 KB as the large one.

Between two uses of a line the sequence is fixed: the framer's freeing read
returns the line credit in the same cycle as it reads the bank, and the line
is written again only after the scheduler has allocated it anew and a new
host read has completed. Nothing in the buffer guards a write that arrives
earlier.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 22 22 22 34

   * - RAM
     - Large
     - Small
     - Use per packet, mapping
   * - buffer banks (2)
     - 256 x 1024 each
     - 512 x 512 each
     - one write and one read per line, ``lug_ram_sp`` on four 256x256
       macros per bank
   * - tag QP
     - 256 x 12
     - 128 x 8
     - one write per burst and one read per failed burst, flops
   * - tag next line
     - 256 x 9
     - 128 x 10
     - flop array, read and written per beat

Per-QP state
------------

The unit keeps no per-QP state, so it has no read-modify-write hazard on a QP.
The only read-modify-write is the next line of a tag, which is held in flops
and updated in the cycle it is read.

Configuration tables
--------------------

A request is taken when the unit is idle and answered in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Table
     - Behaviour
   * - ``TblQpc``
     - writes are accepted and change nothing, and reads return zero. An
       index of ``NumQp`` or more answers ``err``.
   * - ``TblStats``
     - row 0 below, any other row answers ``err``
   * - others
     - ``err``

.. list-table:: ``TblStats`` row 0
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Counter since reset
   * - 63:0
     - commands passed to the framer, markers and commands with ``no_path``
       included
   * - 127:64
     - read bursts issued
   * - 191:128
     - read beats taken
   * - 255:192
     - bursts that ended with an error response

The counters count each event one cycle after it happens.

Assertions
----------

The modules assert:

* the held payload of ``m_axi_ar*``, ``fr_cmd_*`` and ``err_*``,
* a released tag was in use and is not allocated in the same cycle,
* the read ID fits the tag range,
* the error queue always takes the request it was reserved for,
* a freeing read finds its line present, no line is set and cleared in one
  cycle, and no write lands on a present line,
* every fill report follows its bank write by one cycle,
* every burst is cut at the page end, is not empty, and the last burst takes
  the rest of the command's lines,
* no burst is issued before the pacing count of the one before has run out,
* ``lines`` of every data command equals the lines its address range touches.

Verification
------------

The fetch unit is tested together with the framer by ``dv/unit/framer``
(see the framer chapter), against the shared AXI memory model with latency up
to 510 cycles, jitter, interleaved and out-of-order read data, channel
backpressure and injected SLVERR responses, with a reset in mid-traffic.
Every data frame's payload is compared byte for byte with host memory, and the
error requests, line credit returns and the statistics row are checked.

Known limits
------------

* The memory model marks every beat of a failing burst, so an error on an
  early beat only is not exercised. Such an error is still reported, because
  the flag is kept per tag until ``rlast``.
* ``make synth SYNTH_TOPS=lug_fetch`` gives 6 ps of slack at 2.35 ns on
  the large build, on a statistics counter (10 ps before the pacing). Synthesis trades spare time for
  area, so this figure stays close to zero and says little about the margin.
  On the RTL before the pacing, with the period of the constraints set to 1.8 ns in a copy of the
  repository, the same target still met timing with 48 ps of slack.
* The pacing keeps the read data in order only while the host's latency is
  the same for every read. With jitter the host may still return bursts out
  of order, and the framer's wait on the oldest packet comes back in
  proportion.
* The unit must be reset together with the host interconnect, as AXI
  requires. Read data that arrived after a reset for a read issued before it
  would be written to an arbitrary line.

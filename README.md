# Lugano-RDMA

Lugano-RDMA is a multipath reliable RDMA transport engine for the integrated
NIC of an AI accelerator, written in SystemVerilog for ASAP7 at 425 MHz. It
carries Write and Write with immediate over four 100 Gb/s fabric planes (two
in the small build), sprays every packet over up to 64 paths per QP, and
recovers losses with SACKs, NACKs, trimmed-packet handling and timers. The
wire format extends RoCEv2 (Ethernet, IPv6, UDP 4791, BTH, RETH, ImmDt,
ICRC) with the project's own headers in the manufacturer-specific opcode
range; no interoperability with any other transport is claimed.

```
            AXI4-Lite            descriptor AXI4 (256 bit)
                |                        |
           +---------+  doorbells  +-----------+
           |  ctrl   |------------>|   work    |<------------------+
           +---------+             +-----------+                   |
          config bus |   has-work |   ^ committed     placed-through|
                     v            v   |                            |
 +--------+ gates +---------+ cmds +---------+   +---------+  +-----------+
 |   cc   |------>|  sched  |----->|  path   |-->|  fetch  |->|  framer   |--> tx planes
 +--------+       +---------+      +---------+   +---------+  +-----------+
      ^ acks        ^ retransmits, edge  |  copies     | host AXI4 (read)  ^ control frames
      |             |                    v             |                   |
      +--------- tracker <-- SACK, NACK --+         host AXI4 (write)       |
                    ^                                  ^                   |
 rx planes --> rx --+--> deliver (placement) ----------+--> feedback ------+
                 +--> feedback (probes), path (endpoint replies)
```

| build | planes | datapath | QPs | bitmap blocks | in-flight entries |
|---|---|---|---|---|---|
| large (default) | 4 | 1024 bit | 4,096 | 512 | 4,096 |
| small (`LUG_BUILD_SMALL`) | 2 | 512 bit | 256 | 128 | 1,024 |

## Features

All eleven units of the architecture are in `rtl/` and `lug_top` connects
them in both builds: control interface, work and completion engine, transmit
scheduler, payload fetch, header builder and framer, path manager,
reliability tracker, congestion controller, receive parser, delivery layer,
and feedback and endpoint engine. Each unit has its own testbench.

Loss recovery: a SACK reports the lowest block with unreported arrivals at or
above the cumulative ack's block, or rotates over the QP's blocks; the
requester applies a bitmask at any block of the window, treats an expired
per-packet timer as a loss anywhere in the window, and repairs every hole of a
QP on its own. SACKs are coalesced by count, bytes and a timeout, and sent at
once only on a duplicate, a probe or an MPR change. A timeout SACK comes one
timeout after the first change that no SACK has reported, whatever SACKs came
between. A probe is answered with
one SACK for every block that holds received PSNs. A retransmit is framed
from the payload buffer only when the owner tag of its first line (QP and
PSN) still matches and that line was allocated within the last half of the
buffer, and one whose in-flight entry was freed is dropped at
commit. Each QP context holds a starting PSN per direction, and the
controller refuses a context write to a QP that is not in reset. The
responder reports a backpressure level from its fill, which the requester's window
follows. The work engine and the tracker run each per-message operation at
one per cycle.

Path steering: every packet carries its path index in METH, and a SACK
reflects the entropy value and path of the latest ECN-marked arrival, so the
path manager raises only that path's score and sends a path to SKIP only
above the QP's mean score, keeping a set number of good paths per plane.
Every fourth SACK of a QP reports the next block in rotation, so the bits of
a lost SACK come again within a stated bound. The requester drops and counts
a SACK that acknowledges PSNs it has not sent (an earlier connection's),
counts resource NACKs once per backoff round, keeps QPs in backoff or with
their paths closed out of its retransmit queue, and returns an offer the
scheduler declines to the queue's tail. Placed-through moves are coalesced
per QP while the work engine is held, so held CQE writes never stop the
tracker. The fetch unit paces host reads to the read data channel. The timer
defaults follow one rule (interface chapter, Timer defaults), and the
throughput and lossy tests run at them.

At top level, two instances run back to back through a fabric model with
per-path delay, drop, trim, ECN marking and plane failure, over AXI memory
models, against a transaction-level reference model and scoreboard, and every
dumped frame is checked with scapy's RoCE layer, ICRC included, and for the
DSCP codepoint of its class. These top-level tests pass, among others: one
Write end to end on each build, random Write and WriteIMM traffic at all three
MTUs (both builds) and from a random start state, backpressure on every AXI
channel, resets of both instances and of each alone in mid-traffic, a trimmed
retransmission, placement, access and local errors each with its own CQE
status, a plane blackhole with failover, each plane down in turn, the
NACK-to-retransmit latency, MPR shrink, grant and 1,024, resource NACKs with
their backoff and retry limit, a dead peer, holes above the cumulative ack's
block and lost SACKs, windows across PSN 2^24 and QPs reused with a new
starting PSN, ECN, delay and pacing in the congestion law, path blackholes
and port status races, endpoint operations, the event queue, statistics
against the scoreboard, two long stress runs, a random run of Writes and
WriteIMMs under every fabric fault, a plane flap and a short responder pool
at once on both builds, an earlier connection's SACKs after a reset of one
side or injected after a reset of both, a refused burst of 64 packets, CQE
writes held for 50,000 cycles, retransmit offers beside QPs held in backoff
or with every path closed, ECN marks on two paths, on every path and uniform
trims, a lost SACK's bits reported again, the plane rate at all three
payload sizes over 40,000 cycles and at 256 bytes across a fabric delay of
1,500 cycles each way, and lossy goodput on five seeds, both at
the timer defaults. Others cover a QP reset at once after its error, reused
after an error under a congested transmit path and looped through error and
early reset, SACKs after a responder QP's reset, context writes refused for a
ready QP, RTT after the idle MPR shrink, a plane whose link falls under a
stalled MAC, placed-through PSNs past 2^15 moves, the acknowledged-packet
counters of a long SACK walk, arrivals needing many blocks at once, the
256-byte rate with write responses at 100 and 510 cycles and with 48 and 24
QPs, the first report of every PSN within the coalescing timeout at full load
at each build's timer defaults with no timer expiry, and coalescing timeouts
raced by count and duplicate SACKs. The tracker and the path manager also have independent
testbenches written from the specification. Every missing or failing item is
in [doc/known_issues.rst](doc/known_issues.rst).

## Documents

- `doc/design.rst`: units, flows, credits and budgets.
- `doc/interface.rst`: ports, wire format, host memory formats, QP context
  and registers (`sw/lug_regs.h` is the C header for software).
- `doc/protocol.rst`: the delivery protocol.
- `doc/units/`: one chapter per unit.
- `doc/test_plan.rst`, `doc/design_review.rst`, `doc/known_issues.rst`,
  `doc/implementation.rst`, `doc/protocol_models.rst`.

## Running

```
make lint      # Verilator -Wall and slang on both builds
make test      # every unit and top-level test in the simulator
make perf      # the throughput tests on two more seeds each, dv/top/perf.txt (outside CI)
make elab      # synthesis lint of both builds: no latch, loop, undriven or multiply driven net
make mutants   # the 32 deliberate test bugs of dv/mutants/mutants.tsv, each against its test
make formal    # the SymbiYosys proofs
make coverage  # line, branch and plan cover-point coverage in Verilator on the chosen test lines
make model     # the Murphi models of the delivery protocol and the pipeline, with rumur from Debian's packages (outside CI)
make synth     # synthesis of every unit and of lug_top at the slow corner (outside CI)
make pnr       # layout and equivalence of each unit of the small build; PNR_UNITS=all for all eleven (outside CI)
make gatesim   # one unit or top-level test on a synthesized netlist, from X (outside CI)
```

`.ci/run` installs what it needs and runs `make lint`, `make test`,
`make elab`, `make mutants`, `make formal` and `make coverage`. The tools that run each step,
their versions and their command lines are in [tools/README.rst](tools/README.rst).

## Measured results

Figures below come from the make target named beside each. The throughput
tests print a slot account of each direction beside them, and `make perf`
runs them on two more seeds.

| figure | target | measured | make target (test) |
|---|---|---|---|
| aggregate plane busy, 64 QPs each way spraying 64 entropy values over every plane, 4,096-byte payloads, 32 KB posted per QP, 40,000 cycles, reads of both AXI4 masters answered after 510 cycles and writes after 20 | 0.97, control frames at most 3% | 0.9993 (a to b), 0.9992 (b to a), control 1.7% and 1.8% | `make test` (`top_throughput_4096`) |
| same, 1,024-byte payloads | 0.97, control at most 3% | 0.997, 0.997, control 2.4% | `make test` (`top_throughput_1024`) |
| same, 256-byte payloads, 32 messages posted per QP | 0.97, control at most 3% | 0.9882, 0.9916, control 2.6% | `make test` (`top_throughput_256`) |
| same at 256 bytes, write responses of the descriptor master at 510 cycles; of both masters at 100; of both at 510 | 0.97, control at most 3% | 0.9882, 0.9904 and 0.9906 in the worse direction, control 2.6% | `make test` (`top_throughput_256_desc_write_510`, `_write_100`, `_write_510`) |
| small build, 4,096, 1,024 and 256 bytes, as above | 0.97, control at most 3% | 0.999, 0.997, 0.990 in the worse direction, control 1.7%, 2.4%, 2.7% | `make test` (`top_throughput_4096_small`, `_1024_small`, `_256_small`) |
| NACK at the receive port to retransmit first beat, plane idle, one packet filling the MTU | at most 64 cycles | 53 at 1,024, 2,048 and 4,096 bytes on the large build, 52 on the small build | `make test` (`top_nack_latency`, `_2048`, `_4096`, `top_nack_latency_small`, `_small_2048`, `_small_4096`) |
| goodput with 1% drop, 5% trim and reordering over 64 paths, against lossless, at the timer defaults | at least 0.90 | 0.977 to 0.998 on five seeds, 80,000 cycles measured after 34,000 of settling | `make test` (`top_lossy`, `top_lossy_2` to `_5`) |
| first SACK report of each PSN after its arrival, 32 QP pairs at full load, each build's timer defaults, no loss | at most the coalescing timeout plus 850 cycles (protocol chapter, SACKs; interface chapter, Timer defaults), no timer expiry | 3,206 cycles at a 3,000-cycle timeout (large), 6,202 at 6,000 (small), no timer expiry or retransmission | `make test` (`top_sack_latency_large`, `_large_2` to `_large_4`, `top_sack_latency`, `_2`) |
| surviving planes' busy fraction after one plane blackholes | at least 0.90 within 2,000 cycles | 1.000, 1.000, 1.000 | `make test` (`top_plane_failover`) |
| worst synthesis slack at 2.35 ns, slow corner, large build | 0 ps or more | +1 to +70 ps in the eleven units, +53 ps in `lug_top`, on cf8b277 (implementation chapter, Release run) | `make synth` |
| layout of each unit whole, small build: every net routed, no router DRC violation, setup and hold slack at WC and BC, routed netlist equivalent | met, clean | all eleven units pass every check (`lug_deliver` on cf8b277, `lug_feedback`, `lug_tracker` and `lug_path` on 3ff8fa8, `lug_cc` on 922b3e2, `lug_framer` on 4dee99d, `lug_work` and `lug_sched` on 5568f70, the others on 283ce0d, each the unit's present RTL): setup at WC +108.9 to +460 ps, hold +3.9 ps or more, each routed netlist equivalent | `make pnr` |
| RTL line and branch coverage | 90% each, every plan cover point | 99.1% of lines, 97.3% of branches, 64 of 64 plan cover points | `make coverage` |
| synthesized small `lug_top`, both instances, from X | one top-level test passes, control outputs known from reset | `top_smoke` passes on the netlist of cf8b277 (915,583 cells, +6 ps) | `make gatesim` |

The version register reads 1.0. The throughput, latency, goodput and
coverage figures come from a clean-clone run of CI on 0fc02fa, whose RTL is
this release's. Every figure of the table meets its target. The design
rules of the layouts are checked by the router's own checker only. This
and every other open item are in the known-issues list, which holds no
known data corruption or hang.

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

At top level, two instances run back to back through a fabric model with
per-path delay, drop, trim, ECN marking and plane failure, over AXI memory
models, against a transaction-level reference model and scoreboard, and every
dumped frame is checked with scapy's RoCE layer, ICRC included. These
top-level tests pass: one Write end to end on each build, random Write and
WriteIMM traffic on several QPs at all three MTUs (both builds) and from a
random start state, backpressure on every AXI channel, reset in mid-traffic,
a trimmed retransmission, a placement error, a plane blackhole with failover,
the NACK-to-retransmit latency, an MPR shrink and an MPR of 1,024, a lost
last SACK, a dead peer, stalled responder completions, every path of one
plane denied, retransmits racing late SACKs under sustained traffic, every
retransmit attempt up to a retry limit of 7, each plane down in turn, an MPR
grant, a remote access error and each local error with its own CQE status,
and the plane rate at 4,096- and 1,024-byte payloads. The tracker and the path manager also
have independent testbenches written from the specification. The throughput
target at 256 bytes and the lossy-goodput target are not met. Every
missing or failing item is in [doc/known_issues.rst](doc/known_issues.rst).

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
make elab      # synthesis lint of both builds: no latch, loop, undriven or multiply driven net
make mutants   # the 30 deliberate test bugs of dv/mutants/mutants.tsv, each against its test
make formal    # the SymbiYosys proofs
make coverage  # line, branch and cover-point coverage in Verilator (outside CI)
make model     # the Murphi models of the delivery protocol and the pipeline (outside CI)
make synth     # synthesis of every unit and of lug_top at the slow corner (outside CI)
make pnr       # layout of one unit (outside CI)
make gatesim   # one unit test on a synthesized netlist, from X (outside CI)
```

`.ci/run` installs what it needs and runs `make lint`, `make test`,
`make elab`, `make mutants` and `make formal`. The tools that run each step,
their versions and their command lines are in [tools/README.rst](tools/README.rst).

## Measured results

Figures below come from the make target named beside each.

| figure | target | measured | make target (test) |
|---|---|---|---|
| aggregate plane busy, 64 QPs each way, one path per plane, 4,096-byte payloads | 0.97 | 0.989 (a to b), 0.996 (b to a) | `make test` (`top_throughput_4096`) |
| same, 1,024-byte payloads | 0.97 | 0.992, 0.991 | `make test` (`top_throughput_1024`) |
| same, 256-byte payloads | 0.97 | 0.465, 0.472 | `make test` (`top_throughput_256`) |
| NACK at the receive port to retransmit first beat, plane idle | at most 64 cycles | 64 cycles | `make test` (`top_nack_latency`) |
| goodput with 1% drop, 5% trim and reordering, against lossless | at least 0.90 | 0.862 (seed 8) | `make test` (`top_lossy`) |
| surviving planes' busy fraction after one plane blackholes | at least 0.90 within 2,000 cycles | 1.000, 1.000, 1.000 | `make test` (`top_plane_failover`) |
| worst synthesis slack at 2.35 ns, slow corner, large build | 0 ps or more | +2 to +87 ps in the eleven units, +11 ps for `lug_top` as a whole | `make synth` |
| layout of `lug_cc` (small build): setup slack at WC and BC, routing, equivalence | met, clean | +145 ps and +680 ps, 0 DRC, equivalent | `make pnr` |
| RTL line and branch coverage over every test | 90% each, every plan cover point | 97.9% of lines, 96.3% of branches, 48 of 52 plan cover points | `make coverage` |

The throughput target at 256 bytes, the lossy-goodput target and the
coverage target are missed; the reasons and every other open item are in the known-issues
list.

Known issues
============

This list holds every test that fails, every target that is missed, every
feature not yet built and every weakness that is known, one line and a reason
each. A test marked ``known_issue`` in its ``tests.txt`` runs in ``make test``
but does not fail it.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state and reason
   * - throughput within 3% of the plane rate, 4,096, 1,024 and 256 bytes
     - missed. With one path per plane the aggregate busy fraction is 0.670
       and 0.648 at 4,096 bytes, 0.909 and 0.941 at 1,024 bytes and 0.266 and
       0.474 at 256 bytes, a to b and b to a (``top_throughput_*``, marked
       known issue). With eight paths per QP, 1,024 bytes measured about 0.60
       and 0.44. Traced so far: the framer waits for egress room about 60% of
       the time while the planes are half busy, because one full plane blocks
       the rest; every QP's path rotation starts at 0, so QPs served in turn
       fill one plane at a time; the plane is chosen about 550 cycles before
       the frame reaches its egress, so the egress-full report comes too
       late; and the reset value of the egress high mark equals the whole
       egress queue, so plane skipping never triggers.
   * - NACK to retransmit within 64 cycles
     - met: 64 cycles (``top_nack_latency``), with no margin.
   * - goodput at 90% of lossless with 1% drop, 5% trim, reordering
     - missed: 0.864 on the listed seed (``top_lossy``, marked known issue),
       and 0.766 to 0.974 on other seeds. Every QP pauses about 700 cycles
       when a retransmitted packet's payload is no longer resident and must
       be read from host memory again: payload lines are reused after about
       570 cycles, so a retransmit found by timer is never resident, and its
       host read holds every later packet behind it in the in-order framer.
   * - surviving planes at 90% within 2,000 cycles of a plane failure
     - met: 1.000, 0.996 and 0.982 on the surviving planes
       (``top_plane_failover``).
   * - 425 MHz at the ASAP7 slow corner
     - ten units meet the clock in the synthesis estimate (``make synth``), ``lug_deliver`` misses it by 135 ps on a port-to-port path from ``glb_i`` to ``hdr_ready_o``, and ``lug_top`` as a whole has not been synthesized since its memories were fixed. The figures predate the last integration fixes in the framer, tracker and delivery layer. Only ``lug_cc`` of the small build has been laid out.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state and reason
   * - ``top_throughput_4096``, ``top_throughput_1024``, ``top_throughput_256``
     - fail: the throughput target is missed (above).
   * - ``top_random_init``
     - fails: from a random two-state start the reset synchronizer's output
       can start low and never make a falling edge, so flops hold random
       values until the first clock edge, where silicon resets on the level.
       The harness should raise reset before dropping it; not yet changed.
   * - ``sched_cfg_wait_small``
     - fails: a configuration request waits longer than 64 cycles behind a
       retransmit short of line credits (weaknesses below).
   * - ``top_lossy``
     - fails: the goodput target is missed (above).
   * - ``top_rtx_pin_race``
     - not written yet; the case is covered by a unit test only.

Sign-off targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state and reason
   * - ``make coverage``
     - not met and not in CI: the script runs every test in Verilator with coverage, but no complete figure has been measured yet.
   * - ``make formal``
     - runs outside CI for now (about 4 minutes on two cores); the proofs and their results are in the formal chapter.
   * - ``make mutants``
     - in CI: 28 rows killed and 2 waived, each with its reason in the table. Row m18 is killed only by a test that holds the time input still.
   * - ``make model``
     - fails: the Murphi model of the delivery protocol's messages is in ``model/``, but the runner script and the model of the tracker and scheduler pipeline are not written, so the target cannot run. The protocol rules that the models were to check are in the delivery protocol chapter, without a model-checking result.
   * - ``make pnr``
     - passes for ``lug_cc`` of the small build (setup +145 ps at WC, +680 ps at BC, hold +48 ps and +7 ps, 0 router DRC violations, equivalent). No other unit has been laid out.
   * - gate-level run of the synthesized netlist from X
     - not built: no netlist simulation target exists yet.
   * - equivalence of every routed netlist
     - only the routed ``lug_cc`` (small build) has been checked, because only
       that unit has been laid out.

Weaknesses
----------

- The tracker's and path manager's testbenches, like every unit testbench,
  were written by the unit's designer; no independent testbench of those two
  units exists yet, although the requirements ask for one each.
- ``lug_tracker_exec.sv``, ``lug_tracker_engine.sv``, ``lug_cc.sv``,
  ``lug_sched.sv`` and ``lug_path.sv`` are past the guide of about 600 lines.
- Synthesis warns that a few array reads can pass the end of a
  non-power-of-two array (``lug_fifo`` of depth 3 and 6, the receive parser's
  ICRC window, the delivery layer's block stash, the tracker wheel's link
  flags). The indices cannot reach those values by construction, but the
  netlist may differ from simulation there.
- A retransmit taken just before its packet is acknowledged can read a
  message that completion has already freed, so a non-resident retransmit may
  read host memory at a stale address. The duplicate that results is dropped
  by the responder.
- A retransmit whose payload lines were allocated 4,096 laps of the payload
  ring ago (256 MB of later traffic) could be judged resident wrongly.
- The scheduler holds every operation behind a retransmit that waits for line
  credits or pin room, including configuration requests, so a configuration
  answer can take longer than the 64 cycles the bus promises
  (``sched_cfg_wait_small``, marked known issue).
- The path manager takes 6 to 8 cycles per command against the 3 cycles of
  the NACK-to-retransmit budget.
- The feedback engine always reports backpressure level 0, because no unit
  reports receive-side fill to it.
- The delivery layer takes at most one header every two cycles, so bursts of
  packets under about 200 bytes on every plane overflow its dispatch queue;
  the overflow is dropped and counted, and recovered by timeout.
- The presence query between framer and fetch unit is registered, which
  lowers the datapath load of back-to-back 256-byte frames in the unit test
  to 0.655 (``txdp_b2b_256``).
- ``feedback_saturate`` holds the time input still to reach the CC_STATE
  count limit, which a free-running timestamp never allows.
- PSN wrap at 2^24 is tested in the tracker and delivery layer testbenches
  and in the reference model, but not at top level, where PSNs start at 0 and
  16.7 million packets would be needed.

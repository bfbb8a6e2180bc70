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
   * - throughput within 3% of the plane rate at 4,096 and 1,024 bytes
     - met: aggregate busy fraction 0.989 a to b and 0.996 b to a at 4,096
       bytes, and 0.992 and 0.991 at 1,024 bytes, with one path per plane
       (``top_throughput_4096``, ``top_throughput_1024``).
   * - throughput within 3% of the plane rate at 256 bytes
     - missed after two attempts: 0.465 a to b and 0.472 b to a
       (``top_throughput_256``, marked known issue); the best figure, 0.536
       and 0.509, was measured before the receive parser's SACK queue was
       deepened. The limit is the work
       engine's message-list pipeline, which does one operation every two
       cycles shared by linking, finished-message reports, placed-through
       updates and completion steps. A single-packet message needs at least
       three of these, so the engine finishes at most about 0.17 messages per
       cycle where 0.30 is needed, and the scheduler's commit stage waits for
       it in 79% of cycles. The framer, path manager, fetch unit and receiver
       were measured with room to spare.
   * - NACK to retransmit within 64 cycles
     - met: 64 cycles (``top_nack_latency``), with no margin.
   * - goodput at 90% of lossless with 1% drop, 5% trim, reordering
     - missed: 0.862 on the listed seed (``top_lossy``, marked known issue);
       other seeds gave 0.970, 0.979, 0.877 and 0.888 (seeds 1 to 4). A SACK's
       bitmap covers only the block that holds the cumulative ack, so while a
       drop holds the cumulative ack no later packet can be acknowledged, and
       holes last about 5,000 cycles. The tracker now holds a per-packet
       expiry past that block instead of retransmitting it, which cut the
       retransmits in the lossy window from about 236 to about 65, but the
       goodput depends on how many holes are open at the window's edges. SACKs
       that also report the newest arrival's block, or an earlier loss
       decision at the cumulative ack, would close the gap; neither is built.
   * - surviving planes at 90% within 2,000 cycles of a plane failure
     - met: 1.000, 1.000 and 1.000 on the surviving planes (``top_plane_failover``).
   * - 425 MHz at the ASAP7 slow corner
     - met in the synthesis estimate (``make synth``, large build): every unit
       meets the clock with 2 to 87 ps to spare (``lug_fetch`` 2,
       ``lug_sched`` 3, ``lug_path`` 5 ps), and ``lug_top`` as a whole meets
       it. These thin margins must be checked again after layout; only
       ``lug_cc`` of the small build has been laid out.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state and reason
   * - ``top_throughput_256``
     - fails: see the throughput target above. The tracker also falls behind
       the SACKs of four planes at this size and holds its input for up to
       123 cycles, so the receive parser's 32-entry SACK queue fills and SACKs
       are dropped, which leaves messages waiting for an ACK timeout.
   * - ``top_lossy``
     - fails: the goodput target is missed (above).
   * - ``path_ind_reply_not_live``
     - fails: a probe reply that arrives while its QP is between QpReset and
       QpReady is ignored, so the path stays ASSUMED_BAD; the path manager
       chapter sets no such condition. Design or chapter to be fixed.
   * - ``path_ind_peer_acked_total``
     - fails on one seed: the path manager's count of port status replies
       with the current sequence (totals word 14) reads one below the
       independent model; the cause is not traced.
   * - ``top_resource_retry``
     - fails: the stimulus (placement at the responder slowed to 4,000 cycles,
       one resource retry allowed) never exhausts the responder's block pool,
       so no resource NACK is seen and the test checks nothing of the design
       yet. The small build's 1,024 in-flight entries may keep one peer from
       spreading over enough blocks; a better stimulus is needed.

Sign-off targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state and reason
   * - ``make coverage``
     - not met and not in CI. ``make coverage`` (35 minutes on three
       jobs) measured 97.9% of RTL lines and 96.3% of branches, over 90% in
       every unit but the control interface's branches (86.2%), 40 of 44
       design cover points and 48 of the 52 test plan cover points, so the
       target fails. Not reached by any test: a resource NACK and its CQE
       status, PSN wrap (top-level PSNs start at 0), the large build's third
       plane down, the in-flight and block credit counters at zero, an event
       from every source in one queue, and a configuration access that takes
       a framer slot. The run also reported the work engine's exclusion of a
       default arm as moved by an edit above it; the exclusion has been moved
       to its line since, without a new run. The run takes about half an
       hour, which CI's time budget does not hold yet.
   * - ``make formal``
     - in CI: 16 proof tasks pass (about 5 minutes on two cores); the
       proofs and their results are in the formal chapter. The scheduler's
       turn-queue copies are assumed current in the commit-stage proof and
       checked only in simulation.
   * - ``make mutants``
     - in CI: 28 rows killed and 2 waived, each with its reason in the
       table. Row m18 is killed only by a test that holds the time input
       still.
   * - ``make model``
     - passes outside CI: both Murphi models, a one-block run of the
       pipeline model and nine deliberate mutations (1,817,005 and 839,787
       states, 159 s and 155 s with two threads; protocol models chapter).
       The delivery model has one path, not two, and its tracker ports are
       served in a fixed order where the design serves them round robin.
   * - ``make pnr``
     - passes for ``lug_cc`` of the small build (setup +145 ps at WC, +680 ps
       at BC, hold +48 ps and +7 ps, 0 router DRC violations, equivalent). No
       other unit has been laid out.
   * - gate-level run of the synthesized netlist from X
     - ``make gatesim`` (outside CI) passes ``cc_random_small`` on the
       synthesized and on the routed ``lug_cc`` of the small build, and
       ``cc_random`` and ``cc_law`` on the synthesized large ``lug_cc``. No
       other unit and no top-level test has been run on a netlist.
   * - equivalence of every routed netlist
     - only the routed ``lug_cc`` (small build) has been checked, because only
       that unit has been laid out.

Weaknesses
----------

- The tracker and the path manager each have an independent testbench
  written from the specification (``dv/unit/tracker_ind``,
  ``dv/unit/path_ind``). Where the ports do not show the unit's internal
  timing their models accept a range, and each README lists those bounds
  and what is left out (PSN wrap, stale SACKs of a reused QP, races between
  path reports and commands in flight).
- Open questions from the independent tracker testbench, not yet answered
  by the chapter: how late an ACK expiry may be sent as a probe after
  progress (seen 340 cycles late), whether a trimmed NACK may still
  retransmit a PSN that a SACK has reported received before the walk frees
  it, how many retransmit offers may be built ahead of the output port, and
  the tracker's SACK rate (about one SACK or NACK every 12 cycles with 16
  QPs, where the chapter sets none).
- The tracker repairs a second loss of a QP only after the one below it,
  which lengthens holes under loss.
- The scheduler's per-QP statistics read returns counts as of the QP's last
  written-back operation; a context write does not change an operation
  already admitted and costs the commit stage one slot.
- The framer's plane balancing takes the least loaded up plane as its floor,
  so a plane that is up but that no QP can use holds the floor at zero and
  turns balancing off. Control frames are not counted in the backlog. With
  a mark of 64 one 256-byte run stopped sending from one side; it did not
  recur with the reset mark of 16.
- The delivery layer takes at most one header every two cycles, so bursts of
  packets under about 200 bytes on every plane overflow the receive
  parser's dispatch queue; the overflow is dropped and counted, and
  recovered by timeout. ``deliver_mpr_dynamic`` fails on seed 2 (not its
  listed seed) for one such drop.
- ``lug_tracker_exec.sv``, ``lug_tracker_engine.sv``, ``lug_cc.sv``,
  ``lug_sched.sv`` and ``lug_path.sv`` are past the guide of about 600 lines.
- Synthesis warns that a few array reads can pass the end of a
  non-power-of-two array (the receive parser's ICRC window, the delivery
  layer's block stash, the tracker wheel's link flags). The indices cannot reach those values by construction, but the
  netlist may differ from simulation there.
- A retransmit taken just before its packet is acknowledged can read a
  message that completion has already freed, so a non-resident retransmit may
  read host memory at a stale address. The duplicate that results is dropped
  by the responder.
- A retransmit whose payload lines were allocated 4,096 laps of the payload
  ring ago (256 MB of later traffic) could be judged resident wrongly.
- The path manager takes 4 to 5 cycles per command (``path_latency``)
  against the 3 cycles of the NACK-to-retransmit budget, and takes one
  command every two cycles (``path_latency_budget`` fails).
- The feedback engine always reports backpressure level 0, because no unit
  reports receive-side fill to it.
- ``top_throughput_4096`` is within about two percent of its target from
  seed to seed, because the 512-line payload ring barely covers the host
  read latency at 4,096 bytes, and the scheduler has fewer than 40 free lines
  for most of the traffic. It fails at its listed seed (0.968).
- ``feedback_saturate`` holds the time input still to reach the CC_STATE
  count limit, which a free-running timestamp never allows.
- PSN wrap at 2^24 is tested in the tracker and delivery layer testbenches
  and in the reference model, but not at top level, where PSNs start at 0 and
  16.7 million packets would be needed.
- ``top_rtx_pin_race`` sees the race only from outside, through duplicates
  at the responder, and its sustained-goodput floor is half the figure of
  ``top_random_writes`` rather than a number from the requirements.
- The error code of a QP in error travels from the scheduler to the tracker
  in fields that an error marker does not otherwise use (the gate
  operation's head message and the command's WriteIMM number), not in
  fields of its own.
- ``lug_cc`` was the only unit seen raising a configuration ready in reset;
  it is fixed, but only the testbenches moved onto the shared configuration
  driver check that rule.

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
     - met with 64 QPs each way whose profiles spray 64 entropy values over
       every plane, host memory at 510 cycles and the reset SACK timeout:
       aggregate busy fraction 0.980 a to b and 0.974 b to a at 4,096 bytes,
       control frames 1.7% of the wire (``top_throughput_4096``), and 0.983
       and 0.982 at 1,024 bytes, control 1.7% and 1.6%
       (``top_throughput_1024``). No internal drop was counted. The margin at
       4,096 bytes is under one percent; it varies with the seed because the
       512-line payload ring barely covers the host read latency.
   * - throughput within 3% of the plane rate at 256 bytes
     - missed in one direction after the rebuild of the per-message
       pipelines: ``top_throughput_256`` measures 0.988 a to b and 0.938 b
       to a, with control frames at 2.5% and no internal drop. The work
       engine now finishes 0.39 messages per cycle in its unit test
       (``work_rate_cycle``) and the tracker frees 1.6 entries per cycle
       (``tracker_rate``), so neither is the limit any more. With the reset
       SACK timeout of 3,000 cycles a message takes longer than that to
       complete, so the test posts 32 messages per QP; with 8 it measured
       0.439, and with 64 it measured 0.927 and 0.930. What holds the b to a
       direction at 0.938 is not traced. Listed after two attempts.
   * - NACK to retransmit within 64 cycles
     - met: 63 cycles (``top_nack_latency``). The path manager takes 4 to 5
       cycles of the 3 in the plan's split, and the other stages make up for
       it.
   * - goodput at 90% of lossless with 1% drop, 5% trim, reordering
     - met on five seeds with a 40,000-cycle measurement window: 0.966,
       0.952, 0.952, 0.960 and 0.956 (``top_lossy``, ``top_lossy_2`` to
       ``_5``; worst 0.952, seeds 81 and 82). These tests write a SACK timeout
       of 512 cycles, where the throughput tests keep the reset value of
       3,000; with 3,000 cycles and the lossy test's per-packet timer of
       4,096 cycles an earlier build measured 0.567, because delivered
       packets time out before their SACK. One setting for both targets has
       not been measured.
   * - surviving planes at 90% within 2,000 cycles of a plane failure
     - met: 1.000, 1.000 and 1.000 on the surviving planes (``top_plane_failover``).
   * - 425 MHz at the ASAP7 slow corner
     - met in the synthesis estimate (``make synth``, large build): every unit
       and ``lug_top`` meet the clock, several with only a few picoseconds
       (implementation chapter). Synthesis spends spare time on area, so the
       figures stay close to zero; they must be checked after layout, and
       only ``lug_cc`` of the small build has been laid out.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state and reason
   * - ``top_throughput_256``
     - fails: see the throughput target above.
   * - ``top_ecn_paths``, ``top_ecn_paths_ack_all``
     - fail: with every frame on two of eight paths marked, those paths keep
       about 0.94 of the others' share where the path chapter's scoring gives
       about 0.65. A run with a debug print saw only 103 ECN path events over
       the test, spread over all eight paths, so the path events that the
       tracker and congestion controller send name the path of the
       acknowledgment's newest freed PSN rather than the marked paths. Not
       fixed.
   * - ``top_resource_retry_overlap``
     - fails: two retransmits come 2,082 and 2,102 cycles after their resource
       NACK, past twice the backoff of 1,024. Not traced. The work engine now
       queues flush requests and overlaps up to eight flushes, so the 64
       flushes no longer hold the tracker or delay the error CQEs of the QPs
       behind them, and every other check of the test passes.
   * - ``top_last_report_lost``
     - fails by the delivery protocol's rules: when the one SACK that reports
       a PSN is lost and no other SACK follows, the per-packet timer resends
       the delivered PSN (four PSNs here). The delivery model shows the same
       trace (protocol models chapter).
   * - ``path_latency_budget``
     - fails: the path manager takes 4 to 5 cycles per command against the 3
       of the plan's NACK-to-retransmit split, and one command every two
       cycles.

Sign-off targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state and reason
   * - ``make coverage``
     - not met and not in CI, and not rerun since this landing's changes. The
       last run measured 97.9% of RTL lines and 96.3% of branches, the
       control interface's branches at 86.2%, 40 of 44 design cover points
       and 48 of the 52 test plan cover points. New top-level tests since
       then reach a resource NACK and its CQE status, PSN wrap at top level
       and an event from every source, but no coverage run has confirmed it.
   * - ``make formal``
     - in CI; the tracker allocator proof now takes two frees per cycle. The
       scheduler's turn-queue copies are assumed current in the commit-stage
       proof and checked only in simulation. No new proof was added for the
       reliability path (entries and blocks never freed twice, payload lines
       never reused while pinned, completion in PSN order).
   * - ``make mutants``
     - in CI: 29 rows killed and one waived (m06, with its reason in the
       table). Rows m21, m25 and m26 left the table because the rebuilds of
       the work engine and the tracker removed their lines, and m31 to m33
       were drawn in their place. Row m18 is killed only by a test that
       holds the time input still; with time running a SACK timeout always
       comes before the CC_STATE counts saturate.
   * - ``make model``
     - passes outside CI (protocol models chapter): the delivery model in two
       configurations (1,484,683 states without the MPR shrink, 444,639 with
       it and without fabric faults), the pipeline model, and the deliberate
       mutations. The delivery model has one path, not two.
   * - ``make pnr``
     - passes for ``lug_cc`` of the small build (setup +145 ps at WC, +680 ps
       at BC, hold +48 ps and +7 ps, 0 router DRC violations, equivalent),
       measured before this landing. No other unit has been laid out.
   * - gate-level run of the synthesized netlist from X
     - ``make gatesim`` (outside CI) passes ``top_smoke`` on the synthesized
       small ``lug_top``, with every handshake output and ``irq_o`` known
       from the power-up reset on, on the RTL before this landing's unit
       changes; it has not been rerun since. ``lug_cc`` passes its unit tests
       on its synthesized and routed netlists.
   * - equivalence of every routed netlist
     - only the routed ``lug_cc`` (small build) has been checked, because only
       that unit has been laid out.

Weaknesses
----------

- The tracker and the path manager each have an independent testbench
  written from the specification (``dv/unit/tracker_ind``,
  ``dv/unit/path_ind``). Where the ports do not show the unit's internal
  timing their models accept a range, and each README lists those bounds
  and what is left out.
- Open questions from the independent tracker testbench, not yet answered
  by the chapter: how late an ACK expiry may be sent as a probe after
  progress (seen 340 cycles late), whether a trimmed NACK may still
  retransmit a PSN that a SACK has reported received before the walk frees
  it, and how many retransmit offers may be built ahead of the output port.
- A SACK's bits reach the requester again only by rotation over the run,
  which runs only while no block is pending, or when the cumulative ack
  passes the block. With steady arrivals into later blocks the bits of a
  lost SACK can stay unreported until the per-packet timers resend
  delivered packets; no bound is stated (protocol models chapter).
- SACKs that free two entries each are taken at about 0.34 per cycle, and
  entry credits return one per cycle, so a burst of frees reaches the
  scheduler late (394 cycles in ``tracker_rate``). The tracker's edge queue
  still waits on the scheduler's admission slots.
- The placed-through hold counts retransmits between commit and framing per
  QP. A packet-done event left over from a QP's previous connection makes
  the count negative, so the first retransmit after reuse is not held, and
  the 16-entry packet-done queue counts and drops events if the work engine
  stops taking placed-through events.
- The scheduler reads an in-flight entry's state a cycle ahead of the
  commit, so an entry freed in the last two cycles before a retransmit's
  commit is not seen there; the placed-through hold covers that retransmit
  until it is framed.
- A retransmit whose paths are all closed waits on the tracker's offer and is
  taken again every 8 scheduler slots, looping through the path manager;
  another QP keeps 80% to 93% of its rate meanwhile.
- The backpressure levels of the delivery layer use thresholds chosen
  without a workload, and level 1 may throttle requesters when many QPs hold
  blocks.
- The scheduler's per-QP statistics read returns counts as of the QP's last
  written-back operation; a context write costs the commit stage one slot.
- The framer's plane balancing takes the least loaded up plane as its floor,
  so a plane that is up but that no QP can use turns balancing off. Control
  frames are not counted in the backlog.
- The delivery layer takes at most one header every two cycles.
- Synthesis lint (``make elab``) still warns in the small build that some
  array reads can pass the end of their array: the receive parser's buffer
  reads (``lug_rx``) and the tracker wheel's link flags. The indices cannot
  reach those values by construction, but the netlist may differ from
  simulation there.
- The work engine's unit tests miss two faults planted in copies: the
  completion side taking a flush start while a walk of its QP is due, and a
  CQ context write not seen by a job right behind it. ``msg_done`` reports
  of one QP must arrive in list order, which no assertion checks.
- The scheduler's commit stage (about 800 lines of logic) is past the guide
  of about 600 lines.
- The scoreboard allows gaps in a responder's SACK sequence once any local
  link has gone down in the test, because frames queued for a plane are
  drained when its link drops; a SACK lost inside the design for another
  reason is then not caught by that check.
- The statistics check compares byte counters with 9,000 bytes of slack and
  does not compare timeout and SACK counters; drops by reason are checked
  only in ``top_endpoint_ops``.
- The port status tests rely on the per-packet timer: without it, frames
  lost before the peer learns of a failure take one ACK timeout each, and
  the peer nearly stops for more than 100,000 cycles. A port status update is
  sometimes repeated once after its reply has arrived.
- ``top_rtx_pin_race`` and ``top_rtx_sack_race`` see their races only from
  outside; ``top_plane_fail_commit`` shows that its case was reached only
  through the path manager's count of commands without a path.
- The error code of a QP in error travels from the scheduler to the tracker
  in fields that an error marker does not otherwise use (the gate
  operation's head message and the command's WriteIMM number), not in
  fields of its own.

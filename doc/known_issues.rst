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
     - met on the seeds of ``make test`` over 40,000 cycles after 10,000 of
       warm-up, with 64 QPs each way whose profiles spray 64 entropy values
       over every plane, host memory at 510 cycles, the timer defaults
       (interface chapter, Timer defaults) and 32 KB posted per QP.
       ``top_throughput_4096`` (seed 12) measures 0.9993 a to b and 0.9992 b
       to a, control frames 1.7% and 1.8%, and ``top_throughput_1024`` (seed
       13) measures 0.997 each way, control 2.4%, in a clean-clone run of CI
       on this release's RTL (0fc02fa). Neither counted an
       internal drop, and the probe found under 0.1% of commit slots empty,
       so neither the has-work gate nor the window gate limits the rate.
       With two 4 KB messages posted per QP, 1,024 bytes measured 0.945 each
       way, because 8 KB per QP covers only about 4,400 cycles of the wire,
       which a message's own transmission and its completion take up. Of the
       seeds of ``make perf``, seeds 23 and 33 at 1,024 bytes measure 0.998
       and 0.997 in the worse direction, control 2.3%, and seeds 22 and 32 at
       4,096 bytes 0.999 each, control 1.7%, all passing on the RTL before
       this release's changes (``make perf``, not repeated on it).
   * - throughput within 3% of the plane rate at 4,096 bytes, small build
     - met: ``top_throughput_4096_small`` (seed 25, ``make test``) measures
       0.9992 a to b and 0.9993 b to a, control 1.6% and 1.7%, with the
       payload buffer at 64 KB. The payload fetch chapter (Payload buffer)
       gives the account at 32 KB, where the line credits limited it.
   * - end check of the throughput tests
     - the test ends without requiring every message complete, so a message
       that stalls with every PSN sent would pass it. The end check failure
       on PSN 0x00000F at 4,096 bytes over 40,000 cycles came from the test's
       end before it waited for the open messages. On that build seed 12 ended
       at cycle 67,304 with 9 data frames still in the fabric, PSN 0x00000E
       of QP 24 b to a sent at cycle 62,738, 0x000010 at 67,288 and 0x00000F
       not yet, which the scoreboard allows across planes. With the wait the
       same seed ends at cycle 87,143 with every frame received and passes.
       The earlier failure on two requester CQEs of QP 30 ended the same way
       and was not rerun.
   * - throughput within 3% of the plane rate at 256 bytes
     - met with the reads paced: ``top_throughput_256`` (seed 14, ``make
       test``) measures 0.9882 a to b and 0.9916 b to a over 40,000 cycles,
       control frames 2.6% each way, no internal drop, in the clean-clone
       run of CI on this release's RTL. The RTL before the delivery layer's
       forwarding of placed-through writes gave 0.9919 a to b on the same
       seed. In that direction the share of a's commit slots that carry data
       fell from 0.5821 to 0.5794, the slots lost to a full command queue
       rose from 0.0374 to 0.0524 and to the done queue from 0.1048 to
       0.1130, and each plane's egress ran empty in 0.2% to 0.3% of cycles
       against none before. Why the command queue filled more often was not
       traced further. With 48 QPs each way, where a QP's
       16-packet count comes in less than one coalescing timeout,
       ``top_throughput_256_qps48`` measures 0.9930 and 0.9927, control 2.2%,
       and the small build's ``top_throughput_256_qps24_small`` 0.9925 and
       0.9930, control 2.2%. With write responses of the descriptor master
       at 510 cycles ``top_throughput_256_desc_write_510`` measures 0.9882 a
       to b, and ``_write_510`` 0.9906 in the worse direction, against
       0.9815 and 0.9869 on the RTL before the forwarding and 0.9905 for the
       first on the release before that; those moves were not
       traced. Seeds 24 and 34 (``make perf``, on
       the RTL before this release's changes) measured 0.992 and 0.991 in
       the worse direction, control 2.6%, and passed. Before the pacing it measured
       0.936 and 0.931. The cause was the host
       returning reads out of order: the fetch unit issued bursts faster
       than the read data channel returns them, the memory model picks among
       the waiting IDs in any order, and the framer, which takes packets in
       commit order, waited for the oldest packet's data in 11% to 12% of
       cycles while the ring filled with later packets, so the commit stage
       waited for line credits. A one-cycle shift of the work engine's QP
       events changed which reads came due together, which is why it moved
       the figure by three points. The account is in the design document's
       budgets. With 1,500 cycles of fabric delay each way and 64 messages
       posted per QP, ``top_throughput_256_long_rtt`` (seed 166, ``make
       test``) measures 0.9860 a to b and 0.9913 b to a, control 2.7% and
       2.6%. That delay lies past the one-way budget of the timer defaults,
       so while the QPs start the ACK timers send 70 probes and 31
       retransmissions of delivered PSNs (30 and 26 on an earlier release's
       RTL, whose timer wheel fired a restarted ACK timer late; that this
       explains the difference is reasoned, not traced).
   * - NACK to retransmit within 64 cycles
     - met at every MTU with one packet filling it: 53 cycles on the large
       build and 52 on the small build (``top_nack_latency`` and its
       five variants, ``make test``). The path manager takes 4 to 5
       cycles of the 3 in the plan's split, and the other stages make up for
       it.
   * - goodput at 90% of lossless with 1% drop, 5% trim, reordering
     - met at the timer defaults (interface chapter, Timer defaults), which
       both traffic tests use: 0.998, 0.998, 0.977, 0.998 and 0.981
       (``top_lossy``, ``top_lossy_2`` to ``_5``, seeds 8 and 81 to 84,
       ``make test``, clean-clone run of CI on this release's RTL), each window of
       80,000 cycles starting 34,000 cycles after its phase begins, with no
       retransmission in the lossless window. The RTL before the delivery
       layer's forwarding gave 0.978 for the fifth, an earlier release's RTL
       1.001, 0.967, 0.984, 0.992 and 1.000 on the same seeds, and
       earlier RTL 0.969, 0.914, 0.948, 1.014 and 0.964. The figures move by
       up to 5 points both ways between RTL versions.
       The bytes held behind holes at the two ends of each window were not
       printed, so the edge effect below was not measured for these runs.
       The worst seed (82) is 7.7 points above the target.
       The goodput counts the bytes below the cumulative acks, and a drop
       holds its QP's cumulative ack for the per-packet timeout, a SACK
       interval and a round trip (about 16,600 cycles), so a window that
       starts early opens with almost no bytes held behind holes and closes
       with the steady amount. With the old 5,000 cycles of settling and
       40,000 measured the five seeds gave 0.824 to 0.893, and with 34,000
       cycles of settling and 40,000 measured 0.923, 0.881, 0.983, 0.973
       and 0.946: the bytes held at the two ends of a window still differ by
       a few tens of KB, about 8% of a 40,000-cycle count, so the window was
       made 80,000 cycles. Through all these runs the planes from a to b
       stayed busy (0.9996 to 1.0000 in the slot account of seed 8) and no
       commit slot found every QP held. Shorter timers broke the timer rule:
       with a 12 us ACK timeout and a 23 us per-packet timeout
       ``top_throughput_4096`` sent 44 probes and 16 retransmissions without
       loss.
   * - surviving planes at 90% within 2,000 cycles of a plane failure
     - met: 1.000, 1.000 and 1.000 on the surviving planes (``top_plane_failover``).
   * - 425 MHz at the ASAP7 slow corner
     - met in the synthesis estimate of the large build (``make synth``) for
       every unit and ``lug_top`` on this release's RTL (cf8b277):
       ``lug_feedback`` by 1 ps, ``lug_path`` 5, ``lug_fetch`` 6,
       ``lug_deliver`` 10, ``lug_ctrl`` 22, ``lug_rx`` 23, ``lug_sched``
       28, ``lug_cc`` 39, ``lug_work`` 47, ``lug_tracker`` 50,
       ``lug_framer`` 70 and ``lug_top`` 53. Synthesis spends spare time on
       area, so these figures stay close to zero, and ``lug_feedback``'s
       1 ps is within the 4 to 35 ps by which the estimate moved between
       nearly identical netlists of that unit. The small build's
       ``lug_top``, synthesized for the gate-level run, meets by 6 ps. The
       flat netlists' figures move with changes in units their worst paths
       do not cross (135, 12, 67, 53, 115, 70 and 53 ps for the large
       ``lug_top`` on its last seven RTL versions, and 46, 60, 3, 48 and 6
       ps for the small one on its last five), because synthesis restructures the
       deepest cones differently each time (implementation chapter,
       Synthesis). It missed
       by 19 ps on a path from the time counter of ``lug_ctrl`` through the
       service time subtraction of ``lug_path``, until ``lug_path``
       registered the time at its port (implementation chapter, Synthesis).
       After layout of the small build, setup at WC is met by 140 ps
       (``lug_rx``) to 460 ps (``lug_ctrl``) in every unit (``make pnr``).

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - state and reason
   * - ``top_last_report_lost``
     - fails by the delivery protocol's rules, now at the timer defaults:
       when the SACKs that report the last PSNs of a Write are lost, the ACK
       timer expires first and its probe's SACK completes the Write, so no
       per-packet timer resends a delivered PSN (15 did with the per-packet
       timer shorter than the ACK timer). The ACK timeout itself still
       retransmits the oldest unacknowledged PSN, which had reached the
       responder (1 PSN, ``top_last_report_lost``). The copy is not placed
       again.
   * - ``top_hole_in_ack_block``, ``top_sack_drop_above_hole``
     - fail: the per-packet timers resend PSNs that had reached the
       responder (6 and 1), which these tests forbid. No data is lost or
       duplicated. The tests set the per-packet timeout to 48 ticks (3,072
       cycles), below their ACK timeout of 64 ticks, so rule 3 of the timer
       defaults (interface chapter, Timer defaults) does not hold and the
       protocol gives no such bound. The timer is armed at commit. In these
       runs a PSN then waits up to 1,540 cycles for the wire behind the
       payload buffer and spends 200 to 700 cycles in the fabric each way. A
       PSN that arrives after the snapshot of the last count-triggered SACK
       of the transfer is reported by the coalescing timeout one
       ``sack_timeout`` later. Together these exceed 3,072 cycles, and
       whether a seed passes depends on their phases.
   * - ``path_latency_budget``
     - fails: the path manager takes 4 to 5 cycles per command against the 3
       of the plan's NACK-to-retransmit split, and one command every two
       cycles. A command waits up to one cycle for an issue slot, spends
       one cycle in each of stages 0 to 3 and is offered in stage 4. The
       meta row must be read before the profile row, and the pick made
       before its entropy value is read. The path from stage 2 to stage 3
       is the unit's worst in synthesis (15 ps), so those stages cannot be
       merged at 2.35 ns. A copy that let an empty pipeline issue in any
       cycle still took 4 cycles per command.

Sign-off targets
----------------

The rows of this section give runs on this release's RTL (cf8b277, the last
commit that changes RTL). A clean-clone run of CI with an empty HOME on
0fc02fa passed ``make lint``, ``make test`` (544 passed, the four
``known_issue`` lines failing as listed above), ``make elab``, ``make
mutants``, ``make formal`` and ``make coverage``. The commits after it
change documents and move one test's dispatch in the top-level testbench,
after which ``top_smoke``, ``top_sack_dup_race`` and the four
``top_snap_race`` lines were run again and pass. Row m30 of the mutant
table left it because its line is gone, and row m37, drawn in its place,
is killed by ``path_random``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state and reason
   * - ``make coverage``
     - met, in CI. The selection (``COVERAGE_TESTS``: the unit lines of the
       design's units and 28 top-level lines) gives 99.1% of lines, 97.3% of
       branches, the control interface's branches at 99.2% and all 64 plan
       cover points, from 323 runs that all passed, in 18.9 minutes on 8
       jobs (113.1 processor-minutes) of the clean-clone run of CI on
       0fc02fa. The long stress, throughput and lossy lines, ``top_random_init``
       and the independent testbenches are not in the selection (test plan,
       Test selection and measured figures).
   * - ``make formal``
     - in CI, 23 tasks, all pass. The reliability path has proofs of the delivery layer's
       bitmap block pool (never handed out twice, no leak; unbounded, at 2
       blocks with a 4-block window and 4 blocks with a 2-block window), the
       scheduler's payload owner tags (unbounded) and pin rule (bounded at
       depth 12, the induction step did not finish), the work engine's row
       buffer (unbounded) and completion order of one QP (bounded at depth 9,
       with no flush, free, drop or reused message number). The tracker's
       entries and blocks stay under its allocator proof. The scheduler's
       turn-queue copies are assumed current in the commit-stage proof and
       checked only in simulation.
   * - ``make mutants``
     - in CI: 30 rows killed and two waived (m06 and m16, each with its
       reason in the table), in the clean-clone run of CI on 0fc02fa. Row
       m16 became equivalent when the feedback engine's timer list replaced
       its timeout queue: every operation that writes the dirty flag now
       assigns it, so the default the row changes is never stored. Rows m35 and m36 are the
       two faults the work engine's unit tests were known to miss: m35 is
       killed by ``work_late_placed_s2`` (the completion side's assertion)
       and m36 by ``work_first_cq``. Both were added by hand, not drawn by
       the table's rule. Row m09 left the table because the scheduler's split
       removed its line, and m34 was drawn in its place. Row m18 (saturation
       of a QP's 16-bit ECN count) is killed only by a test that holds the
       time input still. With time running the count cannot pass 65,535
       between two SACKs: the timeout is at most 65,535 cycles, the engine
       takes one operation every two cycles, and the longest run between
       SACKs is one timeout. ``feedback_longest_window`` drives that worst
       case and reaches 32,776 packets, so the fault survives it.
   * - ``make model``
     - the delivery model has two paths, answers a probe with every block
       that holds a received PSN, and passes in four configurations
       (934,055, 872,510, 514,366 and 798,590 states, 24 to 106 s at a load
       average of 13 to 24), each cut down to stay inside the time limit
       (protocol models chapter). The pipeline model and the deliberate
       mutations ran in the same run (see the chapter's Measured run). The
       model checker is installed from Debian's packages, and ``make
       model`` is not part of CI. It was not run again for this release,
       whose changes are in the RTL and the testbenches.
   * - ``make pnr``
     - met. Every unit of the small build routes with no router violation and
       none in the final design rule check, meets setup and hold at WC and BC,
       and is proved equivalent to its RTL: ``lug_deliver`` laid out on
       cf8b277, ``lug_feedback``, ``lug_tracker`` and ``lug_path`` on
       3ff8fa8, ``lug_cc`` on 922b3e2, ``lug_framer`` on 4dee99d,
       ``lug_work`` and ``lug_sched`` on 5568f70 and the other three on
       283ce0d, whose RTL of those units is
       the present one (implementation chapter, Release run). Setup at WC
       is met by 108.9 ps (``lug_feedback``) to 460 ps (``lug_ctrl``), and
       hold by 3.9 ps or more, the smallest being ``lug_work`` at BC. The design rules are checked
       by the router's own checker only. No DRC of the merged GDS and no LVS
       were run, and the platform's SRAM macros have empty GDS.
   * - gate-level run of the synthesized netlist from X
     - met: ``make gatesim`` (outside CI) passes ``top_smoke`` on the
       synthesized small ``lug_top`` of cf8b277 (915,583 cells), with every
       handshake output and ``irq_o`` known from the power-up reset on. On
       earlier RTL a copy of the netlist with ``irq_o`` driven X failed the
       check. The testbench's probes of the RTL hierarchy (drain monitors and
       the slot account) are left out of gate-level runs (``LUG_TB_NETLIST``),
       so a plane-down or throughput test is not valid there.
   * - equivalence of every routed netlist
     - met: proved for the routed netlist of every unit of the layout table
       (implementation chapter), ``lug_rx``'s included, in the same ``make
       pnr`` run.

Weaknesses
----------

- The tracker and the path manager each have an independent testbench
  written from the specification (``dv/unit/tracker_ind``,
  ``dv/unit/path_ind``). Where the ports do not show the unit's internal
  timing their models accept a range, and each README lists those bounds
  and what is left out.
- The independent tracker testbench checks the tracker chapter's Port
  timing rules through port events, and the ports show neither when an
  offer is built nor when a SACK's row operation issues. An offer of a PSN
  reported received fails only when six or more other offers leave ahead of
  it, so a tracker that offered a few such PSNs late while the port was
  otherwise idle would pass. A probe that follows a SACK whose row operation
  no port has shown yet is excused by it, and while the outputs that show
  the operation are held the bound on the SACK's wait can be much longer
  than the real wait. The wait term beyond 8 cycles was never needed in a
  run, and a copy of the testbench without it still passes. The per-packet
  timeout match over 400 cycles and the 32-cycle allowance of the
  retransmit count are unchanged (testbench README).
- The bits of a lost SACK are reported again within 64 SACKs of the QP
  while traffic flows. A QP that has gone quiet sends nothing until the
  requester's probe, which is answered with one SACK for every block that
  holds received PSNs (``top_lost_block_report``, ``_2``). A per-packet
  timer can still resend a delivered PSN when that answer is lost too, or
  when it expires before the ACK timer, which the timer defaults prevent
  and the delivery model does not order (protocol models chapter,
  ``delivery_lost_report``). On the RTL before the probe's answer covered
  every block, a run of the lost-block case at a coalescing timeout of
  3,000 cycles, outside the test list, lost the probe's own SACK, which
  carried the block's last report. The next probe came only after twice
  the ACK timeout, so the per-packet timers resent 14 delivered PSNs. A lost
  SACK of the probe's answer still does that now. It is a second lost SACK,
  outside the one loss that the timer rules cover.
- When the feedback engine's queue of QPs with pending blocks is full, a
  probe's answer goes on under the coalescing rules instead of at once. No
  test reaches that case, on the listed seeds or six more with a larger
  budget.
- Rule 3 of the timer defaults counts the SACK timeout once, and its one-way
  budget *D* of 2 us also covers the framer's queue. In
  ``top_hole_in_ack_block`` on the small build at full load a PSN waited 3.2
  to 3.6 us from its commit to the wire behind the payload buffer, so the
  default per-packet timeout (48 us on two planes, against the rule's
  46.1 us) may leave little margin at full load. ``top_sack_latency`` runs
  each build at its defaults at full load (32 QP pairs) with no timer
  expiry on its seeds, and its PSNs are first reported at most 6,202 cycles
  (small, timeout 6,000) and 3,206 cycles (large, timeout 3,000) after they
  arrive. The margin left to the per-packet timer itself was not measured.
- A timeout SACK waits for room in the feedback engine's job queue and for
  its turn among the engine's sources, so when many QPs fall due together
  the later ones wait a slot each. The feedback testbench allows 128 cycles
  past the timeout, plus every cycle the job or control queue was full, and
  its random lines use a 200-cycle timeout, so only
  ``feedback_timer_race`` (1,500 cycles) tells a moderately late SACK from
  a timely one. That testbench's stimulus depends on process order, so its
  results are fixed only for a given testbench source.
- A shorter ``sack_timeout``, port status interval or probe interval
  written while entries wait leaves those entries at their old due time
  (up to 65,535 cycles, and 32,768 ticks in the path manager) and, in the
  feedback engine, out of due order until they drain (feedback, path
  manager chapters).
- A tracker timer node armed with a deadline earlier than its slot is moved
  in three cycles, in which arms and visits wait. The resource NACK bound
  of the tracker chapter (Port timing) does not count these cycles, and no
  test measures a burst of moves in one slot. In the tracker's unit tests
  889 of 27,261 arms moved a node.
- A QP made ready while its pacer node is still in the congestion
  controller's wheel moves that node's whole slot list to the slot the walk
  handles next, and every other QP of the list costs one more wheel
  operation, which goes ahead of commands and acknowledgments. No test
  measures a crowded slot, and that only ``QpReady`` brings a pacer deadline
  earlier is argued and checked by an assertion in simulation only.
- Every peer insert during a port status round adds a catch-up pass of
  about 3 cycles, also when the peer was already sent. An insert in the
  round's last cycle is reasoned, not tested.
- Under a steady header stream the delivery layer's idle sweep passes every
  QP in at least ``32 * NumQp`` cycles (about 308 ticks in the large build),
  so the MPR drop and run release of an idle QP can come that much after
  its idle time (delivery layer chapter, Known limits). No test measures it.
- SACKs that free two entries each are taken at about 0.34 per cycle, and
  entry credits return one per cycle, so a burst of frees reaches the
  scheduler late (394 cycles in ``tracker_rate``). The tracker's edge queue
  still waits on the scheduler's admission slots.
- The placed-through hold counts retransmits between commit and framing per
  QP, and a credit at the tracker's command input bounds the packet-done
  queue, so no event is dropped. The credit assumes exactly one packet-done
  event per counted retransmit: a lost event would hold the QP's completions
  and keep one credit.
- A SACK names one path to the path manager, the latest marked one. Under
  marks spread at random over every path, paths leave the rotation briefly
  in turn, and with a SACK on every packet the SACK-counted decay keeps the
  marked paths in rotation (path chapter, Known limits).
- While the work engine's flush queue holds a request, QP ready and reset
  events of every QP wait behind it, so a burst of flushes delays unrelated
  QP state changes by up to a few descriptor round trips. The tracker also
  holds every QP's ready event while any error marker is owed or any error
  job has not finished its frees, because it keeps one count for the whole
  unit, so a command path stalled behind slow host reads delays the ready of
  unrelated QPs. No test drives a new connection's command while its ready
  is held there.
- A QP context write to a QP whose reset flush is running is held at the
  work engine's configuration port until the flush ends, and the controller
  stays busy meanwhile, so doorbells and QP commands of every QP wait for
  that flush (``work_reuse_in_flush``). A CQ context write to a CQ that such
  a flush still targets is not held, and a responder record of the old
  connection that arrives after the held write is applied goes to the new
  responder CQ.
- A reset that comes before the tracker's flush request flushes the QP in
  the work engine, so a WQE that was placed but whose placed-through move had
  not yet reached the work engine gets a flush CQE instead of a good one. It
  still gets exactly one CQE. That flush takes the error code of the QP's
  error event, which differs from the tracker's code only when the tracker
  raised an error for a QP already in error.
- The tracker tells a row closed by a reset from one closed by an error job
  by its blocks: an error job always clears them. This relies on no commit
  reaching a row that an error job closed before its next ready, which the
  marker's place in the command stream and the issue hold give, and no
  assertion checks it (``tracker_reset_before_marker``,
  ``top_error_reset_loop``).
- A placed-through move carries no connection number. A move of the old
  connection that reached the work engine after the QP's next ready would be
  taken as ahead of the new connection's PSNs. The tracker's hold of the
  ready behind every error job and marker makes this unlikely, and no test
  has produced it.
- The feedback engine takes a SACK's counts and newest packet at its
  snapshot, but an arrival that the delivery layer queued before the
  snapshot and had not yet handed over is reported in the bitmask and
  counted and reflected only by the next SACK. If a QP went through error,
  reset and ready while a SACK of the old connection waited for its
  snapshot, that SACK would take the new connection's counts. No test
  reaches either case.
- The small build's timer defaults (interface chapter, Timer defaults) rest
  on a one-way delay and a two-plane packet gap derived by calculation from
  the large build's figures. ``top_sack_latency`` runs the small build at
  these defaults at full load with no timer expiry, but the delay and gap
  themselves were not measured on the small build.
- The delivery layer's free list returns a released block one per cycle, so
  right after a large release an arrival near an empty pool can still be
  refused for about 16 cycles. The pool proof does not cover the stash's
  refill rate, which only the unit tests check (``deliver_pool_refill``).
- ``top_qpc_write_ready`` checks that refused context writes leave the
  destination QPN, the peer's addresses, the MTU and every unit's row
  unchanged, and not the timers, rings, rkey, window or path profile
  directly. ``top_sack_after_reset`` does not check the MPR of the new
  connection's first SACK, which was 16 in one round and 1 in the two rounds
  where the ready came soon after the reset. ``top_plane_down_offer``
  prints the framer's count of frames dropped while the link is down but
  does not check it.
- ``top_placed_mark_wrap_imm`` sends to four QPs only, and a placement error
  more than 2^15 writes after the QP became ready is tested only in the
  delivery layer's testbench (``deliver_placed_long_error``).
- The gate stage's return of a polled QP to the ring when the operation
  queue is full is under no formal proof. The scheduler's unit testbench
  sees reports that leave after an error marker only in
  ``sched_pollstorm``, about four per run.
- A retransmit after a resource NACK leaves the tracker within the bound of
  the tracker chapter (Port timing), but it may then wait for the fetch
  unit's paced host reads and a read of the host. In
  ``top_resource_retry_overlap``, 64 retransmits fall due within one backoff,
  and they are framed 1,391 to 1,933 cycles after their NACKs, under the
  test's bound of twice the backoff (2,048), so the margin is about 115
  cycles.
- ``top_resource_retry`` excuses a retransmit of PSN 0 that leaves less than
  the backoff after its resource NACK when a probe (an ACK expiry) was sent
  since PSN 0's last send, because the ACK timer marks PSN 0 pending too.
- The scheduler reads an in-flight entry's state a cycle ahead of the
  commit, so an entry freed in the last two cycles before a retransmit's
  commit is not seen there. The placed-through hold covers that retransmit
  only from the cycle its commit copy reaches the tracker, which the next
  item shows is not always soon enough.
- The tracker's SACK reads the QP's retransmit count in E2 and sends the
  placed-through move when it is zero, but a retransmit committed by the
  scheduler is counted only when its commit copy, behind the path manager's
  command fork, reaches the tracker. A SACK in between (or one that frees
  the entry after the scheduler's stale check passed) lets the work engine
  complete the message while the retransmit still has to read the host
  buffer. A monitor in a copy of ``lug_top`` saw this on seed 203 of
  ``top_rtx_sack_race`` (QP 3: commit of PSN 0xC1 at cycle 40,333, move to
  0xC4 sent at 40,369 with the copy not yet at the tracker, payload read
  due no earlier than 510 cycles later). No test checks it, and it is not
  mended.
- Gate events of the path manager travel apart from its command copies, so
  a no-path copy decided before a gate open can reach the tracker after it.
  The open clears the QP's hold, and the copy's second pass sets it again
  with the path no longer closed, so the PSN waits for the ACK timer. A
  directed case in a copy of the tracker's unit testbench (ACK timeout
  6,400 cycles) offered the PSN 15 cycles after the open when the copy came
  first and 5,964 cycles after it, after a probe, when the open came first.
  ``top_plane_fail_commit`` and ``top_no_path_command`` allow two ACK
  intervals and cannot see it. Not mended.
- Found by reading, not simulated: the congestion controller takes a new
  connection's ``QpReady`` at once, while the tracker holds it until no
  error marker of the old connection is owed. Old data copies that follow
  add to the new connection's bytes in flight, and the old marker then puts
  its row in error, so the new connection runs with no window, pacer or
  ECN events. If those copies had closed the window first, the close stays
  in the scheduler's gate store and the QP sends no more, with no timer to
  end it. The path manager also issues state events first and treats such
  old commands as live. No test drives a command while a ready event is
  held.
- A snapshot of the delivery layer holds every placed-through row write up
  to S0 + 4, by the forwarding in S1 and because no pass of the placed
  engine starts in the snapshot's own slot. The check-only copy of the rows
  in ``lug_deliver`` catches a break of either in simulation. The other half
  of the rule, that the arrival of a write in S0 + 5 or later reaches the
  feedback engine after the snapshot (S0 + 7 against S0 + 6, one cycle to
  spare), rests on the two registers of that arrival path and the six
  cycles of the snapshot's, and no assertion checks it. A monitor in a copy
  of ``lug_deliver`` saw those latencies hold over about 3,400 snapshots in
  nine top-level tests.
- A QP held out of the tracker's retransmit queue by a resource backoff
  round is brought back by the expiry of the resource NACK that started the
  round. If that entry is acknowledged or reused before the round ends, the
  QP's other pending PSNs wait for its next loss or ACK timeout.
- The tracker coalesces placed-through moves per QP while its output is
  held, so the work engine sees the newest placed-through PSN of a QP and
  not every move. A QP ready event waits at the tracker's input while any
  flush has not left it.
- The backpressure levels of the delivery layer use thresholds chosen
  without a workload, and level 1 may throttle requesters when many QPs hold
  blocks.
- The scheduler's per-QP statistics read returns counts as of the QP's last
  written-back operation; a context write costs the commit stage one slot.
- The framer's plane balancing takes the least loaded up plane as its floor,
  so a plane that is up but that no QP can use turns balancing off. Control
  frames are not counted in the backlog.
- The delivery layer takes at most one header every two cycles.
- The work engine's fault of a completion side that takes a flush start while
  a walk of its QP is due (mutant row m35) is caught only by that side's own
  assertion, in ``work_late_placed_s2``, with a placed-through PSN behind the
  flush request that the tracker never sends. Within the unit's contract the
  QP control's wait hides it (work and completion engine chapter, Known
  limits).
- The scoreboard allows gaps in a responder's SACK sequence once any local
  link has gone down in the test, because frames queued for a plane are
  drained when its link drops; a SACK lost inside the design for another
  reason is then not caught by that check. Trimmed NACKs are excused only
  when the harness saw them drained from a plane's queue, queued at most 32
  cycles after its link dropped (test plan, Invariants). In ``top_mixed_2``
  the trimmed NACK of QP 4 (b to a) PSN 7 was queued on a's plane 0 at cycle
  25,314, six cycles before the framer saw that link drop, and was drained at
  cycle 25,322. The per-packet timer resent the PSN at
  cycle 31,839 and the Write completed.
- The reference model marks a flow whose responder QP entered error, and for
  such a flow the end-of-test check accepts missing responder CQEs and
  unanswered trims over the whole run, not only after the error.
  ``top_mixed`` checks that drops, trims, ECN marks and reordering happened
  over both directions together, not in each.
- Under Verilator, a caller of the testbench's AXI4-Lite master that waited
  for the bus went on with the previous caller's address and data, which
  lost a doorbell in ``top_framer_table_load`` and returned a stale table
  row in other runs. The master now takes the bus before it enters the task
  that holds the access, and ``tbinfra_axil_crowd`` checks four callers at
  once. The cause inside Verilator was not isolated.
- The statistics check compares byte counters with 9,000 bytes of slack and
  does not compare timeout and SACK counters; drops by reason are checked
  only in ``top_endpoint_ops``.
- The port status tests rely on the per-packet timer: without it, frames
  lost before the peer learns of a failure take one ACK timeout each, and
  the peer nearly stops for more than 100,000 cycles. A port status update is
  sometimes repeated once after its reply has arrived.
- ``.ci/run`` installs scapy with ``python3 -m pip``, so it needs a
  ``python3`` on the path that allows that. With only the distribution's
  Python 3.13 on the path, which is marked externally managed, a run
  stopped at that step before any test.
- ``top_rtx_pin_race`` and ``top_rtx_sack_race`` see their races only from
  outside; ``top_plane_fail_commit`` shows that its case was reached only
  through the path manager's count of commands without a path.
- ``top_no_path_command`` checks that every committed command of the QPs
  without a path is counted without a path and that no retransmit of them is
  committed while they are held. Only the first command of each QP is sure
  to reach the path manager, so the test cannot see whether the scheduler
  holds the rest of the QP's data. The scheduler's own gate tests cover that.
- The receive parser drops a data header that finds the delivery layer's
  eight-entry queue full, as the receive chapter specifies. The holders'
  burst of one-byte packets in ``top_mixed`` can reach that, so the test
  counts b's blocks in use from the delivery layer's statistics and adds
  holders until only the spare blocks are free. A top-level test that takes
  a packet's arrival at b's receive port as delivered misses such a drop.
  In ``top_reuse_congested`` (seed 611) four one-packet Writes of the load
  QPs were dropped there while the feedback engine, at one operation every
  two cycles, was taking due timeouts and their frames and held arrivals
  back. The load QPs now keep the default ACK timeout, which recovers them;
  with the 60,000-tick timeout of the QPs whose connections end, seeds 611,
  613 and 614 failed with the present feedback engine and 612, 614 and 615
  with the one before it. How much of the queue's fill comes from the
  feedback engine was not measured.
- The path manager compares tick counts of its probe queue and port status
  rounds in 16-bit serial arithmetic, so software keeps both intervals at or
  below 32,768 ticks (path manager chapter, Known limits). A longer interval
  is taken as already due and probes follow each other at once.
- ``top_throughput_256_long_rtt`` reaches the 1,537 messages in flight that
  its reach check requires with a margin of about 4% (1,642 and 1,604). A
  fabric delay as long as ``top_cc_delay``'s 3,000 cycles each way does not
  fit the timer defaults, since the ACK timer would expire all the time.
- ``top_random_writes`` reaches a SACK behind a newer one only because its
  control frames get up to 2,000 cycles of fabric jitter against 400 for
  data. With 400 for both, a QP's SACKs were about 3,600 cycles apart and
  none overtook another in 139.
- ECN marks alone cannot send every path of a QP to SKIP, because the path
  manager scores only GOOD paths and the one scored path left never exceeds
  the mean. ``top_all_skip`` reaches the all-SKIP rule at top level only by
  keeping the QP's third path GOOD on a plane that is down at both sides.
- The error code of a QP in error travels from the scheduler to the tracker
  in fields that an error marker does not otherwise use (the gate
  operation's head message and the command's WriteIMM number), not in
  fields of its own.
- ``top_mixed_large_1`` fails on seed 2008 (outside the test list): seven
  holders' second packets are dropped at b's full header queue, and the
  test can add only four holders in their place because each holder also
  keeps two of a's blocks, which leaves a with eight spare. The seven
  Writes are then checked at the test's early finish, before their
  retransmits, and the scoreboard reports their bytes missing. Read from
  the log of two identical runs and judged a limit of the test's holder
  loop, not mended.
- The independent path testbench checks the port status rate with a
  40-cycle allowance for the control queue, which covers every interval of
  10 ticks or less, and the reset interval is 8. Copies of the design with
  the port status interval halved passed four seeds, and one with it at
  zero failed one of them.
- The framer's plane-down and link-drop modes seldom reach a resident
  retransmit: no pin was released in 90 of 150 small-build seeds. The lines
  pinned to a seed (``txdp_planedown_s33``, ``_s43``, ``_s130``,
  ``sched_random_small_1003``, the feedback and independent path lines
  named by seed) depend on how the simulator seeds the testbench, so a
  later testbench change can move their traffic away from the case they
  were added for while they still pass. ``top_sack_latency_large_3`` and
  ``_4`` are such lines too: a search of 151 runs at host write latencies of
  1 to 40 cycles found a placed-through move left to the ACK timer in two
  large-build runs at two and three open Writes per QP, none at six and none
  in 31 small-build runs.
- Two independent tracker lines miss their own stimulus floors on seeds
  outside the test list: ``trk_ind_decline`` declined 7 offers on seed 1015
  against a floor of 10, and ``trk_ind_stale_expiry`` freed 19 entries on
  seed 1023 against 20. The floors are properties of the seeds' traffic,
  not of the design.
- The independent tracker testbench cannot see when the tracker drops a
  retransmit's write-back for a stale generation, so for a commit taken
  between the acknowledging SACK and the credit of its entry's free it
  accepts a probe on either that commit's path or the one before. Most
  commits of freed entries fall in that window (16 of 21 on seed 1007), so
  the rule that such a commit is not the last transmission is checked on
  few of them.

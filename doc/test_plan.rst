Test plan
=========

Verification rests on one transaction-level reference model of requester and
responder, written from the specification by engineers who do not read the
RTL, and on a scoreboard that checks placed data, every CQE and the four
invariants. Two ``lug_top`` instances run back to back through a fabric model
with per-path delay, drop, trim, ECN marking and plane failure, over AXI
memory models with backpressure and configurable latency. The tracker and the
path manager have testbenches of their own; the other units have short smoke
testbenches used while they are built. Frames dumped by the tests are checked
with scapy's RoCE layer, which parses the headers and recomputes the ICRC.

Every test runs on a fixed seed with assertions on, prints ``TEST PASSED``
only after its checks, and fails on any ``$error``, failed assertion or cycle
watchdog expiry. ``make test`` runs them all. The status of each line below is
kept in the known-issues list where a test is missing or failing.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - invariant
     - checked by
   * - no PSN is sent at or beyond the cumulative ack plus MPR
     - scoreboard on every transmitted data frame against the reference
       model's edge; assertion at the scheduler's commit
   * - every Write completes exactly once and in PSN order
     - scoreboard on every CQE against the reference model
   * - only GOOD paths transmit
     - scoreboard against the reference model's path states; path manager
       testbench
   * - every sent packet is acknowledged or its QP errors within the retry
       bound
     - scoreboard timer per sent PSN, bounded by the retry limit and the ACK
       timeout schedule

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - test
   * - 64 QPs each way, no loss, within 3% of the aggregate plane rate at
       4,096, 1,024 and 256 bytes
     - ``top_throughput_4096``, ``top_throughput_1024``,
       ``top_throughput_256``; each reports busy MAC time per plane and the
       data share
   * - NACK at the receive port to retransmit first beat within 64 cycles,
       plane idle, 1,024 bytes, memory at 1.2 microseconds
     - ``top_nack_latency``
   * - 1% drop, 5% trim, reordering up to 256 packets over 64 paths: goodput
       at least 90% of the lossless figure
     - ``top_lossy``
   * - one plane blackholed: no QP errors, survivors at 90% of their rate
       within 2,000 cycles of the port status update
     - ``top_plane_failover``

Directed cases
--------------

.. list-table::
   :header-rows: 1

   * - case
     - test
   * - one QP, one path, one plane, one Write sent and SACKed over the
       loopback fabric
     - ``top_smoke``
   * - multi-message Write and WriteIMM with unaligned addresses at all three
       MTUs on several QPs
     - ``top_random_writes``
   * - backpressure on every AXI channel
     - ``top_backpressure``
   * - reset in mid-traffic and an access in the first cycle after reset
     - ``top_reset_midtraffic``
   * - random initial state
     - ``top_random_init``
   * - PSN wrap at 2^24 inside a window
     - ``tracker_psn_wrap``, ``top_psn_wrap``
   * - MPR shrink with packets past the new edge in flight (DR-5, DR-6)
     - ``tracker_mpr_shrink``, ``top_mpr_shrink``
   * - stale SACKs arriving after newer ones
     - ``tracker_stale_sack``, ``top_random_writes`` with reordering
   * - a trimmed retransmission
     - ``top_trimmed_retransmit``
   * - every path of one plane denied in mid-message (DR-9)
     - ``path_plane_denied``, ``top_plane_denied``
   * - MPR 1,024 with an unaligned cumulative ack (DR-1)
     - ``deliver_mpr_1024``, ``top_mpr_1024``
   * - pool nearly exhausted across many QPs (DR-2)
     - ``deliver_pool_pressure``
   * - retransmits racing acknowledgments (DR-3)
     - ``tracker_generation_race``
   * - prefetch refills racing the last packet (DR-4)
     - ``work_has_work_race``
   * - retry limit with commits in flight (DR-7)
     - ``tracker_error_marker``
   * - placement SLVERR (DR-8)
     - ``deliver_placement_error``, ``top_placement_error``
   * - last SACK lost (R2-1)
     - ``tracker_lost_last_sack``, ``top_lost_last_sack``
   * - dead peer (R2-2)
     - ``tracker_dead_peer``, ``top_dead_peer``
   * - retransmit racing a late SACK, then sustained traffic (R2-3)
     - ``top_rtx_pin_race``
   * - all paths of a QP in SKIP (R2-4)
     - ``path_all_skip``
   * - responder CQE writes stalled past a round trip (R2-5)
     - ``deliver_imm_stall``, ``top_imm_stall``
   * - plane down and up with a lost and a reordered port status update
       (R2-6)
     - ``path_port_status``

Cover points
------------

The top-level tests collect these cover points: each opcode sent and
received, each NACK reason, each DSCP class, each MTU, retransmit attempt
counts 1 to the retry limit, resident and non-resident retransmits, each path
state, SACKs applied and ignored as stale, MPR grant and shrink, PSN wrap,
pool empty, every credit counter at zero, every plane down, the event queue
full, and every error code.

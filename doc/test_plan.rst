Test plan
=========

Verification rests on one transaction-level reference model of requester and
responder, written from the specification by engineers who do not read the
RTL, and on a scoreboard that checks placed data, every CQE and the four
invariants. Two ``lug_top`` instances run back to back through a fabric model
with per-path delay, drop, trim, ECN marking and plane failure, over AXI
memory models with backpressure and configurable latency. The tracker and the
path manager each have a second, independent testbench written from their
chapters alone (``dv/unit/tracker_ind``, ``dv/unit/path_ind``), beside the
testbench of every unit written with its design. Frames dumped by the tests are checked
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

Beside the invariants, the scoreboard checks the codepoint of every frame at
both ports of every top-level test. A transmitted frame carries the
codepoint of its class (data, retransmit or control) and ECT(0) on data only.
A received frame that is cut short carries the trimmed codepoint, and any
other carries the codepoint of its class, since the fabric model changes only
ECN and trims.

Control frames queued for a plane are drained when its link drops, so they
never reach the tap. The harness watches each plane's egress queue in both
instances and hands every control frame dropped there to the scoreboard, with
the cycle it was queued and the cycle the link dropped. A trimmed NACK queued
before the drop, or no more than 32 cycles after it, counts as the answer to
its trimmed arrival. The same PSN must then arrive whole at the responder by
the end of the test, unless the flow is in error or its responder closed, so
the requester's timers must recover the packet. Any other trimmed arrival
without its NACK at the transmit tap fails the test. Gaps in a responder's
SACK sequence are still allowed once any link has gone down.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - test
   * - 64 QPs each way, each spraying 64 entropy values over every plane, no
       loss, host memory at 1.2 microseconds: each direction busy at least
       97% of the time on its transmit MACs (FCS, preamble and gap counted),
       control frames at most 3% of the wire, and no drop inside either
       instance, at 4,096, 1,024 and 256 bytes
     - ``top_throughput_4096``, ``top_throughput_1024``,
       ``top_throughput_256``, and the same on the small build
       (``top_throughput_4096_small``, ``_1024_small``, ``_256_small``); at
       256 bytes also with the write responses of the descriptor memory at
       510 cycles and of both memories at 100 and at 510 cycles
       (``top_throughput_256_desc_write_510``, ``_write_100``,
       ``_write_510``); each measures 40,000 cycles and reports the
       busy fraction, the data share and the control share of every plane
       and direction, the slot account of the probe ``dv/tb/lug_tb_perf.sv``,
       then the drop counters of the unit chapters read over the control
       slave; ``make perf`` runs two more seeds of each
   * - NACK at the receive port to retransmit first beat within 64 cycles,
       plane idle, one packet filling each MTU, both builds, memory at 1.2
       microseconds
     - ``top_nack_latency``, ``_2048``, ``_4096``,
       ``top_nack_latency_small``, ``_small_2048``, ``_small_4096``
   * - 1% drop, 5% trim, reordering up to 256 packets over 64 paths: goodput
       at least 90% of the lossless figure, each phase measured over 80,000
       cycles after 34,000 of settling, so that the bytes held behind open
       holes are the same at both ends of the window
     - ``top_lossy`` and ``top_lossy_2`` to ``top_lossy_5``, one seed each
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
   * - PSN wrap at 2^24 inside a window, under loss and reordering with an
       MPR shrink in flight, from a starting PSN set in the QP context
     - ``tracker_psn_wrap``, ``top_psn_wrap``
   * - a QP reset and made ready again with a starting PSN below its old
       edge while the new first PSN is lost (DR-16): no success CQE for data
       that never arrived; the same reuse from PSN 0
     - ``top_psn_reuse``, ``top_qp_reuse``
   * - one side of a QP reset and made ready from PSN 0 while the peer's
       responder keeps cumulative ack 0x2C0 (DR-22): every SACK of the peer is
       dropped and counted as beyond the next PSN, and the Writes end with the
       retry status and no success CQE
     - ``top_reset_one_side_stale``
   * - a SACK of an earlier connection, with a valid ICRC, injected after
       both sides were reset and made ready 2^23 + 0x100 PSNs past the old
       next PSN (DR-22), then the same SACK rewritten with the new start as
       cumulative ack so that only its placed-through PSN lies beyond: each
       dropped and counted once, no CQE or retransmit follows, and every
       Write completes once
     - ``top_stale_sack_inject``
   * - a QP context never written since reset made ready with a starting
       PSN in the middle of a block in each direction, the first PSN lost
       while more than a window is posted (DR-16)
     - ``top_fresh_start_psn``
   * - a hole in the cumulative ack's block with later arrivals in it
       (DR-17): no PSN that reached the responder is retransmitted, counted
       by PSN at the fabric
     - ``top_hole_in_ack_block``
   * - a lost SACK that reported a block above a hole (DR-17): its bits are
       reported again and no delivered PSN is retransmitted
     - ``top_sack_drop_above_hole``
   * - two holes of one QP: both retransmits leave before either repair is
       acknowledged
     - ``top_two_holes``
   * - an idle QP after a repaired hole sends no SACK for eight coalescing
       timeouts (DR-18)
     - ``top_idle_sack_quiet``
   * - a QP error and then a reset while the responder holds arrivals in
       several blocks above a hole (DR-18): no SACK leaves for the QP, and
       after reuse from PSN 0 with the same hole no SACK reports a PSN that
       has not arrived in the new connection
     - ``top_pending_mask_reset``
   * - every SACK that reports the last PSNs of a Write lost, at the timer
       defaults: no PSN that reached the responder is retransmitted
     - ``top_last_report_lost``
   * - a hole held in block 0 of a three-block Write while the last SACK that
       reports block 2 is lost, so the QP is quiet and only the ACK timer's
       probe brings SACKs, whose answer must report every block that holds
       received PSNs (the case of the protocol models' check
       ``delivery_lost_report``). The QP timers are at their
       defaults and the coalescing timeout at 1,000 cycles, so that the lost
       SACK leaves before the first probe. The test fails unless a SACK
       follows a probe while the lost PSNs are unreported. The Write
       completes with its data in place, the lost PSNs are reported again
       within 64 SACKs of the QP, and a PSN that reached the responder is
       sent again only as the oldest unacknowledged PSN of an ACK timeout.
     - ``top_lost_block_report``, ``top_lost_block_report_2``
   * - a plane failing between commit and the payload read (DR-15): the
       other QPs keep running while it is down, and the retransmits after it
       returns carry their own payload
     - ``top_plane_fail_commit``
   * - a retransmit racing the SACK that frees its entry, with the
       per-packet timer just below the round trip
     - ``top_rtx_sack_race``
   * - a retransmit after the payload ring has wrapped reads its payload
       again
     - ``top_resident_reuse``
   * - the SACK carrying the final placed-through move lost after every
       packet was SACKed: the ACK timer's probe brings the CQE
     - ``top_placed_sack_lost``
   * - a WriteIMM ring of four with responder CQE writes stalled past a
       round trip: every WriteIMM completes with its own immediate data
     - ``top_imm_ring_four``
   * - MPR shrink with packets past the new edge in flight (DR-5, DR-6)
     - ``tracker_mpr_shrink``, ``top_mpr_shrink``
   * - stale SACKs arriving after newer ones
     - ``tracker_stale_sack``, ``top_random_writes``, whose control frames
       get up to 2,000 cycles of jitter against 400 for data, so SACKs of a
       QP overtake each other. It fails unless a SACK reaches its requester
       behind a newer one.
   * - a trimmed retransmission
     - ``top_trimmed_retransmit``
   * - every path of one plane denied in mid-message (DR-9)
     - ``path_plane_denied``, ``top_plane_denied``
   * - the 256-byte throughput target with 1,500 cycles of fabric delay each
       way and 64 messages posted per QP (DR-14). Each direction must at
       some point hold more than 1,536 messages sent but not yet placed
       through, the most that a message table of 2,048 entries with 512 held
       by prefetch could keep. The delay lies beyond the one-way budget on
       which the timer defaults rest, so ACK timers may expire while the QPs
       start.
     - ``top_throughput_256_long_rtt``
   * - MPR 1,024 with an unaligned cumulative ack (DR-1)
     - ``deliver_mpr_1024``, ``top_mpr_1024``
   * - pool nearly exhausted across many QPs (DR-2)
     - ``deliver_pool_pressure_small``, ``deliver_spray``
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
   * - every usable path of a QP sent to SKIP by ECN marks at top level. A
       path that is the only scored one never exceeds the mean, so the QP's
       third path stays GOOD on a plane that is down at both sides, while
       marks on every frame send the two usable paths to SKIP under a score
       limit of 0 and a ``min_good`` of 0. The path manager's count of paths
       returned by the all-SKIP rule must rise, the QP's acknowledged bytes
       grow in both halves of the marked window, and every Write completes.
       Then, with the two paths written SKIP at scores 9 and 5 and at 3 and
       12, one single-packet Write each time leaves on the lower-scored path,
       which is GOOD with score 0 after, and the count rises by one.
     - ``top_all_skip``, ``top_all_skip_2``
   * - responder CQE writes stalled past a round trip (R2-5)
     - ``deliver_imm_stall``, ``top_imm_stall``
   * - plane down and up with a lost and a reordered port status update
       (R2-6)
     - ``path_port_status``
   * - tracker and congestion reports of one QP's paths taken in one cycle
       and in turn: each takes effect in the order taken, the tracker's first
       on a tie, and the path states and the count of paths entering SKIP
       match the model's
     - ``path_report_order``, ``path_ind_peer_acked_total_2``
   * - every retransmit attempt up to a retry limit of 7
     - ``top_retry_limit_7``
   * - a remote access error, then a malformed WQE, a payload read error, a
       placement error at a QP with Writes of its own open, and a responder
       CQ overflow, each ending in its own CQE status
     - ``top_remote_access``, ``top_malformed_wqe``,
       ``top_payload_read_error``, ``top_local_write_error``,
       ``top_cq_overflow``
   * - each plane down in turn, after which neither instance sends data on
       it and each posts one plane-down event for it
     - ``top_plane_down_0``, ``top_plane_down_1``,
       ``top_plane_down_2_large``, ``top_plane_failover`` (plane 3)
   * - an MPR grant after an idle shrink
     - ``top_mpr_grant``
   * - resource NACKs from an empty responder block pool, the backoff of a
       quarter of the ACK timeout, and the resource retry limit ending a QP
       with its CQE status while a QP with a larger limit recovers
     - ``top_resource_retry``, ``top_resource_retry_error_all`` (the 64
       holders put in error at once), ``top_resource_retry_overlap`` (new
       Writes posted while they are flushed)
   * - a burst of 64 PSNs of one QP refused by a full responder pool within
       one backoff round: one count against a resource retry limit of 3, so
       the QP stays ready and every Write completes
     - ``top_resource_burst``
   * - the requester's descriptor writes held for 50,000 cycles while 64 QPs
       send Write and WriteIMM both ways: no deadlock, no CQE, doorbell or
       event dropped, and every CQE exactly once and in order after release
     - ``top_stalled_cqe``
   * - one QP in a resource backoff of 32,768 cycles and one whose every path
       is DENIED beside 63 QPs at 256 bytes with trims (DR-20): a's plane rate
       at least 0.9 of the rate measured before the two QPs were held, every
       trimmed PSN of the others retransmitted at most 64 cycles (the
       tracker's limit between offers while a QP is declined) later after
       its NACK than the slowest before, and the denied QP ends with the
       retry status; on both builds
     - ``top_rtx_offer_isolation``
   * - every frame at both ports of every top-level test carries the
       codepoint of its class, and a trimmed frame the trimmed one, under
       codepoints other than the reset values
     - ``top_dscp_classes``
   * - ECN marks on two of eight paths lower their share of a QP's packets,
       which recovers after marking stops
     - ``top_ecn_paths``, ``top_ecn_paths_ack_all``
   * - ECN marks on every path cut the window to at most half and the rate
       below half, a QP over one path and a QP over eight paths keep
       sending, and both windows grow again after marking stops
     - ``top_ecn_window``
   * - fabric delay above the target delay cuts the window through the RTT
       and the window regrows without it, while SACKs held at the responder
       raise neither the smoothed RTT nor a cut
     - ``top_cc_delay``
   * - a paced QP sends no more than one packet per pacing interval, with
       the advisory gate's slack
     - ``top_cc_pacing``
   * - a blackholed path becomes ASSUMED_BAD, carries no data, is probed,
       and returns to GOOD with data when it heals
     - ``top_path_blackhole``
   * - a plane down and up at one instance with the first port status
       update lost and an older update arriving after a newer one
     - ``top_port_status_race``, ``top_port_status_plain`` (no loss)
   * - path probes answered with swapped addresses and reflected fields, a
       bad ICRC and an unknown operation dropped and counted
     - ``top_endpoint_ops``
   * - forty and sixty-four QPs with Writes in flight put in error one after
       another
     - ``top_mass_error``, ``top_mass_error_64``
   * - an event from every source that a top-level test can raise, queue
       overflow with its drop count, and ``irq_o`` against the count and
       the enable
     - ``top_event_queue``
   * - four QPs whose responders stop answering end in error within the
       retry bound while a QP in each direction keeps completing Writes
     - ``top_dead_peer_four``
   * - each instance reset alone in mid-traffic while the other runs on,
       with a doorbell and a read in the first cycle after the reset
     - ``top_reset_alone_a``, ``top_reset_alone_b``
   * - every per-plane and per-QP counter read over AXI4-Lite at the end of
       the random tests against the scoreboard's own counts
     - ``top_random_writes``, ``top_random_writes_large``,
       ``top_backpressure``, ``top_dscp_classes``
   * - rounds of traffic under loss, trims, ECN, corruption, reordering and
       plane flaps, each ended by a reset of one or both instances
     - ``top_stress_1``, ``top_stress_2``
   * - random Write and WriteIMM on twelve QPs both ways at every MTU with
       drop, trim, ECN and reordering, a plane down on both sides and back,
       backpressure and jitter on every memory channel, and b's responder
       pool held by other QPs but for eight blocks. A quarter of the QPs
       have a resource retry limit of 1 to 3 and post all their Writes
       before they send. b must send resource NACKs, and every Write
       must complete with its data placed or its QP end with the resource
       retry status, after which the peer's QP is put in error.
     - ``top_mixed_1`` to ``top_mixed_3``, ``top_mixed_large_1`` to
       ``top_mixed_large_3``
   * - every in-flight entry in use, and then every requester block in use
       (QPs starting at PSN 63, so that each two-packet Write takes two
       blocks), with the SACKs held in the fabric. The scheduler reads zero
       free credits of the kind, exactly that many data packets have left,
       none leaves while the count stays at zero, and every Write completes.
     - ``top_credits_zero_inflight``, ``top_credits_zero_blocks``
   * - framer peer address rows read and rewritten over the control slave
       while both directions keep the framers busy: every read returns the
       row last written
     - ``top_framer_table_load``
   * - the model-checking findings: a probe not counted, a SACK in the cycles
       after a commit of its QP, and a stale per-packet expiry
     - ``trk_ind_probe_count``, ``trk_ind_forward``, ``trk_ind_stale_expiry``
   * - marks on every path of a QP at the same rate (20%) with the window
       held by the congestion profile: every path keeps 0.7 of the mean
       share, the rate stays within 0.9 of the unmarked window, and no QP
       has more paths in SKIP than two GOOD paths per plane leave
     - ``top_ecn_even``
   * - the lossy test's uniform 1% drop and 5% trim over 64 paths: every
       path keeps half of the mean share and no QP has more paths in SKIP
       than two GOOD paths per plane leave; each path's share is printed
     - ``top_ecn_uniform_trim``
   * - steady traffic on eight QPs with reordering in which one SACK that
       reports PSNs above its cumulative ack is lost: those PSNs are
       reported again within the interface's bound of SACKs, and no PSN that
       reached the responder is sent again, at the reset coalescing settings
     - ``top_sack_lost_rerun``
   * - 32 QPs from a to b, each kept at six Writes of 1 to 16,384 bytes at a
       random MTU for 60,000 cycles over 16 entropy values on every plane,
       without loss, at the reset tick and SACK coalescing and the context's
       timer defaults of the build. Each PSN is timed from its first beat at
       b's receive port to the first SACK leaving b whose cumulative ack or
       bitmask reports it, which must come within the coalescing timeout
       plus 850 cycles (2 us). No PSN may leave a twice, no probe may be
       sent, and the tracker's statistics rows must count no timeout. Both
       builds, two seeds each. Two more large-build lines keep two and
       three Writes open per QP with b's host writes answered after 12 and
       40 cycles and a jitter of 5 and 38, seeds on which a SACK's
       snapshot met a placed-through move of its QP.
     - ``top_sack_latency``, ``top_sack_latency_2``,
       ``top_sack_latency_large``, ``top_sack_latency_large_2``,
       ``top_sack_latency_large_3``, ``top_sack_latency_large_4``
   * - the path manager's reflected-path scoring (raise by the capped
       weight, clean reports, the SKIP test against the QP's mean with the
       plane minimum, the decay per set number of SACKs) against the
       independent model, command by command
     - ``path_ind_random``, ``path_ind_backpressure``, ``path_ind_rotation``
       and the other lines of ``dv/unit/path_ind``
   * - SACKs whose cumulative ack or placed-through PSN lies past the next
       PSN dropped whole and counted, bitmask bits past the next PSN
       ignored, resource NACKs counted once per backoff round, the reflected
       path of newer SACKs on the acknowledgment event, path gates that take
       a QP out of the retransmit queue while its ACK timeouts still count,
       and declined offers returned with their attempt
     - ``trk_ind_beyond_next``, ``trk_ind_forged_sack``,
       ``trk_ind_rnr_round``, ``trk_ind_refl``, ``trk_ind_gate``,
       ``trk_ind_decline``, ``trk_ind_gate_held``
   * - the receive parser's plane counters, the delivery layer's unit row
       and the path manager's totals and per-QP rows loaded over the control
       slave and read back. Each loaded counter then goes on from its loaded
       value by the scoreboard's count and stops at 2^32 - 1, the read-only
       fields keep their values, and a write to the tracker's statistics is
       refused and changes nothing.
     - ``top_counter_load``
   * - every SACK lost once Writes are out, so only the ACK timer runs: the
       QP reaches the retry error within the sum of the timer's intervals,
       sends no attempt above its retry limit (2, and 0 with no retransmit
       at all), ends its oldest Write with the retry status and flushes the
       rest, with one QP error and one flushed event
     - ``top_ack_timer_limit``, ``top_ack_timer_limit_0``
   * - per-packet timers shorter than the round trip on eight QPs while the
       SACK delay is swept, so repair offers race SACKs that clear their
       blocks: no PSN placed twice, every Write completed once, every counter
       as the scoreboard counts
     - ``top_offer_race``
   * - NACKs with reason 0 and 5 to 15 at a matching attempt: no retransmit,
       no timeout or NACK count and no error, and with the drop count
       checked, each counted as dropped at apply
     - ``top_nack_reason``, ``top_nack_reason_count``
   * - congestion controller tables read and written while acks on every
       packet keep its admission busy: every access answered with the row
       written or a window within the profile
     - ``top_cc_config_load``
   * - every frame marked CE under a 16 KB minimum window and the largest
       cut: the window reaches exactly the minimum, never goes below it, and
       the QP keeps sending; an initial window below the minimum starts at
       the minimum
     - ``top_cc_window_floor``
   * - framer peer address and QP context rows accessed while 256-byte
       Writes with acks on every packet keep its lookup busy both ways
     - ``top_framer_config_patience``
   * - a requester CQ never configured, and one past ``NumCq``: the CQE is
       dropped and counted, with no CQ error event, and the QP ends in error
       with the CQ overflow code and nothing written for it; a doorbell for
       the flushed QP before its reset fetches and sends nothing
     - ``top_cq_missing``, ``top_cq_out_of_range``
   * - a message posted to a QP at a different moment around the end of its
       previous message in each of 40 rounds, beside two busy QPs: each goes
       out within 30,000 cycles of its doorbell
     - ``top_sched_refill``
   * - commands of QPs whose every path is DENIED: none sent and each counted
       without a path; a QP whose paths return completes within two ACK
       intervals, one whose paths never return ends with the retry status
     - ``top_no_path_command``
   * - 32 QPs each put in error a different time after its doorbell, from
       before its WQEs are fetched to after its packets are committed, while
       every data frame is lost: one flushed event and every Write flushed
       once for each, and a fresh QP completes a Write afterwards
     - ``top_error_at_start``
   * - a QP with Writes the peer never answers put in error, then reset 0 to
       80 cycles later: every Write gets its CQE and the QP its flushed event
     - ``top_error_reset_flush``
   * - a QP put in error, reset and made ready again after its QP errors,
       from 0 to a few hundred cycles apart, with its new starting PSN 2^23
       past the old one: every old Write gets exactly one CQE and every new
       one completes, also with the transmit path congested by slow host
       reads, slow MACs and many queued commands, and with the SQ base moved
       in the new context
     - ``top_reuse_after_error``, ``top_reuse_congested``,
       ``top_reuse_congested_large_writes``, ``top_reuse_after_error_moved_sq``
   * - a responder QP with a SACK waiting for its coalescing timeout put in
       error, reset and made ready again in three timings: no SACK before the
       ready, and the SACKs after it numbered from 0 with the new fields
     - ``top_sack_after_reset``
   * - a change after a SACK that raced the coalescing timer of an earlier
       change, at the reset coalescing settings on both builds. A one-packet
       Write starts the timer, and before it falls due a SACK reports every
       PSN, sent either by the 16-packet count of a second Write whose 16th
       packet the fabric holds until half the timeout has passed, or at once
       for a copy of the first packet sent through the fabric again. Four
       packets held until that SACK has left b then arrive. Each PSN must be
       reported within the timeout plus 850 cycles of its first beat at b's
       receive plane, and the four no earlier than one timeout after their
       first change. In the count case that change is taken as the earlier
       of the first arrival of the four and the count SACK's first beat,
       because the placements the count SACK reported move the
       placed-through PSN after it. The test fails unless the first SACK
       after the first arrival left within one timeout and is the count SACK
       (16 packets or more) or follows the duplicate.
     - ``top_sack_count_race``, ``top_sack_count_race_large``,
       ``top_sack_dup_race``, ``top_sack_dup_race_large``
   * - the count case with the count packet held until one, two, four, six
       and seven eighths of the timeout after the first arrival, a fresh QP
       each, with the worst report of each offset printed
     - ``top_sack_race_sweep``, ``top_sack_race_sweep_large``
   * - a one-packet Write let go from the fabric, then a copy of an earlier
       PSN on another plane D = 0 to 160 cycles later, each value of D
       measured at b's receive port, with b's host writes answered after a
       fixed N cycles (N = 1, 13, 26 and 40). The placed-through PSN must
       pass the Write in a SACK within the coalescing timeout plus 850
       cycles of its write response, with no probe, retransmit or requester
       timeout, and for each N some duplicate's SACK must carry the old
       placed-through PSN with a later SACK reporting the move. Both builds.
     - ``top_snap_race``, ``top_snap_race_n13_n40``, ``top_snap_race_large``,
       ``top_snap_race_large_n13_n40``
   * - the 256-byte throughput run with 48 QPs (24 on the small build), so
       that a QP's 16-packet count comes within one coalescing timeout and
       sets the SACK rate. Each direction must stay busy at least 97% of the
       time with control frames at most 3% of the wire.
     - ``top_throughput_256_qps48``, ``top_throughput_256_qps24_small``
   * - QP context rows written to a ready QP on unit 0, units 1 to 10 and
       broadcast: each refused with the error bit, every row unchanged, and
       the frames keep the destination, peer and MTU of the ready
     - ``top_qpc_write_ready``, ``top_qpc_write_ready_large``
   * - a pair left idle through the responder's MPR shrink, then 60 Writes of
       256 bytes: no RTT sample before the Writes and both RTT estimates
       within the fabric's round trip after them
     - ``top_idle_rtt``
   * - 64 cases of a MAC stalled in mid-frame when its link falls, half of
       them within the frame's last four beats: no frame offered on the plane
       after the one under way
     - ``top_plane_down_offer``
   * - one-byte Writes to four QPs in turn past 2^15 cumulative-ack moves
       summed over the delivery layer, also with packets in reversed pairs,
       zero-length, and zero-length with immediate: every Write completes
     - ``top_placed_mark_wrap``, ``_large``, ``_reversed``, ``_empty``,
       ``_imm``
   * - 800 (650 large) one-packet Writes acknowledged by one SACK: both
       acknowledged-packet counters of the tracker grow by that number
     - ``top_sack_walk_count``, ``top_sack_walk_count_large``
   * - one packet 1,000 PSNs above the start of each of four QPs, 10 cycles
       apart (20 in the last line): no resource NACK while the free list
       holds the blocks
     - ``top_stash_refusal``, ``top_stash_refusal_large``,
       ``top_stash_refusal_spaced``

Cover points
------------

The testbench cover points sit in ``lug_tb_cover``, which is bound to every
``lug_top`` instance and sees only its ports. It decodes each frame on the
transmit and receive planes (opcode, DSCP, IPv6 payload length, BTH rtx bit
and PSN, the METH attempt count, the NACK reason and the SETH MPR and SACK
sequence number), every CQE written on the descriptor master, the reads of
the event queue registers on the control slave and ``plane_up_i``. It follows
writes of the DSCP codepoints, the QPN base and QP commands, so the decode
uses the values that software programmed. Each point is one ``cover
property`` on a registered decode result, which Verilator counts with
``--coverage-user`` in ``make coverage``.

A SACK counts as applied when its sequence number is newer than the last one
applied to its QP (or is the first since the QP became ready), and as stale
when it is older. A grant or a shrink is a change of the advertised MPR
between two applied SACKs of one QP, where a QP made ready starts from the
maximum MPR of its last context write. A packet counts for an MTU when its
payload equals that MTU, and PSN wrap is a data packet sent at PSN
0xFFFFFF. A plane is down when its ``plane_up_i`` falls, and the event queue
is full when ``EVT_COUNT`` reads 64 or ``EVT_STATUS`` reads with its overflow
bit set. Points that no port shows are taken from the design's own cover
points where one exists, and are otherwise listed as not collected.

The last column names the top-level tests that hit each point in the
coverage runs listed at the end of this chapter. For every plan point,
``make coverage`` lists the runs that reached it in ``plan_points.txt`` of
its output folder. A point that no test hits is marked "none" and stays in
the testbench, so the target fails until a test reaches it.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - point
     - collected by
     - top-level test that hits it
   * - each opcode sent (Write, Write with immediate, SACK, NACK, probe,
       endpoint request and reply)
     - ``sent_write``, ``sent_write_imm``, ``sent_sack``, ``sent_nack``,
       ``sent_probe``, ``sent_endpoint_req``, ``sent_endpoint_rep``
     - ``top_backpressure`` (data and SACK), ``top_trimmed_retransmit`` and
       ``top_placement_error`` (NACK), ``top_lost_last_sack`` (probe),
       ``top_smoke`` (endpoint operations)
   * - each opcode received
     - ``received_write`` to ``received_endpoint_rep``, the same seven
     - as for the opcodes sent
   * - NACK reason trimmed
     - ``nack_trimmed``
     - ``top_trimmed_retransmit``, ``top_nack_latency``
   * - NACK reason resource
     - ``nack_resource``
     - ``top_resource_retry``, which fails without a resource NACK
   * - NACK reason access
     - ``nack_access``
     - ``top_remote_access``
   * - NACK reason remote error
     - ``nack_remote_error``
     - ``top_placement_error``
   * - DSCP classes data, retransmit and control sent, trimmed received
     - ``dscp_data``, ``dscp_retransmit``, ``dscp_control``, ``dscp_trimmed``
     - ``top_smoke`` (data, control), ``top_trimmed_retransmit`` (retransmit,
       trimmed), ``top_dscp_classes`` (all four under codepoints other than
       the reset values)
   * - a full packet at each MTU (1,024, 2,048 and 4,096 bytes of payload)
     - ``mtu_1024``, ``mtu_2048``, ``mtu_4096``
     - ``top_backpressure``, ``top_random_writes_large``
   * - retransmit attempt counts 1 to 3
     - ``attempt_1``, ``attempt_2``, ``attempt_3``
     - ``top_trimmed_retransmit`` (1 and 2), ``top_dead_peer`` (1 to 3)
   * - retransmit attempt counts 4 to 7, the retry limit that the top-level
       tests program
     - ``attempt_4`` to ``attempt_7``
     - ``top_retry_limit_7``
   * - resident retransmit
     - design point ``resident_retx`` of the scheduler's commit stage
     - ``top_trimmed_retransmit``, ``top_nack_latency``, ``top_dead_peer``
   * - non-resident retransmit
     - design point ``non_resident_retx`` of the scheduler's commit stage
     - ``top_dead_peer``, ``top_plane_down_0``, ``top_plane_failover`` and
       others
   * - each path state (GOOD, SKIP, DENIED, ASSUMED_BAD)
     - design points ``path_good_picked`` and ``path_skip_picked`` (taken by
       a selection), ``path_denied_written`` and ``path_assumed_bad_written``
       (taken by a state write) of the path manager
     - ``top_backpressure`` and most others (GOOD), ``top_plane_denied``
       (DENIED), ``top_event_queue`` and ``top_rtx_pin_race``
       (ASSUMED_BAD), ``top_ecn_window`` (SKIP)
   * - SACK applied, and SACK ignored as stale
     - ``sack_applied``, ``sack_stale``
     - ``top_smoke`` (applied), ``top_rtx_pin_race`` (stale)
   * - MPR shrink
     - ``mpr_shrink``
     - ``top_mpr_shrink``, ``top_backpressure``
   * - MPR grant
     - ``mpr_grant``
     - ``top_mpr_grant``
   * - PSN wrap
     - ``psn_wrap``
     - ``top_psn_wrap``, which fails unless a data packet leaves at PSN
       0xFFFFFF and the last PSN has wrapped
   * - pool empty
     - design point ``pool_empty`` of the delivery layer's block pool
     - ``top_resource_retry``
   * - every credit counter at zero
     - design points ``ift_credits_zero``, ``line_credits_zero`` and
       ``block_credits_zero`` of the scheduler's commit stage, and
       ``window_closes`` of the congestion controller
     - ``top_backpressure`` and others (line credits, window closes),
       ``top_resource_retry`` (block credits); in-flight and block credits
       also ``top_credits_zero_inflight`` and ``top_credits_zero_blocks``,
       which read the count at zero over the control slave
       (of the 41 top-level lines measured in Verilator, only
       ``top_credits_zero_inflight`` empties the in-flight credits)
   * - every plane down
     - ``plane_0_down`` to ``plane_3_down`` (only the first two in the small
       build)
     - ``top_plane_failover`` (plane 3), ``top_plane_down_0`` and
       ``top_plane_down_1`` (planes 0 and 1), ``top_plane_down_2_large``
       (plane 2)
   * - event queue full
     - ``event_queue_full``, and design point ``queue_full`` of the event
       queue
     - ``top_event_queue``, ``top_resource_retry``, ``top_rtx_pin_race``
   * - CQE status success, retry limit exceeded, remote operation error and
       flushed
     - ``status_success``, ``status_retry``, ``status_remote_op``,
       ``status_flushed``
     - ``top_smoke`` (success), ``top_dead_peer`` (retry limit, flushed),
       ``top_placement_error`` (remote operation, flushed)
   * - CQE status resource retry limit exceeded, remote access error,
       malformed WQE, local read error, local write error and CQ overflow
     - ``status_resource_retry``, ``status_remote_access``,
       ``status_malformed_wqe``, ``status_local_read``,
       ``status_local_write``, ``status_cq_overflow``
     - ``top_remote_access`` (remote access), ``top_malformed_wqe``,
       ``top_payload_read_error``, ``top_local_write_error``,
       ``top_cq_overflow`` and ``top_resource_retry`` (resource retry)

Line and branch coverage
------------------------

Line and branch coverage is measured in Verilator, because the simulator
counts none. ``make coverage`` builds one model for each file list, top and
initial state of the selected test lines with ``--coverage-line`` and
``--coverage-user``, runs the lines, merges the data of the runs that passed
with ``verilator_coverage`` and scores the RTL files of the two builds' file
lists. The simulation models of the RAM macros are not scored.

A model is built in two steps. Verilator writes the C++ on one core (under a
minute of processor time for a top-level testbench), then make compiles the
files in parallel, with the jobs shared among the models being compiled. The
C++ is compiled at ``-O0`` (``COVERAGE_OPT``). A top-level model takes about
7.5 processor-minutes to compile at ``-O0``. At ``-O1`` one of its files had
not compiled after eight minutes on one core, longer than the whole model
takes at ``-O0``, so ``-O1`` was not measured further and its effect on the
runs is not known.
``times.txt`` in the output folder gives the wall and processor time of
every step and run.

The counts of every instance and parameter set of a source line are added,
so code that only one build elaborates is scored once. A branch is one arm
of an ``if`` (an ``if`` without ``else`` has two), of the conditional
operator or of a ``case``, its default included. A line counts as run when
every block that holds it ran. Verilator gives continuous assignments and
the functions of packages no point, so files that hold only these and
instances have no figure.

.. list-table::
   :header-rows: 1

   * - target
     - measure
   * - 90% of the scored RTL lines
     - lines run over lines, all files together
   * - 90% of the scored RTL branches
     - arms taken over arms, all files together
   * - every cover point of the test plan
     - the 52 points of ``lug_tb_cover`` and the twelve design points of
       the table above, which ``dv/coverage/plan_points.txt`` names

A line or region that no test can reach is excluded in
``dv/coverage/exclusions.txt``, one per line with its reason. A region is a
line, a range of lines or ``function:NAME``, and ``N~TEXT`` requires line N
to hold TEXT, so an exclusion fails once the code under it moves. Two kinds
are excluded: functions that run only at elaboration (they set parameters)
and default arms of case statements that list every value or state. The run
fails on an exclusion that matches no point or whose line was reached.

``make coverage`` fails on a build error, a test line that fails or cannot
be read, a data line it cannot parse, a build list that no test elaborates,
a plan cover point that is missed or missing, and a figure under its
target. Lines marked ``known_issue`` are not run. It writes its table by
unit, the runs it counted and every uncovered line, branch and cover point
into its output folder.

Test selection and measured figures
-----------------------------------

``COVERAGE_TESTS`` selects the unit lines of the design's units (control
interface, work engine, scheduler, congestion controller, tracker, payload
fetch and framer, path manager, feedback engine, receive parser, delivery
layer and the common blocks) and 28 top-level lines: for every plan cover
point a line that hits it, then the cheapest lines by the lines and branches
they add. The unit testbenches reach register maps, configuration reads and
corner cases that the top level reaches only through long runs, and their
models are small. ``COVERAGE_SKIP`` leaves out the stress, throughput and
lossy runs and ``top_random_init``, which would need a third top-level model
built with random initial values. The independent testbenches of the
tracker and the path manager and the testbench infrastructure lines are
not selected, because the unit lines of those units already run. ``make
coverage COVERAGE_TESTS=. COVERAGE_SKIP=`` runs every line.

The figures below come from one ``make coverage`` run of the selection, in
a clean-clone run of CI on an 8-core machine on this release's RTL
(0fc02fa): 323 runs, all passed, with the four lines marked
``known_issue`` not run.

.. list-table::
   :header-rows: 1

   * - measure
     - figure
   * - lines
     - 99.1% (4,386 of 4,425)
   * - branches
     - 97.3% (3,025 of 3,108)
   * - control interface branches
     - 99.2% (262 of 264)
   * - plan cover points
     - 64 of 64
   * - wall time
     - 18.9 minutes on 8 jobs
   * - processor time
     - 113.1 minutes

Every unit is above 94% of branches. The lowest are the receive parser
(94.5%) and the path manager (95.7%). The C++ of a top-level model takes
about 7.5 processor-minutes to compile at ``-O0``, and
``top_credits_zero_inflight``, the one line that empties the in-flight
credits, is the longest run.

The runner deletes a model's objects once the model is linked and its
binary after its last run, so only models with runs still to do stay on the
disk. A clean clone that ran ``make coverage`` alone held at most 1.4 GB,
and a run that kept every build ran out of space on a nearly full disk.

Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and reviewed again later in the same way. Each
finding below was shown with a failing case and is fixed in the design. The
last column names the tests that cover it, unit tests first, and the model
runs of ``make model`` where a mutation of the protocol model stands for the
fault. Whether each named test passes is kept in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - With MPR 1,024 and an unaligned cumulative ack, a window spans 17
       blocks and two live blocks share a block-map slot; wrong entries are
       freed and unplaced data is SACKed.
     - high
     - The edge is the start of the cumulative ack's block plus MPR on both
       sides, so a window never spans more than 16 blocks.
     - ``deliver_mpr_1024``, ``top_mpr_1024``
   * - DR-2
     - Sprayed arrivals take a QP's later blocks while its cumulative-ack
       block is missing; the pool empties and nothing is ever freed.
     - high
     - A QP's blocks form one run from its cumulative-ack block; an arrival
       above the run allocates every missing block or is NACKed.
     - ``deliver_pool_pressure_small``, ``deliver_spray``
   * - DR-3
     - A retransmit's late write-back lands on an in-flight entry that was
       freed and reallocated to another QP.
     - high
     - Entries carry a generation count and stale write-backs are dropped;
       an entry's bytes count once.
     - ``tracker_generation_race``, ``cc_random``
   * - DR-4
     - The scheduler closes the has-work gate while the work engine links a
       new message, and the wakeup is lost.
     - high
     - The work engine alone owns the gate and closes it only if the
       committed message is still the last in the list.
     - ``work_has_work_race``, ``sched_random``
   * - DR-5
     - An MPR shrink pulls the edge below PSNs already sent; retransmits go
       beyond the new edge.
     - high
     - The edge never moves back; retransmits are checked at commit.
     - ``tracker_mpr_shrink``, ``deliver_mpr_dynamic``, ``top_mpr_shrink``
   * - DR-6
     - Retransmits bypass the MPR edge.
     - high
     - As DR-5: the commit stage checks retransmits against the edge.
     - ``tracker_mpr_shrink``; the scoreboard's edge check on every data
       frame of every top-level test, and the edge assertion at the
       scheduler's commit
   * - DR-7
     - A commit already past the scheduler reaches the tracker after an
       error release; its block leaks and the QP is flushed twice.
     - high
     - Error release is a handshake through a marker on the command path;
       a QP enters error once.
     - ``tracker_error_marker``, ``work_flush_stress``
   * - DR-8
     - A success CQE is written for data whose placement write later fails.
     - high
     - SACKs carry the placed-through PSN and the requester completes on
       it; a placement error sends a remote-error NACK.
     - ``deliver_placement_error``; ``top_placement_error``
   * - DR-9
     - A plane fails after commit and a command has no selectable path.
     - high
     - A path gate closes the QP; a command finding no path returns to the
       tracker as pending with its attempt unchanged.
     - ``path_plane_denied``, ``path_single_plane``, ``top_plane_denied``
   * - DR-10
     - Payload credits held per packet limit 256-byte throughput to about
       10% of the target.
     - high
     - Credits are lines, freed as read; a packet starts on its first line.
     - ``txdp_b2b_256``; ``top_throughput_256``
   * - DR-11
     - A double-width single-port payload buffer needs 1.21 accesses per
       cycle at 256 bytes.
     - high
     - Two single-width banks interleaved by line with a write skid.
     - ``txdp_b2b_256``; banked macros in ``make synth``; ``top_throughput_256``
   * - DR-12
     - SACKs take 16% of the wire at 256-byte payloads.
     - high
     - Coalescing by packets, bytes and timeout; the throughput figure counts
       busy MAC time and reports the data share.
     - ``feedback_directed``; SACK share in ``top_throughput_256``
   * - DR-13
     - The NACK-to-retransmit latency includes a host read of 562 cycles.
     - high
     - Sent lines stay resident; a resident retransmit needs no host read.
     - ``tracker_nack_latency``; ``top_nack_latency``
   * - DR-14
     - A message table of 2,048 entries, 512 of them held by prefetch,
       cannot hold enough single-packet messages for long round trips, so
       256-byte messages cannot use the in-flight table's reach beyond a
       round trip of about 7 microseconds.
     - medium
     - The message table holds the in-flight table plus 64 QPs' prefetch.
     - ``top_throughput_256_long_rtt``
   * - DR-15
     - A new-data command goes back to the tracker at the path stage after
       its lines were allocated and tagged; its retransmit finds the tag and
       frames old bytes under a valid ICRC, and while the plane stays down
       the lines are never freed and allocation stops for every QP.
     - critical
     - Allocation writes an invalid tag, the framer writes the owner tag
       after reading the packet's last line, and a command that leaves before
       the framer frees and unpins its lines in order.
     - ``top_plane_fail_commit``, ``top_resident_reuse``
   * - DR-16
     - A QP reset and made ready with a starting PSN below its old edge keeps
       that edge, so a PSN one window later aliases the missing first PSN and
       a success CQE is written for data that never arrived.
     - critical
     - QP ready loads the edge from the starting PSN's block plus the initial
       MPR, and next PSN, cumulative ack and placed-through from the starting
       PSN; both sides assert the edge is within 1,024 PSNs of the cumulative
       ack's block.
     - ``top_psn_reuse``, ``top_psn_wrap``, ``top_fresh_start_psn``
   * - DR-17
     - Arrivals in the cumulative ack's block behind a hole are not reported,
       so their per-packet timers resend delivered packets, and the bits of a
       lost SACK are never reported again.
     - high
     - A SACK reports the lowest pending block at or above the cumulative
       ack's block, a duplicate marks its own block pending, and with nothing
       pending the run's blocks are reported in rotation. A probe is answered
       with one SACK for every block that holds received PSNs.
     - ``top_hole_in_ack_block``, ``top_sack_drop_above_hole``,
       ``top_two_holes``, ``top_lossy`` to ``top_lossy_5``,
       ``top_lost_block_report``, ``top_lost_block_report_2``
   * - DR-18
     - Pending-mask bits stay set after the cumulative ack passes their
       blocks, so an idle QP sends a SACK every coalescing timeout, and a
       freed block can be read as a later one.
     - high
     - Mask bits are cleared as their blocks are freed, the mask and the
       coalescing timer are cleared on idle release, QP error and QP reset,
       and the SACK builder reads only the current run.
     - ``top_idle_sack_quiet``, ``top_pending_mask_reset``; the delivery
       model's mutation ``mutation_mask_kept_past_cack``
   * - DR-19
     - With 64 paths every new hole asks for an immediate SACK, which takes
       about 16% of the wire at 256 bytes while the busy fraction still reads
       near 1.
     - high
     - No immediate SACK for a new hole; the count and the timeout follow the
       per-QP packet rate, and the throughput tests fail when control frames
       take more than 3% of the wire.
     - ``top_throughput_4096``, ``top_throughput_1024``,
       ``top_throughput_256``
   * - DR-20
     - A QP whose resource backoff runs, or whose path gate is closed, is
       taken from the retransmit queue, declined and queued again in every
       decision, so no new data leaves while it waits and the planes go
       idle; with the gate closed for good the attempt count never reaches
       the retry limit.
     - high
     - A QP in backoff joins the retransmit queue when the backoff ends, a
       QP with its path gate closed leaves the queue until the gate opens, a
       decision that declines an offer serves new data instead, and a held
       QP still counts ACK timeouts toward the retry limit.
     - ``top_rtx_offer_isolation``, ``top_no_path_command``
   * - DR-21
     - With marks or trims spread evenly over every path, nearly every SACK
       raises the score of some path and few lower one, so every path goes
       SKIP and, carrying no arrivals, stays there.
     - high
     - Scores decay as SACKs arrive, a path goes SKIP only when its score
       exceeds the QP's mean by the threshold, and a QP keeps a set minimum
       of selectable paths on each usable plane.
     - ``top_ecn_paths``, ``top_ecn_paths_ack_all``, ``top_ecn_even``,
       ``top_ecn_uniform_trim``
   * - DR-22
     - A requester QP reset and made ready at PSN 0 while its peer still
       holds cumulative ack 0x2C0 takes the peer's SACK as newer and moves
       its cumulative ack forward, so a Write completes with nothing placed.
       A SACK of the earlier connection still in the fabric does the same.
     - critical
     - A SACK whose cumulative ack or placed-through PSN lies beyond the
       next PSN is dropped whole and counted, bitmask bits beyond the next
       PSN are ignored, and the interface chapter states the QP reuse rule.
     - ``top_reset_one_side_stale``, ``top_stale_sack_inject``
   * - R2-1
     - The SACK reporting the final placed-through move is lost; the
       requester has nothing unacknowledged, so no timer runs and the Write
       never completes. A placement error ends the same way.
     - high
     - The ACK timer stays armed until the placed-through PSN reaches the
       next PSN and sends a reliability probe on expiry; a remote-error NACK
       applies by PSN even when the entry is freed.
     - ``tracker_lost_last_sack``, ``top_lost_last_sack``
   * - R2-2
     - A dead peer leaves every path ASSUMED_BAD; retransmits wait for a
       path and the attempt count stops below the limit, so the QP never
       errors and holds every in-flight entry.
     - high
     - Consecutive ACK timeouts without progress count toward the retry
       limit whether or not a retransmit was sent.
     - ``tracker_dead_peer``, ``top_dead_peer``
   * - R2-3
     - A retransmit's lines are pinned while it waits in the queue; a late
       SACK frees the entry, the pin is never released and the ring stops.
     - high
     - No pin while queued; residency is checked at commit and lines are
       pinned only from commit to framing, otherwise read again from host.
     - ``sched_random`` (residency window); ``top_rtx_pin_race``
   * - R2-4
     - Every path of a QP enters SKIP; rotations pass only on selection, so
       SKIP never ends and the QP hangs.
     - high
     - With no GOOD path on a usable plane, the lowest-scored SKIP path
       returns to GOOD at once.
     - ``path_all_skip``, ``top_all_skip``
   * - R2-5
     - A WriteIMM record still waiting for its CQE is overwritten by a new
       WriteIMM with the same slot.
     - high
     - The placed-through PSN passes a WriteIMM only after its record is in
       the CQE write queue; the requester counts a WriteIMM in flight until
       the placed-through PSN passes it.
     - ``deliver_imm_stall``, ``top_imm_stall``
   * - R2-6
     - A peer keeps a recovered plane masked, because updates are sent only
       on link down and may be lost or reordered.
     - medium
     - Every link change sends the full mask with a sequence number, repeated
       until the peer replies; older updates are ignored.
     - ``path_port_status``, ``top_port_status_race``
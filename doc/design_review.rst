Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and reviewed again later in the same way. Each
finding below was shown with a failing case and is fixed in the design. The
last column names the test or run that covers it; "planned" means that the
test is in the test plan but does not exist yet.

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
     - planned: MPR 1,024 with an unaligned cumulative ack, traffic up to the
       edge
   * - DR-2
     - Sprayed arrivals take a QP's later blocks while its cumulative-ack
       block is missing; the pool empties and nothing is ever freed.
     - high
     - A QP's blocks form one run from its cumulative-ack block; an arrival
       above the run allocates every missing block or is NACKed.
     - planned: pool nearly exhausted, many QPs, reordering
   * - DR-3
     - A retransmit's late write-back lands on an in-flight entry that was
       freed and reallocated to another QP.
     - high
     - Entries carry a generation count and stale write-backs are dropped;
       an entry's bytes count once.
     - planned: per-packet timer shorter than the round trip; tracker unit
       race
   * - DR-4
     - The scheduler closes the has-work gate while the work engine links a
       new message, and the wakeup is lost.
     - high
     - The work engine alone owns the gate and closes it only if the
       committed message is still the last in the list.
     - planned: many WQEs with prefetch refills racing the last packet
   * - DR-5
     - An MPR shrink pulls the edge below PSNs already sent; retransmits go
       beyond the new edge.
     - high
     - The edge never moves back; retransmits are checked at commit.
     - planned: MPR shrink with packets past the new edge in flight
   * - DR-6
     - Retransmits bypass the MPR edge.
     - high
     - As DR-5: the commit stage checks retransmits against the edge.
     - planned: as DR-5, with an assertion at commit
   * - DR-7
     - A commit already past the scheduler reaches the tracker after an
       error release; its block leaks and the QP is flushed twice.
     - high
     - Error release is a handshake through a marker on the command path;
       a QP enters error once.
     - planned: retry limit reached with commits in flight
   * - DR-8
     - A success CQE is written for data whose placement write later fails.
     - high
     - SACKs carry the placed-through PSN and the requester completes on
       it; a placement error sends a remote-error NACK.
     - planned: SLVERR on one placement write
   * - DR-9
     - A plane fails after commit and a command has no selectable path.
     - high
     - A path gate closes the QP; a command finding no path returns to the
       tracker as pending with its attempt unchanged.
     - planned: every path of one plane denied in mid-message; a one-plane
       profile
   * - DR-10
     - Payload credits held per packet limit 256-byte throughput to about
       10% of the target.
     - high
     - Credits are lines, freed as read; a packet starts on its first line.
     - planned: throughput targets at 1.2 microseconds memory latency
   * - DR-11
     - A double-width single-port payload buffer needs 1.21 accesses per
       cycle at 256 bytes.
     - high
     - Two single-width banks interleaved by line with a write skid.
     - planned: 256-byte throughput target; banked macros in synthesis
   * - DR-12
     - SACKs take 16% of the wire at 256-byte payloads.
     - high
     - Coalescing by packets, bytes and timeout; the throughput figure counts
       busy MAC time and reports the data share.
     - planned: throughput tests report the SACK share; feedback unit cases
   * - DR-13
     - The NACK-to-retransmit latency includes a host read of 562 cycles.
     - high
     - Sent lines stay resident; a resident retransmit needs no host read.
     - planned: NACK latency target at 1.2 microseconds
   * - DR-14
     - The message table cannot hold enough single-packet messages for long
       round trips.
     - medium
     - The message table holds the in-flight table plus 64 QPs' prefetch.
     - planned: 256-byte throughput at the longest fabric round trip
   * - R2-1
     - The SACK reporting the final placed-through move is lost; the
       requester has nothing unacknowledged, so no timer runs and the Write
       never completes. A placement error ends the same way.
     - high
     - The ACK timer stays armed until the placed-through PSN reaches the
       next PSN and sends a reliability probe on expiry; a remote-error NACK
       applies by PSN even when the entry is freed.
     - planned: drop the last SACK of a transfer; placement error after the
       cumulative ack
   * - R2-2
     - A dead peer leaves every path ASSUMED_BAD; retransmits wait for a
       path and the attempt count stops below the limit, so the QP never
       errors and holds every in-flight entry.
     - high
     - Consecutive ACK timeouts without progress count toward the retry
       limit whether or not a retransmit was sent.
     - planned: peer blackholed on every plane; QP error within the bound
   * - R2-3
     - A retransmit's lines are pinned while it waits in the queue; a late
       SACK frees the entry, the pin is never released and the ring stops.
     - high
     - No pin while queued; residency is checked at commit and lines are
       pinned only from commit to framing, otherwise read again from host.
     - planned: timer retransmit racing a late SACK, then sustained traffic
   * - R2-4
     - Every path of a QP enters SKIP; rotations pass only on selection, so
       SKIP never ends and the QP hangs.
     - high
     - With no GOOD path on a usable plane, the lowest-scored SKIP path
       returns to GOOD at once.
     - planned: path manager unit case with all paths marked
   * - R2-5
     - A WriteIMM record still waiting for its CQE is overwritten by a new
       WriteIMM with the same slot.
     - high
     - The placed-through PSN passes a WriteIMM only after its record is in
       the CQE write queue; the requester counts a WriteIMM in flight until
       the placed-through PSN passes it.
     - planned: responder CQE writes stalled for longer than a round trip
   * - R2-6
     - A peer keeps a recovered plane masked, because updates are sent only
       on link down and may be lost or reordered.
     - medium
     - Every link change sends the full mask with a sequence number, repeated
       until the peer replies; older updates are ignored.
     - planned: plane down and up with the first update lost and a delayed
       update reordered

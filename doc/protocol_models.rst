Protocol models
===============

Two Murphi models check the delivery protocol and the requester pipeline that
carries it, at the smallest sizes at which requests collide. The delivery
model (``model/delivery.m``) follows the messages between one requester QP
and its responder over a lossy fabric that reorders. The pipeline model
(``model/tracker.m``) follows the scheduler's commit stage and the tracker's
read and write stages clock by clock for two QPs that share the in-flight
entries and the requester blocks. Both check ownership, data, order and
progress. The rules they check are those of the delivery protocol chapter,
the transmit scheduler and requester reliability tracker chapters, and the
design chapter's section on credits and ownership.

``make model`` runs four configurations of the delivery model and two of the
pipeline model, eleven deliberate
mutations and one check of a property that the protocol does not keep
through ``model/run.sh``. Each model is
translated by rumur, compiled with ``cc -O2 -mcx16`` and explored with
``MODEL_THREADS`` threads (2 by default) under a limit of
``MODEL_TIME_LIMIT`` seconds (300 by default). ``MODEL_ONLY`` takes a
regular expression that selects checks by name, and the output goes to
``build/model``. A model passes only when the checker reports no error. Each
model also lists cover properties for the races it is meant to reach, and
rumur counts a cover that was never reached as an error, so a pass shows
that those races occurred. A time-out, a missing tool, a failed translation
or compilation, or a log without a state count fails the check. The target
runs outside CI.

Delivery model
--------------

The requester sends new PSNs below its edge, stops posting at a message
boundary, and applies SACKs and NACKs by the protocol's rules. A SACK's
bitmask covers one block at any base, and its bits at or above the
requester's cumulative ack apply from any SACK, stale or reordered. The
requester finds loss by trimmed and resource NACKs, by a per-packet timer on
every PSN of the window that is not SACKed, and by the ACK timer, which sends
a reliability probe and retransmits the oldest unacknowledged PSN. Every lost
PSN is marked pending and retransmitted on its own, lowest first, so a second
hole never waits for the repair of the first.

The responder classifies each packet in the protocol's order, keeps the
received bits, the cumulative ack, the edge and a pending mask with one bit
per block, queues the placement write that moves the cumulative ack and
moves the placed-through PSN when that write completes. Its run is the
cumulative ack's block and every block up to the highest arrival. A new
arrival marks its block pending, and a duplicate marks its own block pending
while the run holds it. A SACK reports the lowest pending block at or above
the cumulative ack's block and clears that bit, or, with no block pending,
the next block of the run in rotation. While both blocks of the run are held
and a block is pending, every second SACK takes the rotation block instead
(every fourth in the design). The model counts SACKs toward that turn only
while a block is pending, which moves the turn but not the bound, and keeps
the state count down. The coalescing timer may send a SACK
at any moment while a bit is set, which covers every packet count and
timeout. A duplicate, a probe, an MPR change and a move of the placed-through
PSN send a SACK at once. A probe first marks every block that holds a
received PSN pending, and the rest of its answer goes out under the
coalescing rule, which runs before any timer because timers wait for a clear
mask. Mask bits are cleared as the cumulative ack passes
their blocks, and the whole mask on idle release and on a QP error. The
responder grants one more block when an arrival reaches its top block and
shrinks the MPR once when the QP is idle.

The fabric has two paths. New packets alternate over them by PSN, and a
retransmit takes the path that its first transmission did not. Probes
alternate by the ACK timeout count, and replies take the lowest path that
has not failed, as the responder's control frames take only planes whose
link is up. Requests and replies wait in unordered slots, so any message can
overtake any other. The fabric may drop or trim a message, fail one path for
good with what it carries, fail both at once (the peer is gone) or fail one
placement write. The model runs in four configurations, each small enough
for the time limit: ``delivery`` with drops of requests and replies;
``delivery_trim`` with trims alone; ``delivery_shrink`` with the MPR shrink
and no fabric fault, which multiplies the state count by about three; and
``delivery_paths`` with one path failing, then possibly the other (the dead
peer), and the failed placement write, but no drop or trim. SACKs still go stale through reordering in
each.

A message that a state does not expect is an error: a SACK whose cumulative
ack or bitmask covers a PSN never sent, a placed-through PSN ahead of the
SACK's own cumulative ack, a NACK for a PSN or an attempt never sent, and a
remote-error NACK for a PSN that is already placed.

.. list-table:: Delivery model bounds
   :header-rows: 1

   * - item
     - bound
     - stands for
   * - PSN space
     - 16, compared in serial arithmetic with half space 8
     - 2^24
   * - block
     - 2 PSNs
     - 64 PSNs
   * - MPR
     - 2 or 4 PSNs (1 or 2 blocks), starting at 4
     - 1 to 16 blocks
   * - SACK bitmask
     - one block of 2 bits, at either block of the run
     - 64 bits at any of 16 blocks
   * - responder run
     - at most 2 blocks, from the cumulative ack's block
     - up to 16 blocks
   * - message
     - 2 packets
     - any length
   * - PSNs sent and not completed
     - at most 5, 4 in ``delivery``
     - the window and the message table
   * - SACK sequence number
     - 2 bits
     - 16 bits
   * - retry limit
     - 1 retransmit per PSN and 1 ACK timeout without progress
     - the QP context's retry limit
   * - placement writes that move the cumulative ack
     - 1 outstanding, which is also the receive buffer
     - 256 bursts and the plane receive buffers
   * - fabric
     - 2 request and 2 reply slots, in any order, over 2 paths
     - the paths, planes and switches
   * - timers
     - the per-packet timer of every PSN not SACKed and the ACK timer,
       expiring only when nothing is in flight and no mask bit is set
     - timeouts longer than the round trip and the coalescing timeout
   * - faults
     - 1 drop or early per-packet expiry in ``delivery``, 1 trim or early
       expiry in ``delivery_trim``, none in ``delivery_shrink`` and
       ``delivery_paths``
     - loss and trimming
   * - rotation turn
     - every second SACK while a block is pending and the run holds both
       blocks
     - every fourth SACK
   * - other events
     - 1 path failure, a dead peer and 1 failed placement write
       (``delivery_paths``), 1 MPR shrink (``delivery_shrink``)
     - the same

Every state is rotated so that the oldest incomplete message starts at PSN
12, which makes states that differ only by a PSN offset one state and makes
every window of more than four PSNs cross the wrap from 15 to 0. Fields that
are not in use are left undefined, so states that differ only in dead values
are also one state.

.. list-table:: Delivery model properties
   :header-rows: 1

   * - property
     - kind
     - meaning
   * - ``psn at or beyond the requester edge``, ``psn at or beyond the
       responder edge``, ``psn at or beyond cumulative ack plus largest mpr``
     - assertion on every data send
     - no PSN, new or retransmitted, is sent at or beyond either side's edge
   * - ``requester edge within responder edge``
     - invariant
     - the requester never believes in a larger window than the responder
       grants, through MPR grants, shrinks and stale SACKs
   * - ``acknowledgment pointers ordered``
     - invariant
     - completed, placed-through, cumulative ack and next PSN keep their
       order on each side, and the requester never runs ahead of the
       responder
   * - ``packet placed twice``, ``duplicate of a packet never placed``
     - assertion at the responder
     - each PSN is placed exactly once
   * - ``success completion for data not in memory``, ``message completed
       twice``
     - assertion at requester completion
     - a Write completes with success only after all its data reached
       memory, and exactly once (the model's requester completes in PSN
       order by construction, so order itself is not a check)
   * - ``pending mask within the run``
     - invariant
     - no mask bit outlives the block it stands for
   * - ``received psn never reported``
     - assertion on a per-packet expiry with nothing in flight
     - every PSN that reached the responder went out in at least one SACK
       before the fabric fell quiet
   * - ``quiescent or qp error``
     - liveness
     - from every reachable state the requester can reach a state in which
       every posted Write has completed and the responder's mask is clear,
       or its QP is in error

Its covers are a window that crosses the PSN wrap, a lost last SACK (every
PSN acknowledged, the final placed-through move lost and nothing in flight),
a remote-error NACK for a PSN below the requester's cumulative ack, a dead
peer with data outstanding, one path failed with data outstanding, an MPR
shrink with PSNs beyond the new edge in
flight, a stale SACK in flight, a SACK that reports a block above its own
cumulative ack's block, a loss found above the cumulative ack, and a trimmed
retransmission. Each configuration leaves out the covers of the features it
switches off.

The liveness property is checked as "can always still reach", which finds
deadlock and livelock that no schedule escapes. The checker's own deadlock
detection is off in both models, because a finished run has no rule left to
fire, and the liveness properties take its place.

The model leaves out the following.

- Path states, scores, the only-GOOD rule and the requester's choice among
  more than two paths. A path failure, a dead peer or a failed placement
  write together with a drop, a trim or the MPR shrink, and a trim together
  with a drop. The requester keeps sending on a failed
  path, as a sender that has not yet learned of a remote failure does.
- The order of the ACK timer and the per-packet timers. Both may expire
  whenever the fabric is quiet, although the timer defaults make the ACK
  timer's probe come first (interface chapter, Timer defaults).
- An MPR shrink together with a lost, trimmed or early-expired packet, a
  dead peer or a failed placement write.
- Timer expiries while packets are in flight, apart from the one early
  expiry, so the model cannot follow a lost report while traffic keeps
  flowing.
- The separate resource retry limit and its backoff. A resource NACK is
  handled like a trimmed one and counts against the same retry limit.
- ACK timeout growth, access NACKs, WriteIMM records and limits, congestion
  fields and more than one QP.
- QP reset and ready with a starting PSN. A run is one connection from
  reset.
- The requester after its QP has entered error. The run stops there, so
  packets still in flight are not followed to the responder.

Pipeline model
--------------

One rule firing is one clock. In each clock the scheduler takes at most one
action, in the admission order of the scheduler chapter: an error marker for
a QP in error, a retransmit, a release confirmation, or a data commit. Each
action that reaches the tracker is a commit copy and travels in commit order
through a two-entry copy path. The tracker reads a QP's state in one clock
and writes it in the next, and the value written is visible to the read of
the same clock, which is the forwarding that the tracker chapter requires.
Its port takes a timer expiry first, then a commit copy, then a SACK.

The tracker state is the per-QP row (cumulative ack, next PSN, the block map
of two window slots, the SACKed bits and the PSN slots), the in-flight entries
with their generation and attempt, the block owners and the timer nodes. A
data commit allocates an entry and, when flagged, a block. A SACK frees the
entries of every newly acknowledged PSN and each block that the cumulative
ack has passed, moves the scheduler's edge, and asks for a release when the
QP is idle and still holds its block. A timer expiry whose generation still
matches either offers a retransmit, raises the QP's error at the retry limit,
or relinks its node when the QP's retransmit slot is taken. A retransmit
commit carries the entry, generation and attempt of its offer and updates the
entry only if the generation still matches. The error marker releases every
entry and block of its QP. Credits for entries and blocks return to the
scheduler in the clock after their release.

.. list-table:: Pipeline model bounds
   :header-rows: 1

   * - item
     - bound
     - stands for
   * - QPs
     - 2, symmetric
     - 4,096 or 256
   * - in-flight entries
     - 2, symmetric
     - 4,096 or 1,024
   * - requester blocks
     - 2, symmetric, of 2 PSNs each. With an MPR of one block a QP holds at
       most one block, so a second run (``tracker_one_block``) has a single
       block, for which a QP must wait until an idle QP releases it
     - 512 or 128 blocks of 64 PSNs
   * - PSN space, MPR, block map
     - 8, 2 PSNs (1 block), 2 window slots
     - 2^24, 1 to 16 blocks, 16 slots
   * - retry limit
     - 1
     - the QP context's retry limit
   * - generation
     - 1 bit
     - 4 bits
   * - commit-copy path
     - 2 entries
     - the command queue, path manager and tracker input
   * - SACK
     - a new cumulative ack anywhere up to the next PSN recorded by the
       tracker, and at most one selective bit above it
     - the 64-bit bitmask
   * - timer
     - any linked node may expire in any clock, one expiry waiting at a time
     - the timer wheel

Each QP is rotated so that its cumulative ack lies in the first block, and
the entries, blocks and QPs are scalarsets, so states that differ by a PSN
offset or by the numbering of entries, blocks or QPs are one state.

.. list-table:: Pipeline model properties
   :header-rows: 1

   * - property
     - kind
     - meaning
   * - ``entry owned by one psn``, ``slot names its own entry``
     - invariant
     - every live entry is named by exactly the PSN slot of its QP and PSN,
       and every slot names a live entry of its own QP and PSN
   * - ``block owned by one qp``, ``map names an owned block``
     - invariant
     - every allocated block is mapped by its owner only, and every map
       slot names a block its QP owns
   * - ``entry credits conserved``, ``block credits conserved``
     - invariant
     - the scheduler's credits, the credits on their way back, the commits
       in the copy path and the tracker's allocations add up to the table
       size in every clock
   * - ``commit copies out of order``, ``commit without its block``,
       ``commit into another block``, ``credited commit finds no entry``,
       ``credited commit finds no block``
     - assertion on a data commit
     - commits arrive in PSN order, on a block the QP holds, and a credit
       always finds a free entry and block
   * - ``psn freed twice``, ``acknowledgment frees an entry it does not own``
     - assertion on every free
     - each PSN's entry is freed once, by an acknowledgment of that PSN
   * - ``retransmit write-back lands on another packet``, ``retransmit
       write-back goes backwards``
     - assertion on a retransmit commit
     - a matching generation always means the same packet, and attempts
       only grow
   * - ``release of a block in use``, ``release of a block not held``
     - assertion on a release commit
     - a confirmed release finds the QP idle and holding its block
   * - ``commit copy after the error marker``
     - assertion on every commit copy
     - no commit of a QP follows its error marker
   * - ``retransmit at or beyond the edge``, ``commit without credit``
     - assertion at the scheduler
     - a retransmit is below the edge and at most two windows under it, and
       a data commit, which only its guard keeps below the edge, has its
       credits
   * - ``quiescent with every credit home``
     - liveness
     - from every reachable state the pipeline can drain, with every entry
       and block credit back at the scheduler

Its covers are a retransmit commit reaching a freed entry and one reaching
an entry reallocated to another packet, a release request racing a commit of
its QP, a commit still on its way when its QP is closed, and two SACKs of one
QP back to back.

The model leaves out: the tracker's third stage and two-cycle forwarding
(one read stage and one write stage stand for E0 to E2), the block walk (a
SACK and an error marker are applied whole in one write), the round robin of
the tracker's sources (the fixed order above), NACKs, the ACK timer and
probes, the scheduler's turn queue and decision slots, deficit round robin,
the message table, line credits and pins, WriteIMM limits, the edge event's
delay (the SACK's write sets the scheduler's edge at once, and a later edge
only holds commits back), QP reset and ready, the paths, and the retransmit
queue (a matching expiry relinks its node while the QP's retransmit slot is
taken, where the tracker marks the PSN pending for its offer search). With an MPR of
one block every PSN in flight lies in the cumulative ack's block, so the model
never reaches a per-packet expiry above that block. The tracker treats such an
expiry as a loss like any other, and the per-packet timer of the delivery
model, whose MPR reaches two blocks, applies to PSNs in either block.

Deliberate mutations
--------------------

The mutations below are deliberate test bugs. ``model/run.sh`` applies each
one with ``sed`` to a copy of the model in the build folder, never to the
models themselves, and checks that the checker then fails with the named
message. For a shorter liveness search the delivery copies also switch off
features that their case does not need (MPR shrink, dead peer, placement
failure, trimming or the covers, as listed in the script). An edit that does
not apply fails the check.

.. list-table::
   :header-rows: 1

   * - mutation
     - change
     - expected failure
     - what it shows
     - test of the same case
   * - ``mutation_no_probe``
     - the ACK timer runs only while a PSN is unacknowledged
     - ``quiescent or qp error`` violated
     - a requester whose last SACK is lost after every PSN was acknowledged
       never completes its Write
     - ``tracker_lost_last_sack``, ``top_lost_last_sack``
   * - ``mutation_probe_not_counted``
     - an ACK timeout counts toward the retry limit only when a PSN is
       unacknowledged, with no fabric faults
     - ``quiescent or qp error`` violated
     - a peer that dies after acknowledging every PSN but before the final
       placed-through move leaves the requester probing forever
     - no test yet
   * - ``mutation_remote_error_by_attempt``
     - a remote-error NACK whose PSN has no live entry is flagged
     - ``remote error for a freed entry``
     - a remote-error NACK usually arrives after the cumulative ack freed its
       entry, so it must be applied by PSN
     - ``tracker_nack_reasons``
   * - ``mutation_window_fields_by_sequence``
     - window fields apply by sequence number alone
     - an edge property
     - see the findings below
     - no test, because the case lies outside the bound that the protocol
       chapter states
   * - ``mutation_mask_kept_past_cack``
     - mask bits are not cleared as the cumulative ack passes their blocks
       (idle release still clears the whole mask)
     - ``pending mask within the run``
     - a freed block keeps its bit, which one lap later stands for another
       block
     - ``top_idle_sack_quiet``, ``top_pending_mask_reset``
   * - ``mutation_sack_clears_mask``
     - a SACK clears the whole pending mask instead of its own block's bit
     - ``received psn never reported``
     - with a hole at 12 and arrivals in two blocks, the SACK for the lower
       block also clears the upper one, whose bits are never sent, and the
       per-packet timer resends a placed PSN
     - ``top_hole_in_ack_block``
   * - ``mutation_no_forwarding``
     - the tracker's read takes the row as it was before the previous write
     - an ownership or order property
     - a SACK read in the clock in which a commit of its QP is written
       writes the row back without the commit, leaving a live entry that no
       slot names
     - no test yet
   * - ``mutation_no_forwarding_sack``
     - as above, for SACKs only
     - an ownership property
     - the same trace, so forwarding to a SACK alone is already needed
     - no test yet
   * - ``mutation_no_generation``
     - a retransmit commit updates its entry whatever the generation
     - ``retransmit write-back lands on another packet``
     - an entry freed and reallocated while its retransmit was on its way
       takes another packet's attempt and timer
     - ``tracker_generation_race``
   * - ``mutation_release_unconfirmed``
     - the scheduler confirms every release request
     - ``release of a block in use``
     - a release request racing a commit of the same QP must be dropped
     - ``sched_random`` (release requests racing commits, each confirmation
       checked against the QP's next PSN and the blocks it holds)
   * - ``mutation_release_before_marker``
     - the tracker releases a QP when it raises the error itself
     - ``commit copy after the error marker``
     - commits already on their way find their QP released
     - ``tracker_error_marker``

Measured run
------------

The figures below are from one run of ``make model`` with two threads, after
the delivery model began to answer a probe with every block that holds a
received PSN. The machine's one-minute load average was between 13 and 24 on
eight cores, so the times are upper figures. State counts of a passing check
do not depend on the thread count. A failing check's count is the number of
states explored when its error was found, which varies from run to run with
two threads.

.. list-table::
   :header-rows: 1

   * - check
     - result
     - states
     - checker time
   * - ``delivery``
     - no error
     - 934,055
     - 106 s
   * - ``delivery_trim``
     - no error
     - 872,510
     - 41 s
   * - ``delivery_shrink``
     - no error
     - 514,366
     - 24 s
   * - ``delivery_paths``
     - no error
     - 798,590
     - 38 s
   * - ``tracker``
     - no error
     - 839,787
     - 74 s
   * - ``tracker_one_block``
     - no error
     - 90,789
     - 13 s
   * - ``delivery_lost_report``
     - fails as expected
     - 96
     - under 1 s
   * - ``mutation_no_probe``
     - fails as expected
     - 1,141,574
     - 55 s
   * - ``mutation_probe_not_counted``
     - fails as expected
     - 208,682
     - 10 s
   * - ``mutation_remote_error_by_attempt``
     - fails as expected
     - 2,446
     - under 1 s
   * - ``mutation_window_fields_by_sequence``
     - fails as expected
     - 1,069
     - under 1 s
   * - ``mutation_mask_kept_past_cack``
     - fails as expected
     - 3,021
     - under 1 s
   * - ``mutation_sack_clears_mask``
     - fails as expected
     - 2,934
     - under 1 s
   * - ``mutation_no_forwarding``
     - fails as expected
     - 107
     - under 1 s
   * - ``mutation_no_forwarding_sack``
     - fails as expected
     - 382
     - under 1 s
   * - ``mutation_no_generation``
     - fails as expected
     - 3,583
     - under 1 s
   * - ``mutation_release_unconfirmed``
     - fails as expected
     - 3,297
     - under 1 s
   * - ``mutation_release_before_marker``
     - fails as expected
     - 3,009
     - under 1 s

The whole target took about 9 minutes. Every configuration passed, and the
lost-report check and every mutation failed with the expected message. The trace of
``delivery_lost_report`` was read in this run and shows the single-packet
case described below. The traces of ``mutation_mask_kept_past_cack`` and
``mutation_sack_clears_mask`` were read in an earlier run and were not read
again.

With the MPR shrink in the same run as every fault, the delivery model grew
past 3,300,000 states without finishing its exploration inside the time
limit, which is why the shrink has a configuration of its own.

Findings and choices
--------------------

The check ``delivery_lost_report`` asks whether a PSN that reached the
responder can be retransmitted only because the SACK that reported it was
lost. It is not a mutation: the sed edit turns on an assertion at every
per-packet expiry with nothing in flight, and the check passes when the
checker finds a case. The shortest case is a single packet. PSN 12 arrives
and moves the cumulative ack to 13, its placement write completes and the
SACK with cumulative ack and placed-through 13 leaves and is dropped. No bit
is pending, so the responder sends nothing more, and the per-packet timer of
12 expires before the ACK timer and resends a placed PSN. Once the arrivals
of a burst stop, nothing reports a lost tail until the ACK timer's probe.
The timer defaults make that probe come first (interface chapter, Timer
defaults), and at them ``top_last_report_lost`` sees no per-packet resend,
because the probe's SACK carries the final cumulative ack. The ACK timeout
itself still retransmits the oldest unacknowledged PSN, which had arrived
(known issues). The model does not order the two
timers, so this check still fails on the same case. With the order kept, the
case in which the lost report was of one block of a run of several is closed
by the rule that a probe is answered with every block that holds a received
PSN, and ``top_lost_block_report`` drives it at top level. The model was not
run with the timers ordered, so it does not show that case or its closure. The assertion ``received psn never reported`` holds in
every configuration, so every arrival is sent in some SACK before the fabric
falls quiet, and the weakness lies only in what follows a lost report.

The model cannot measure how long the bits of a lost SACK stay unreported
while traffic keeps flowing, because its timers expire only when the fabric
is quiet. The rotation turn gives the bound instead: every fourth SACK of a
QP reports the next block of its run in rotation, so a block of a run of
16 is reported again within 64 SACKs of the QP even while steady arrivals
keep other blocks pending. ``deliver_sack_dropped_busy`` keeps a block
pending with duplicates after a lost SACK and checks that the lost block
comes again within four SACKs per block of the run, and
``top_sack_drop_above_hole`` drives the case at top level.

A duplicate whose block the run no longer holds (below the cumulative ack's
block, or on a QP that has released its blocks) marks nothing, and its
immediate SACK reports the lowest pending block or the rotation block as any
other SACK does.

The models confirm these rules of the delivery protocol chapter, each by a
mutation that breaks it: the ACK timer stays armed until the placed-through
PSN reaches the next PSN, every ACK timeout without progress counts toward
the retry limit, a remote-error NACK is applied by PSN, a retransmit's
update of its entry is matched by generation, an unconfirmed release is
dropped, and every unit waits for the error marker before it releases a QP.

Checking the models against the specification changed them in five places,
where the specification decided:

- A retransmit commit reaches the tracker in commit order with the other
  commits. An earlier version sent it on a path of its own that overtook
  them.
- The scheduler admits a retransmit ahead of a release request, as its
  admission order states. An earlier version had the opposite order.
- A release request that the scheduler does not confirm is dropped, and the
  tracker asks again on the next SACK that finds the QP idle with its block.
  An earlier version sent the refusal to the tracker as a command and kept a
  flag against a second request.
- New data waits only while a retransmit is offered. An earlier version also
  held it while a retransmit was on its way to the tracker, a stall that the
  scheduler does not have.
- A packet that finds no receive buffer gets a resource NACK ahead of the
  duplicate check, as in the responder's classification order. An earlier
  version checked for a duplicate first. A duplicate that finds no buffer is
  therefore NACKed, and the requester retransmits it once more if its
  attempt still matches, which the model shows to be harmless.

The writers had to decide the following, and the protocol chapter now states
the rules behind them.

- Sequence numbers of SACKs. With a 2-bit sequence number, the requester's
  last applied number falls half the space behind after two SACKs it did not
  apply, and a SACK that moves the cumulative ack then looks old. Its smaller
  MPR is not applied and the requester's edge passes the responder's
  (``mutation_window_fields_by_sequence``). A SACK that moves the cumulative
  ack was sent after every SACK the requester has applied, so the model
  treats it as newer, which is what the sequence rule gives whenever no
  number wraps. The design needs the same bound at 16 bits: no more than
  2^15 SACKs of a QP may go unapplied. The protocol chapter gives the count
  that keeps it.
- Fabric lifetime. Serial comparison needs every packet and reply to leave
  the fabric before its PSN is half the space old. The model removes a
  request or reply once the next PSN is 8 past it, and a SACK once two newer
  SACKs exist, and the protocol chapter states the lifetime the design
  relies on.
- Timers expire only when nothing is in flight, which stands for timeouts
  longer than the round trip. One early per-packet expiry, of a packet still
  in the fabric, is allowed within the fault budget.
- The tracker takes a waiting timer expiry ahead of other work. With the
  expiry free to wait behind any number of commits and SACKs, a version of
  the model found an expiry of an entry's earlier life that matched again
  after the entry was freed and reallocated twice, because the generation
  has one bit. The tracker's round robin bounds that wait to a few
  operations, and its expiry queue holds four, so far fewer reallocations
  can happen than its 4-bit generation counts.
- A release request is repeated on every SACK that finds the QP idle with
  its block. The scheduler's checks of the next PSN and of the block held
  keep a racing or repeated request from being confirmed, and confirming
  every request fails on a racing commit (``mutation_release_unconfirmed``).
  The scheduler stand-in of the tracker testbench checks the PSN only, so a
  repeated request would be confirmed twice there.

The pipeline model was also run once with the order between commit copies
and SACKs left open and the expiry first, which lets a SACK pass a waiting
commit copy as the round robin does. It found no error in 2,065,748 states,
in 456 s on two threads, beyond the time limit, so ``make model`` runs the
fixed order.

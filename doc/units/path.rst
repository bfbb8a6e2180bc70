Path manager
============

The path manager (``lug_path``) gives every committed command its path, the
entropy value (EV) and plane it will travel on, and forwards it to the fetch
unit with a copy each to the tracker and the congestion controller. It keeps
a 2-bit state, a loss count and a score for each of the 64 paths of every QP,
applies the ECN, trim and timeout reports of the congestion controller and
the tracker to them, probes paths it assumes bad, owns the QP's path gate in
the scheduler, and exchanges port status updates with the peers.

Every operation (a command, a path report, a received header, a probe, a port
status send, a gate walk step, a QP state event or a configuration access)
runs through one in-order pipeline that reads the QP's rows in the even cycle
it issues and writes them in the odd cycle three cycles later. One operation
issues every two cycles, which matches the scheduler's decision rate, so the
single-port RAMs see one read and one write per slot and never both in one
cycle.

.. list-table:: Module files
   :header-rows: 1

   * - module
     - contents
   * - ``lug_path``
     - the stages and the peer records, connected
   * - ``lug_path_front``
     - stage 0: registered plane inputs, the tick count, the command hold
       queue, row and GID RAMs, stage 1 registers
   * - ``lug_path_issue``
     - input registers, the held configuration request and header, slot
       arbitration, header decode
   * - ``lug_path_mid``
     - stages 1 and 2: profile and sequence RAMs, GID way compare,
       forwarding, stage 2 and 3 registers
   * - ``lug_path_cand``
     - stage 2: usable and preferred paths, the lowest-scored SKIP paths,
       the raised score and both sides of its SKIP test
   * - ``lug_path_exec``
     - stage 3: the rotating pick and every operation's update of the rows
   * - ``lug_path_decide``
     - stage 3: per-QP flags, settings, EV RAM, totals
   * - ``lug_path_cfg``
     - configuration table decode, writes and answers
   * - ``lug_path_lists``
     - lists of closed gates and of QPs to probe, the gate walk count
   * - ``lug_path_peer``
     - peer records, local port mask and sequence, port status rounds, plane
       events
   * - ``lug_path_emit``
     - stage 4: the command with its path, endpoint frames, gate events,
       configuration answers
   * - ``lug_path_out``
     - output queues and the three-way command fork
   * - ``lug_path_tail``
     - stage 4 registers, the output stage and its queues
   * - ``lug_path_pkg``
     - unit-internal types, table row numbers, reset values

Selection
---------

A data or retransmit command reads its QP's path row, the QP's profile and
the port mask of the QP's peer. A path is usable when its profile entry is
valid and its plane is up both locally (``plane_up_i`` and the plane enable)
and in the peer's mask. Among the usable GOOD paths the manager prefers, in
this order:

#. paths whose plane the framer does not report as high (``egress_high_i``,
   registered once) and that are not the command's original path,
#. paths that are not the original path,
#. any usable GOOD path.

Only a retransmit (``CmdRtx`` with ``avoid_valid``) has an original path,
which the scheduler copies from the tracker's retransmit offer. Within the
first non-empty class the pick is the lowest path index at or after the QP's
rotation pointer, or the lowest index when none lies after it. The pointer
then moves to the pick plus one, modulo 64. ``QpReady`` sets the pointer to
the QP index modulo *S*, where *S* is the smallest power of two above the
highest valid entry of the QP's profile (*S* is 1 when only entry 0 is valid
or none is). QPs that the scheduler serves in turn therefore start on
different planes instead of all on the plane of entry 0. A QP whose context
(``TblQpc``) has not been written since reset has no defined profile, and
``QpReady`` sets its pointer to 0. A rotation ends when the pick
wrapped past the pointer or is path 63. At the end of a rotation every SKIP
path's score drops by one, and a SKIP path whose score was 1 or 0 returns to
GOOD with score 0. GOOD scores do not change at the end of a rotation.

When the QP has no usable GOOD path but has usable SKIP paths, the SKIP path
with the lowest score returns to GOOD with score 0 and is picked at once,
taking the rotating pick among equal scores. Because a SKIP path's score
counts the rotations it still has to wait, this is the path nearest to its
return. Without this rule a QP whose paths were all SKIP would never end a
rotation and would hang.

The command leaves with ``path``, ``plane`` and ``ev`` filled in from the
profile entry. A command that finds neither a GOOD nor a SKIP usable path
leaves with ``no_path`` set and the three path fields zero, so the fetch unit
frees its lines and the tracker marks the PSN pending with its attempt
unchanged. Error and release markers (``CmdErr``, ``CmdRelease``) pass
through unchanged and keep their place in the command order. Every command
is offered to the fetch unit, the tracker and the congestion controller at
once, and each consumer takes it in its own time; the next command is offered
when all three have taken it.

A QP's own commands never overtake each other, and neither do commands and
markers of different QPs.

A QP is live from its ``QpReady`` to its ``QpReset``. A command of a QP that
is not live leaves with ``no_path`` and the path fields zero, and changes no
row, gate, list or total other than the count of commands without a path.
Such commands were committed before the QP's error and were still queued
ahead of the unit when its state events arrived, which they do not hold back,
because state events issue first. They always precede the QP's ``CmdErr``
marker.

Scores, SKIP and losses
-----------------------

A GOOD path's score (0 to 15) rises when the QP's SACKs name it as marked
and falls when they name it clean and as SACKs arrive. The congestion controller sends one
report per SACK on ``cc_evt_i`` for the path the SACK reflects:
``PathEvtEcn`` with the SACK's marked count as weight (saturated at 255) when
its marked flag is set, ``PathEvtClean`` when it is clear. The tracker sends
``PathEvtTrim`` with weight 1 on ``trk_evt_i`` for the path of a trimmed
NACK. The reports change only a path that is GOOD and a valid entry of the
QP's profile (a scored path):

.. list-table:: Score reports
   :header-rows: 1

   * - report
     - effect on a scored path
   * - ``PathEvtEcn``, ``PathEvtTrim``
     - the score rises by the weight, taken as 1 when it is 0 and as 4 when
       it is above 4, saturating at 15; then the SKIP test below
   * - ``PathEvtClean``
     - the score drops by one, not below zero

The raised path goes SKIP when its score exceeds the QP's mean score by more
than the profile's score limit *L* and its plane keeps more than the profile's
minimum of GOOD paths. With *N* the number of scored paths and *S* the sum of
their scores, both taken after the raise, the test is

   score x *N* > *S* + *L* x *N*

and the plane condition is that more than ``min_good`` of the profile's valid
entries on the raised path's plane are GOOD, the raised path included. A path
that goes SKIP takes the profile's SKIP rotation count as its score (1 if the
setting is 0), which the rotation ends count down. Only the raised path is
tested, so a path stays GOOD when the QP's mean falls below it, until it is
raised again. A path that is the only scored path never exceeds its own mean, and
neither does any path when every path is raised alike, so marks or trims
common to every path (incast at the receiver, uniform trimming) leave the
rotation alone and act only through the congestion window.

Every ``PathEvtEcn`` and ``PathEvtClean`` report of a live QP counts one SACK
in the QP's 4-bit SACK count, whichever path it names and whether or not
that path is scored. When the incremented count is at least the profile's
decay period *D*, it returns to zero and, after the report's own update,
every GOOD path of the QP whose score is above zero loses one. A period of 0
disables the decay (the count still runs and wraps at 16). Trims do not count. ``QpReady``
clears the count. The whole path row is read and written in one operation,
so the decay needs no walk over the QP's paths.

Stage 2 sums the scores and counts the scored paths of the row it forwards,
counts the GOOD valid entries on the reported path's plane, and forms both
sides of the test rewritten for the sum before the raise, ``score_new x
(N - 1) + score_old`` and ``S_old + L x N``. Stage 3 compares them, so no
divide is needed and the sum is never stored.

Expected share
~~~~~~~~~~~~~~

Take one QP over eight paths on two planes (even paths on plane 0), the
reset settings (*L* 4, SKIP rotation count 4, ``min_good`` 2, *D* 8), every
packet on paths 0 and 1 marked, and a SACK after every 16th packet that names
the path of its latest marked packet with the marked count, or of its last
packet with the flag clear. Applying the rules of this chapter to strict
rotation, packet by packet, the marked paths carry 0.67 of the unmarked
paths' mean share in steady state, whatever the starting pointer, and 0.66
with a SACK every four packets. ``dv/unit/path/ecn_share.py`` makes this
computation (``python3 dv/unit/path/ecn_share.py``). Path 1 goes SKIP first,
because with a fixed SACK phase the latest marked packet is on path 1 while
both marked paths are GOOD; path 0 is named only while path 1 is SKIP.
``path_ecn_paths`` drives the unit with the same traffic and SACKs and
measures 333 and 247 commands on the marked paths against 436 or 437 on each
other path over its 200 SACKs, a share of 0.664.

At the top level (``make test``), four QPs share the fabric, and the window,
reordering and SACK timeouts break the strict rotation. With the responder
and tracker that fill the reflected path, ``top_ecn_paths`` measured a
marked share of 0.714 at the reset coalescing settings,
``top_ecn_paths_ack_all`` 0.708 and ``top_ecn_paths_sack4`` (a SACK every four
data packets) 0.730, against the tests' limit of 0.8.

A ``PathEvtTimeout`` report adds one to the loss count of a GOOD or SKIP path,
saturating at 3. When the count reaches the profile's loss limit (0 disables
the rule) the path becomes ASSUMED_BAD with loss count and score zero, the
manager posts ``EvtPathBad`` and queues the QP for probing. ``PathEvtAcked``
clears the loss count. The tracker does not send it at present, so loss
counts only fall when a path leaves ASSUMED_BAD or is written by software.

Reports take effect one at a time, in the order the unit takes them on
``trk_evt_i`` and ``cc_evt_i``, and a tracker report taken in the same cycle
as a congestion report takes effect first. The order matters because two
reports on one QP need not commute. A timeout that makes a path ASSUMED_BAD
ahead of a mark on the same path leaves the mark no path to raise, while the
mark first can send the path to SKIP and count it in totals word 5.

DENIED is set and cleared only through ``TblPathState``. The QP state event
``QpReady`` returns every path of the QP to GOOD with loss count and score
zero and sets its probe pointer to 0, so software writes DENIED after the QP
becomes ready.

Probes
------

A QP with ASSUMED_BAD paths waits in the probe queue, ordered by due time.
When the head is due, its operation picks the next ASSUMED_BAD path of the
profile on a usable plane, rotating from the QP's probe pointer, sends an EV
probe and queues the QP again for one probe interval later. A QP whose bad
paths all sit on unusable planes is queued again without a probe, and a QP
with no ASSUMED_BAD path left, or that is not ready, leaves the queue
without a probe. Each probe interval therefore probes one path per QP. A QP
already queued keeps its due tick when the probe interval is written, and
the new interval applies from its next probe.

.. list-table:: EV probe request (``ctrl_o``)
   :header-rows: 1

   * - field
     - value
   * - ``kind``, ``to_peer``, ``peer``
     - ``CtrlEpReq``, 1, the QP's peer index
   * - ``plane``, ``ev``
     - the probed path's plane and EV
   * - ``psn`` (request ID)
     - QP index times 64 plus path index
   * - ERTH
     - op ``EpPathProbe``, port mask the local mask, sequence a free-running
       count of the unit's probes, EV the path's EV, timestamp the
       registered time

A reply (``hdr_i``, ``OpEpReply`` with EETH op ``EpPathProbe``) is matched by
its request ID alone. A reply whose ID names a QP beyond the build or has
bits set above the QP field is dropped. If the path is still ASSUMED_BAD it
returns to GOOD with loss count and score zero and the manager posts
``EvtPathGood``, whether the QP is ready or not. Only a ready QP has its gate
reopened by the reply. A QP between ``QpReset`` and ``QpReady`` keeps its gate
flag, which ``QpReady`` clears.

Path gate
---------

The gate closes (``gate_o`` with ``GatePath`` and open 0) when a command finds
no usable GOOD or SKIP path. A flag in the QP's row records the closed gate,
and the QP enters the list of closed gates unless it is already listed, so
the list never holds a QP twice and never overflows. Commands the scheduler
committed before the close still arrive and leave with ``no_path``. A
command that finds a path while the flag is set reopens the gate itself.

A change that may make a path usable again opens gates without a scan of the
QPs:

- a local plane coming up, a peer's mask gaining a plane, a profile entry
  write and a peer table write start a walk of the closed list, in which
  every listed QP is read once, reopened when it has a selectable path and
  listed again otherwise,
- a probe reply and a ``TblPathState`` write reopen their own QP at once
  when it has a selectable path.

A QP that was reopened directly leaves the list when the walk next reaches
it. The walk counts the list length at its start plus the three slots in
flight, so a QP closed by a command already in the pipeline is visited too.

Port status
-----------

The local port mask is ``plane_up_i & plane_enable``, registered twice, so it
follows the inputs two cycles later. Every change
of it, up or down, increments the local 16-bit sequence, posts
``EvtPlaneDown`` or ``EvtPlaneUp`` for each plane that changed (info the new
mask, index the plane), marks every valid peer pending and starts a round.
A round sends one update to every pending peer in index order, and rounds
repeat every port status interval while any peer is pending. A peer stays
pending until it replies with the current sequence. A peer added to the peer
table is marked pending too, so that it learns the local mask once. When no
round is running, the insert starts one at once, and every pending peer is
sent an update in that round, however recent its last one. A peer added
while a round runs is sent before that round ends. Because the round may
already have passed its index, a round during which a peer was added ends
with a catch-up pass, in index order, over the pending peers that were added
and have not been sent yet. No other peer is sent twice in one round, and
the next round is due one interval after the last pass. A round already
waiting keeps its due tick when the port status interval is written.

.. list-table:: Port status update (``ctrl_o``)
   :header-rows: 1

   * - field
     - value
   * - ``kind``, ``to_peer``, ``peer``
     - ``CtrlEpReq``, 1, the peer index
   * - ``plane``
     - the lowest plane up locally and in the peer's mask, else the lowest
       plane up locally; nothing is sent while no local plane is up
   * - ``ev``
     - 0
   * - ``psn`` (request ID)
     - the peer index
   * - ERTH
     - op ``EpPortStatus``, port mask the local mask, sequence the local
       sequence, timestamp the registered time

A reply (``OpEpReply`` with EETH op ``EpPortStatus``) clears the pending mark
of the peer its request ID names when its sequence equals the local one, and
only such a reply counts in totals word 14. The comparison is made in stage 3,
which a held header can reach tens of cycles after ``hdr_i`` took it. A reply
taken just before a local change is therefore compared with the new sequence,
leaves the peer pending and is not counted, so the peer is sent the new mask.

A received update (``OpEpReq`` with ERTH op ``EpPortStatus``) finds its sender
by the source GID. The GID lookup is four-way set associative with
``NumPeers / 2`` sets, and the set index is the XOR fold of the GID in which
GID bit b goes to set index bit b modulo the set index width. A way matches
when it is valid, its GID equals the source GID and its peer still points at
that set and way. The mask is applied when the peer has no sequence yet or
the update's sequence is newer in 16-bit serial arithmetic than the last one
applied. An applied update that changes the mask posts ``EvtPortStatus``
(info the mask, index the peer); an update from an unknown GID posts
``EvtPeerMiss`` (info the arrival plane, index GID bits 15:0). Every update,
known, stale or unknown, is answered with ``CtrlEpReply`` with ``swap`` set:
the request's plane, EV and ID, destination MAC and GID the request's
sources, and EETH with the request's operation, sequence, EV and timestamp,
the local port mask and the service time (the registered time minus the
arrival timestamp). A stale or lost update therefore never leaves a recovered
plane masked, and the sender stops repeating. Port masks gate selection without
changing any path state.

The registered time is a copy of ``now_i`` taken at the unit's port, and the
unit reads the time nowhere else. A request's timestamp is therefore one
cycle older than ``now_i`` in the cycle the frame is built, and a reply's
service time is one less than the cycles from the header's arrival to that
cycle. The interface specification defines neither field to the cycle, and the
frame waits in the control queue after it is built in any case. The copy
keeps the time counter of the control unit off the service time subtraction,
a path that missed the clock when the small build's ``lug_top`` was
synthesized flat.

Pipeline
--------

.. list-table:: Stages
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - 0
     - even
     - choose the operation, read the QP's meta, path and statistics rows,
       read the GID set
   * - 1
     - odd
     - read the profile row with the QP's profile, look up the peer's mask,
       compare the GID ways
   * - 2
     - even
     - forward the rows written one slot earlier, usable masks, preference
       classes, lowest SKIP score, sum and count of the scored paths and the
       GOOD count on the reported path's plane, read the peer's last sequence
       and the per-QP flags
   * - 3
     - odd
     - rotating pick, row updates, RAM writes, flag and peer updates, EV
       read; list pushes are registered and reach the lists a cycle later
   * - 4
     - even
     - command, gate, control and event outputs, configuration answer

State events issue first, because a QP's initialization must precede its
first command. Commands and the other sources then take slots in turn when
both wait, and the other sources share a round robin: configuration,
received headers, tracker reports, congestion reports, probes, port status
sends and walk steps. Of a tracker report and a congestion report that both
wait, only the one taken first requests a slot, so reports keep the order
given under Scores, SKIP and losses. An operation issues only when its output
queues have room for it and the two operations ahead of it.

A command that finds a free even cycle, nothing held in its input register
and no state event arriving issues in the cycle of its handshake on ``cmd_i``.
A command pushed into an empty output queue is offered to the three consumers
in the same cycle, and it is stored only if one of them has not taken it.
From its handshake on ``cmd_i`` to ``fetch_cmd_valid_o`` a command alone took
4 to 5 cycles, and a command in a stream 4 to 7 cycles, in ``path_latency``
without output backpressure.

Read-modify-write hazards
~~~~~~~~~~~~~~~~~~~~~~~~~

An operation reads the QP rows two cycles before the operation one slot ahead
writes them. Stage 2 therefore takes the meta, path and statistics rows from
that operation's write when the QP matches, and otherwise from the RAM. An
operation two slots ahead has written before the read. The profile row and
the peer's mask are read in stage 1 from the unforwarded meta row, which is
safe because only a configuration write changes a QP's profile or peer or a
profile row, and every configuration write leaves the next slot empty. The
empty slot also keeps the profile RAM's stage-1 read and stage-3 write apart.
A QP whose context has not been written since reset reads profile 0, because
its meta row is undefined. Configuration requests and received headers are
held one at a time until their operation completes. A configuration request
issues no earlier than the cycle after it was taken, because its GID set is
registered in that cycle. Per-QP flags (live, context written, listed for the
gate, listed for probing) are flops written in stage 3 and read in stage 2
(the context flag also in stage 1). No stage 3 falls between an operation's
stage 2 and its stage 3, so it sees the flags of the slot ahead. Peer records
are flops written and read in stage 3.

Memories
--------

.. list-table:: RAMs (depth x width, large build / small build)
   :header-rows: 1

   * - RAM
     - large
     - small
     - use per operation
   * - QP meta row (profile, peer, pointers, gate flag, SACK count)
     - 4,096 x 38
     - 256 x 38
     - read in stage 0, written in stage 3
   * - path row (64 paths of state 2, loss 2, score 4 bits)
     - 4,096 x 512
     - 256 x 512
     - read in stage 0, written in stage 3
   * - per-QP selections per plane
     - 4,096 x 128
     - 256 x 64
     - read in stage 0, written in stage 3
   * - profile plane masks (one bit per entry and plane)
     - 32 x 256
     - 32 x 128
     - read in stage 1, written by configuration
   * - profile EVs
     - 2,048 x 16
     - 2,048 x 16
     - read in stage 3 after the pick
   * - GID sets (four ways of valid, peer, GID)
     - 128 x 548
     - 16 x 536
     - read in stage 0 for a received update or a peer access
   * - last sequence per peer
     - 256 x 16
     - 32 x 16
     - read in stage 2, written in stage 3
   * - closed gates list
     - 4,096 x 12
     - 256 x 8
     - one push and one pop per walk step
   * - probe queue (QP, due tick)
     - 4,096 x 28
     - 256 x 24
     - one pop and one push per probe

Every RAM sits behind ``lug_ram_sp`` (the lists behind ``lug_fifo_ram``),
which maps arrays over 4,096 bits onto the SRAM macros. Reads and writes of
the single-port RAMs fall in different cycles by construction, and the
pipeline asserts it. A profile row and a GID set read as empty until their
first write after reset, from a flag per row, because RAM contents are not
reset. The per-QP flags (live, context written, listed for the gate, listed for
probing) are flops, so reset leaves the lists consistent.

Configuration tables
--------------------

Every request is answered once, in order. A request waits for at most one
command slot and one turn of the round robin of the other six sources, and
then takes one cycle and five stages, so it is answered well within 64 cycles while the
gate queue drains; this bound follows from the design and was not measured
under full command load. A request with an unknown table or an index beyond
the table is answered with ``err`` and changes nothing.

.. list-table:: ``TblQpc`` (index QP, 0 to ``NumQp`` - 1)
   :header-rows: 1

   * - field
     - use
   * - ``path_profile``
     - the QP's profile
   * - ``peer``
     - the QP's peer; an index at or above ``NumPeers``, or a peer not in the
       peer table, has no port mask (all planes)

A read returns these two fields in the ``qpc_t`` layout and zeros elsewhere.

.. list-table:: ``TblPathProfile`` entry rows (index profile x 64 + entry, 0 to 2,047)
   :header-rows: 1

   * - bits
     - field
   * - 0
     - valid
   * - 9:8
     - plane; a valid entry with a plane beyond the build is refused with
       ``err``
   * - 31:16
     - EV

.. list-table:: ``TblPathProfile`` settings rows
   :header-rows: 1

   * - index
     - bits
     - field
     - reset
   * - 2,048 + profile
     - 3:0
     - score limit *L*: a raised path whose score exceeds the QP's mean by
       more than *L* goes SKIP (15 disables)
     - 4
   * - 2,048 + profile
     - 11:8
     - SKIP rotation count
     - 4
   * - 2,048 + profile
     - 17:16
     - loss limit: timeouts that make a path ASSUMED_BAD (0 disables)
     - 2
   * - 2,048 + profile
     - 27:24
     - ``min_good``: GOOD paths that marks never take from a plane
     - 2
   * - 2,048 + profile
     - 31:28
     - decay period *D* in SACKs (0 disables)
     - 8
   * - 2,080
     - 15:0
     - probe interval in ticks of ``tick_cycles``, at most 32,768
     - 16
   * - 2,080
     - 31:16
     - port status repeat interval in ticks, at most 32,768
     - 8

Software writes all 64 entries of a profile before a QP uses it. An entry
write changes the selection of commands that have already passed stage 1 at
most for those commands.

.. list-table:: ``TblPathState`` (index QP x 64 + path)
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - score
   * - 5:4
     - loss count
   * - 7:6
     - state (``path_state_e``): 0 GOOD, 1 SKIP, 2 DENIED, 3 ASSUMED_BAD

A write sets all three fields. Writing ASSUMED_BAD queues the QP for probing,
and writing GOOD or SKIP reopens a closed gate when the path is usable.

.. list-table:: ``TblPeerGid`` (index peer)
   :header-rows: 1

   * - bits
     - field
   * - 0
     - valid
   * - 159:32
     - source GID of the peer as it appears in its frames

A write with valid set inserts the GID into the lookup, resets the peer's
port mask to all planes, forgets its sequence and marks it pending for a port
status update. When the GID's set has no free way (a way is free when it is
invalid, stale, or this peer's own) the write is answered with ``err`` and the
peer is unchanged. A write with valid clear removes the peer.

.. list-table:: ``TblPeerMask`` (index peer, read only)
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - the peer's port mask (the build's planes, 0xF or 0x3, until an update
       is applied, zero for an invalid peer)
   * - 8
     - a sequence has been applied
   * - 9
     - a local port status update is pending for the peer
   * - 10
     - the peer is valid
   * - 31:16
     - last applied sequence (0 when none)
   * - 39:32
     - local port mask
   * - 63:48
     - local sequence

A write is answered with ``err``. A removed peer keeps bits 8 and 31:16
until it is inserted again, which clears them.

Statistics
~~~~~~~~~~

``TblStats`` rows 0 to ``NumQp`` - 1 hold a QP's counters and row ``NumQp``
the unit totals. ``QpReady`` clears the QP's row. A write loads the counters from the row, so software can
clear them. Every counter is 32 bits and saturates; the per-QP selections
wrap.

.. list-table:: ``TblStats`` per-QP row
   :header-rows: 1

   * - word
     - content
   * - 0 to ``NumPlanes`` - 1
     - commands sent on plane p
   * - 4 to 7
     - valid entries of the QP's profile whose path is in state GOOD, SKIP,
       DENIED, ASSUMED_BAD (read only)

.. list-table:: ``TblStats`` totals row
   :header-rows: 1

   * - word
     - content
   * - 0
     - commands with a path
   * - 1
     - commands without a path
   * - 2
     - markers (``CmdErr``, ``CmdRelease``) passed on, whatever the QP's state
   * - 3, 4
     - gate closes, gate opens
   * - 5
     - paths that a report sends to SKIP (``TblPathState`` writes do not
       count)
   * - 6
     - SKIP paths returned by the all-SKIP rule
   * - 7
     - paths entering ASSUMED_BAD
   * - 8, 9
     - probes sent, probe replies that restored a path
   * - 10
     - port status updates sent
   * - 11, 12, 13
     - received updates applied, stale, from unknown senders
   * - 14
     - port status replies with the current sequence
   * - 15
     - controller events dropped because the event queue was full

Controller events
-----------------

.. list-table::
   :header-rows: 1

   * - code
     - info
     - index
   * - ``EvtPlaneDown``, ``EvtPlaneUp``
     - new local mask
     - plane
   * - ``EvtPathBad``, ``EvtPathGood``
     - path
     - QP
   * - ``EvtPortStatus``
     - the peer's new mask
     - peer
   * - ``EvtPeerMiss``
     - arrival plane
     - source GID bits 15:0

Events wait in a six-entry queue followed by a two-entry output register; an
event that finds the queue full is dropped and
counted, so the pipeline never stalls on the controller.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - module
     - checks
   * - ``lug_path``
     - outputs known; one answer per request
   * - ``lug_path_front``
     - row reads only in even and writes only in odd cycles; no read and
       write of the GID RAM in one cycle; room in the command hold queue
   * - ``lug_path_decide``
     - flags read in stage 2 still current in stage 3; a QP listed once;
       commands only for live QPs or, after ``QpReset``, ahead of the QP's
       error marker; a command of a QP that is not live leaves without a path
       and writes nothing; a command without a path leaves the gate closed
   * - ``lug_path_lists``
     - room in the closed list and the probe queue
   * - ``lug_path_tail``
     - the held command belongs to the operation in stage 4
   * - ``lug_path_mid``
     - no read and write of the profile or sequence RAM in one cycle; rows
       forwarded only from an operation in stage 3
   * - ``lug_path_exec``
     - the pick is in the candidate mask (for commands of a ready QP that
       read its rows, because a marker finds stale stage registers); a picked path is GOOD after the
       update
   * - ``lug_path_cand``
     - the all-SKIP rule acts only without a usable GOOD path; candidates are
       usable
   * - ``lug_path_issue``
     - one source per slot, issue in even cycles only, a held request ends
       only after it issued, a command issued from ``cmd_i`` only with none
       held, the oldest waiting report at the head of the report order
   * - ``lug_path_out``
     - room on every push, handshake stability on every output, no event
       with code 0
   * - ``lug_path_peer``
     - a port status take only when offered, one peer record update per
       cycle

Verification
------------

The testbench ``dv/unit/path`` runs the unit against a transaction-level
model of this chapter (``lug_path_model.sv``) and compares every command on
all three outputs field by field, every gate event in order per QP, every
probe, port status update and reply, and every controller event. It ends
each test by reading every QP's statistics row, the path states of the first
four QPs and the totals, and comparing them with the model. To keep the
comparison exact it lets a QP's commands run back to back but never lets a
path report, probe reply or path state write for a QP overlap that QP's
commands, and it changes planes, peer masks and egress marks only with no
command in flight. A probe or port status frame built just before such a
change is accepted with either the old or the new choice. Outside
``path_report_order`` a QP has one path report in flight at a time.

.. list-table:: Tests (``dv/unit/path/tests.txt``)
   :header-rows: 1

   * - test
     - content
   * - ``path_random``, ``path_random_small``, ``path_many_qps``
     - random commands, retransmits and markers over 12 or 40 QPs with ECN,
       clean, trim, timeout and acknowledgment reports, probe replies, DENIED
       writes, plane changes, peer updates and egress marks; both builds
   * - ``path_backpressure``
     - the same with 60% backpressure on every output
   * - ``path_reset``
     - reset with traffic in flight, a request in the first cycle after it,
       then full reconfiguration and traffic
   * - ``path_rotation``
     - fairness (each of 16 paths 4 times in 64 commands, each of 5 paths 10
       times in 50), egress preference, GOOD scores kept and SKIP expiry over
       a 64-path rotation
   * - ``path_retransmit``
     - retransmits avoid the original path, and take it when it is the only
       usable one
   * - ``path_all_skip``
     - SKIP entry, expiry, marks on every path leaving GOOD paths, and the
       all-SKIP rule with equal and with different scores and on a one-path
       profile whose only path is marked again and again without leaving
       GOOD; markers right after the path states of a context not yet ready
       were written
   * - ``path_probe``
     - ASSUMED_BAD after two timeouts, probe rotation and rate, recovery by
       replies, a gate closed by all-bad paths and reopened by a reply, a
       reply between ``QpReset`` and ``QpReady``
   * - ``path_denied``
     - DENIED paths never picked and untouched by reports, then cleared
   * - ``path_plane_denied``, ``path_plane_denied_large``
     - every path of one plane denied in mid-message with other planes left,
       and with none left: commands without a path, gate closed and reopened
   * - ``path_single_plane``
     - a single-plane profile whose plane fails and recovers
   * - ``path_latency``, ``path_latency_budget``
     - commands alone and in a stream on an idle unit, the latency from
       ``cmd_i`` to ``fetch_cmd_valid_o`` against 5 and against 3 cycles
   * - ``path_ecn_paths``, ``path_ecn_paths_large``
     - paths 0 and 1 of eight marked on every command, one SACK report per
       16 commands built as the responder builds it: the marked paths' share
       below 0.8 of the others' (it prints the share), the plane minimum
       kept, and an even rotation again after marking stops
   * - ``path_ecn_even``
     - every path of eight marked alike in turn with weights of 4 and more:
       no path leaves GOOD and the rotation stays exactly even
   * - ``path_trim_even``
     - 32 trims per round spread evenly over 64 paths with a clean SACK per
       round: no path leaves GOOD
   * - ``path_plane_min``, ``path_plane_min_large``
     - the paths of one plane marked above the mean with ``min_good`` 0 to
       4: exactly the paths above the minimum go SKIP
   * - ``path_decay``
     - decay periods 0, 5, 10 and 15 with ECN, clean and trim reports on
       every path, states read back against the model, then SACKs naming a
       SKIP path until every GOOD score is zero and the SKIP count unchanged
   * - ``path_report_order``
     - 160 rounds, each of six tracker reports (timeouts and trims) and six
       congestion reports (marks and clean) on four paths of one QP sent
       together with the loss limit at 1, path states read after each
       round, and the SKIP total
   * - ``path_reset_race``, ``path_reset_race_large``
     - outputs blocked with data commands of one QP queued and some taken on
       ``cmd_i`` when its ``QpError`` and ``QpReset`` arrive, then its
       ``CmdErr`` marker: commands ahead of the reset take a path, every later
       one leaves without a path and with zero path fields, and the QP's
       statistics row and path states are unchanged, and at least one command
       taken before the reset must leave without a path
   * - ``path_port_status``, ``path_port_status_large``
     - local plane failure and recovery with repeats until replies, a lost
       first update on the way down and on the way up, replies with an old
       sequence, received updates with a
       lost and a reordered one, a peer with no plane left, an unknown
       sender, a full GID set, peer removal and reinsertion
   * - ``path_peer_insert``, ``path_peer_insert_large``
     - a round over 11 peers stalled by a held control output, and peer 1
       added again behind the round's cursor, with a port status interval
       of 4,000 cycles and no replies: peer 1 must be sent within 600
       cycles of the release and after every peer above it, and every other
       peer exactly once

Every test of this list and of the independent testbench
(``dv/unit/path_ind``) passes in the simulator on the present RTL except
``path_latency_budget``, a known issue. Seeds 100 to 109 of the small
build's ``random``, ``port_status`` and ``peer_insert`` tests, of the
independent testbench's mixed runs in the small build and of its peer runs
in both builds passed on the present RTL as well (60 runs). Under the
earlier scoring, in which a score above an absolute limit made a path SKIP
and scores leaked at rotation ends, the tests of both lists passed on seeds 20 to 27 (240 runs), and an
earlier sweep found one testbench fault, a model that kept a stale egress
mark across a reset, which is fixed. The testbench built and ran in
Verilator (small build) before the latency and timing changes and was not run
there again. As a check on the checks, faults were put into copies of the RTL
outside the repository before the scoring change: a missed rotation end at
path 63, a SKIP threshold off by one, a loss limit off by one, a lost avoid
rule, a SKIP recovery that ignores scores, a port status reply accepted with
any sequence, forwarding of the path or meta row removed, a probe reply
ignored while its QP is out of ready, and the input and output bypasses
removed (against ``path_latency``). Each made at least one test fail. For
the present scoring, four faults were put into copies of the RTL outside the
repository, each caught by the test named: the plane minimum ignored
(``path_plane_min``), the decay never applied (``path_decay``), the SKIP
test without the score sum (``path_ecn_even``) and clean reports ignored
(``path_random`` and ``path_decay``). A copy of the RTL whose round robin
ordered a tracker report and a congestion report either way, as the unit did
before the order rule, fails ``path_report_order`` on seeds 27 and 28 with
path states and a SKIP total that differ from the model.

Known limits
------------

- A command takes 4 to 5 cycles through the unit, against the 3 cycles the
  NACK-to-retransmit budget gives the path manager, and the unit takes one
  command every two cycles. ``path_latency_budget`` checks the 3 cycles and
  is a known issue. In ``path_latency`` a command alone issues in its
  handshake cycle when that cycle is even and one cycle later otherwise,
  then spends one cycle in each of stages 0 to 3 and is offered in stage 4.
  The stages follow from two pairs of dependent reads (the meta row before
  the profile row, the pick before its EV) and from the selection split over
  stages 2 and 3. The unit's worst path in synthesis (below) already runs
  from stage 2 to stage 3, so the two cannot be merged at this clock. Three
  cycles would need two stages fewer, or one stage fewer together with issue
  in any cycle while the pipeline is empty. A copy of the RTL that issued in
  any such cycle took 4 cycles for every command alone in ``path_latency``
  and left ``top_nack_latency`` at 60 cycles, so it was not kept.
- A configuration request waits while the gate queue is full, so it depends
  on the scheduler taking gate events.
- The probe queue and the port status rounds compare tick counts in 16-bit
  serial arithmetic, so a probe or port status interval above 32,768 ticks
  is taken as already due. With a probe interval of 65,535 a run of the
  testbench (not a listed test) sent probes back to back. Software therefore
  keeps both intervals at or below 32,768.
- The path row is 512 bits per QP (2 Mbit in the large build). A 6-bit path
  record would fit 384 bits.
- A SACK names one path, the latest marked one. With a fixed SACK phase in
  a strict rotation the same marked path is named each time (path 1 in the
  expected-share case above), and a second marked path is named only while
  the first is SKIP. Under marks spread at random over every path, the named
  path is random, and a path that happens to be named several times running
  goes SKIP for its rotations, so paths leave the rotation briefly in turn
  while the shares stay close to even. ``ecn_share.py`` with 20% of the
  packets on every path marked at random gives shares of 0.992 to 1.008 of
  the mean and 1,093 SKIP entries in 4,000 SACKs. This is a computation from
  the rules, not a test.
- The decay counts SACKs, not packets, so the same marks decay faster per
  packet when SACKs are sent more often. With a SACK on every packet, a
  marked path gains no more per rotation than the decay takes, and the
  computation gives the marked paths their full share (1.000).
- Loss counts never decay, because the tracker sends no ``PathEvtAcked``
  reports. A path with rare timeouts eventually becomes ASSUMED_BAD and is
  recovered by its probe.
- A QP probes one of its bad paths per probe interval, so a QP with many bad
  paths takes that many intervals to probe them all. The probe request ID
  carries no generation, so a late reply restores a path that was made bad
  again in the meantime.
- A command already past stage 1 when a profile entry is written uses the old
  entry.
- Received headers are processed one at a time, about one every six
  cycles, which is ample for probe replies and port status traffic but not a
  general header path.
- ``make synth`` of the large build (``SYNTH_TOPS=lug_path``) meets the
  clock by 5 ps (200,748 cells, 172,946 um2), on the path from the stage 2
  operation through the forwarded row and the score sum to the registered
  left side of the SKIP test. The small build (``SYNTH_BUILD=small``) meets
  it by 14 ps (107,218 cells) on the same path. Neither path passes through
  the port status rounds. Synthesis spends spare time on area, so the
  figure says little about logic depth. Before the score sums were added, a run with a copy of
  the constraints whose period is 1,700 ps met that clock too (1 ps); this
  was not repeated. The small build's layout (``make pnr
  PNR_UNIT=lug_path``) meets setup at the slow corner by 290.3 ps and hold
  by 13.1 ps, with no DRC violation, and its routed netlist is equivalent to
  the RTL.

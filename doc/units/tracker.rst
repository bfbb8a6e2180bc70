Requester reliability tracker
=============================

The tracker (``lug_tracker``) keeps the requester's record of every packet in
flight. It takes a copy of each committed command from the path manager, the
SACKs and NACKs of the receive parser and the expiries of its own timer
wheel, and it answers with retransmits, edge and WriteIMM limit updates,
credit returns, completions of placed data, congestion reports, path reports,
reliability probes and error requests.

All per-QP work runs through one in-order engine pipeline that reads a QP's
row, the block bits and PSN slot of the PSN concerned and the in-flight entry,
and writes them back two cycles later. Work that spans many PSNs (a SACK, an
error marker, a release) is handed to a block walk that feeds one operation
per block and one per freed pair of PSNs back into the engine. The timer wheel
has its own short pipeline, and the retransmit queue sits at the engine's
output.

.. list-table:: Module files
   :header-rows: 1

   * - module
     - contents
   * - ``lug_tracker``
     - input registers, retransmit-done queue, wiring
   * - ``lug_tracker_engine``
     - engine pipeline registers, recirculation queue, dirty queue of
       placed-through moves, wiring of the stages
   * - ``lug_tracker_rows``
     - QP table, its write log for E2, QP valid bits
   * - ``lug_tracker_stats``
     - unit and drop statistics, entry and block credit returns
   * - ``lug_tracker_issue``
     - the engine's E0 stage: source operations, issue checks, arbitration
   * - ``lug_tracker_outq``
     - output queues
   * - ``lug_tracker_exec``
     - the engine's E2 stage: selects the result of one of the two operation
       families
   * - ``lug_tracker_exec_window``
     - E2 of commits, SACKs, block walks, frees, retransmit-done events, QP
       events and configuration requests
   * - ``lug_tracker_exec_loss``
     - E2 of NACKs, timers, losses, pending marks and offers, with the
       pending, probe and error steps they share
   * - ``lug_tracker_terms``
     - terms of E2 shared by the operations: window position, deadlines,
       ACK timeout growth, oldest pending block and PSN, blocks passed
   * - ``lug_tracker_pool``
     - block free list, block bits, PSN slots
   * - ``lug_tracker_ift``
     - entry free list, live bits, dynamic and static entry fields, the
       scheduler's read port
   * - ``lug_tracker_walk``
     - SACK, error and release jobs, block sequencer, block queue, free
       generator
   * - ``lug_tracker_retx``
     - QP retransmit queue, offer search control, trimmed-NACK queue,
       declined-offer queue, output register
   * - ``lug_tracker_wheel``
     - tick counter, timer nodes, wheel slots
   * - ``lug_tracker_pkg``
     - unit-internal types

Normal operation
----------------

A data commit (``CmdData``) allocates an in-flight entry, and a block from
the pool when ``new_block`` is set, records the entry's fields, writes the
PSN's slot (entry index and length) and advances the QP's next PSN. It arms
the entry's per-packet timer when the QP context enables it, and the QP's ACK
timer when that is not armed. The scheduler's credits guarantee that an entry
and a block are free; the engine holds the commit at issue if the free lists
have not yet caught up. ``ift_ret_o`` and ``blk_ret_o`` give back one credit
for each entry or block freed, as a count that is at most 1 in any cycle. A
block credit follows its free by one cycle. Entries can be freed two in a
cycle, so their credits wait in a counter that returns one per cycle, and a
burst of frees is returned as many cycles later as it held entries beyond one
per cycle.

A SACK whose cumulative ack or placed-through PSN lies past the QP's next PSN
(24-bit serial arithmetic) acknowledges packets never sent on this
connection. It is dropped whole, MPR and congestion fields included, and
counted in the drop statistics row. Every other SACK moves the cumulative ack
and the placed-through PSN forward only, and applies MPR, WriteIMM limit and
congestion fields only when its 16-bit sequence number is newer than the last
applied one. The engine clears the window slots of blocks the cumulative ack
has passed, sends ``edge_evt_o`` when the edge or the WriteIMM limit changed,
hands a move of the placed-through PSN to the placed-through output (unless a
retransmit holds it, see `Retransmit safety`_), and starts a SACK job. The bitmask may cover any
window block (``bitmap_base`` is that block's start), and its bits at or
above the new cumulative ack apply whatever the SACK's age. The walk finds,
in the cycle after a job reaches it, the window blocks the job touches: those
the cumulative ack moved over and the one or two the bitmask covers, each
only if the QP holds it. It sends one operation per such block, lowest
first. The operation frees the PSNs newly covered by the cumulative ack or by
bitmask bits at or above the new cumulative ack and below the next PSN that
were not yet SACKed, sets the SACKed bits of the bitmask (bits at or past the
next PSN are ignored), and returns the block to the pool when
the cumulative ack has passed it. The frees of up to four blocks wait in the
walk's block queue, so the walk runs ahead of them and starts the next job
before the last one's frees are done. The free generator takes the PSNs of a
block two at a time, an even and an odd one, which sit in different slot
banks and are read together. Each queued block carries whether its job is a
SACK, and the statistics count its frees by that bit, because a job enters
the walk's retire queue only when its last block is walked. The last free of
the job sends ``ack_evt_o`` with the bytes of the freed entries and, for the
newest SACK, its ECN and packet counts and the backpressure level. If that
SACK counts at least one data packet, the event also carries the RTT (now
minus reflected timestamp minus service time, ``rtt_valid`` set) and the
reflected path of CC_STATE (``refl_valid`` set, ``refl_marked`` from
``ev_marked`` and ``refl_path`` from ``path``). Every other acknowledgment
has ``rtt_valid`` and ``refl_valid`` clear (interface chapter, CC_STATE).
The ``paths`` bitmask is left at zero. If the QP is then idle (cumulative ack
equal to next PSN) and still holds its last block, the same operation sends
``release_o``. The release queue holds one request per QP and frees never wait
for it, because the scheduler takes releases only in admission slots that can
wait on other units. A release that finds the queue full is not sent and is
counted, and a later SACK job of the idle QP sends it.

Moves of the placed-through PSN are coalesced per QP, so the placed-through
output never holds the engine. A move goes straight to the output queue when
the QP has nothing waiting and the queue holds at most one event. Otherwise
the QP row keeps the newest placed-through PSN as pending and the QP joins a
dirty queue of QPs, at most once, which is as deep as the QP table. The
dirty queue is an engine source that sends one event per QP when the output
has room, with the PSN the row holds at that time, so every move reaches the
work engine in order and intermediate moves of a held output are merged. An
error job's flush follows the same path behind the QP's pending move, so a
flush never overtakes a move of its QP. A QP ready event waits at the input
while any flush has not yet left, so the moves of a new connection never meet
a flush of the previous one in the queue (`Errors and release`_). With ``placed_evt_ready_i`` held
low, SACKs, commands and packet-done events keep being taken
(``tracker_placed_stall_long``).

The edge follows the shared rule, the larger of the previous edge and the
start of the cumulative ack's block plus MPR times 64, so it never moves
back. A QP starts at edge 64 times the context's maximum MPR (clamped to 1 to
16) and WriteIMM limit 2 to the power of the context's record ring size, and
the tracker sends both in an ``edge_evt_o`` when the QP becomes ready.

Loss and retransmission
~~~~~~~~~~~~~~~~~~~~~~~

A lost PSN sets its pending bit, the summary bit of its window slot and, once
per QP, puts the QP on the retransmit queue, unless the QP is held (`Held and
declined QPs`_). The offer search takes the QP at
the queue head, picks the oldest pending window slot counting from the
cumulative ack's slot, then the lowest pending and not SACKed PSN of that
block, checks that the entry is live and still holds that QP and PSN, and
offers it on ``retx_o`` with the entry's attempt plus one, its path as
``orig_path``, and its line and lap. A data commit with ``no_path`` records
its lap one lap back, because its lines were never filled, so the offer
fails the scheduler's residency check. The pending bit is cleared when the offer
is built, and the QP goes back to the queue tail if more PSNs are pending.
The entry takes the offered attempt when the offer is built, so a NACK or a
per-packet timer of the earlier attempt that arrives while the offer waits
no longer matches, and no attempt number is sent twice.
One search runs at a time.

.. list-table:: Loss sources
   :header-rows: 1

   * - source
     - condition
     - action
   * - trimmed NACK
     - attempt equals the entry's attempt, PSN live and not SACKed
     - ``path_evt_o`` trim, entry offered at once through the trimmed-NACK
       queue, which goes ahead of the search, and the PSN's pending bit
       cleared so that the search does not offer it again; a held QP keeps
       the PSN pending instead
   * - resource NACK
     - as above
     - outside a backoff round of the QP, resource retry count plus one and
       a new round, or ``ErrRnrExc`` at the context's resource retry limit;
       inside a round, no count; in both cases the entry's timer node is
       re-armed for a quarter of the ACK timeout and its expiry marks the
       PSN pending
   * - access NACK
     - as above
     - ``ErrRemAccess``
   * - remote-error NACK
     - PSN below the next PSN, entry state not needed
     - ``ErrRemOp``
   * - NACK of any other reason code
     - none
     - nothing, counted once as dropped at apply when it passes the lookup
   * - per-packet timer
     - node's generation and attempt match the entry, PSN in the window
       and not SACKed
     - ``path_evt_o`` timeout, PSN pending
   * - ACK timer
     - QP has a PSN not acknowledged or not yet placed
     - reliability probe and, if a PSN is unacknowledged, the cumulative ack
       PSN pending

A NACK with any other reason code (0 or 5 to 15) changes nothing, even at a
matching attempt, and is counted as dropped at apply.

A SACK's bitmask may cover any block of the window (``bitmap_base`` is the
start of that block), because the responder reports the lowest block with
unreported arrivals at or above its cumulative ack's block and rotates over
its run when none is pending. An expired per-packet timer of an entry that is
not SACKed is therefore a loss wherever its PSN lies in the window. Each lost
PSN is marked pending on its own, so the holes of one QP are offered oldest
first without waiting for the repair of the hole below.

A loss other than a resource NACK counts against the entry's loss count, and
a loss that finds the count at the context's retry limit raises
``ErrRetryExc`` instead of marking the PSN pending. Each ACK timeout without
progress counts too, whether or not a retransmit follows, and an expiry that
finds the count at the retry limit raises ``ErrRetryExc``. Progress (a move
of the cumulative ack or of the placed-through PSN) clears the ACK timeout
and resource retry counts and restarts the ACK timer at the context's value.
With a context timeout *T* and ``glb.ack_timeout_linear`` = *L*, the *n*-th
expiry without progress sets the next interval to (*n* + 1) *T* while *n* is
at most *L*, and later expiries double it, up to ``glb.ack_timeout_cap``
(0 means 65,535 ticks). The ACK timer stays armed until the placed-through
PSN reaches the next PSN. A SACK that leaves the QP idle (cumulative ack and
placed-through PSN both at the next PSN) disarms it and changes the ACK
generation, so the old node is dropped and the next data commit arms a full
timeout from its own time.

Resource NACKs count in backoff rounds. A resource NACK that finds no round
of its QP running starts one, which ends *Q* ticks after the tick in which
the engine applies it, and adds one to the resource retry count, or raises
``ErrRnrExc`` when the count is already at the limit. Resource NACKs of the
QP that arrive while the round runs do not count, so one refused burst costs
one count (``tracker_rnr_round`` sends 64 in one round with a limit of 1).
Progress clears the count but not the round. Each NACK's own PSN becomes
pending *Q* ticks after that NACK is applied. The backoff *Q* is a quarter of
the context's ACK timeout in ticks (at least 1), never of the grown interval. Expiries come at or after their deadline tick, later by the
wheel's walk of the slot (`Port timing`_).

A probe is a ``CtrlRprobe`` request whose ``ext`` holds PETH (probe sequence,
then ``now`` as timestamp) in its most significant bytes, sent on the plane
and entropy value of the oldest unacknowledged entry, or of the last
transmission when every PSN is acknowledged. An entry whose only commit had
``no_path`` set holds the plane and entropy value of the QP's last
transmission instead of the command's. The last transmission is the newest
commit that the engine applied, so a retransmit commit dropped for a stale
generation (its PSN was acknowledged before the commit came back) does not
count.

A retransmit commit (``CmdRtx``) updates the entry's path, plane, entropy
value, timestamp, attempt, line and lap only when its generation still
matches, and re-arms the per-packet timer. With ``no_path`` set, a data or
retransmit commit marks its PSN pending again with the attempt it had before
the offer (a retransmit gives its attempt back) and holds the QP until its
path gate opens or its next loss.

Held and declined QPs
~~~~~~~~~~~~~~~~~~~~~

A QP that may not retransmit now is held out of the retransmit queue, so it
never stands in front of other QPs' retransmits. The tracker takes the path
manager's gate events on ``path_gate_i`` (the same ``gate_evt_t`` stream as
the scheduler's, of which only ``GatePath`` acts) and keeps a path-closed bit
per QP in the QP row. A QP is held while its path gate is closed, while a
resource backoff round of the QP runs, and after a commit found no path. The
expiry of a resource NACK whose own backoff has ended queues its QP even
inside a later round of the QP, so every such PSN keeps the resource NACK
bound of `Port timing`_, and the QP's other pending PSNs are offered with it. A
loss of a held QP sets the PSN's pending bit without queueing the QP, a
trimmed NACK of a held QP keeps its PSN pending instead of offering it, and
an offer search that meets a held QP ends without an offer and takes the QP
out of the queue. The QP is queued again when its path gate opens, when the
expiry of its round's resource NACK marks a PSN pending after the round, or
at its next loss while it is not held otherwise. The ACK timer runs on while
the QP is held, and each expiry counts toward the retry limit, so a QP whose
paths stay closed ends in ``ErrRetryExc`` (``tracker_gate_dead``).

The scheduler declines an offer by asserting ``retx_decline_i`` in a cycle
with ``retx_valid_o``, never together with ``retx_ready_i``. The declined
offer leaves the output register and goes through a two-entry queue to the
engine, which gives the entry its attempt back and marks the PSN pending
again, so the QP goes to the queue tail. An offer is loaded into the output
register only while that queue has room for it. A declined QP is in the
retransmit queue at most once, so between two offers of other QPs at most one
search of the declined QP runs. While one QP is declined, every other QP's
retransmit therefore leaves the tracker within two offer searches of the one
before it (about ten engine cycles each on an idle engine) plus the engine's
other work. ``tracker_decline_tail`` declines 176 offers of one QP while seven
others retransmit 56 PSNs, and measures at most 29 cycles between offers of
the other QPs against a limit of 64. A held QP costs no search at all.

.. list-table:: Retransmit queue ports
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``retx_decline_i``
     - in
     - ``logic``
     - the scheduler returns the offer on ``retx_o`` untaken
   * - ``path_gate_valid_i``, ``path_gate_ready_o``
     - in, out
     - ``logic``
     - handshake of the gate event input
   * - ``path_gate_i``
     - in
     - ``gate_evt_t``
     - a QP's path gate opened or closed

Port timing
~~~~~~~~~~~

These bounds count from the cycle in which an input port takes a header to
the cycle in which an output port takes the result, with *T* =
``glb.tick_cycles``.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - bound
   * - resource NACK
     - offer of its PSN on ``retx_o``
     - more than (*Q* - 1) *T* and at most *Q* *T* + 48 cycles, plus 16
       cycles for each offer taken by ``retx_o`` after the first (*Q* - 1) *T*
       cycles, two for each other timer node that the wheel visits ahead of
       it in the same slot, and the cycles in which ``retx_o`` was held
   * - SACK that makes progress
     - probe of an ACK expiry that issued before the SACK
     - 16 cycles, plus the SACK's wait at the input beyond 8 cycles and the
       cycles in which ``ctrl_o`` was held
   * - SACK whose bitmask reports a PSN received
     - offer of that PSN
     - none is built after the walk's block operation for that SACK, which
       comes before the PSN's entry credit on ``ift_ret_o``. One built
       earlier can still wait at the output

Because the backoff counts whole ticks, the offer can come up to one tick
before *Q* *T* against the port's cycle count, never earlier. The wheel detaches a slot when the tick reaches it and visits one node every
other cycle, and an offer search takes about ten cycles, so the offers of
NACKs whose deadlines fall in one tick leave about ten cycles apart. After
the offer the scheduler admits the retransmit, and one whose payload is no
longer resident also waits for payload lines and a host read. Those waits
are not part of the bound. ``tracker_resource_backoff`` checks the resource
NACK bound, ``tracker_ack_race`` the probe bound on an idle engine and
``tracker_offers_ahead`` the six offers described below.

Progress restarts the ACK timer in the cycle in which the SACK's row
operation issues, not when the header port takes the SACK. An ACK expiry
whose operation issues first is applied in full: it counts, marks the
cumulative ack PSN pending and sends its probe, which can therefore follow
the port's take of a SACK that makes progress. A SACK issues within 10 cycles
of the take, the round robin over the other inputs included. It waits one
cycle more for each cycle in which the engine issues internal work
(recirculated passes, block operations, frees and packet-done events, which
go ahead of headers) and for each cycle in which the walk's job queue or the
edge or ACK arm queue is full, which happens when
``ack_evt_o`` or ``edge_evt_o`` is held.

A SACK's cumulative ack applies in its row operation, so from then on no NACK,
timer or offer acts on a PSN below it. Its bitmask bits above the cumulative
ack apply when the walk's block operation for that block runs, behind every
walk job queued before it. Until then the PSN is not received for the
tracker: a trimmed NACK of its current attempt, a per-packet expiry or the
search can offer it once more, and the responder discards the copy as a
duplicate. Once the block operation has set the SACKed bit, no offer of the
PSN is built. An offer built earlier can still wait at the output.

At most six offers are built and not yet taken by ``retx_o``: the one on the
port, one found by the search and four from trimmed NACKs. The search
starts only when no found offer waits. A trimmed NACK's apply waits in the
recirculation queue while the trimmed-NACK queue is full, and that holds
every recirculated operation behind it until ``retx_o`` takes an offer.
Trimmed-NACK offers leave ahead of a found one. Each waiting offer has
already given its entry the new attempt, so a NACK or per-packet expiry of
the earlier attempt that arrives meanwhile is dropped.

Retransmit safety
~~~~~~~~~~~~~~~~~

A retransmit offer can wait in the scheduler while its PSN is acknowledged
and its entry freed or given to another packet. The scheduler reads the
entry's state through the tracker's read port at commit and drops the
retransmit when the entry is not live or its generation or PSN differ from
the offer's. The answer comes exactly one cycle after ``ift_rd_en_i``, never
waits, and shows every allocation and free made in the enable's cycle and
before. An allocation becomes visible when the commit writes the entry, two
cycles after the entry leaves the free list, and until then the entry reads
as not live.

An entry can still be freed after that commit and before the fetch unit has
read the payload. To keep the host buffer valid, the tracker counts per QP the
retransmits committed and not yet framed. Each ``CmdRtx`` commit copy without
``no_path`` and with a payload adds one, and each packet-done event of the
framer with ``rtx`` set takes one away. A copy with ``no_path`` was sent back
by the path stage and adds nothing, and neither does a retransmit without
payload, which reads no host memory and for which the framer sends no
packet-done event. While the count is not zero, a SACK still moves the
placed-through PSN in the QP row, frees entries and restarts the ACK timer,
but ``placed_evt_o`` waits, so no message completes and no buffer is handed
back to software. The event that brings the count to zero sends the held
placed-through PSN. A packet-done event can reach the engine before its own
commit copy, so the count is signed and holds only while above zero. QP ready
keeps the count, because retransmits of the QP's previous connection can
still be framed after it, and their events must bring the count back to zero
rather than below. The new connection's placed-through moves wait for them
too. A QP reset therefore closes the QP's row and leaves its valid bit set,
and QP ready takes the count only from a row whose valid bit a previous QP
ready has set, so the first connection of a QP after reset starts at zero.

Packet-done events without ``rtx`` are ignored, and those with ``rtx`` wait in
a 16-entry queue that the engine serves ahead of every other source but
recirculated operations. The engine takes an event whatever the state of the
placed-through output, because a released move goes through the dirty queue
when the output is busy. The queue is kept from overflowing by a credit at
the command input. The input counts every retransmit copy it takes
that will bring a packet-done event and releases the count when the engine
takes an event, and it takes no command while the count is above 14. The path
manager offers the next command only when every consumer has taken the last
one, so the framer can finish at most one counted retransmit that the tracker
has not taken, and the queue never holds more than 16 events. A placed-through
emit from the dirty queue checks the count again, so a retransmit committed
after the move was queued holds it until its own packet-done event.

.. list-table:: Retransmit safety ports
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``ift_rd_en_i``
     - in
     - ``logic``
     - read the entry ``ift_rd_idx_i`` in this cycle
   * - ``ift_rd_idx_i``
     - in
     - ``logic [IftW-1:0]``
     - entry index
   * - ``ift_rd_o``
     - out
     - ``ift_state_t``
     - live bit, generation and PSN, valid the cycle after the enable
   * - ``tag_valid_i``
     - in
     - ``logic``
     - the framer has read a packet's last payload line
   * - ``tag_i``
     - in
     - ``line_tag_t``
     - that packet's owner tag (only ``qp`` and ``rtx`` are used)

The parameter ``RtxHold`` enables the count. ``lug_top`` sets it and
connects the framer's packet-done event and the scheduler's read port. It is 0
by default, because with the event left open the count would never fall and
every QP that retransmits would stop completing. Inputs left open read as an
idle read port and no packet-done event.

Errors and release
~~~~~~~~~~~~~~~~~~

The tracker raises an error for a QP at most once and then stops offering
retransmits and acting on timers for it. The error marker (``CmdErr``) closes
the QP: the engine starts an error job that frees every unSACKed PSN from the
cumulative ack to the next PSN and every block the QP holds, with credits
returned as each is freed, and then sends ``placed_evt_o`` with ``flush`` set
and an error code. The code is the one the tracker raised, or the one the
marker carries in ``imm_msn`` when another unit raised the error. SACKs, NACKs and timers of a closed QP are ignored until the QP is
reset and made ready again.

A QP reset also closes the row, and it can reach the tracker before the
marker. An error job always takes every block of its row, so a marker that
finds the row closed and still holding blocks starts the same job without the
flush, because the work engine flushed the QP at its reset and a flush after
that reset could meet a new connection. Commits of the old connection taken
between the reset and the marker are recorded in the closed row and freed by
that job as well. Frees of error jobs are not counted as acknowledged
packets (``tracker_reset_before_marker``).

The scheduler sends exactly one marker for each ``QpError`` event, in event
order, but the marker can reach the tracker long after the event, for
example behind a stalled framer queue, while the QP is reset and made ready
again. The tracker therefore counts the ``QpError`` events it has taken less
the markers it has taken, and a ``QpReady`` event waits at the input while
that count is above zero, while any error job has not finished, or while a
marker is in E1 or E2. A job with a flush finishes when the flush leaves the
tracker, one without at its last free. A marker therefore never meets the row of a later
connection. The count may fall below zero for a few cycles, because a
marker can arrive before its event leaves the input register. While no marker
is owed, a command of the QP whose ``QpReady`` waits belongs to the new
connection and waits at issue until the event has issued. While markers are
owed, the scheduler's order keeps the new connection's commands behind them,
so the old connection's commands and marker pass (``tracker_late_marker``,
``tracker_flush_before_ready``).

A release commit (``CmdRelease``) of an idle QP
starts a job that returns its last block. Because every job runs behind the
jobs before it, a block is never returned while a walk still reads its
slots.

Engine pipeline
---------------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - E0
     - arbitration, issue checks, entry and block allocation for a commit,
       reads of the QP row, the block bits and the PSN slot
   * - E1
     - entry index from the operation or the slot, reads of the dynamic and
       static entry fields
   * - E2
     - forwarding, the operation's update, writes of the QP row, block bits,
       entry fields and slot, pushes to the output and work queues

The sources are, in order of priority, recirculated operations,
retransmit-done events, declined offers, the block sequencer, the free
generator, and then in round robin commits, headers, timer expiries, the
offer search, QP events, configuration requests, path gate events and the
dirty queue of placed-through moves. While no walk job is queued, the free generator and
the round robin take turns, so a SACK that would feed the walk does not wait
behind the frees of the jobs before it. An
operation issues only if every queue it may write has room for it and for
the operations already in E1 and E2, so E2 never stalls, and no queue that
feeds the engine can block its own drain. Recirculated operations are the
second pass of work that needs a value read in E2 to address a RAM in E0: a
NACK's block from the QP row, a timer entry's QP and PSN, the offer search's
block and PSN, and a pending mark from a command with no path.

.. list-table:: Operations
   :header-rows: 1

   * - operation
     - reads
     - follow-up
   * - commit data, retransmit, release, error marker
     - row, entry
     - pending mark, job
   * - SACK
     - row
     - SACK job
   * - NACK lookup, NACK apply
     - row; row, bits, slot, entry
     - NACK apply
   * - timer entry, loss
     - entry; row, bits, entry
     - loss
   * - ACK timer
     - row
     - loss for the probe
   * - pending mark
     - row, bits
     -
   * - offer QP, offer block, offer PSN
     - row; row, bits; row, bits, slot, entry
     - the next pass
   * - block walk, free
     - row, bits; row, both slot banks, entry
     - frees
   * - retransmit done
     - row
     -
   * - declined offer
     - row, entry
     - pending mark
   * - path gate event, placed-through emit
     - row
     -
   * - QP init, QP reset, configuration
     - row
     -

Read-modify-write hazards
~~~~~~~~~~~~~~~~~~~~~~~~~

Every table the engine reads in E0 or E1 and writes in E2 takes the newest
value from a short write log, so back-to-back operations on one QP, block or
entry never stall.

.. list-table::
   :header-rows: 1

   * - state
     - read
     - written
     - rule
   * - QP row
     - E0
     - E2
     - forward the writes of the two previous cycles by QP
   * - block bits
     - E0
     - E2
     - forward the writes of the two previous cycles by block
   * - entry dynamic fields
     - E1
     - E2
     - forward the write of the previous cycle by entry
   * - entry static fields, PSN slot
     - E1, E0
     - E2, commits only
     - no forwarding: a PSN's slot and entry are read only by work created
       after the commit's E2 saw its next PSN, so the write has landed; an
       operation that would use the single port in the cycle a commit
       writes it waits one cycle at issue
   * - live bits, QP valid bits
     - E2
     - E2
     - flops, always current
   * - timer node
     - W0
     - W1
     - forward the write of the previous cycle by node; a visit of a node
       being armed sees the new deadline
   * - block walk
     -
     -
     - frees leave in walk order and each job retires with its last free;
       a block operation sets the SACKed bits before any later job's
       operation on that block reads them, and a block is returned only by
       its own last free

The in-flight entry's generation (4 bits) changes on every allocation and
tags the per-packet timer node together with the attempt, so a late
retransmit write-back and a timer armed for an earlier life of the entry are
both dropped. The ACK timer node carries an 8-bit generation from the QP row
for the same purpose.

Timer wheel
-----------

The wheel counts ticks of ``glb.tick_cycles`` cycles (0 is taken as 1) in a
20-bit counter and has 128 slots, each a doubly linked list of nodes. Node
``e`` is the per-packet timer of entry ``e``, node ``IftEntries + q`` the ACK
timer of QP ``q``. A node is linked at the head of the slot of its deadline,
and a deadline the walk has passed goes to the next slot it visits. Each node
records the tick at which the walk reaches its slot (its visit tick), which
lies between one tick behind the walk and one turn ahead, so it is kept
modulo 256.

When the tick passes a slot, the wheel detaches the slot's list and visits
one node every other cycle: a node that is no longer armed or whose entry is
no longer live is dropped, a node whose deadline has come fires an expiry to
the engine, and any other node is linked again into the slot of its deadline.
Visits wait while the expiry queue is full, and arms never wait on expiries,
so the engine always drains. A wheel that falls behind catches up slot by
slot.

Arming a node writes its deadline and tag. A node that is not linked is
linked. A linked node stays where it is when it sits in the detached list or
when its visit tick is not later than the new deadline, because its visit
then fires it or links it again. Otherwise it is moved: it leaves its list
through its previous node's next pointer (or the slot head when it is first),
and it is linked at the head of the slot of the new deadline. The move takes
three cycles after the arm, one to read the previous node, one to write its
next pointer and one to link, because the node store and the previous-node
store each have one write port. Arms and visits wait during a move, and the
walk detaches no slot while a node leaves its list. A node therefore fires
at the deadline of its latest arm, later only by the walk of the slot,
whatever deadline it held before (a resource NACK's backoff on a node armed
at commit, an ACK timer restarted by progress after an expiry, or a reused
entry's node with a shorter timeout).

RAMs
----

.. list-table::
   :header-rows: 1

   * - table
     - large build
     - small build
     - accesses per packet
     - implementation
   * - QP rows
     - 4,096 x 629
     - 256 x 595
     - one read and one write per engine operation, two to three operations
       per packet
     - one-read-one-write register files, read and written every cycle
   * - block bits (pending, SACKed)
     - 512 x 128
     - 128 x 128
     - under 1
     - one-read-one-write register files
   * - PSN slots
     - 2 x 16,384 x 25
     - 2 x 4,096 x 23
     - 1 write, 1 read, in two single-port banks on PSN bit 0
     - single-port SRAM macros
   * - entry dynamic fields
     - 4,096 x 81
     - 1,024 x 81
     - about 2 read and 1 write
     - one-read-one-write register files
   * - entry static fields
     - 4,096 x 145
     - 1,024 x 137
     - 1 write, reads only for retransmits, NACKs and timers
     - single-port SRAM macros
   * - timer nodes
     - 8,192 x 52
     - 1,280 x 50
     - 1 arm and 1 visit
     - one-read-one-write register files
   * - timer previous nodes
     - 8,192 x 13
     - 1,280 x 11
     - 1 write per link, 1 read per arm
     - one-read-one-write register files
   * - entry free list (pairs)
     - 2,048 x 24
     - 512 x 20
     - at most 1 push and 1 pop
     - FIFO wrapper
   * - block free list, QP queue, release queue, dirty queue
     - 512 x 9, 4,096 x 12, 4,096 x 36, 4,096 x 12
     - 128 x 7, 256 x 8, 256 x 32, 256 x 8
     - at most 1 push and 1 pop
     - FIFO wrapper
   * - entry generation and PSN (read port)
     - 4,096 x 28
     - 1,024 x 28
     - 1 write per commit, 1 read per scheduler request
     - one-read-one-write register files

The QP rows, entry dynamic fields and timer node stores are
read and written in the same cycle, so they use register-file tiles (the
wrapper's register-file limit is raised to their depth). Live bits (one per entry), node linked bits
(one per node) and QP valid bits sit in flops, because they are read before
anything has written the RAM behind them after reset.

Configuration tables
--------------------

``TblQpc`` (index = QP) keeps these context fields; a read returns them in
the ``qpc_t`` layout and zeros elsewhere.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 28
     - per-packet timer enable
   * - 1
     - 31:28
     - retry limit
   * - 6
     - 4:0
     - maximum MPR in blocks (initial edge)
   * - 6
     - 11:8
     - log2 of the WriteIMM record ring (initial WriteIMM limit)
   * - 11
     - 15:0
     - per-packet timeout in ticks
   * - 11
     - 31:16
     - ACK timeout in ticks
   * - 12
     - 7:0
     - resource retry limit

``TblStats`` is read-only; a write answers with ``err``. Rows 0 to NumQp-1
hold one QP's counters, which restart when the QP becomes ready; 16-bit
counters wrap.

.. list-table:: Per-QP statistics row
   :header-rows: 1

   * - bits
     - counter
   * - 31:0
     - packets acknowledged by SACKs (entries freed by an error job are not
       counted)
   * - 47:32
     - retransmits committed whose write-back found the entry's generation
       (stale ones count in the unit row)
   * - 63:48
     - timeouts (per-packet and ACK)
   * - 79:64
     - trimmed NACKs
   * - 95:80
     - resource NACKs
   * - 111:96
     - access NACKs
   * - 127:112
     - remote-error NACKs

Row 0x80000 holds the unit totals, 32-bit counters that wrap.

.. list-table:: Unit statistics row
   :header-rows: 1

   * - bits
     - counter
   * - 15:0
     - in-flight entries in use
   * - 31:16
     - blocks in use
   * - 63:32
     - retransmit write-backs dropped for a stale generation
   * - 95:64
     - errors raised
   * - 127:96
     - SACKs ignored or older than the last applied
   * - 159:128
     - SACKs received
   * - 191:160
     - trimmed NACKs
   * - 223:192
     - resource NACKs
   * - 255:224
     - access NACKs
   * - 287:256
     - remote-error NACKs
   * - 319:288
     - timeouts
   * - 351:320
     - retransmits committed
   * - 383:352
     - packets acknowledged by SACKs

The NACK counters of both rows count each NACK by its reason when it is
looked up, so they include NACKs then dropped at lookup or at apply.

Row 0x80001 counts what the tracker drops, by reason, in 32-bit counters that
wrap. Nothing is dropped for lack of room: the header input waits instead, and
the last word counts the cycles it waited.

.. list-table:: Drop statistics row
   :header-rows: 1

   * - bits
     - counter
   * - 31:0
     - SACKs for a QP that is not ready or is closed
   * - 63:32
     - SACKs whose cumulative ack or placed-through PSN is past the next PSN
   * - 95:64
     - NACKs dropped at lookup (QP not ready or closed, PSN not below the next
       PSN, or below the cumulative ack, or in a block the QP does not hold)
   * - 127:96
     - NACKs dropped at apply (error raised, entry freed or reused, PSN
       SACKed or outside the window, attempt differs, or a reason code of 0 or
       5 to 15)
   * - 159:128
     - headers with no QP or an opcode other than SACK and NACK
   * - 191:160
     - packet-done events of retransmits lost because their queue was full
       (never, by the command input's credit)
   * - 223:192
     - cycles a header waited at the input
   * - 255:224
     - releases not sent because their queue was full

Every other table or index answers with ``err``. Requests go through the
engine in order with the rest of its work and are answered three to four
cycles after issue.

Assertions
----------

Each module carries its checks: handshake stability on every output channel,
room in every queue an operation writes, no double allocation or free of an
entry or block, occupancy within the table sizes, one access per cycle on
each single-port bank, commits in PSN order on a block the QP holds, release
only of an idle QP, frees only of live and distinct entries, room in the walk's
job, retire and block queues, no lost packet-done event, and the wheel's
expiry room and visit spacing.

Verification
------------

The unit testbench (``dv/unit/tracker``) models the scheduler (commits in PSN
order below the edge from ``edge_evt_o``, in-flight and block credits,
release confirmation, retransmit commits with a changed path and sometimes no
path, error markers after ``err_o``, declines of the offers of chosen QPs,
path gate events), the framer (a packet-done event with
``rtx`` for each retransmit commit without ``no_path``, 4 to 80 cycles later,
in commit order and at least two cycles apart) and the responder (per-QP
received state, coalesced SACKs whose bitmask covers the lowest block with
unreported arrivals or else the next block of the run in rotation,
placed-through lag, duplicated and stale SACKs, drops and trims with delay and
reordering, probe answers). It checks
that no edge moves back, no retransmit is offered for an unsent PSN or past
the edge, credits never exceed the table sizes and return to full at rest,
acknowledged bytes equal committed bytes per QP, the placed-through PSN
reaches the next PSN, each errored QP is flushed once with the raised code
and gets no placed-through event after its flush, no PSN is offered for retransmit more than 1,000 cycles after a SACK taken by
the unit reported it received, no placed-through move leaves E2 while a
retransmit counted there is not finished, and the context and statistics read
back. Every cycle it reads one entry through the read port (the entry in E1,
the entry of the latest allocation or free, or a random one) and compares the
answer with a model kept from the engine's own allocations and frees,
including those of the read's cycle. Outputs see random backpressure.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``tracker_random``, ``tracker_random_large``, ``tracker_many_qps``
     - random traffic, small and large builds
   * - ``tracker_backpressure``
     - 40% backpressure on every output
   * - ``tracker_stale_sack``
     - 30% duplicated and 30% stale SACKs, reordering up to 400 cycles
   * - ``tracker_generation_race``
     - per-packet timer shorter than the round trip; the unit statistics must
       show dropped stale write-backs (DR-3)
   * - ``tracker_mpr_shrink``
     - MPR 16 shrunk to 1 with a full window in flight (DR-1, DR-5)
   * - ``tracker_error_marker``
     - retry limit reached by trims while commits are in flight (DR-7)
   * - ``tracker_lost_last_sack``
     - every SACK completing the transfer is lost until a probe
   * - ``tracker_dead_peer``
     - one QP's peer answers nothing; it must reach ``ErrRetryExc``
   * - ``tracker_oldest_first``
     - PSNs 7, 5 and 3 become pending in that order behind two held offers
       and must be offered 3, 5, 7
   * - ``tracker_nack_latency``
     - trimmed NACK to retransmit offer on an idle unit, at most 12 cycles
       (8 measured)
   * - ``tracker_reset_midtraffic``
     - reset under traffic, then bring-up and a full run
   * - ``tracker_expiry_any_block``
     - per-packet timer at 40 ticks, 3% drop, two QPs with MPR 16
   * - ``tracker_sack_any_base``
     - 130 PSNs with PSN 5 missing: a SACK for the block above the
       cumulative ack's, then one at that block, a stale one (older
       sequence, lower cumulative ack, MPR 1, WriteIMM limit 5) for the third
       block, a reordered one, then the final one; the acknowledged bytes and
       credits are checked after each, and the stale WriteIMM limit must not
       appear
   * - ``tracker_two_holes``
     - PSNs 3 and 70 lost on their first transmission with the per-packet
       timer on; PSN 70 must be offered while the responder still misses
       PSN 3
   * - ``tracker_placed_behind``
     - every PSN SACKed with the placed-through PSN 10 behind and no reply to
       any probe; probes up to the retry limit, then ``ErrRetryExc`` within
       the sum of the ACK timer intervals
   * - ``tracker_dead_no_path``
     - no reply and no path for any command; ``ErrRetryExc`` within the same
       bound
   * - ``tracker_rate``, ``tracker_rate_large``
     - eight QPs with their windows in flight (1,024 and 4,096 entries), then
       SACKs offered back to back, each moving one QP's cumulative ack by 16;
       at least one entry freed per cycle from the first SACK taken to the
       last entry freed, and no drop in the drop statistics row
   * - ``tracker_rate_small_sacks``
     - as ``tracker_rate`` with each SACK moving the cumulative ack by 2; the
       SACK rate is reported and no free rate is required
   * - ``tracker_rtx_hold``
     - a trimmed NACK's retransmit is committed and its packet-done event
       held back; a SACK that completes the transfer must not move the
       placed-through PSN for 300 cycles, and the move must follow the event;
       a retransmit sent back without a path must hold nothing
   * - ``tracker_rtx_reuse``
     - a retransmit's packet-done event is held while its QP is closed,
       reset and made ready again, then let go; a retransmit of the new
       connection must then still hold a SACK's placed-through move until its
       own event
   * - ``tracker_ecn_paths``
     - 16 PSNs of one QP; a marked SACK that frees whole pairs, an odd PSN
       alone and an even PSN alone, an older SACK that frees one PSN, then a
       retransmit and an unmarked SACK that frees the rest; each
       acknowledgment must carry exactly the bytes freed and the SACK's ECN
       count, the newer SACKs their reflected path and marked flag, the older
       one no reflected path, and none a path bitmask
   * - ``tracker_no_reflection``
     - four SACKs of an idle QP shrinking MPR 16 to 1 with no packet counted
       and timestamp and service time 0, a SACK that reports PSN 1 received
       with the same fields, and a SACK that counts no packet after one that
       counted two; none may carry an RTT sample or a reflected path, and
       the SACKs that count packets must carry both, with the RTT within 100
       cycles of its expected value
   * - ``tracker_acked_count``
     - 700 one-packet messages of one QP with no SACK, then one SACK whose
       cumulative ack covers them all; the QP's and the unit's counters of
       packets acknowledged must each grow by 700. Then 500 packets of a
       second QP are freed by an error job behind four SACK jobs, and neither
       counter may change
   * - ``tracker_placed_stall``, ``tracker_placed_stall_long``
     - 30% trims with the placed-through output held for 6,000 cycles, and
       32 QPs with 10% trims and a retry limit of 3 with the output held for
       50,000 cycles; commands and headers must keep being taken, no input
       may wait more than 200 cycles, moves must wait in the dirty queue, and
       every move and flush must arrive afterwards, no move after its QP's
       flush
   * - ``tracker_resource_backoff``
     - resource NACKs of eight PSNs, four in one cycle and four spread over
       two ticks, then a stale one and eight for the retransmits, with 64-cycle
       ticks; every offer must keep the resource NACK bound of `Port timing`_,
       no offer may come without a NACK, and the stale NACK must be dropped
   * - ``tracker_rnr_pkt_timer``, ``tracker_rnr_ratio``
     - one round of the same eight resource NACKs with 425-cycle ticks, an
       ACK timeout of 16 ticks and a per-packet timeout of 28, with the
       per-packet timer on and off; every offer must keep the resource NACK
       bound, and the round ends inside the first ACK timeout
   * - ``tracker_rnr_pkt_timer_far``
     - both rounds of ``tracker_resource_backoff`` with the per-packet timer
       on and a per-packet timeout of 1,000 ticks, several wheel turns
   * - ``tracker_ack_restart``
     - an ACK expiry, then a SACK that makes progress four ticks later, then a
       second expiry, a SACK that leaves the QP idle and a data commit four
       ticks after the expiry, with 425-cycle ticks and an ACK timeout *A* of
       16; the probe after the SACK and after the commit must each leave more
       than (*A* - 1) *T* and at most (*A* + 1) *T* cycles after the port took
       the header or command
   * - ``tracker_pkt_reuse``
     - QP 0 uses every in-flight entry once with a packet timeout of 1,000
       ticks and its peer acknowledges them, then QP 1, whose peer does not
       answer, sends 16 packets with a packet timeout *P* of 10 ticks on
       reused entries; the first offer of each must leave more than (*P* - 1)
       *T* and at most (*P* + 16) *T* cycles after its commit
   * - ``tracker_ack_race``
     - 60 SACKs that each move the cumulative ack by one, sent from 8 cycles
       before to 7 after the ACK deadline of the one before; a probe that
       follows a SACK within one timeout must keep the probe bound of `Port
       timing`_, and at least one must be checked
   * - ``tracker_offers_ahead``
     - ten PSNs made pending by resource NACKs while ``retx_o`` is held, then
       a trimmed NACK of the first attempt for each; exactly four must apply
       and two must be dropped as stale while the output is held, the other
       four must apply after the release, and exactly ten offers must leave,
       PSN 0, then 2 to 9, then 1
   * - ``tracker_nack_unknown``
     - twelve NACKs of reason codes 0 and 5 to 15 for an unacknowledged PSN of
       the current attempt; none may offer, report a path or raise an error,
       each must count once as dropped at apply, and a trimmed NACK after them
       must still be offered
   * - ``tracker_offer_error``
     - 32 QPs hold pending PSNs behind a held output, and each time one offer
       is let go, the QP whose search starts next gets an access NACK from
       four cycles before to three after; searches must meet the error at
       their block pass and at their PSN pass, and no offer may be built for
       a QP after its error
   * - ``tracker_dead_pkt_timer``
     - one QP's peer answers nothing, with the per-packet timer at 10 ticks
       and the ACK timer at 2,000; the per-packet losses must reach
       ``ErrRetryExc``
   * - ``tracker_sack_beyond``, ``tracker_sack_beyond_wrap``
     - ten PSNs sent from PSN 0 and from 20 below 2^24; SACKs with the
       cumulative ack 0x2C0 ahead, the placed-through PSN 0x2C0 ahead, the
       cumulative ack one past the next PSN and the placed-through PSN one
       past it must each be dropped and counted, with no bytes acknowledged
       and no WriteIMM limit applied; then SACKs whose bitmask is all ones
       over the next PSN's block and the block after it must acknowledge the
       ten PSNs only, and a PSN sent later must still be offered after a
       trimmed NACK
   * - ``tracker_old_connection``
     - a fresh QP's peer answers every probe with cumulative ack 0x2C0 of an
       earlier connection; the QP must reach ``ErrRetryExc`` with nothing
       acknowledged or placed, and every such SACK must be counted
   * - ``tracker_rnr_round``
     - resource retry limit 1; 64 resource NACKs inside one backoff must
       raise no error and bring 64 offers, NACKs after progress must raise
       none, and one NACK in the next round without progress must raise
       ``ErrRnrExc``
   * - ``tracker_backoff_join``
     - a resource NACK of QP 0, then trimmed NACKs of QPs 0 and 1 inside its
       backoff; QP 1 must be offered at once, QP 0 not before *Q* - 1 ticks,
       and both QP 0 PSNs after the backoff; then resource NACKs of PSN 6,
       of PSN 7 half a backoff later and of PSN 8 after the first round has
       ended; PSN 7 must be offered within *Q* ticks and 100 cycles of its
       NACK, inside the second round
   * - ``tracker_gate_hold``
     - QP 0's path gate closes while its PSNs wait in the queue behind a
       held output; no offer of QP 0 may be taken while it is closed and at
       most two built earlier may be declined, QP 1 must be served, and after
       the gate opens each of QP 0's four PSNs must be taken once with
       attempt 1
   * - ``tracker_decline_tail``
     - every offer of QP 0 declined while QPs 1 to 7 retransmit eight PSNs
       each; QP 0 must never be offered twice in a row while others wait,
       other QPs' offers must be at most 64 cycles apart, and after the
       declines stop QP 0's four PSNs must be taken with attempt 1
   * - ``tracker_gate_dead``
     - QP 0's path gate closed from the start and its peer silent; no offer
       of QP 0 may be taken and it must reach ``ErrRetryExc`` within the sum
       of the ACK timer intervals
   * - ``tracker_flush_before_ready``
     - the flush of an error job waits in the tracker behind queued
       placed-through moves while its QP is reset and made ready again; no
       edge event may leave for 300 cycles, the flush must leave once, and
       the new connection must complete without a flush
   * - ``tracker_late_marker``
     - an idle QP's ``QpError``, ``QpReset`` and ``QpReady`` events are taken
       with the error marker held back for 300 cycles; no edge event may leave
       before the marker, the marker must flush nothing, and the new
       connection must complete without a flush
   * - ``tracker_reset_before_marker``
     - twelve rounds in which QP 0 is closed after sending 150 to 337 PSNs,
       21 of them acknowledged by a SACK; in nine rounds the ``QpReset`` is taken
       while the marker waits behind four more commits at the command input,
       in three the marker comes first. ``QpReady`` must wait for the marker
       and find no entry or block in use, the tracker must flush only in the
       rounds with the marker first, every entry and block credit must come
       back, and the unit's count of acknowledged packets must not change
   * - ``tracker_psn_wrap``, ``tracker_psn_wrap_large``
     - every QP starts 150 PSNs or less below 2^24 and its window crosses the
       wrap; the testbench writes the QP's row through a back door into the
       register-file tiles, because every QP otherwise starts at PSN 0

All 54 tests of ``dv/unit/tracker/tests.txt`` pass in the simulator
(``make test``). The rate figures are 1.59 entries freed per cycle in
``tracker_rate`` (1,024 entries in 643 cycles, 64 SACKs taken in 576 cycles)
and 1.60 in ``tracker_rate_large`` (4,096 entries in 2,563 cycles), with no
drop. SACKs that free two entries each are taken at 0.34 per cycle
(``tracker_rate_small_sacks``, 512 SACKs in 1,526 cycles). The small-build tests passed when built with Verilator (``--binary
--timing --assert``) before the idle disarm of the ACK timer, the probe
plane of unsent entries and the timer wheel's moves were added, and that
build has not been repeated since. ``tracker_random``
also passed by hand from two random initial states of the unit
(``--two-state=random:N`` on ``lug_tracker``) before those changes; that run
is not in the test list. Verilator ``-Wall`` and slang are clean on the unit
for both builds, apart from unused parameters of the shared packages.
Synthesis of the large build (``make synth`` with ``SYNTH_TOPS=lug_tracker``)
meets the 2,350 ps clock with 67 ps of slack, on a path from the walk's job
queue to the block free list. The unit has 178,940 cells (34,350 registers),
265,076 um2 and 530 macros. The small build was not synthesized. The allocator proof (``make formal``, tasks
``tracker_alloc_entries`` and ``tracker_alloc_blocks``) covers the entry and
block free lists and passes; no other proof covers the unit.

Known limits
------------

- The PSN wrap tests depend on the QP table's tile layout (128 x 64
  register files) through their back door.
- The trimmed-NACK path offers its entry ahead of older pending PSNs of the
  same QP, and an ACK timeout that marks a PSN pending while its offer waits
  at the output sends it twice, with consecutive attempts.
- A retransmit offer that the scheduler drops leaves its entry at the offered
  attempt with no per-packet timer armed for it, so that PSN is recovered by
  the ACK timer.
- Bitmask bits newly reported by a SACK apply only when the walk reaches
  their block (`Port timing`_), so a PSN reported received can be offered
  once more in between. The wait grows with the walk's backlog and has no
  fixed bound, and neither has the probe of an ACK expiry that a SACK waiting
  at the input could have prevented.
- A SACK costs the engine one cycle for its row, one per block it touches and
  one per pair of freed PSNs, so SACKs that each free one or two entries are
  taken at one every three cycles when nothing else runs, and more slowly
  beside commits and timers.
- Entry credits are returned one per cycle, so after a burst of frees the
  scheduler's count lags the free list (by 394 cycles at the end of
  ``tracker_rate``).
- The count of unfinished retransmits assumes that every counted
  retransmit copy is followed by exactly one packet-done event. A copy whose
  event never comes holds the QP's placed-through moves, across reuse too,
  and keeps one credit of the command input.
- A retransmit offered before an error marker reaches the tracker is still
  offered; the scheduler must drop retransmits of a QP it has closed.
- The ACK timer generation restarts at 0 when a QP becomes ready, so a stale
  expiry from the QP's previous life that happens to carry the same
  generation is taken for a real one.
- Any output queue but the placed-through output that stays full holds the
  whole engine, including
  configuration requests, so the 64-cycle response bound assumes the other
  units drain the tracker's outputs. The edge queue, like the release queue
  before it was made one request per QP deep, drains only through the
  scheduler's admission slots, so a scheduler that waits on the work engine
  can still hold SACK operations.
- A QP held by a resource backoff round is queued again by the expiry of
  the NACK that started the round. If that entry is acknowledged or reused
  before the round ends, the QP's other pending PSNs wait for its next loss
  or ACK timeout. A round is taken as running only while its end lies at
  most *Q* ticks ahead, and an ACK expiry clears a finished round, so a
  round left from long ago can hold a QP for at most *Q* ticks after the
  20-bit tick wraps onto it.
- A path gate event for a QP that has never been made ready since reset is
  lost at its first QP ready, which starts with the gate open.
- A QP ready event waits at the input while any error job has not finished
  or any error marker is owed, so a held placed-through output or a stalled
  command path holds every QP ready event behind an error, of any QP.
- The QP table (2.6 Mbit in the large build) uses register files, which cost
  more area than single-port SRAM; a two-bank or double-width single-port
  table was not tried.

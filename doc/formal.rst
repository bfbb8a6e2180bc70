Formal proofs
=============

The formal proofs cover the rules that random simulation reaches least often:
word order through the FIFOs, fairness of the round-robin arbiter, PSN order,
the edge and credit accounting of the scheduler's commit stage, exclusive
ownership of the tracker's in-flight entries and blocks, the QP state
machine of the control interface, and on the reliability path the delivery
layer's block pool, the owner tags and pins of the payload ring, the work
engine's row buffers and its completion order. They run under SymbiYosys with the
SystemVerilog frontend built into Yosys, and ``make formal`` runs them all.

Each property lives in a property module that is bound into the unit it
checks (``dv/formal/lug_*_props.sv``). The same module serves both tools.
Under the ``FORMAL`` define every property is an immediate assertion, which is
what the solver takes, and in the simulator the same expression becomes a
concurrent assertion through the assertion macros of the RTL. A rule that the
proof assumes about the unit's neighbours is an assumption for the solver and
an assertion in simulation, so a unit test with the properties bound also
checks that no proof assumed more than the real neighbours guarantee.

A harness per group (``dv/formal/lug_*_formal.sv``) instantiates the unit
with every input free. Reset is asserted in the first cycle and may be
asserted again in any later cycle, and every property model is reset with
the unit. Registers without reset and all RAM words start at arbitrary
values. A property about one QP watches a QP that the solver chooses (a
register without reset that never changes), while simulation checks every
QP. A property about data tracks one pushed word, chosen by the solver, by
its sequence number, so a pass covers every word.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - size
     - used for
     - reason
   * - small build
     - scheduler commit stage, QP state machine (bounded)
     - the shipped configuration
   * - large build
     - scheduler commit stage
     - the shipped configuration
   * - proof build
     - QP state machine (unbounded), tracker allocators
     - the proof must fill a table before it reaches reuse
   * - unit parameters
     - FIFO, RAM FIFO, arbiter, work engine row buffer
     - the units are parameterized
   * - proof build, two blocks, four-block window
     - delivery block pool
     - a release of several blocks with every block in play
   * - proof build, two-block window
     - delivery block pool
     - four blocks with a 16- or 4-block window did not finish within a
       few minutes
   * - proof build, eight-line ring, two QPs, 4-bit PSNs, 3-bit laps
     - scheduler owner tags
     - tag data only meets an equality, so narrow tags only make aliasing
       more likely
   * - small build, eight-line ring
     - scheduler pins
     - the base case must wrap the ring within its depth
   * - proof build, four QPs, eight messages, 6-bit PSNs
     - work engine completion order
     - the bound must reach several completions

The proof build is the small build with ``NumQp`` 32, ``NumBlocks`` 4 and
``IftEntries`` 4. ``dv/formal/run.py`` writes it into the output folder from
the configuration package before the proofs start, changing only those three
values, and stops if it does not find each of them once. A FIFO never looks
at its data, so the RAM FIFO is proved with one-bit words. The word the
solver tracks can be any push, which is enough to find a lost, duplicated or
reordered word.

The other sizes are written by ``dv/formal/run.py`` in the same way, each
into a folder of its own (``pkg_window``, ``pkg_ring``, ``pkg_chain`` on the
proof build, ``pkg_lines`` on the small build), and each ``.sby`` file maps
the configuration package to the one it needs. Besides the small-build
values, the window folder sets ``MaxMprBlocks`` to 4, the pairs folder
(``pkg_pairs``) sets it to 2, the ring folder sets
``PsnW`` to 4 and ``LapW`` to 3, and the chain folder sets ``PsnW`` to 6,
which only the proofs that use them read.

The tracker and the scheduler are too large for a proof as a whole. Ownership
of entries and blocks is proved on the allocators (``lug_tracker_ift`` and
``lug_tracker_pool``), and PSN order, the edge and the credits on the prepare
and commit stages (``lug_sched_back``, which holds ``lug_sched_prep``,
``lug_sched_half``, ``lug_sched_commit`` and ``lug_sched_credits``). In the
commit-stage proof the cursor table is
modelled by the rows the stage writes back and by the context fields (MTU,
quantum, maximum MPR and WriteIMM ring size) of the configuration lane's
writes. The admission rule, the edge events and the credit returns are
assumptions, and a context write may come in any odd cycle for any QP.

A context write must also reach every copy of the row in flight. The copy in
the prepare stage must equal the model's row (``sched_row_in_prepare``), and
the copy in the commit stage must carry the model's context fields, and its
next PSN and edge once the QP is initialized (``sched_row_in_commit``). The
stage must leave the table port to the context write in its cycle
(``sched_port_left_to_cfg``). Copies in the turn queue lie outside the stage
and reach it as entries, whose row is assumed current
(``sched_env_row_current``). That rule is checked as an assertion in the
scheduler's unit test with the properties bound.

Reliability path
----------------

The delivery layer's bitmap blocks are owned by ``lug_deliver_pool``. The
property module counts a block as held from the cycle it leaves the stash
(``take_i``) until its release has drained back into the free list, and as
released once a release names it. No stashed block is held, stashed blocks
are distinct, the drain pushes only released blocks, ``used_o`` equals the
held blocks, and held, stashed, listed and never-used blocks add up to
``NumBlocks``. While a free block is missing from the stash, the stash must
grow or give a block within four cycles, so a leaked block fails the proof.
The requester's blocks are proved on ``lug_tracker_pool`` and its block
credits by ``sched_blk_conserved`` in the commit-stage proof.

A payload line is protected by two rules. The owner tag of a line
(``lug_sched_tags``) must match a retransmit's QP and PSN exactly when the
last framer report carrying the lap of the line's latest allocation names
that packet (``tags_match_exact``), and the lap given to the commit stage is
that of the latest allocation (``tags_lap_current``). The model keeps the lap
of each allocation from the ring position, which the environment advances by
the lines of each allocation, and a report may name only the current or the
previous allocation of its line. The pin rule is proved on the prepare and
commit stages (``lug_sched_back``, whose ``lug_sched_credits`` holds the
pins) with the commit-stage harness and its properties: a
pinned position lies within the last ring of the allocation position when it
is taken (``sched_pin_resident``), and allocation never runs more than one
ring ahead of a held pin (``sched_pin_not_overrun``). Two helper assertions
were written for an induction (lines and pins are taken only in odd cycles,
and the tag look-up holds the line of the retransmit in the commit stage),
but the induction step did not finish, so the proof is bounded at 12 cycles.

The work engine keeps its per-QP completion rows, the chain of committed
messages, the send queue contexts and the counters in ``lug_work_rmw``,
which buffers write-backs in front of a single-port RAM. A read of a row
must return the last data written to it, wherever that write is
(``rmw_read_current``). It is proved with four banks of two slots over 16
rows and with one bank of four slots over 4 rows, the shape of the message
chain. In simulation the comparison uses ``===``, because rows carry fields
that are never written.

Completion order is proved on ``lug_work_cpl`` at its ports. For the
watched QP the model counts message reports (``hand_i`` of kind
``HandDone``) and completion items leaving the fill queue, and follows the
k-th report for a k chosen by the solver. It also keeps the highest
placed-through PSN reported since the QP's init and compares it with the
row returned by a configuration read.

Results
-------

Every line below was measured by ``make formal``. A bounded proof holds for
the stated number of cycles from reset. A k-induction proof holds for every
cycle, with its induction depth given. The abc ``pdr`` engine proves without a
bound.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - engine
     - proof
     - result
   * - The n-th word popped is the n-th word pushed since reset or clear
       (``fifo_tracked_word``, ``fifo_tracked_inside``), ``count_o`` equals
       pushes less pops and stays within the depth, ``pop_valid_o`` is high
       exactly when a word is held, ``push_ready_o`` is high exactly when
       there is room from the second cycle after reset
     - ``lug_fifo``, depth 1, 3 and 4, 4-bit words
     - abc pdr
     - unbounded
     - pass
   * - The same, with a held word offered within two cycles, no RAM read of
       the address written in the same cycle (``fifo_ram_no_collision``), and
       no word refused by the output FIFO (``fifo_ram_ahead_takes_word``)
     - ``lug_fifo_ram`` in flops, depth 1, 3, 4 and 6
     - abc pdr
     - unbounded
     - pass
   * - At most one grant, only to a requester, a grant whenever one requests,
       ``gnt_idx_o`` matching ``gnt_o``, and a request held high wins before
       ``N`` advances go to others (``arb_bounded_wait``)
     - ``lug_rr_arb``, ``N`` 2, 4 and 5
     - abc pdr
     - unbounded
     - pass
   * - A QP moves only reset to ready, ready to error and error to reset
       (``qp_transition_legal``), so it enters error once per life
       (``qp_error_once``). Every unit takes each QP event exactly once, the
       event is stable while shown, each move to error posts one
       ``EvtQpError`` for its QP before the next transition, and ``QP_STATE``
       reads return the state of the last event
     - ``lug_ctrl_qp``, proof build
     - abc pdr
     - unbounded
     - pass
   * - The same
     - ``lug_ctrl_qp``, small build
     - abc bmc3
     - bounded, depth 15
     - pass
   * - Data PSNs of a QP follow each other without gaps from 0 after the QP
       becomes ready (``sched_psn_in_order``). No data command or retransmit
       is at or beyond the QP's edge, taken from the initial edge and the
       edge events (``sched_data_below_edge``, ``sched_retx_below_edge``).
       Free in-flight, block and line credits plus those held by committed
       commands equal the totals, and held pins equal resident retransmits
       not yet released (``sched_*_conserved``), so no counter goes negative.
       Context writes reach the rows held in the stage
       (``sched_row_in_prepare``, ``sched_row_in_commit``), and the stage
       writes nothing back in a context write's cycle
       (``sched_port_left_to_cfg``)
     - ``lug_sched_back``, small and large builds
     - smtbmc yices
     - k-induction, depth 12
     - pass
   * - An index is never handed out while a PSN or QP holds it
       (``alloc_exclusive``), ``used_o`` counts the held indices, and while
       any index is free one is offered within two cycles
       (``alloc_nothing_lost``)
     - ``lug_tracker_ift`` and ``lug_tracker_pool``, proof build
     - abc pdr
     - unbounded
     - pass
   * - No stashed block is held and stashed blocks are distinct
       (``pool_stash_free``, ``pool_stash_distinct``), the drain returns
       only released blocks (``pool_free_released``), ``used_o`` counts the
       held blocks, held, stashed, listed and never-used blocks add up to
       ``NumBlocks`` (``pool_conserved``), and a missing free block reaches
       the stash within four cycles (``pool_nothing_lost``)
     - ``lug_deliver_pool``, two blocks with a four-block window, and four
       blocks with a two-block window
     - abc pdr
     - unbounded
     - pass
   * - A retransmit's tag matches exactly when its packet still owns the
       line (``tags_match_exact``), with the lap of the latest allocation
       (``tags_lap_current``)
     - ``lug_sched_tags``, eight lines
     - abc pdr
     - unbounded
     - pass
   * - A pin is taken within the last ring of the allocation position
       (``sched_pin_resident``) and allocation stays within one ring of
       every held pin (``sched_pin_not_overrun``), with the commit-stage
       properties of the small build
     - ``lug_sched_back``, small build, eight lines
     - smtbmc yices
     - bounded, depth 12
     - pass
   * - A read returns the row as last written (``rmw_read_current``)
     - ``lug_work_rmw``, four banks of two slots over 16 rows, and one
       bank of four slots over 4 rows, 3-bit and 2-bit rows
     - abc pdr
     - unbounded
     - pass
   * - Completions of the watched QP leave in the order of its reports
       (``cpl_cqe_in_order``), none without a report
       (``cpl_no_extra_cqe``), each only after the placed-through PSN has
       passed the message (``cpl_cqe_after_placed``), and a row read returns
       the highest placed-through PSN reported since the init
       (``cpl_placed_read_back``), so it never moves back
     - ``lug_work_cpl``, proof build with four QPs, eight messages and
       6-bit PSNs
     - abc bmc3
     - bounded, depth 9
     - pass

``make formal`` ran the 23 tasks in 12 minutes 43 seconds with two tasks at
a time, on an 8-core machine that other jobs were loading to a load average
of about 45, and the tasks' own times add up to 24 minutes 59 seconds. The
delivery pool at four blocks is the slowest task, at 368 seconds against
167 and 316 seconds in two runs by hand, so it is the one closest to the
600-second limit. The commit-stage proofs at both builds and the QP state
machine at the small build follow at two and a half to three and a half
minutes each. The pin rule takes 97 seconds, the completion order 94, the
delivery pool at two blocks 36, the row buffers 27 and 20, and the owner
tags 6. The abc ``pdr`` times vary with the load.

The commit-stage proof also carries helper assertions that make the
induction close: the QP's operation is in the prepare or the commit stage at
most once, and its operation and row there match the model. Three more hold
only for the watched QP and are compiled for the solver alone: the edge leads
the next PSN by at most 16 blocks, so does an edge event not yet written
back, and outside the commit stage the table row matches the model.

Assumptions
-----------

.. list-table::
   :header-rows: 1

   * - assumption
     - unit
     - rule
   * - ``qp_cmd_held``, ``qp_cmd_target_known``
     - ``lug_ctrl_qp``
     - software holds its command until done and never requests state 3
   * - ``arb_advance_on_grant``
     - ``lug_rr_arb``
     - ``advance_i`` only with a grant
   * - ``sched_env_row_current``
     - ``lug_sched_back``
     - an entry carries the row last written back for its QP
   * - ``sched_env_one_op_per_qp``
     - ``lug_sched_back``
     - no entry of a QP is offered while the QP is in the prepare or commit
       stage
   * - ``sched_env_edge_forward``
     - ``lug_sched_back``
     - an edge event never moves the edge back and leads the next PSN by at
       most 16 blocks
   * - ``sched_env_*_returned``, ``sched_env_pin_released``
     - ``lug_sched_back``
     - credits and pins come back only for commands that were sent
   * - ``alloc_env_when_offered``, ``alloc_env_free_owned``
     - ``lug_tracker_ift``, ``lug_tracker_pool``
     - an index is taken only when offered and freed only by its holder
   * - ``pool_env_take_stashed``, ``pool_env_release_*``
     - ``lug_deliver_pool``
     - blocks are taken only from the stash, and a release has room, names
       at least one block, and names only distinct held blocks not yet
       released
   * - ``tags_env_pos_in_order``, ``tags_env_alloc_fits``,
       ``tags_env_report_allocated``
     - ``lug_sched_tags``
     - the ring position moves only by the lines of an allocation, of at
       most one ring, and a report carries the lap of the current or the
       previous allocation of its line
   * - ``rmw_env_*``
     - ``lug_work_rmw``
     - a read only when admitted, rows in range, and a write only to the
       row announced in the same cycle
   * - ``cpl_env_*``
     - ``lug_work_cpl``
     - one QP only, initialized once and then live, no flush, reset, free
       or drop, no message number used twice, and PSNs that rise from
       report to report within a quarter of the PSN space (solver only)

Simulation
----------

``dv/formal/tests.txt`` adds five tests to ``make test``. Each runs a unit
testbench with the property modules bound in: the common FIFO testbench
(every ``lug_fifo`` and ``lug_fifo_ram`` of it, including the banked 1,024
and 600-word RAM FIFOs), the arbiter testbench, and the control interface,
scheduler and tracker testbenches at the small build, where the FIFO,
RAM FIFO and arbiter properties are bound into every instance as well. All
five pass. Fourteen further runs by hand, of the large builds and of the
scheduler rate mode and the tracker's backpressure, stale SACK, MPR shrink,
error marker, reset and PSN wrap cases, passed with the same bindings; they
are not in the test list. The five tests also build and pass in Verilator (``--binary --timing
--assert``), run by hand on the same seeds. Verilator ``-Wall`` reports only
unused bits of the wide structures the property modules take.

Three further tests bind the reliability-path properties:
``formal_sva_deliver`` into the receive and delivery testbench under pool
pressure (24 QPs, spraying, drops and reordering), ``formal_sva_sched_lines``
(owner tags and pins) into the scheduler's owner tag test, and
``formal_sva_work`` (row buffers and completion order) into the work engine
testbench. In simulation every row, line and QP is checked, the completion
order against a queue per QP from its init to its next flush, and the
``cpl_env_*`` restrictions do not apply. All three pass. Copies with the
pool's drain bug, the tags' missing clear and the completion message bug
fail in these tests on the property modules' assertions. The copy with the
tags' missing write forward passes the owner tag test, so that case rests on
the proof alone.

Deliberate test bugs
--------------------

These are deliberate test bugs, one line each, applied by
``dv/formal/plant.py`` to a copy of the RTL in the output folder, never to
the RTL itself. A bug counts as caught only when its proof fails with a
counterexample. An undecided proof, an error or a time-out is not a catch,
and ``plant.py`` then exits with an error.

.. list-table::
   :header-rows: 1

   * - module
     - bug
     - task
     - result
   * - ``lug_fifo``
     - ready computed from the old count
     - ``fifo`` depth 4
     - fail, ``fifo_no_overflow``
   * - ``lug_fifo``
     - read pointer wraps to 1
     - ``fifo`` depth 3
     - fail, ``fifo_tracked_word``
   * - ``lug_fifo_ram``
     - bypass ignores a read in flight
     - ``fifo_ram`` depth 4
     - fail, ``fifo_tracked_word``
   * - ``lug_rr_arb``
     - priority mask drops the requesters below the winner
     - ``rr_arb`` N 4
     - fail, ``arb_bounded_wait``
   * - ``lug_ctrl_qp``
     - error allowed from any state but reset
     - ``ctrl_qp`` proof build
     - fail, ``qp_transition_legal``
   * - ``lug_sched_commit``
     - data commit takes no in-flight credit
     - ``sched_commit`` small
     - fail, ``sched_ift_conserved``
   * - ``lug_sched_commit``
     - next PSN advances by 2
     - ``sched_commit`` small
     - fail, ``sched_row_in_table``
   * - ``lug_sched_commit``
     - edge check removed
     - ``sched_commit`` small
     - fail, ``sched_data_below_edge`` in the base case at step 10
   * - ``lug_tracker_ift``
     - fresh counter also advances on a free-list pop
     - ``tracker_alloc`` entries
     - fail, ``alloc_exclusive``
   * - ``lug_tracker_pool``
     - used count never decremented
     - ``tracker_alloc`` blocks
     - fail, ``alloc_used_counts``
   * - ``lug_deliver_pool``
     - fresh counter also advances on a free-list pop
     - ``deliver_pool`` two blocks
     - fail, ``pool_conserved``
   * - ``lug_deliver_pool``
     - drain never clears the pushed block from its mask
     - ``deliver_pool`` two blocks
     - fail, ``pool_free_released``
   * - ``lug_sched_tags``
     - no forward of a tag written in the read cycle
     - ``sched_tags``
     - fail, ``tags_match_exact``
   * - ``lug_sched_tags``
     - allocation does not clear the valid bits
     - ``sched_tags``
     - fail, ``tags_match_exact``
   * - ``lug_sched_credits``
     - pin headroom check removed
     - ``sched_pin``
     - fail, ``sched_pin_not_overrun`` at step 7
   * - ``lug_work_rmw``
     - buffered write retires in a cycle its bank is read
     - ``work_rmw`` four banks
     - fail, ``rmw_read_current``
   * - ``lug_work_rmw``
     - write-back never finds its row already buffered
     - ``work_rmw`` one bank
     - fail, ``rmw_read_current``
   * - ``lug_work_cpl``
     - placed-through PSN taken without the order check
     - ``work_cpl``
     - fail, ``cpl_placed_read_back`` at step 5
   * - ``lug_work_cpl``
     - completion of the only message names the held message
     - ``work_cpl``
     - fail, ``cpl_cqe_in_order`` at step 5

The bound assertions also failed in the simulator on copies with the RAM
FIFO bypass bug (common FIFO testbench), the missing in-flight credit and the
PSN step of 2 (scheduler testbench), the fresh counter bug (tracker
testbench) and the arbiter mask bug (arbiter testbench).

Running
-------

``make formal`` runs every task of every ``.sby`` file in ``dv/formal``,
two at a time (``FORMAL_JOBS``), each with a time limit of 600 seconds
(``FORMAL_TIMEOUT``), and prints one line per task and ``N passed, M
failed``. Only a task whose status is PASS passes; a failed, undecided,
errored or timed-out task fails the target. The solvers' work folders and
logs are left in ``build/formal``. SymbiYosys resolves the files of a
``.sby`` against the current folder, so a task run by hand must start in the
repository root.

Each script maps memories to flops and replaces undefined bits with free
inputs before the solver. Without this the AIGER writer refuses some designs,
and the trace converter of this SymbiYosys release stops on a counterexample
that involves a memory with fewer words than its address range.

Known limits
------------

- The delivery pool is proved at four blocks with a window of two, and with
  a window of four at two blocks only. At four blocks the solver had not
  finished after ten minutes with the full window of 16 blocks, nor after
  three and a half minutes with a window of 4, and both runs were stopped.
- The pin rule is proved for 12 cycles from reset only. With the
  commit-stage properties and two helpers the induction step had not
  finished after five minutes, when it was stopped.
- Completion order is proved for 9 cycles from reset, on one QP, without
  flushes, frees or reused message numbers. A report that must wait behind
  a walk of the message chain lies deeper than the bound, and only
  simulation checks it.
- The tracker's entry credit returns (``lug_tracker_engine``) are not
  proved.

- The tracker's PSN slots, live bits and credit returns are not proved. The
  commit-stage proof assumes that credits come back only for sent commands,
  and the allocator proof that the engine frees only what it holds. Both
  rules run as assertions in the simulator only.
- The QP state machine is proved without a bound at 32 QPs only. At the
  small build the proof is bounded at 15 cycles, one full life of a QP.
- The banked path of ``lug_ram_1r1w``, which the tracker's free lists use at
  both builds, is not proved. The FIFO properties check it in simulation
  only.
- The RAM FIFO is proved up to depth 6 and ``lug_fifo`` up to depth 4.
  Depth 8 took about seven minutes and is left out of the target.
- The scheduler's admission, gate stage and active ring are not proved.
  The commit-stage proof takes the cursor table and the admission rule as
  assumptions.
- The edge property cannot be reached by the base case within its depth,
  so a fault there shows as an undecided proof, not as a trace.

Formal proofs
=============

The formal proofs cover the rules that random simulation reaches least often:
word order through the FIFOs, fairness of the round-robin arbiter, PSN order,
the edge and credit accounting of the scheduler's commit stage, exclusive
ownership of the tracker's in-flight entries and blocks, and the QP state
machine of the control interface. They run under SymbiYosys with the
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
     - FIFO, RAM FIFO, arbiter
     - the units are parameterized

The proof build is the small build with ``NumQp`` 32, ``NumBlocks`` 4 and
``IftEntries`` 4. ``dv/formal/run.py`` writes it into the output folder from
the configuration package before the proofs start, changing only those three
values, and stops if it does not find each of them once. A FIFO never looks
at its data, so the RAM FIFO is proved with one-bit words. The word the
solver tracks can be any push, which is enough to find a lost, duplicated or
reordered word.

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

``make formal`` ran the 16 tasks in 4 minutes 43 seconds with two tasks at a
time, on an 8-core machine that other jobs were also loading, and used 6
minutes 58 seconds of processor time, so two cores with nothing else running
need about 4 minutes. The tracker allocators, the RAM FIFO at depth 6 and the
QP state machine at the small build are the slowest tasks, at one to two and
a half minutes each, and the abc ``pdr`` times vary with the load.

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

Deliberate test bugs
--------------------

These are deliberate test bugs, one line each, applied by
``dv/formal/plant.py`` to a copy of the RTL in the output folder, never to
the RTL itself. A bug counts as caught when its proof fails.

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
     - not proved: the induction step fails on ``sched_data_below_edge``;
       the base case cannot reach the edge, which is at least 64 PSNs
       away, within 12 cycles
   * - ``lug_tracker_ift``
     - fresh counter also advances on a free-list pop
     - ``tracker_alloc`` entries
     - fail, ``alloc_exclusive``
   * - ``lug_tracker_pool``
     - used count never decremented
     - ``tracker_alloc`` blocks
     - fail, ``alloc_used_counts``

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

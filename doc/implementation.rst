Implementation
==============

Every unit is synthesized on its own for ASAP7 at 425 MHz (2,350 ps) at the
slow corner (SS, 0.63 V, 100 C) with the RVT cells. The SRAM macros
(``fakeram7_*`` and ``fakeregfile_*``) are black boxes timed by their own
Liberty models, which the platform gives for the typical corner only. Layout
uses the stock OpenROAD-flow-scripts on asap7 with two corners, WC (SS) and
BC (FF, 0.77 V, 25 C), and setup and hold are checked at both. The constraints are in ``syn/lug.sdc`` and the
layout settings in ``syn/config.mk``. The tools that run each step are listed
in ``tools/README.rst``.

Constraints
-----------

One clock (``clk_i``) is defined. Every other port has separate minimum and
maximum delays.

.. list-table:: Port delays
   :header-rows: 1

   * - ports
     - maximum (ps)
     - minimum (ps)
   * - inputs
     - 1,175
     - 30
   * - outputs
     - 1,175
     - -30

A path from one unit's register to another's gets half the period on each
side. A combinational path from an input to an output therefore has no time
left, and a unit must register the logic between its ports. The minimum of
30 ps is the fastest clock-to-output of a flop at the fast corner.

``rst_ni`` is a false path in synthesis and placement, because it reaches
only asynchronous clears and has no buffer tree before placement. From clock
tree synthesis on, the exception is taken back, so recovery and removal at
the clears are timed in layout.

Synthesis
---------

``make synth`` synthesizes the large build of every unit that
``rtl/lug_large.f`` lists, and ``lug_top`` after them. Cells include the
macros, and the area is in square micrometres. The slack is the synthesis
estimate of the layout, which adds wires, the clock tree and port buffers.
The worst path runs from its start point to its end point through the number
of cells given as depth. The last column compares the macros that the RAM
wrappers instantiate with those in the netlist.

.. list-table:: Synthesis of the large build (``make synth``)
   :header-rows: 1

   * - unit
     - cells
     - registers
     - area
     - slack (ps)
     - worst path
     - depth
     - register to register slack (ps)
     - macros (RTL, netlist)
   * - ``lug_ctrl``
     - 20,854
     - 4,497
     - 3,687
     - 41
     - ``cfg_rsp_valid_i[1]`` to ``u_tbl.stage_q[126]``
     - 10
     - 94
     - 2, 2
   * - ``lug_work``
     - 116,656
     - 23,334
     - 189,955
     - 49
     - ``u_cq.u_cq.g_macro.read_row_q[0]`` to ``m_axi_bready_o``
     - 16
     - 65
     - 162, 162
   * - ``lug_sched``
     - 63,826
     - 16,401
     - 77,826
     - 28
     - ``tq_head_q[0]`` to ``u_commit.p_local_q[63]``
     - 49
     - 28
     - 24, 24
   * - ``lug_cc``
     - 43,484
     - 10,848
     - 54,096
     - 19
     - ``s4_ecn_frac_q[1]`` to ``s5_window_q[28]``
     - 41
     - 19
     - 14, 14
   * - ``lug_tracker``
     - 143,752
     - 31,699
     - 243,096
     - 35
     - ``u_walk.u_jobs.read_ptr_q`` to ``u_pool.u_free_list.push_ready_q``
     - 45
     - 35
     - 488, 488
   * - ``lug_fetch``
     - 60,946
     - 16,786
     - 31,162
     - 2
     - ``u_issue.u_out_fifo.read_ptr_q`` to ``fr_cmd_o[324]``
     - 3
     - 3
     - 8, 8
   * - ``lug_framer``
     - 161,073
     - 37,560
     - 63,605
     - 71
     - ``plane_up_i[1]`` to ``g_plane[1].u_egress.stats_q[63]``
     - 21
     - 100
     - 113, 113
   * - ``lug_path``
     - 175,870
     - 37,951
     - 169,132
     - 3
     - ``s3_q[51]`` to the write data of the row macro ``u_row.g_macro.g_row[0].g_col[0]``
     - 38
     - 3
     - 57, 57

Every unit in the table meets the clock, and none of them holds a memory over
4,096 bits built from flops. The margins of ``lug_fetch`` and ``lug_path``
are 2 and 3 ps, so these two units must be timed again after layout.

Three units and the top level stop in ``make synth`` before any timing,
because each holds a FIFO (``lug_fifo``) of eight entries whose flops exceed
the limit of 4,096 bits. Synthesis reports the first such memory of a run
only, so further ones may follow once these are fixed. After this run the
three FIFOs were moved to the RAM FIFO (``lug_fifo_ram``), whose storage goes
through the RAM wrapper. A second ``make synth`` of the three units then ran
to the end: ``lug_feedback`` has 96,631 cells and 87 ps of slack,
``lug_rx`` 178,425 cells and 18 ps, and ``lug_deliver`` 112,491 cells and
-135 ps, on its path from ``glb_i`` to ``hdr_ready_o`` (register to
register -37 ps). ``lug_top`` has not been synthesized again.

.. list-table:: Units that stop in ``make synth``
   :header-rows: 1

   * - unit
     - memory
     - bits
   * - ``lug_feedback``
     - ``u_out.u_ctrl``, 8 entries of ``ctrl_req_t``
     - 4,952
   * - ``lug_rx``
     - ``u_merge.u_dl_fifo``, 8 entries of ``rx_hdr_t``
     - 5,424
   * - ``lug_deliver``
     - ``u_write.u_w``, 8 entries of ``w_t``
     - 9,224
   * - ``lug_top``
     - ``u_rx.u_merge.u_dl_fifo``, the memory of ``lug_rx``
     - 5,424

The full-size design has therefore not been synthesized or timed, which the
sign-off requires.

Layout
------

``make pnr`` takes one unit through synthesis, layout and an equivalence
check of the routed netlist against the RTL. The large ``lug_cc`` has 43,484
cells, which is past the 40,000-cell limit for a whole block, so it is laid
out at reduced size as the small build (``LUG_BUILD_SMALL``) from the same
config and SDC.

.. list-table:: Layout of the small ``lug_cc`` (``make pnr``)
   :header-rows: 1

   * - step
     - result
     - time
   * - synthesis, 37,918 cells, estimated slack 4 ps
     - pass
     - 31 s
   * - floorplan to GDS, core 16,887 um2 at 53% utilization
     - pass
     - 471 s
   * - every net routed
     - pass
     -
   * - router DRC, 0 violations
     - pass
     -
   * - setup at WC, worst slack 145.3 ps
     - pass
     -
   * - setup at BC, worst slack 680.0 ps
     - pass
     -
   * - hold at WC, worst slack 47.6 ps
     - pass
     -
   * - hold at BC, worst slack 7.1 ps
     - pass
     -
   * - equivalence of the routed netlist with the RTL
     - pass
     - 236 s

Every check passes and ``make pnr`` exits 0. The run took 12 minutes and 21
seconds on two cores of a machine shared with other jobs.

The equivalence check proves that every behaviour of the netlist from
power-up is one of the RTL (mode ``replace``), where the RTL may power up in
any state and registers are matched by behaviour rather than one to one. The
macro is compared at its pins only. The checker looks at the function of the
RTL's clock and reset logic but not at its form, and it signs off no clock
crossing, which a unit with one clock does not have.

Known issues
------------

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - ``lug_feedback``, ``lug_rx``, ``lug_deliver`` and ``lug_top`` stop
       in ``make synth``, so the full-size design is not timed.
     - Each held an eight-entry ``lug_fifo`` of more than 4,096 bits in
       flops, listed under Synthesis. The FIFOs are now in RAM and the three
       units synthesize; ``lug_top`` has not been run again.
   * - ``lug_deliver`` drives ``hdr_ready_o`` from
       ``glb_i.mpr_idle_ticks`` (through ``sweep_on`` and ``data_slot`` in
       ``lug_deliver_issue``) with no register between the ports.
     - The port budget leaves no time for a path from an input to an
       output, so the unit will miss the clock once its memory is fixed.
   * - The service time ``now_i - arrival_ts`` (``lug_path_emit`` and
       ``lug_feedback_out``) is computed in the cycle that writes the control
       FIFO, and at the top level it starts at ``now_q`` of ``lug_ctrl``.
     - A synthesis of ``lug_top`` by hand with the memory limit raised, so
       not by ``make synth``, found these paths just short of the clock.
   * - ``lug_fetch`` and ``lug_path`` meet the clock by 2 and 3 ps in the
       synthesis estimate.
     - Neither has been laid out.
   * - Only ``lug_cc`` has been laid out, and only the small build.
     - The other units have not been through ``make pnr`` yet.
   * - The macros are timed with typical Liberty at both corners.
     - The platform has no slow or fast models of them.

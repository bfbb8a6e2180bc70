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

``make synth`` synthesized the large build of every unit that
``rtl/lug_large.f`` listed. Cells include the macros, and the area is in
square micrometres. The slack is the synthesis estimate of the layout, which
adds wires, the clock tree and port buffers. The worst path runs from its
start point to its end point through the number of cells given as depth. The
last column compares the macros that the RAM wrappers instantiate with those
in the netlist. No memory over 4,096 bits was built from flops in any unit.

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
   * - ``lug_sched``
     - 64,758
     - 16,185
     - 77,987
     - -331
     - ``release_i[32]`` to ``release_ready_o``
     - 9
     - -4
     - 24, 24
   * - ``lug_cc``
     - 44,763
     - 10,772
     - 54,150
     - -371
     - ``ack_evt_i[115]`` to ``cmd_ready_o``
     - 10
     - -149
     - 14, 14
   * - ``lug_tracker``
     - 157,110
     - 31,696
     - 243,623
     - 17
     - ``u_walk.u_jobs.read_ptr_q`` to ``u_pool.u_free_list.push_ready_q``
     - 47
     - 17
     - 488, 488
   * - ``lug_fetch``
     - 60,116
     - 16,782
     - 31,140
     - -421
     - ``buf_query_line_i[4]`` to ``buf_query_present_o``
     - 9
     - 26
     - 8, 8
   * - ``lug_framer``
     - 161,474
     - 37,533
     - 63,590
     - 73
     - ``plane_up_i[0]`` to ``g_plane[0].u_egress.stats_q[255]``
     - 21
     - 153
     - 113, 113

Three units miss the clock. Their failing paths are listed below, and they
are to be fixed in the RTL. The estimate shows up to four paths of each kind
(port to port, port to register, register to register and register to port),
so a unit may have further failing paths of a kind that is listed.

.. list-table:: Failing paths
   :header-rows: 1

   * - unit
     - path
     - slack (ps)
     - cause
   * - ``lug_cc``
     - ``ack_evt_i``, ``qp_evt_i`` to ``cmd_ready_o``, ``ack_evt_ready_o``
       and ``qp_evt_ready_o``
     - -371 to -256
     - The readies compare the offered QP with the five pipeline stages and
       pass the result through the admission priority.
   * - ``lug_cc``
     - ``ack_evt_i`` to ``s1_row_valid_q``
     - -213
     - Admission selects the QP, which then indexes the 4,096 row valid
       flops in the same cycle.
   * - ``lug_cc``
     - ``s_op_q`` to ``s3_pace_product_q``, ``s3_window_recip_q`` to
       ``s4_increase_q``
     - -149 and -127
     - A 32-bit clamp feeds a 20 by 24 bit product in one stage, and a 48 by
       11 bit product feeds a variable shift in the next.
   * - ``lug_cc``
     - ``now_i`` to the address of the pacer wheel's link macro and to
       ``u_wheel.slot_head_q``
     - -93 to -81
     - The deadline minus ``now_i`` picks the insert slot, whose valid bit
       and tail then select the macro address in the same cycle.
   * - ``lug_sched``
     - ``release_i``, ``retx_i`` and ``edge_evt_i`` to the four event readies
     - -331 to -281
     - The readies compare the offered QP with the busy slots and pass the
       result through the admission priority.
   * - ``lug_sched``
     - ``imm_cpl_qp_i`` to ``r_row_valid_q``
     - -36
     - Admission selects the QP, which then indexes the 4,096 row valid
       flops in the same cycle.
   * - ``lug_sched``
     - ``tq_head_q`` to ``u_commit.p_local_q``
     - -4
     - The turn queue head selects the message whose 64-bit local address is
       added to the offset.
   * - ``lug_fetch``
     - ``buf_query_line_i`` to ``buf_query_present_o``
     - -421
     - The query line selects one of 512 present flops with no register
       between the ports.

Layout
------

``make pnr`` takes one unit through synthesis, layout and an equivalence
check of the routed netlist against the RTL. The large ``lug_cc`` has 44,763
cells, which is past the 40,000-cell limit for a whole block, so it is laid
out at reduced size as the small build (``LUG_BUILD_SMALL``) from the same
config and SDC.

.. list-table:: Layout of the small ``lug_cc`` (``make pnr``)
   :header-rows: 1

   * - step
     - result
     - time
   * - synthesis, 37,653 cells, estimated slack -274 ps
     - pass
     - 45 s
   * - floorplan to GDS, core 16,873 um2 at 54% utilization
     - pass
     - 483 s
   * - every net routed
     - pass
     -
   * - router DRC, 0 violations
     - pass
     -
   * - setup at WC, worst slack -270.8 ps
     - fail
     -
   * - setup at BC, worst slack -132.8 ps
     - fail
     -
   * - hold at WC, worst slack 43.5 ps
     - pass
     -
   * - hold at BC, worst slack 15.6 ps
     - pass
     -
   * - equivalence of the routed netlist with the RTL
     - pass
     - 96 s

The run took 10 minutes and 29 seconds on two cores of a machine shared with
other jobs, and an earlier run of the same inputs took 6 minutes and 19
seconds with the same results. ``make pnr`` exits non-zero because of the
setup slack. A timing report of the routed layout,
read after the run, shows that only the three readies of the first failing
path of ``lug_cc`` miss, at both corners. There, the worst path between
registers has 1.5 ps of slack at WC, reset recovery 596 ps at WC and reset
removal 60 ps at BC.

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
   * - ``lug_cc``, ``lug_sched`` and ``lug_fetch`` miss the clock in
       synthesis.
     - The paths in the table above are not yet registered in the RTL.
   * - ``make pnr`` fails on setup at both corners for ``lug_cc``.
     - The readies of ``lug_cc`` depend on its inputs in the same cycle.
   * - Only ``lug_cc`` has been laid out, and only the small build.
     - The other units wait for the first to pass.
   * - The macros are timed with typical Liberty at both corners.
     - The platform has no slow or fast models of them.

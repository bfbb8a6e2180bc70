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
``rtl/lug_large.f`` lists, and ``lug_top`` after them. The slack is the
synthesis estimate of the layout at the slow corner, which adds wires, the
clock tree and port buffers. The area is in square micrometres and includes
the macros, and the macro column counts the SRAM macros in the netlist. In
every unit that count equals the number that the RAM wrappers instantiate,
and ``lug_top`` is described below the table. No unit holds a memory over
4,096 bits built from flops. Register names are given without the cell's
pin.

.. list-table:: Synthesis of the large build (``make synth``)
   :header-rows: 1

   * - unit
     - slack (ps)
     - area (um2)
     - cells
     - macros
     - worst path from
     - to
   * - ``lug_ctrl``
     - 43
     - 20,015
     - 39,300
     - 6
     - ``u_axil.ar_addr_q[3]``
     - ``u_qp.psn_take_valid_q``
   * - ``lug_work``
     - 27
     - 211,622
     - 149,743
     - 323
     - ``u_rd.used_q[44]``
     - ``m_axi_rready_o``
   * - ``lug_sched``
     - 86
     - 86,598
     - 112,776
     - 28
     - ``u_cfg.cfg_lane_q``
     - ``u_back.u_credits.ift_free_q[12]``
   * - ``lug_cc``
     - 14
     - 54,350
     - 44,716
     - 14
     - ``u_law.s3_window_recip_q[1]``
     - ``u_law.s4_interval_product_q[54]``
   * - ``lug_tracker``
     - 94
     - 267,040
     - 175,710
     - 560
     - ``u_walk.u_jobs.read_ptr_q[1]``
     - ``u_ift.u_free_list.push_ready_q``
   * - ``lug_fetch``
     - 10
     - 30,784
     - 59,417
     - 8
     - ``counted_q[3]``
     - ``stats_q[255]``
   * - ``lug_framer``
     - 82
     - 64,445
     - 167,438
     - 113
     - ``plane_up_i[3]``
     - ``g_plane[3].u_egress.stats_q[191]``
   * - ``lug_path``
     - 29
     - 172,161
     - 193,728
     - 57
     - ``u_mid.s3_q[33]``
     - ``u_front.u_row.g_macro.g_row[0].g_col[0].u_tile.g_256x256.u_macro/wd_in[171]``
   * - ``lug_feedback``
     - 62
     - 76,187
     - 95,174
     - 32
     - ``s2_q[152]``
     - ``armed_q[1152]``
   * - ``lug_rx``
     - 3
     - 46,955
     - 178,652
     - 94
     - ``rx_tdata_i[53]``
     - ``g_plane[0].u_buf.count_q[6]``
   * - ``lug_deliver``
     - 3
     - 153,350
     - 115,041
     - 81
     - ``u_pipe.u_ctx.g_macro.read_row_q``
     - ``u_pipe.s2_offset_q[63]``
   * - ``lug_top``
     - 62
     - 1,180,121
     - 1,309,144
     - 1305
     - ``u_work.u_qpctl.u_tail.read_ptr_q[1]``
     - ``m_axi_desc_rready_o``

Every unit and ``lug_top`` meet the clock in the synthesis estimate,
``lug_rx`` and ``lug_deliver`` by 3 ps and ``lug_fetch`` by 10 ps.
Synthesis spends spare time on area, so these figures stay close to zero
whatever the logic depth: the same estimate of ``lug_path`` and ``lug_rx``
with the period cut to 1,700 ps still meets it. The margins of the small
build after layout are in the next section. Every row comes from one ``make
synth`` run of this release's RTL,. ``lug_top`` has 1,309,144 cells, 293,181
of them registers, and meets the clock by 62 ps. Its RTL instantiates 1,316
macros and its netlist holds 1,305.

``make synth`` accepts a macro that the RTL instantiates and the netlist
lacks only where ``syn/unread_macros.txt`` names its memory, and lists each
one. In ``lug_top`` these are tiles of the receive parser's dispatch queues to
the delivery layer (``u_rx.u_merge.u_dl_fifo``) and to the tracker
(``u_rx.u_merge.u_trk_fifo``), which hold only header fields that those units
never read.

Layout
------

``make pnr`` takes one unit through synthesis, layout and an equivalence
check of the routed netlist against the RTL. The large ``lug_cc`` has 42,204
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

Gate-level simulation
---------------------

``make gatesim`` runs one unit or top-level test on a netlist in place of its
RTL, with the cell models of the ASAP7 platform and the project's own models
of the macros (``make gatesim GATESIM_UNIT=lug_top GATESIM_BUILD=small
GATESIM_TEST=top_smoke`` for the top level). The cells have no delays, and every flop and macro word starts at X
until reset or a write sets it. The test passes by the same rule as in
``make test``.

.. list-table:: Gate-level runs (``make gatesim``)
   :header-rows: 1

   * - netlist
     - test
     - result
   * - ``lug_cc``, small build, synthesized
     - ``cc_random_small``
     - pass
   * - ``lug_cc``, small build, routed (``6_final.v`` of the ``make pnr`` run
       above)
     - ``cc_random_small``
     - pass
   * - ``lug_cc``, large build, synthesized
     - ``cc_random``
     - pass
   * - ``lug_cc``, large build, synthesized
     - ``cc_law``
     - pass
   * - ``lug_top``, small build, synthesized (887,724 cells), both instances
     - ``top_smoke``
     - pass, 102 s

A copy of the small synthesized netlist in which the inverter driving
``path_evt_o[3]`` was replaced by a buffer failed ``cc_random_small`` with
262 errors, so the run does compare the netlist's outputs. The ``lug_top``
run was made on this release's RTL. The ``lug_cc`` rows were run before the
congestion controller was split into modules and have not been repeated. Every top-level test checks that each
handshake output and ``irq_o`` of both instances is known from the power-up
reset on, so that run also shows the netlist leaving reset with its control
outputs known; a copy in which ``irq_o`` was driven unknown failed that
check.

Known issues
------------

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - ``lug_path``, ``lug_rx`` and ``lug_deliver`` meet the clock by 2 to
       3 ps in the synthesis estimate.
     - None of them has been laid out.
   * - Only ``lug_cc`` has been laid out, and only the small build.
     - The other units have not been through ``make pnr`` yet.
   * - Only ``lug_cc`` has been simulated at gate level.
     - ``make gatesim`` takes one unit and test at a time, and no other unit
       has been run.
   * - The macros are timed with typical Liberty at both corners.
     - The platform has no slow or fast models of them.

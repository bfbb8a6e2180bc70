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
     - 41
     - 3,687
     - 20,854
     - 2
     - ``cfg_rsp_valid_i[1]``
     - ``u_tbl.stage_q[126]``
   * - ``lug_work``
     - 26
     - 190,009
     - 117,312
     - 162
     - ``m_axi_rid_i[0]``
     - ``u_rd.u_flush.mem_q[0][147]``
   * - ``lug_sched``
     - 3
     - 81,084
     - 84,297
     - 24
     - ``u_msg_rsp.read_ptr_q[1]``
     - ``u_commit.p_local_q[63]``
   * - ``lug_cc``
     - 38
     - 54,076
     - 42,204
     - 14
     - ``s3_window_recip_q[1]``
     - ``s4_interval_product_q[54]``
   * - ``lug_tracker``
     - 47
     - 243,040
     - 143,591
     - 488
     - ``u_walk.u_jobs.read_ptr_q``
     - ``u_ift.u_free_list.push_ready_q``
   * - ``lug_fetch``
     - 2
     - 31,162
     - 60,946
     - 8
     - ``u_issue.u_out_fifo.read_ptr_q``
     - ``fr_cmd_o[324]``
   * - ``lug_framer``
     - 56
     - 63,774
     - 161,890
     - 113
     - ``plane_up_i[1]``
     - ``g_plane[1].u_egress.stats_q[127]``
   * - ``lug_path``
     - 5
     - 171,944
     - 193,100
     - 57
     - ``s3_q[54]``
     - ``u_seq.g_flop.rdata_q[1]``
   * - ``lug_feedback``
     - 87
     - 76,085
     - 96,631
     - 32
     - ``now_i[24]``
     - ``u_timeout.push_ready_q``
   * - ``lug_rx``
     - 18
     - 45,886
     - 178,425
     - 79
     - ``rx_tkeep_i[14]``
     - ``g_plane[0].u_parse.dec_icrc_q[9]``
   * - ``lug_deliver``
     - 62
     - 146,572
     - 114,127
     - 79
     - ``u_pipe.s3_q[442]``
     - ``u_pipe.bits_waddr_q[8]``
   * - ``lug_top``
     - 11
     - 1,103,302
     - 1,174,213
     - 1,053
     - ``u_ctrl.u_regs.now_q[0]``
     - ``u_path.u_out.u_ctrl.mem_q[4][255]``

Every unit and ``lug_top`` as a whole meet the clock. The margins of
``lug_fetch``, ``lug_sched`` and ``lug_path`` are 2, 3 and 5 ps, and that of
``lug_top`` is 11 ps, so these must be timed again after layout. The table
was measured in one ``make synth`` run of a clean copy of the repository,
after the work engine's write-response ready was taken from a skid buffer
(an earlier run of ``lug_top`` missed the clock by 46 ps on the path from the
completion queue's read register to ``m_axi_desc_bready_o``), and before the
design cover points and the later receive-side changes, which the run did
not include. ``lug_top`` has 1,174,213 cells, 271,249 of them registers; its
run took 6 minutes on two threads.

The RTL of ``lug_top`` instantiates 1,058 macros and its netlist holds 1,053.
Synthesis removes five tiles of the receive parser's dispatch queue to the
delivery layer (``u_rx.u_merge.u_dl_fifo``), because they hold only the
source MAC, GID and QPN and the low extension bytes of the header, which the
delivery layer never reads. ``make synth`` accepts a missing macro only where
``syn/unread_macros.txt`` names its memory, and lists each one.

A later ``make synth`` of ``lug_top`` alone, after the receive parser's SACK
queue to the tracker was deepened to 32 entries in ``lug_fifo_ram``, gave
+59 ps (worst path inside the tracker, from ``u_walk.u_jobs.read_ptr_q`` to
``u_ift.u_free_list.push_ready_q``) with 1,170,061 cells and 1,062 of the
RTL's 1,073 macros. The eleven missing tiles are the five above and six of
the new queue, which hold only header fields that the tracker never reads.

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

``make gatesim`` runs one unit test on a unit's netlist in place of its RTL,
with the cell models of the ASAP7 platform and the project's own models of the
macros. The cells have no delays, and every flop and macro word starts at X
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

A copy of the small synthesized netlist in which the inverter driving
``path_evt_o[3]`` was replaced by a buffer failed ``cc_random_small`` with
262 errors, so the run does compare the netlist's outputs. No other unit has
been simulated at gate level.

Known issues
------------

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - ``lug_top`` misses the clock by 46 ps, from the completion queue's
       read register in ``lug_work`` to ``m_axi_desc_bready_o``.
     - ``m_axi_bready_o`` of ``lug_work_cq`` depends through ``late_room``
       on logic after the completion queue's RAM read, and an output port
       leaves only half the period for it. A registered ready in
       ``lug_work`` would remove the path.
   * - ``lug_fetch``, ``lug_sched`` and ``lug_path`` meet the clock by 2, 3
       and 5 ps in the synthesis estimate.
     - None of them has been laid out.
   * - The rows of ``lug_path``, ``lug_framer``, ``lug_fetch``,
       ``lug_tracker`` and ``lug_sched`` come from files that were being
       changed.
     - Their designers were editing them during the run, so the table must
       be measured again once their changes are committed.
   * - Only ``lug_cc`` has been laid out, and only the small build.
     - The other units have not been through ``make pnr`` yet.
   * - Only ``lug_cc`` has been simulated at gate level.
     - ``make gatesim`` takes one unit and test at a time, and no other unit
       has been run.
   * - The macros are timed with typical Liberty at both corners.
     - The platform has no slow or fast models of them.

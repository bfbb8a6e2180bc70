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
maximum delays, given against a virtual clock of the same period
(``clk_port``). In layout that clock takes the arrival of ``clk_i`` at the
registers as its latency, so each port is timed as if the register on the
other side sat on a clock tree like the unit's own. Against ``clk_i`` at its
port, the 30 ps minimum would arrive 220 to 390 ps before the clock reaches
the registers, and the hold repair at BC would pad every input by that much.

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
     - RTL
     - slack (ps)
     - area (um2)
     - cells
     - macros
     - worst path from
     - to
   * - ``lug_ctrl``
     - 83fcac6
     - 10
     - 19,969
     - 38,454
     - 6
     - ``u_axil.aw_addr_q[2]``
     - ``u_tbl.stat_q[4]``
   * - ``lug_work``
     - 83fcac6
     - 57
     - 211,679
     - 148,411
     - 323
     - ``m_axi_rid_i[2]``
     - ``u_rd.used_q[11]``
   * - ``lug_sched``
     - eae0ad3
     - 12
     - 86,637
     - 114,067
     - 28
     - ``u_back.u_commit.c_done_q[0]``
     - ``u_back.u_half.h_remote_low_q[31]``
   * - ``lug_cc``
     - 83fcac6
     - 13
     - 54,068
     - 42,815
     - 14
     - ``u_law.s3_window_recip_q[1]``
     - ``u_law.s4_interval_product_q[54]``
   * - ``lug_tracker``
     - eae0ad3
     - 80
     - 265,010
     - 178,948
     - 530
     - ``u_walk.u_jobs.read_ptr_q[0]``
     - ``u_ift.u_free_list.push_ready_q``
   * - ``lug_fetch``
     - 83fcac6
     - 6
     - 30,561
     - 57,400
     - 8
     - ``counted_q[3]``
     - ``stats_q[255]``
   * - ``lug_framer``
     - 83fcac6
     - 67
     - 64,451
     - 166,295
     - 113
     - ``plane_up_i[3]``
     - ``g_plane[3].u_egress.u_out_skid.out_data_q[68]``
   * - ``lug_path``
     - 8fcac7a
     - 15
     - 172,715
     - 199,194
     - 57
     - ``u_mid.s2_q[47]``
     - ``u_mid.s3_skip_bound_q[10]``
   * - ``lug_feedback``
     - 914008e
     - 50
     - 76,366
     - 99,387
     - 32
     - ``now_i[29]``
     - ``u_row`` RAM enable
   * - ``lug_rx``
     - 83fcac6
     - 23
     - 47,276
     - 180,256
     - 94
     - ``glb_i[121]``
     - ``count_q[745]``
   * - ``lug_deliver``
     - 914008e
     - 41
     - 153,410
     - 113,683
     - 81
     - ``hdr_valid_i``
     - ``u_pipe.s1_q[441]``
   * - ``lug_top``
     - 914008e
     - 67
     - 1,179,049
     - 1,326,199
     - 1,275
     - ``u_path.u_mid.s2_q[48]``
     - ``u_path.u_mid.s3_skip_lhs_q[9]``

The RTL column gives the last commit of the RTL at the time of the run. The
units of 83fcac6 have the same RTL in 914008e, except the path manager
(8fcac7a), the delivery layer and the feedback engine (914008e). The units were run in calls of ``make synth`` that named them
in ``SYNTH_TOPS``, and ``lug_top`` in a call of its own. Every unit and
``lug_top`` meet the clock in the synthesis estimate, ``lug_fetch`` by 6
ps, ``lug_ctrl`` by 10 ps and ``lug_sched`` by 12 ps. Synthesis spends spare
time on area, so these figures stay close to zero whatever the logic depth.
An earlier estimate of ``lug_path`` and ``lug_rx`` with the period cut to
1,700 ps still met it, and it has not been repeated on this RTL. The margins
of the small build after layout are in the next section.

``lug_top`` has 1,326,199 cells, 293,160 of them registers, and meets the
clock by 67 ps on the SKIP comparison of the path manager. Its RTL
instantiates 1,286 macros and its netlist holds 1,275. ``make synth`` accepts a macro that the
RTL instantiates and the netlist lacks only where ``syn/unread_macros.txt``
names its memory, and only up to the number of tiles given there. In
``lug_top`` the eleven removed macros are five tiles of
the receive parser's dispatch queue to the delivery layer
(``u_rx.u_merge.u_dl_fifo``) and six of its queue to the tracker
(``u_rx.u_merge.u_trk_fifo``), which hold only header fields that those
units never read.

The slack of the flat ``lug_top`` moves with changes in units that its worst
path does not cross. On the RTL of 83fcac6 it met the clock by 85 ps, on
eae0ad3 by 135 ps (1,320,729 cells), on 8fcac7a, which added one register
in the path manager, by 12 ps (1,322,298 cells), and on 914008e by 67 ps.
The runs on eae0ad3 and 8fcac7a both end on the tracker's path from its
walk job queue to its free list (``u_tracker.u_walk.u_jobs.read_ptr_q`` to
``u_tracker.u_ift.u_free_list.push_ready_q``), about 45 cells deep. Its
logic took 1,988 ps in the netlist of eae0ad3 and 2,216 ps in that of
8fcac7a, so synthesis built that cone differently once the design changed
elsewhere. A second run on eae0ad3 gave the same 135 ps and cell count, so
a run repeats on the same RTL. In the unit's own synthesis the tracker
meets the clock by 80 ps on the same path.

The small build's ``lug_top`` is synthesized for the gate-level run with
``make synth SYNTH_BUILD=small SYNTH_TOPS=lug_top``. On the RTL of 914008e
it has 901,711 cells, 227,838 of them registers, and an area of 274,950
um2, and its netlist holds 339 of the 350 macros of its RTL, less the same
eleven tiles. It meets the clock by 60 ps in the estimate, on the tracker's
walk to free list path above. On 8fcac7a it met by 46 ps, on a path inside
``lug_cc`` (``u_cc.s1_row_valid_q`` to ``u_cc.u_law.s2_in_flight_q[1]``).
On the RTL of eae0ad3 it missed by 19 ps, on a path from the time counter
of ``lug_ctrl`` (``u_ctrl.u_regs.now_q[0]``) through the service time
subtraction of ``lug_path`` (34 cells, 29 of them one carry chain), which
the flat netlist timed over the whole period across the unit boundary.
``lug_path`` now registers ``now_i`` at its port, so that subtraction starts
at a register of the unit. Synthesis merged this register with the
registered copy of the time in ``lug_feedback``, so on 8fcac7a the register count did
not change. The gate-level run of ``top_smoke`` on this netlist passes
(``make gatesim``).

Release run
~~~~~~~~~~~

The tables above are of the earlier RTL. This release's RTL is that of
cf8b277, the last commit that changes RTL. ``make synth`` meets the clock in
every unit. ``lug_deliver``, whose RTL changed last, meets it by 10 ps in the
large build and 50 ps in the small one on cf8b277 (delivery layer chapter,
Verification, traces the large build's figure). The units changed in the
release before were synthesized on their present RTL in both builds:
``lug_feedback`` by 1 ps (large) and 9 ps (small), ``lug_path`` 5 and 14,
``lug_cc`` 39 and 5, ``lug_tracker`` 50 and 43, and ``lug_framer`` 70 and
87. The others keep the figures of their unchanged RTL (5568f70):
``lug_fetch`` 6 ps, ``lug_ctrl`` 22, ``lug_rx`` 23, ``lug_sched`` 28 and
``lug_work`` 47 in the large build. The large ``lug_top`` meets the clock
by 53 ps with 1,319,967 cells, on a path inside the congestion law
(``u_cc.s1_row_valid_q`` to ``u_cc.u_law.s2_in_flight_q[9]``). The small
``lug_top`` (``make synth SYNTH_BUILD=small SYNTH_TOPS=lug_top``) has
915,583 cells and meets it by 6 ps, on the feedback engine's path from the
registered time through the service time subtraction into the control
queue's RAM. That is the worst path of ``lug_feedback``'s own synthesis
in the large build (1 ps), and its RTL has not changed since 3ff8fa8. On 4dee99d
the same flat netlist met by 48 ps on a congestion law path, so that run
had built the feedback path at least 42 ps faster. The netlist of that run
was not kept, so the cells of the two were not compared. Both netlists
hold every macro of their RTL less the eleven tiles that
``syn/unread_macros.txt`` allows. The small ``lug_top`` netlist of cf8b277
passes ``top_smoke`` in ``make gatesim`` (49 s).

``make pnr`` laid out ``lug_deliver`` on cf8b277, ``lug_feedback``,
``lug_tracker`` and ``lug_path`` on 3ff8fa8, ``lug_cc`` on 922b3e2 and
``lug_framer`` on 4dee99d (the framer's RTL of fd225f6), ``lug_work`` and
``lug_sched`` on 5568f70 and the other three units on 283ce0d. The RTL of each unit has not changed since its run.
Every unit is routed with no router DRC violation and none in the final
check, meets setup and hold at WC and BC, and is proved equivalent to its
RTL.

.. list-table:: Layout of the release RTL, small build (``make pnr``)
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - setup WC (ps)
     - setup BC (ps)
     - hold WC (ps)
     - hold BC (ps)
   * - ``lug_ctrl``
     - 283ce0d
     - 21,079
     - 460.4
     - 815.1
     - 46.1
     - 9.7
   * - ``lug_work``
     - 5568f70
     - 260,733
     - 165.2
     - 655.5
     - 42.2
     - 3.9
   * - ``lug_sched``
     - 5568f70
     - 73,371
     - 449.9
     - 820.3
     - 7.4
     - 17.4
   * - ``lug_cc``
     - 922b3e2
     - 38,503
     - 186.5
     - 683.9
     - 16.4
     - 14.8
   * - ``lug_tracker``
     - 3ff8fa8
     - 107,226
     - 132.9
     - 643.8
     - 17.8
     - 18.7
   * - ``lug_fetch``
     - 283ce0d
     - 33,182
     - 298.1
     - 836.8
     - 36.1
     - 13.9
   * - ``lug_framer``
     - 4dee99d
     - 91,541
     - 295.8
     - 744.5
     - 7.7
     - 10.4
   * - ``lug_path``
     - 3ff8fa8
     - 107,218
     - 290.3
     - 720.8
     - 13.1
     - 8.0
   * - ``lug_feedback``
     - 3ff8fa8
     - 44,946
     - 108.9
     - 658.3
     - 14.8
     - 9.9
   * - ``lug_rx``
     - 283ce0d
     - 100,553
     - 140.0
     - 659.4
     - 24.2
     - 16.8
   * - ``lug_deliver``
     - cf8b277
     - 72,800
     - 206.5
     - 709.3
     - 46.3
     - 11.7

Layout
------

``lug_top`` is past 40,000 cells, so it is laid out unit by unit. Each of the
eleven units is laid out whole at its own boundary, where the port delays of
the constraints hold, in the small build (``LUG_BUILD_SMALL``) and from the
one config and SDC. ``make pnr`` takes one unit (``PNR_UNIT``) or a list of
them (``PNR_UNITS``, and ``PNR_UNITS=all`` for every unit of
``syn/pnr_units.txt``) through synthesis, the stock flow to GDS and an
equivalence check of the routed netlist, ``PNR_JOBS`` units at a time. The
core is sized for 50% utilization, and the macros are placed with a 4 um
halo. Several units have over 5,000 port bits, more than every second track
of one layer pair holds on the edge of such a die, so pins take every second
track of M4 and M6 and of M5 and M7. ``lug_ctrl`` has 7,165 port bits on
some 21,000 cells, and the edge of its die at 50% holds 6,476 pins on these
tracks, so its core is sized for 35%.

Before global route, ``syn/macro_pins.tcl`` blocks M5 over the pin strip of
every macro, from its pin edge 0.1 um inward, where the macro's own M4
obstruction begins. The M4 signal pins of ``fakeregfile_128x64`` are 24 nm
long and end 24 nm short of the macro's M4 supply stripes, and its
obstruction leaves the gap between them open. Without the blockage the router
reached a share of these pins with a via from the M5 track just inside the
pin edge, and the M4 enclosure of that via reached across the gap to a
stripe. With M5 blocked there, every pin is reached along M4 from outside the
macro. The macro placer already puts the pin centres on the M4 tracks, so
that access is on the track grid. The blockage is laid over every macro,
although only the ``fakeregfile`` types leave the strip open on M4, and only
``fakeregfile_128x64`` has its stripes as near as 24 nm to the pins (72 nm in
the other two). The ``fakeram7`` macros have M4 obstruction up to their pin
edge.

The blockages hold no shapes, and the flow removes them before it writes the
final DEF and GDS. Where an M5 stripe of the power grid crosses a macro's pin
strip, the router's own check marks a short or a spacing fault between the
stripe and the blockage. The router leaves these marks out of its violation
count and only reports how many there were.

Each corner is timed in a mode of its own with the same constraints
(``syn/modes.tcl``, which every step of the flow loads). ``clk_port`` then
takes its latency from the clock tree at that corner. With both corners in
one mode, the virtual clock had one early and one late latency for both.
After clock tree synthesis of ``lug_deliver``, output hold at BC was then
checked against a capture 123 ps later than the tree at BC, and output setup
at WC against one 91 ps earlier than the tree at WC. Both errors are
pessimistic, and the router warns of them.

After the final extraction, ``syn/signoff.tcl`` writes the worst slack of
each corner and the routing state to ``6_signoff.txt``. It also checks the
design rules of the final layout once more, with fill and without the
blockages, because the router leaves faults among cells, supplies, fill and
blockages out of its own count. The faults of that check go to
``6_drc.rpt`` and their number to ``6_signoff.txt``. After the runs,
``syn/check_pnr.py`` reads the reports of every unit, writes one table and
fails the target on any of these:

- a synthesis, layout or equivalence step that failed or left no result,
- a net that is not routed (``design_is_routed`` in ``6_signoff.txt``),
- a violation in the router's DRC report,
- a violation in the final design rule check,
- negative setup or hold slack at WC or BC, or a corner without a timed path,
- an equivalence check that did not end in a proof,
- a report that is missing, empty or cannot be read.

The core area and utilization come from the flow's final metrics.

.. list-table:: Layout of the units, small build (``make pnr``)
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - core (um2)
     - util.
     - routed
     - DRC
     - final DRC
     - setup WC (ps)
     - setup BC (ps)
     - hold WC (ps)
     - hold BC (ps)
     - equivalence
     - minutes
     - result
   * - ``lug_ctrl``
     - eae0ad3
     - 20,946
     - 11,168
     - 42%
     - yes
     - 0
     - 0
     - 466.5
     - 806.0
     - 51.2
     - 13.7
     - equivalent
     - 3.8
     - pass
   * - ``lug_work``
     - eae0ad3
     - 262,510
     - 137,326
     - 52%
     - yes
     - 0
     - 0
     - 164.5
     - 651.6
     - 39.2
     - 13.6
     - equivalent
     - 19.9
     - pass
   * - ``lug_sched``
     - eae0ad3
     - 69,751
     - 33,937
     - 53%
     - yes
     - 0
     - 0
     - 479.7
     - 830.6
     - 18.4
     - 8.2
     - equivalent
     - 6.3
     - pass
   * - ``lug_cc``
     - eae0ad3
     - 37,821
     - 16,880
     - 52%
     - yes
     - 0
     - 0
     - 193.2
     - 716.9
     - 23.0
     - 17.5
     - equivalent
     - 4.5
     - pass
   * - ``lug_tracker``
     - eae0ad3
     - 103,290
     - 106,275
     - 52%
     - yes
     - 0
     - 0
     - 137.9
     - 662.9
     - 40.7
     - 12.5
     - equivalent
     - 11.8
     - pass
   * - ``lug_fetch``
     - eae0ad3
     - 32,087
     - 31,707
     - 52%
     - yes
     - 0
     - 0
     - 264.0
     - 858.9
     - 34.1
     - 9.8
     - equivalent
     - 3.3
     - pass
   * - ``lug_framer``
     - eae0ad3
     - 91,015
     - 46,936
     - 53%
     - yes
     - 0
     - 0
     - 277.8
     - 744.3
     - 21.4
     - 9.0
     - equivalent
     - 7.3
     - pass
   * - ``lug_path``
     - 8fcac7a
     - 106,507
     - 59,509
     - 52%
     - yes
     - 0
     - 0
     - 277.9
     - 710.6
     - 21.4
     - 9.1
     - equivalent
     - 12.5
     - pass
   * - ``lug_feedback``
     - 914008e
     - 42,192
     - 22,390
     - 54%
     - yes
     - 0
     - 0
     - 149.6
     - 675.2
     - 1.1
     - 6.8
     - equivalent
     - 7.5
     - pass
   * - ``lug_rx``
     - eae0ad3
     - 100,553
     - 53,679
     - 54%
     - yes
     - 0
     - 0
     - 140.0
     - 659.4
     - 24.2
     - 16.8
     - equivalent
     - 15.8
     - pass
   * - ``lug_deliver``
     - 914008e
     - 68,416
     - 49,907
     - 53%
     - yes
     - 0
     - 0
     - 236.8
     - 713.5
     - 22.4
     - 8.9
     - equivalent
     - 6.2
     - pass

The table is that of one run of ``make pnr PNR_UNITS=all PNR_JOBS=3
SYNTH_THREADS=2`` on the RTL of eae0ad3, which passed in 36 minutes. The
minutes of a row cover synthesis, layout and the equivalence check of that
unit, with up to three units running at once. The machine has eight cores
and was shared with other jobs. Its one-minute load average, as ``uptime``
printed it, was 3.9 at the start of the run, 54.9 at the end and between
3.9 and 56.8 at every two minutes in between, so the minutes compare only
roughly. Each unit had also been run on its own (``PNR_UNIT``) before, at
load averages between 2 and 75 read at the start and end of each run,
``lug_path``, ``lug_tracker`` and ``lug_sched`` on the same RTL and the
others on that of 83fcac6, which differs from it only in the path manager.
Those runs gave the same figures in every column but the minutes.

The rows of ``lug_deliver`` and ``lug_feedback`` are of a later run of
``make pnr PNR_UNITS='lug_deliver lug_feedback'`` on the RTL of 914008e,
whose probe answer covers every block. On that RTL the first run missed hold
at BC after route by 1.6 ps in ``lug_deliver`` (configuration to the ring
RAM's write data) and 4.7 ps in ``lug_feedback`` (stage 3 to the row RAM's
write data), where the repair had aimed at zero, and the RTL before it met
hold there by 3.8 and 6.7 ps. Both units therefore repair hold with 10 ps
to spare (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), and the table gives
that run. Hold at WC in ``lug_feedback`` is met by 1.1 ps.

The row of ``lug_path`` is of a later run of ``make pnr PNR_UNIT=lug_path``
on the RTL of 8fcac7a, which registers the time at the unit's input. Its
setup slack at WC went from 318.8 ps to 277.9 ps. The worst path of the new
run is the SKIP comparison of the middle stage (``u_mid.s2_q[41]`` to
``u_mid.s3_skip_lhs_q[9]``), which the change did not touch. The worst path
of the earlier run was not kept, so the 41 ps were not traced further.

Every unit routes with no violation in the router's count and none in the
final design rule check. The router left marks out of its count in eight
of the eleven units (16 in ``lug_tracker``, 13 in ``lug_framer``, 11 in
``lug_path``, 5 in ``lug_deliver``, 4 in ``lug_rx`` and ``lug_work``, 2 in
``lug_sched`` and 1 in ``lug_feedback``). The router's check of
``5_2_route.odb`` lists each of them as a short or a spacing fault on M5
between a VDD or VSS stripe and a blockage of ``macro_pins.tcl``, and none
of them involves a signal net.

The first run of ``lug_ctrl`` on the 50% core stopped at pin placement,
which found 6,476 positions for its 7,165 pins, and the row is of the 35%
core. The narrowest hold slacks are those of the removal checks from
``rst_ni`` to the asynchronous clears (3.6 ps at WC in ``lug_deliver`` and
3.8 ps at BC in ``lug_feedback``).

Before the blockage, each macro was moved by at most 24 nm to put its pin
edge midway between two M5 tracks. Under those settings routing failed in
``lug_framer``, ``lug_deliver``, ``lug_path``, ``lug_tracker``, ``lug_sched``
and ``lug_rx`` with 620, 55, 151, 3,063, 42 and 1,105 violations, most of
them on M4 at the pin edge of a ``fakeregfile_128x64`` macro, where the
router had taken the M5 track 24 nm inside the pin edge.

Equivalence
-----------

The equivalence check proves that every behaviour of the routed netlist from
power-up is one of the RTL (mode ``replace``), where the RTL may power up in
any state and registers are matched by behaviour rather than one to one. The
macros are compared at their pins only. The checker looks at the function of
the RTL's clock and reset logic but not at its form, and it signs off no
clock crossing, which a unit with one clock does not have. A unit passes only
when the checker ends with a proof. A check that runs out of time or ends
undecided fails the unit.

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
   * - ``lug_cc``, small build, routed (``6_final.v`` of a ``make pnr`` run
       before the unit's split, not the one in the layout table)
     - ``cc_random_small``
     - pass
   * - ``lug_cc``, large build, synthesized
     - ``cc_random``
     - pass
   * - ``lug_cc``, large build, synthesized
     - ``cc_law``
     - pass
   * - ``lug_top``, small build, synthesized (902,497 cells), both instances
     - ``top_smoke``
     - pass, 127 s
   * - ``lug_top``, small build, synthesized (907,797 cells), both
       instances, RTL of 5568f70
     - ``top_smoke``
     - pass, 64 s
   * - ``lug_cc``, small build, synthesized and routed (``6_final.v``),
       RTL of e51e20c
     - ``cc_ready_pull_small``, ``cc_ready_pacer_small``,
       ``cc_random_small``
     - pass on both netlists
   * - ``lug_top``, small build, synthesized (915,583 cells), both
       instances, RTL of cf8b277
     - ``top_smoke``
     - pass, 49 s

A copy of the small synthesized ``lug_cc`` netlist in which the inverter
driving ``path_evt_o[3]`` was replaced by a buffer failed ``cc_random_small``
with 262 errors, so the run does compare the netlist's outputs. The
``lug_cc`` rows were run before the congestion controller was split into
modules and have not been repeated.

The first ``lug_top`` row is of a small netlist on the RTL of eae0ad3, and
the netlist of 83fcac6 passed as well (162 s). Every
top-level test checks that each handshake output and ``irq_o`` of both
instances is known from the power-up reset on, so that run also shows the
netlist leaving reset with its control outputs known. A copy of each of the
two netlists in which ``irq_o`` was driven unknown failed that check in both
instances.

The netlist is flat, so the testbench probes that name the RTL hierarchy
cannot reach into it. ``make gatesim`` defines ``LUG_TB_NETLIST``, which
leaves out the drain monitors of the framer's egress queues and the
throughput account. In a gate-level run the scoreboard is therefore told of
no control frame drained with a plane that went down, and a test that reads
the throughput account fails. ``top_smoke`` takes no plane down and reads no
account.

Known issues
------------

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - The design rules of the layouts are checked only by the router's own
       checker.
     - No DRC of the merged GDS and no LVS was run. The SRAM macros are
       abstracts with an empty GDS, so such a check would not see their
       shapes either.
   * - The port delays follow the clock tree only through a hook that uses a
       command of the router's own (``tools/README.rst``).
     - Under another router ``clk_port`` keeps a latency of zero, and the
       hold repair pads the inputs again.
   * - Gate-level runs cover ``lug_cc`` and the small ``lug_top`` only.
     - ``make gatesim`` takes one unit and test at a time, and no other unit
       has been run.
   * - Gate-level runs have no drain monitors and no throughput account.
     - Both probe the RTL hierarchy, which the flat netlist lacks, so a
       test that takes a plane down or reads the account is not a valid
       gate-level test.

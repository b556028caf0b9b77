=========
Synthesis
=========

We synthesize, lay out and time the block with the OpenROAD flow on IHP SG13G2 at 80
MHz (12.5 ns), from one flow configuration (``syn/config.mk``) and one constraint file
(``syn/uk_min.sdc``). ``syn/synth.sh`` runs one unit, ``make synth`` runs every distinct
unit at 64 ports, times the block stitched from their netlists and synthesizes the
lockstep block, and ``make pnr`` lays the units and the lockstep block out. ``syn/summary.sh`` prints the synthesis table from ``build/syn`` and,
with the argument ``layout``, the layout table from ``build/pnr``. The cell and macro
views are read from the PDK where they lie.

Flow settings
=============

* The slang front end reads ``rtl/uk_min.f`` with ``UK_SRAM_MACRO`` defined and
  ``UK_NUM_PORTS`` set to 64 (``NUM_PORTS`` changes it).
* Synthesis keeps the hierarchy and uses ``SYNTH_ARGS = -noabc``. ABC still maps the
  logic to cells at the end, with the clock period as its target.
* Every retransmission buffer (``uk_ram_2p``, 64 words of 39 bits) is two macros.
  ``RM_IHPSG13_2P_64x32_c2`` holds bits 31 to 0 and ``RM_IHPSG13_2P_64x22_c2`` bits 38
  to 32. ``A_DLY`` and ``B_DLY`` are tied to 1.
* Timing uses the slow corner (1.08 V, 125 C) and the fast corner (1.32 V, -40 C for the
  cells, -55 C for the macros).
* ``UNIT`` names the top and ``BLACKBOXES`` lists modules left out. ``NETLISTS`` replaces
  synthesis by gate netlists, so a unit can be timed with its black boxes filled in.
* A box takes its stage on ``stage_i``, which the fabric ties to a constant.
  ``STAGE=3`` synthesizes the wrapper ``syn/uk_box_fixed_stage.sv`` flat, so the tied
  stage folds into the box logic. Its netlist then stands in for the boxes of that stage.
* A run's tools share a 10 GB address-space limit, so a run that needs more stops with
  an allocation error.

Constraints
===========

Every unit is timed against the same constraint file. The tiles and the APB master are
taken to launch and capture through their own registers on the same clock edge, and a
fifth of the period is left to them and to the wires outside the block.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk_i``
     - 12.5 ns, ideal before clock tree synthesis
   * - input delay, maximum / minimum
     - 2.5 ns / 0.2 ns on every input but ``clk_i``
   * - output delay, maximum / minimum
     - 2.5 ns / -0.2 ns (a 0.2 ns hold time at the receiver)
   * - input driver
     - ``sg13g2_buf_4``
   * - output load
     - 10 fF

There is one timing exception. In the block, ``rst_ni`` is a false path, because it is
asserted asynchronously and released through the two-flop reset synchronizer. In a unit
run, ``rst_ni`` stands for the synchronized reset, which a flip-flop on ``clk_i``
launches, so it keeps the port delays.

Before placement the synchronized reset is one unbuffered net that reaches every
flip-flop. Synthesis timing therefore leaves out recovery and removal and times data
pins only. The layout runs check recovery and removal on the buffered reset tree.

Results by unit
===============

``make synth`` ran on revision ``4773a11`` with two threads per run
(``SYNTH_THREADS=2``) on a machine shared with four layout runs. The unit runs, the
lockstep block and the stitched step took 68 minutes of wall time in all. Slacks are in
ns and are the worst over all data paths of the unit, with ideal clocks and no wire load.
Cell counts include the macros, and area is the sum of cell and macro areas. The
lockstep block is synthesized from its own configuration (``syn/lockstep/config.mk``)
and is not part of the stitched block.

=========================== ========= ========= ========== ====== ====== ====== ====== ====== ===== =====
unit                        instances cells     area (um2) macros setup  hold   setup  hold   run   peak
                                                                  slow   slow   fast   fast   (min) (GB)
=========================== ========= ========= ========== ====== ====== ====== ====== ====== ===== =====
``uk_box``, stage 0         32        4,227     76,785     0      6.11   0.07   7.14   -0.09  0.4   0.17
``uk_box``, stage 1         32        4,154     76,827     0      6.36   0.07   7.15   -0.09  0.4   0.17
``uk_box``, stage 2         32        4,361     77,997     0      6.23   0.07   7.11   -0.09  0.4   0.17
``uk_box``, stage 3         32        4,360     78,743     0      6.24   0.07   7.15   -0.09  0.4   0.17
``uk_box``, stage 4         32        4,374     78,264     0      5.82   0.07   7.14   -0.09  0.5   0.17
``uk_box``, stage 5         32        4,286     78,261     0      6.35   0.07   7.20   -0.09  0.4   0.17
``uk_box``, stage 6 (m)     32        4,290     78,444     0      6.29   0.07   7.18   -0.09  0.4   0.17
``uk_fabric``, boxes filled 1         1,072,158 18,755,788 0      5.39   0.07   6.80   -0.09  23.2  5.57
``uk_ni_tx``                64        23,493    464,434    2      2.71   -0.66  6.96   -0.24  1.9   0.22
``uk_ni_rx``                64        4,599     112,418    0      6.17   0.07   7.17   -0.09  0.5   0.17
``uk_fault_mgr``            1         173,934   2,234,508  0      1.96   0.07   6.60   -0.09  14.4  1.13
``uk_part_ctl``             1         12,940    182,443    0      7.19   0.07   8.83   -0.09  1.3   0.17
``uk_csr``                  1         34,197    477,566    0      5.23   0.07   8.01   -0.09  3.4   0.27
``uk_lockstep``             1         28,565    1,157,997  3      1.83   -0.57  8.25   -0.20  3.2   0.25
=========================== ========= ========= ========== ====== ====== ====== ====== ====== ===== =====

Two runs stop at the Yosys netlist, because OpenROAD cannot load a black box: the fabric
without its boxes (``UNIT=uk_fabric BLACKBOXES=uk_box``), whose row above is timed with
the seven stage netlists filled in, and the glue of ``uk_min`` with every unit as a
black box, which is almost all flip-flops of the reset synchronizer and the fault state
copies.

* ``uk_fault_mgr``: the worst path runs from the fault threshold in ``csr_fault_cfg_i``
  through the threshold compare of the 448 fabric link counters to their flags
  (``u_link_count/over_o``).
* ``uk_ni_tx``: the worst path runs from the published fault state through the send
  decision, the link credit logic and the multicast logic to ``u_slots/dest_seq_o``.
* Hold misses in two places, both left to the hold buffers that the layout flow
  inserts after clock tree synthesis (``HOLD_SLACK_MARGIN`` is 0.2 ns). Outputs driven
  straight from a flip-flop miss the 0.2 ns hold time at the receiver by 0.09 ns at the
  fast corner. The data and address pins of the SRAM macros miss their hold time by
  0.24 ns (fast) and 0.66 ns (slow) in ``uk_ni_tx`` and by 0.20 ns and 0.57 ns in
  ``uk_lockstep``, behind flip-flops with no logic in between.
* Nets that fan out to hundreds of pins (reset, configuration) break the slew,
  capacitance and fanout limits before buffering. Placement buffers them.

Whole block
===========

At the end of ``make synth``, ``syn/synth_units.sh`` reads the glue netlist, the unit
netlists and the fabric with its stage netlists as one hierarchical netlist of the
block and times it in OpenSTA at both corners (``syn/block_timing.tcl``). The same
constraint file applies, with ``rst_ni`` as a false path because the design is
``uk_min``. ``syn/synth_units.sh block`` repeats this step alone. Every leaf instance
must have a Liberty cell, and no module name may repeat across the netlists, or the step
fails.

The stitched netlist of this run has 3,108,143 cells, 128 macros and 59.37 mm2 before
placement. It was timed in 13 minutes at 12.3 GB peak.

============ ======== ========
check        slow     fast
============ ======== ========
setup (ns)   2.95     8.32
hold (ns)    -0.66    -0.24
============ ======== ========

Setup is met at both corners on every path, inside units and between them. Hold misses
only at the SRAM pins, as in the unit runs. A pin inside a unit that loads a top-level
net driven from another unit lies only on paths between units, so the script takes the
worst slack of such pins for each receiving unit and reports the path through the worst
one.

============================ ========== =========== ========= =============================================
into                         entry pins setup, slow hold      worst setup path starts at
============================ ========== =========== ========= =============================================
``uk_fault_mgr``             14,576     4.05        0.19      the configuration register in ``uk_csr``
``uk_ni_tx`` (64)            353,152    4.55        0.14      a read pointer of an acknowledge FIFO in ``uk_ni_rx``
``uk_csr``                   7,664      6.50        0.18      the port-opening register of ``uk_min``
``uk_fabric``                82,467     7.33        0.13      a half-stage copy of the watchdog limit
``uk_ni_rx`` (64)            78,400     7.62        0.36      a stage-0 switch register in the fabric
``uk_part_ctl``              2,269      7.83        0.13      a multicast register in ``uk_ni_tx``
glue cells of ``uk_min``     1,025      10.26       0.24      a watchdog event in ``uk_ni_tx``
``uk_fault_pipe`` copies     32,640     11.12       0.13      the configuration register in ``uk_csr``
============================ ========== =========== ========= =============================================

Hold is the worst over both corners. Before CR-17 to CR-19 (design review) the same step
missed setup at the slow corner by 10.65 ns into ``uk_ni_tx``, 6.82 ns into ``uk_csr``
and 0.91 ns into ``uk_fabric``, on the stage-m activity flags (577 pins from one gate),
the combinational read path to ``apb_prdata_o`` and a watchdog-limit bit with 512 loads.

These figures are before placement, with no wire load. The block is not laid out, so
whether the nets between units close across the die is not measured. At the 40%
utilization of the unit runs, the block would need a die of about 12 mm on a side.

Layout
======

``make pnr`` takes each unit and the lockstep block through the whole OpenROAD flow
(floorplan, placement, clock tree, global and detailed routing, finishing) from the same
configuration and constraints as ``make synth``. ``syn/pnr.sh`` starts the runs three
at a time (``PNR_JOBS``), the longest first, with three threads each
(``SYNTH_THREADS``), and writes one log per run to ``build/pnr/logs``.
``syn/synth.sh LAYOUT=1 UNIT=<unit>`` runs one unit in ``build/pnr/<unit>_n<ports>``,
and ``UNIT=uk_lockstep`` the lockstep block in ``build/pnr/uk_lockstep`` from
``syn/lockstep/config.mk``, which takes the settings below. The layout adds the
following to synthesis:

* OpenROAD reads the netlist flat (``OPENROAD_HIERARCHICAL = 0``).
* The core utilization is 40% and the placement density 0.60.
* The core margin is 25 um instead of the platform's 17.5 um, because with the platform
  margin the side pins on Metal3 touched the via stacks between the Metal1 rails and the
  supply ring.
* ``syn/pdn.tcl`` adds Metal5 stripes over each SRAM macro, which join its Metal4 straps
  (``VDD!``, ``VDDARRAY!``, ``VSS!``) and reach up to the TopMetal1 stripes.
* ``syn/make_tracks.tcl`` lays the routing tracks of Metal1 to Metal5 on one grid, with
  vertical tracks at the Metal2 pitch (0.48 um, the site width) and horizontal tracks at
  the Metal1 pitch (0.42 um, nine to a row). The platform's tracks put Metal2 and Metal4
  at 0.42 um.
* ``syn/fastroute.tcl`` has global routing keep half of the tracks of every layer for
  the detailed router, the flow's default, where the platform keeps 5%.
* Hold is repaired with a 0.2 ns margin (``HOLD_SLACK_MARGIN``).

A unit over 40,000 cells at 64 ports runs at 16 ports (``NUM_PORTS=16``), which is only
``uk_fault_mgr``. The fabric also runs at 16 ports, with ``uk_box`` hardened once
through the flow's ``BLOCKS`` mechanism and placed for each of its 40 boxes. The flow
builds the box from ``syn/block.mk``, a link to ``syn/config.mk``, with ``DESIGN_NAME``
set to ``uk_box``. The box block keeps ``stage_i`` as a live input, has Metal1 rails and
TopMetal1 stripes as its supply pins, and adds the typical corner, which synthesis of the
fabric reads. The fabric's TopMetal2 stripes drop onto those pins. The fabric itself is
first synthesized with the box as a black box, where ``syn/blackboxes.tcl`` drops the
box parameters that the block's Liberty view does not have, and that netlist is passed
to the layout run (``NETLISTS``). The box run drops ``NETLISTS`` and synthesizes the box
from the RTL.

The fabric routes across the box blocks on Metal4 and Metal5, which takes the following
settings of the box block and its abstract:

* The box block routes its signals on Metal2 and Metal3 only (``MAX_ROUTING_LAYER``), and
  its pins lie on those layers at its edges.
* With half the signal layers of a unit run, the box block is placed at a density of
  0.35 on a fixed die of 540 um on a side with a 25 um margin, which puts the cells at
  about 38% of the core. A fixed size lets the fabric's floorplan place the boxes on a
  known grid.
* The link inputs of the box block (``in_flit_i``, ``in_rsp_o``) lie on its left edge and
  its link outputs (``out_flit_o``, ``out_rsp_i``) on its right edge
  (``syn/io_sides.tcl``), facing the stages before and after it.
* The flow writes a block's abstract with ``write_abstract_lef -bloat_occupied_layers``,
  which covers the whole block on every layer that holds any shape. The supply via stacks
  from the Metal1 rails to the TopMetal1 stripes leave pads on Metal4 and Metal5, so that
  abstract closes those layers as well. ``syn/synth.sh`` therefore hardens the box first
  (flow target ``build_macros``), and ``syn/box_abstract.tcl`` replaces the obstructions
  on Metal4 and Metal5 by the exact shapes of an abstract written without bloat. The pads
  take 0.3% of Metal4 and 0.7% of Metal5 over the box.

The fabric's floorplan follows the stages (``syn/fabric_floorplan.tcl``). The boxes
of each stage form one column, stage m on the left and stage 0 on the right, so a link
runs from one column to the next. Box b of a stage i below m sits in row b, because its
two output links reach the boxes of stage i - 1 in row b and in the row that differs
from b in bit i - 1. A stage-m box feeds the two boxes of stage m - 1 that hold its
labels, so box b of stage m sits in row 2b, or in row 2b - 7 for the upper half of the
eight rows at 16 ports, beside them. The columns are 160 um
apart and the rows 60 um, and a margin of 200 um on the left and right and 120 um at the
top and bottom holds the port buffers and the fabric's own logic. At 16 ports the die is
3,740 by 4,980 um for five columns of eight boxes. The injection ports lie on the left
edge and the ejection ports on the right. ``clk_i`` enters at the middle of the left
edge, because the clock tree's latency to the far corners of a die of this size is what
the port delays must absorb. The control inputs from the fault manager, the partition
controller and the registers enter on the left edge too, so that their wires and the
clock tree start from the same side.

Routing
-------

The earlier attempts stalled in detailed routing because Metal2 was overfilled. Global
routing left Metal2 and Metal3 at about 40% of their tracks and Metal4 and Metal5 at
about 5%, and the platform's Metal2 tracks were 0.42 um apart against the layer's
0.48 um pitch, so a via pad on Metal2 came within 0.175 um of the wire on the next
track (the rule is 0.21 um). Both were settings of the flow, not of the design.

We took ``uk_part_ctl`` at 64 ports (13,050 cells in synthesis) through global routing
and the first two iterations of the detailed router on revision ``268915c``, with 8
threads (``SYNTH_THREADS=8``) and the iterations capped. The machine was shared with
other builds at a load average of 25 to 46.

* Global routing had no overflow on any layer. Metal2 was 40.6% full, Metal3 39.1%,
  Metal4 5.3% and Metal5 4.1%, and the detailed router put 441 mm of wire on
  Metal2 and 393 mm on Metal3 against 86 mm and 45 mm on Metal4 and Metal5.
* The first iteration ended with 27,921 violations in 22 minutes, 90% of them on Metal2
  (13,934 shorts and 9,727 spacing violations). The second left 18,367, 94% on Metal2.
* In the router's report after the second iteration, 97% of the violations lay more
  than 30 um inside the core edge and 1.5% touched ``VDD`` or ``VSS``, so the pins, the
  supply ring and the core margin were not the cause. The densest 50 um squares held up
  to 486 violations each, at 15 to 21 signal pins per 100 um2 and a local utilization
  of 44% to 54%. The cell mix was ordinary (1,350 flip-flops, 2,145 ``sg13g2_buf_1``,
  1,116 hold buffers, 502 ``sg13g2_mux2_1``).
* The 1,559 ports took 1,559 of 3,220 pin slots, up to 52 in 50 um of an edge.
* With the platform's tracks, pin access saw 1,518 distinct cell and track offsets
  (290 s) against 81 on the site grid (65 s).

The runs below isolate the two settings on the same unit.

.. list-table:: ``uk_part_ctl`` at 64 ports, violations after each iteration of detailed routing
   :header-rows: 1

   * - revision
     - settings
     - Metal2 / Metal3 / Metal4 / Metal5 in global routing
     - violations by iteration
     - result
   * - ``268915c``
     - platform tracks, 5% kept
     - 40.6% / 39.1% / 5.3% / 4.1%
     - 27,921, 18,367
     - stopped after two iterations
   * - ``6e89e49``
     - tracks on the site grid, 5% kept
     - 41.3% / 38.2% / 7.0% / 2.2%
     - 18,198 (Metal2 spacing 3,245, Metal2 shorts 10,479)
     - stopped in the second iteration
   * - ``18dca37``
     - tracks on the site grid, half kept
     - 64.3% / 63.6% / 45.6% / 26.4% of the half left to it
     - 4,989, 1,431, 1,156, 12, 2, 2, 0
     - met, 13 minutes of detailed routing

With half of each layer kept, the detailed router moved wire up to Metal4 (214 mm) and
Metal5 (151 mm) and left 320 mm on Metal2. One site of padding on each side of every
cell gave 4,845, 1,292 and 883 violations in the first three iterations and was not
kept, because the unit closed without it.

Sign-off
--------

``syn/timing.tcl`` reads the routed design with the parasitics that the flow extracted
(``6_final.spef``) and propagated clocks. A run signs off with all of the following:

* every signal net with two or more pins has a wire,
* the detailed router's final violation count is 0,
* the clock period read back from the routed design is 12.5 ns,
* setup and hold slack are not negative at the slow and the fast corner,
* recovery and removal slack at every asynchronous reset pin are not negative at either
  corner.

The port delays apply to every port, ``rst_ni`` included, so a unit's reset is timed
from its port through the buffered reset tree. The tree is traced back from the reset
pins through the buffers and inverters that the flow inserted. ``syn/summary.sh
layout`` prints the table from the reports and fails unless every run signs off.
``make pnr`` names the runs it expects, so a run that is missing or has a missing report
counts as failed, and ``make pnr`` fails with it.

Results by unit
---------------

The rows come from ``make pnr`` on revision ``a5260ee``, read from each run's
``layout_summary.txt`` as ``syn/summary.sh layout`` reads it. The RTL of every unit and
the flow settings of these runs are this revision's. The fabric's rows are of its
second attempt, with this revision's fabric settings (Fabric at 16 ports), and the
lockstep block's row is in its own note. Three runs
went side by side with three threads each, on an 8-core machine that also ran ``make
synth``, a second fabric run and a lockstep run. Slacks are in ns. Cells exclude filler
and decap cells, and utilization is the cell and macro area over the core area. Run time
is the sum of the flow's steps. The box block's run time is part of the fabric's.

.. list-table:: Results of ``make pnr`` by unit
   :header-rows: 1

   * - unit
     - ports
     - cells
     - area (um2)
     - utilization
     - setup slow / fast
     - hold slow / fast
     - recovery / removal, slow
     - recovery / removal, fast
     - reset tree cells / fanout
     - DRC
     - run (min)
     - result
   * - ``uk_part_ctl``
     - 64
     - 15,059
     - 206,789
     - 45.5%
     - 1.78 / 6.74
     - 0.46 / 0.19
     - 6.11 / 0.94
     - 8.51 / 0.43
     - 223 / 8
     - 0
     - 33
     - met
   * - ``uk_box``, ``stage_i`` live
     - 64
     - 5,278
     - 90,201
     - 44.4%
     - 1.65 / 6.67
     - 0.38 / 0.19
     - 6.82 / 1.00
     - 8.77 / 0.50
     - 48 / 8
     - 0
     - 14
     - met
   * - ``uk_ni_rx``
     - 64
     - 5,331
     - 121,436
     - 43.7%
     - 4.17 / 6.92
     - 0.47 / 0.20
     - 6.39 / 0.97
     - 8.61 / 0.48
     - 155 / 8
     - 0
     - 14
     - met
   * - ``uk_fault_mgr``
     - 16
     - 29,361
     - 392,551
     - 43.1%
     - 2.11 / 5.80
     - 0.46 / 0.18
     - 6.30 / 0.99
     - 8.58 / 0.45
     - 423 / 8
     - 0
     - 97
     - met
   * - ``uk_ni_tx`` with two SRAM macros
     - 64
     - 25,219
     - 481,232
     - 41.6%
     - 0.69 / 6.37
     - 0.19 / 0.12
     - 6.84 / 0.75
     - 8.83 / 0.36
     - 345 / 8
     - 0
     - 69
     - met
   * - ``uk_csr``
     - 64
     - 38,752
     - 545,997
     - 45.9%
     - 1.20 / 6.53
     - 0.47 / 0.19
     - 6.08 / 1.18
     - 8.51 / 0.50
     - 580 / 10
     - 0
     - 118
     - met
   * - ``uk_fabric``, box block
     - 16
     - 5,255
     - 90,236
     - 37.8%
     - 2.03 / 6.70
     - 0.48 / 0.19
     - 6.71 / 0.99
     - 8.73 / 0.49
     - 47 / 8
     - 0
     - 
     - met
   * - ``uk_fabric`` above its 40 box blocks
     - 16
     - 27,707
     - 12,017,828
     - 66.1%
     - -1.00 / 3.40
     - 0.33 / 0.14
     - 2.61 / 2.35
     - 7.14 / 0.92
     - 251 / 21
     - 0
     - 162
     - missed

* The units other than the fabric gave the same figures as on their earlier revisions,
  because their RTL and settings did not change.
* Every reset tree is buffered, to a fanout of at most 10 in the units and 21 in the
  fabric, and recovery keeps at least 2.6 ns at the slow corner with the 2.5 ns input
  budget on ``rst_ni``.
* The fast-corner hold slack of ``uk_ni_tx`` (0.12 ns) and ``uk_fault_mgr`` (0.18 ns)
  is met but under the 0.2 ns margin that hold repair aims at.
* The final report (``6_report``) of the fabric's first attempt ran out of its 10 GB
  address space in the static IR drop analysis of the die's supply grid, after it had
  written the routed design and its parasitics, so ``syn/pnr.sh`` now gives the fabric
  run 16 GB. The first attempt's timing was taken with ``syn/timing.tcl`` by hand on the
  routed design and its parasitics, with the constraints of the step before
  (``6_1_fill.sdc``, the same file).

Fabric at 16 ports
------------------

Two earlier attempts placed the box blocks with the flow's macro placer. On ``18dca37``
global routing stopped with about 20,000 overflowing routing cells, 88% of them over box
blocks that took every signal layer. On ``bd02e24`` the box block routed on Metal2 and
Metal3 only, but global routing still had 1,995 overflowing routing cells over the boxes
after 29 extra iterations and was stopped after 2 h 29 min. The clock then reached the
boxes 5.5 to 5.8 ns after ``clk_i`` in the report after clock tree synthesis.

The floorplan by stage of the Layout section routes the links between the columns, and
global routing had no overflow in either run below. Both runs used this revision's
fabric RTL, ``syn/synth.sh LAYOUT=1 UNIT=uk_fabric NUM_PORTS=16`` (the fabric step of
``make pnr``) and three threads beside other runs.

.. list-table:: The fabric's floorplan by stage, two attempts
   :header-rows: 1

   * - item
     - first, ``a5260ee``
     - second, this revision's settings
   * - box block side, column and row gaps, side and end margins (um)
     - 620, 280, 120, 300, 240
     - 540, 160, 60, 200, 120
   * - die (mm)
     - 4.82 by 6.28
     - 3.74 by 4.98
   * - control inputs (``fault_fabric_*``, ``part_fabric_*``, ``csr_fabric_*``)
     - placed freely
     - on the left edge, beside ``clk_i``
   * - global routing, Metal2 / Metal3 / Metal4 / Metal5 of the capacity left
     - 17.6% / 15.0% / 8.8% / 5.8%, no overflow
     - 24.6% / 19.8% / 13.8% / 10.6%, no overflow
   * - hold after repair at clock tree synthesis, slow corner, placement estimate
     - -1.87 ns, 3,536 endpoints before repair
     - -0.62 ns
   * - detailed routing, violations
     - 14,144 in the first iteration, 0 after antenna repair
     - 14,474 in the first iteration, 0 after antenna repair
   * - setup slow / fast after routing
     - -1.17 / 2.91 ns (TNS -40.5 ns)
     - -1.00 / 3.40 ns (TNS -22.5 ns)
   * - hold slow / fast after routing
     - 0.37 / 0.16 ns
     - 0.33 / 0.14 ns
   * - recovery / removal, slow
     - 2.44 / 2.50 ns
     - 2.61 / 2.35 ns
   * - box block, setup / hold slow
     - 1.12 / 0.48 ns, 28.0% of its core
     - 2.03 / 0.48 ns, 37.8% of its core
   * - result
     - missed
     - missed

In the first attempt every failing path starts at an input port. The worst runs from
``fault_fabric_dead_i`` into ``out_dead_i`` of a box, whose setup time in the block's
timing model is 8.41 ns at the slow corner, because the box's purge logic follows that
pin. Hold repair after clock tree synthesis put five delay cells (3.0 ns) on that path,
because the placement estimate had the clock at the box 3.5 ns after ``clk_i``. After
routing, with the extracted parasitics, the clock arrives 1.77 ns after ``clk_i``, the
hold slack of the path is large and its setup misses by 1.17 ns. The other failing paths
are of the same kind, into the ``in_dead_i`` and ``out_dead_i`` pins of the boxes and into
fabric flip-flops behind ``tx_fabric_flit_i`` and ``rx_fabric_rsp_i``.

The same input paths also feed outputs without a register on the way. A dead mark
clears ``credit``, ``empty`` and ``blocked`` of the box input it marks in the same cycle
(``uk_box_in``), and in a bypassed stage-m box the response of a stage m-1 box reaches
``fabric_tx_rsp_o``. With 2.5 ns of input and 2.5 ns of output delay these paths have
little slack, so the delay that hold at the box pins asks for cannot be added before the
branch to the output.

The second attempt shrank the box block to 540 um on a side, narrowed the gaps between
the boxes and moved the control inputs beside ``clk_i``, so that the clock tree and the
dead marks start from the same side of a smaller die. Hold before repair fell from -1.87
to -0.62 ns in the estimate after clock tree synthesis, fewer delay cells went onto the
input paths, and the worst setup slack after routing improved from -1.17 to -1.00 ns
(TNS from -40.5 to -22.5 ns). The failing paths are the same, with the clock at the
worst box 1.61 ns after ``clk_i`` and 7.98 ns of setup time at its ``in_dead_i``. Every
net is routed with no violation and hold, recovery and removal are met. This was the
second attempt with this floorplan, and the fourth at the fabric's layout, and it
missed. Its settings are this revision's, and the table of results by unit gives its
row as the fabric's figure.

Not tried yet:

* a register on the dead marks at the box inputs, ahead of the purge logic, which moves
  the cycle in which a label takes effect and must be checked against the fault
  protocol and the box proofs,
* hold repair with the parasitics of the routed clock tree, which this flow does not
  offer after detailed routing,
* shorter paths from ``in_dead_i`` and ``out_dead_i`` to the box's flip-flops.

The second run finished within its 10 GB limit, with a peak of 6.2 GB, in 162 minutes,
and its own timing step (``syn/timing.tcl``) gave the figures above. The first run's
figures were taken with ``syn/timing.tcl`` by hand (Results by unit).

Gate-level checks
=================

``make pnr`` ends by synthesizing the whole block at 8 ports in one run
(``syn/synth.sh GATES=1 UNIT=uk_min NUM_PORTS=8``) and simulating that netlist in Icarus
(``syn/gate_sim.py``). The cell models are the PDK's standard-cell models, read with
``-gno-specify``, and its SRAM models in their functional form, because their timing
form takes its inputs through the specify block. The fabric's link taps keep their
names through synthesis (``syn/blackboxes.tcl``), so the test forces a link where the
RTL tests do. The tests are in ``syn/test_gates.py``. The lockstep block's netlist gets
the same kind of check, a reset from X and one top-level test, in the same ``make pnr``
(lockstep synthesis note, Gate-level checks).

On revision ``32c07f2`` the netlist has 207,769 cells and 4.32 mm2. Synthesis took 11
minutes at 1.0 GB beside two layout runs, and the simulation under 2 minutes. The
figures in the table are of that run. ``make pnr`` on ``a5260ee``, whose interconnect RTL
is the same, gave the same netlist size and ``2 passed, 0 failed``.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``test_gates_reset_from_x``
     - The netlist starts from X with idle inputs, and 191 of the 199 control signals
       are unknown before reset. In each of the 64 cycles after release every one is
       known: ``tready``, status valid, ``tvalid`` and ``tlast`` of every port,
       ``pready``, ``pslverr``, ``irq_o`` and every bit of the credit returns of the 32
       fabric links. The test fails on any X or Z.
     - passed
   * - ``test_gates_recovery_link_fault``
     - 60% uniform load (0.59 offered), then a bit stuck on stage-2 link 5. The link
       was labelled after 88 cycles and the 5 affected flows resumed within 238 cycles
       (limit 1,500). Accepted load was 0.422 before and 0.357 after. The scoreboard
       checks every delivery against the reference model.
     - passed

The assertion checkers are not part of the netlist, so credit conservation is not
checked in this run.

Not done
========

* The block is not laid out as a whole. The stitched timing is before placement with no
  wire load (whole block, above). Whether the paths between units close once buffered
  and routed across the die is not measured, and the glue of ``uk_min`` has no layout
  run of its own.
* The fabric at 16 ports is routed but misses setup at the slow corner by 1.00 ns
  (Fabric at 16 ports), so ``make pnr`` fails. The fabric at 8 ports was not run.
* The box block's timing model has no coupling from the fabric's wires over it.

=========
Synthesis
=========

We synthesize and time the block with the OpenROAD flow on IHP SG13G2 at 80 MHz
(12.5 ns), from one flow configuration (``syn/config.mk``) and one constraint file
(``syn/uk_min.sdc``). ``make synth`` runs the flow once for every distinct unit at 64
ports and prints a summary. The flow works in ``build/syn/<unit>`` and takes
the cell and macro views from the PDK where they lie.

Flow settings
=============

* The slang front end reads ``rtl/uk_min.f`` with ``UK_SRAM_MACRO`` defined and
  ``UK_NUM_PORTS`` set to 64.
* Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``) with ``SYNTH_ARGS = -noabc``.
  ABC still maps the logic to cells at the end, with the clock period as its target.
  The box stages are the exception and are synthesized flat (below).
* Every retransmission buffer (``uk_ram_2p``, 64 words of 39 bits) is placed as two
  macros. ``RM_IHPSG13_2P_64x32_c2`` holds bits 31 to 0 and ``RM_IHPSG13_2P_64x22_c2``
  holds bits 38 to 32, so 15 of its 22 bits are unused. ``A_DLY`` and ``B_DLY`` are
  tied to 1.
* Timing uses the slow corner (1.08 V, 125 C) and the fast corner (1.32 V, -40 C for
  the cells, -55 C for the macros). The macro Liberty files are added per corner.
* A run uses at most 3 threads. All its tools share a 10 GB address-space limit, so a
  run that needs more stops with an allocation error.

A unit is selected by make variables of the configuration. ``UNIT`` names the top and
``BLACKBOXES`` lists modules that are left out. For example,
``syn/synth.sh UNIT=uk_fabric BLACKBOXES=uk_box`` synthesizes the fabric without its
boxes.

A box takes its stage on the input ``stage_i``, which the fabric ties to a constant.
``syn/synth.sh UNIT=uk_box STAGE=3`` synthesizes the wrapper
``syn/uk_box_fixed_stage.sv``, which ties ``stage_i`` of one box to 3. The run is flat,
so the constant folds into the box logic, because a kept box module would keep the
logic for every stage. The wrapper also has a ``stage_i`` port that it leaves
unconnected, so its netlist can take the place of the boxes of that stage in the fabric.

Constraints
===========

Every unit is timed against the same constraint file. The tiles and the APB master are
taken to launch and capture through their own registers on the same clock edge. A fifth
of the period is left to them and to the wires outside the block.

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
asserted asynchronously and released through the two-flop reset synchronizer. Inside a
unit run, the unit's ``rst_ni`` stands for the synchronized reset, which is launched by a
flip-flop on ``clk_i``. It therefore keeps the port delays, and its recovery and removal
are checked once the reset tree is buffered.

Before placement the synchronized reset is one unbuffered net that reaches every
flip-flop. The timing script therefore turns off recovery and removal checks and times
data pins only. These checks come back once the reset tree is buffered in ``make pnr``.

Full block
==========

The block was run whole once, on an earlier revision (``syn/synth.sh UNIT=uk_min``). The
slang front end with kept hierarchy writes one module per instance, so the block became
4,960 modules and a 297 MB netlist. Reading and canonicalizing it took 29 minutes at 2.5
GB peak. The synthesis step then ran for 51 minutes at 1.7 GB and had reached the FSM
passes of its first coarse run, with two more synthesis runs and the mapping still
ahead, when it was stopped. Memory was not the limit, run time was. Scaled from the
Yosys times of the units by their instance counts, the block would need over ten hours
in one Yosys process, so ``make synth`` synthesizes it unit by unit.

Results by unit
===============

.. list-table:: Results of ``make synth`` by unit at 64 ports
   :header-rows: 1

   * - unit
     - instances
     - cells
     - area (um2)
     - macros
     - setup, slow
     - hold, slow
     - setup, fast
     - hold, fast
     - run (min)
     - peak (GB)
   * - ``uk_box``, stage 0
     - 32
     - 4,227
     - 76,785
     - 0
     - 6.11
     - 0.07
     - 7.14
     - -0.09
     - 0.5
     - 0.17
   * - ``uk_box``, stage 1
     - 32
     - 4,154
     - 76,827
     - 0
     - 6.36
     - 0.07
     - 7.15
     - -0.09
     - 0.5
     - 0.17
   * - ``uk_box``, stage 2
     - 32
     - 4,361
     - 77,997
     - 0
     - 6.23
     - 0.07
     - 7.11
     - -0.09
     - 0.5
     - 0.17
   * - ``uk_box``, stage 3
     - 32
     - 4,360
     - 78,743
     - 0
     - 6.24
     - 0.07
     - 7.15
     - -0.09
     - 0.5
     - 0.17
   * - ``uk_box``, stage 4
     - 32
     - 4,374
     - 78,264
     - 0
     - 5.82
     - 0.07
     - 7.15
     - -0.09
     - 0.7
     - 0.17
   * - ``uk_box``, stage 5
     - 32
     - 4,286
     - 78,261
     - 0
     - 6.35
     - 0.07
     - 7.20
     - -0.09
     - 0.6
     - 0.17
   * - ``uk_box``, stage 6 (m)
     - 32
     - 4,290
     - 78,444
     - 0
     - 6.29
     - 0.07
     - 7.18
     - -0.09
     - 0.6
     - 0.17
   * - ``uk_fabric`` with the 224 boxes above
     - 1
     - 1,061,727
     - 18,603,613
     - 0
     - 4.55
     - 0.07
     - 6.85
     - -0.09
     - 14.5
     - 5.49
   * - ``uk_ni_tx``
     - 64
     - 21,990
     - 430,154
     - 2
     - 2.44
     - -0.66
     - 6.84
     - -0.24
     - 2.2
     - 0.20
   * - ``uk_ni_rx``
     - 64
     - 4,599
     - 112,418
     - 0
     - 6.17
     - 0.07
     - 7.17
     - -0.09
     - 0.6
     - 0.17
   * - ``uk_fault_mgr``
     - 1
     - 169,372
     - 2,222,101
     - 0
     - 1.62
     - 0.07
     - 6.46
     - -0.09
     - 18.6
     - 1.12
   * - ``uk_part_ctl``
     - 1
     - 12,981
     - 182,583
     - 0
     - 7.02
     - 0.07
     - 8.77
     - -0.09
     - 1.1
     - 0.17
   * - ``uk_csr``
     - 1
     - 34,242
     - 480,593
     - 0
     - 5.44
     - 0.07
     - 6.77
     - -0.09
     - 4.0
     - 0.26

Slacks are the worst over all data paths of the unit, in ns, with ideal clocks and no
wire load. Cell counts include the macros, and area is the sum of cell and macro areas.
Run time and peak memory cover synthesis and timing of one unit on a shared machine.
The rows come from one run of ``make synth``, which took 50 minutes in all. The
transmitter and receiver changed after it, and their rows are from a later run of
``syn/synth.sh`` on each, on this revision of the RTL. ``syn/summary.sh`` prints the
rows again from ``build/syn``, together with hold at flip-flops and outputs alone and
the slack of the paths that start at an input or end at an output.

The fabric without its boxes (``UNIT=uk_fabric BLACKBOXES=uk_box``) maps to 100,063
cells and 1,153,294 um2 in Yosys. OpenROAD cannot load a black box, so this run stops at
the Yosys netlist. The fabric is then timed with the seven box netlists filled in, each
renamed for its stage. That row covers every box-to-box link. The glue in ``uk_min``
itself (reset synchronizer and port opening) is 6 cells and 169 um2, from a run with
every unit as a black box.

Multiplied by the instance counts, the units add up to about 2.98 million cells, 128
macros and 56.2 mm2 before placement. The boxes take 17.5 mm2, the tx interfaces 27.5
mm2 (5.9 mm2 of it in macros), the rx interfaces 7.2 mm2, the fault manager 2.2 mm2 and
the fabric around its boxes 1.2 mm2. This total is computed from the unit rows and was
not measured on one netlist.

Changes since the previous figures
==================================

After the review fixes, only ``uk_ni_tx`` was synthesized again
(``syn/synth.sh UNIT=uk_ni_tx``, one thread). It maps to 23,430 cells and 462,503 um2
with its two macros, up from 21,990 cells, because of the purged-link path flags. Setup
keeps 2.36 ns at the slow corner (2.44 ns before) and 6.80 ns at the fast corner, and
hold is unchanged at the SRAM pins. The worst path still starts at ``fault_tx_gen_i``. In
the block that input now comes from the fault state register of its group of eight
ports, so the 2.5 ns input budget covers one flop and a wire within the group rather
than a net across the die. ``uk_fault_mgr``, ``uk_part_ctl``, ``uk_csr``, the fabric and
the glue with the fault state registers were not synthesized again, and the table above
is from the revision before the fixes.

The table before this run was measured on an earlier revision, with the ``Stage``
parameter on ``uk_box`` and hierarchical box runs. Its totals were 2.44 million cells
and 49.8 mm2, and ``uk_csr`` missed setup at the slow corner by 1.16 ns.

* ``uk_csr`` now meets setup with 5.44 ns to spare at the slow corner. On the revision
  just before the change in the timing notes it missed by 1.35 ns
  (``syn/synth.sh UNIT=uk_csr``), with 39,897 cells and 535,838 um2. The unit has grown
  since the earlier table, because the overflow record, the port status registers and
  the port fault registers were added.
* ``uk_fault_mgr`` went from 23,118 to 169,372 cells and from 0.32 to 2.22 mm2. The leaky
  counters of the 448 fabric links take 113,163 cells (about 250 per link) and those of
  the 128 port links 17,359 cells.
* The fabric without its boxes went from 48,416 to 100,063 cells. Most of the difference
  is buffers (29,568 more ``sg13g2_buf_1``), with 1,728 more flip-flops.
* A box stage is now synthesized flat through the wrapper. Stage 0 of the revision
  before the ``stage_i`` change, run hierarchically with the parameter, gave 4,165 cells,
  80,095 um2 and 3.76 ns at the slow corner, against 4,227 cells, 76,785 um2 and 6.11 ns
  now. A box with ``stage_i`` left as a live input (``syn/synth.sh UNIT=uk_box``,
  hierarchical) gives 4,336 cells, 82,178 um2 and 3.77 ns. Both hierarchical runs are
  near 3.8 ns, so most of the gain in slack comes with the flat run. A flow that keeps
  one ``uk_box`` module for every stage pays that difference.

Timing notes
============

Setup is met at both corners in every unit.

* ``uk_csr``: the firewall and overflow records used to sum each stage's 64 event bits
  in groups of eight and then add the group sums through a chain of saturating adders,
  about 70 cells and 10.9 ns deep from the input port. Each stage's count is now an adder
  tree that saturates once at 16 at its root, and the second stage adds the seven stage
  counts and saturates once more. The count still lands in the same edge as before, so
  the record timing in the register note is unchanged. The worst path is the same one,
  from ``fabric_csr_firewall_i`` to ``u_firewall/level_count_q``, and now keeps 5.44 ns.
* ``uk_fault_mgr`` keeps 1.62 ns at the slow corner. The worst path starts at the fault
  threshold in ``csr_fault_cfg_i`` and ends at the flags of the link counters, through
  the threshold compare of each of the 448 counters. In the block that input comes from a
  register in ``uk_csr``, and its net reaches every counter unbuffered before placement.
* The fabric with its boxes keeps 4.55 ns at the slow corner, against 5.82 ns for the
  worst box stage alone. The worst path starts at ``csr_fabric_watchdog_limit_i``, whose
  net reaches all 224 boxes and takes 0.85 ns to switch before placement, and runs
  through the watchdog compare of one output VC into its credit counter. Buffering in
  placement shortens the net, but it spans the fabric, so it stays the path to watch.
  The limit now comes from the fabric's own fault state register (below), so the wire
  from ``uk_csr`` is off this path, but the fanout inside the fabric is the same.
* ``uk_ni_tx`` keeps 2.44 ns (2.53 ns in the earlier table), and its worst path still
  starts at a port. From the published generation (``fault_tx_gen_i``) it runs through
  the send decision, the link credit logic and the multicast logic to
  ``u_slots/dest_seq_o``. In the block that input comes from a register in
  ``uk_fault_mgr`` but reaches 64 interfaces spread over the die, so the 2.5 ns budget
  at the port is not assured. The published fault state is now registered once more
  near each group of eight interfaces (below), which shortens that wire to one group.
* Hold fails in two places, and neither needs an RTL change. Outputs driven straight
  from a flip-flop miss the 0.2 ns hold time at the receiver by 0.09 ns at the fast
  corner. The data and address pins of the SRAM macros miss their hold time by 0.24 ns
  at the fast corner (0.35 ns hold time) and by 0.66 ns at the slow corner, behind
  flip-flops with no logic in between. Both are for the hold buffers that the flow
  inserts after clock tree synthesis (``HOLD_SLACK_MARGIN`` is 0.2 ns).
* The reset net and configuration inputs that fan out to tens of pins break the slew,
  capacitance and fanout limits before buffering. They are left to the buffering in
  placement.

Fault state register stage
--------------------------

``uk_min`` places one ``uk_fault_pipe`` per group of eight ports and one in front of the
fabric. They take the fault manager's labels, purged links, enables, bypasses, dead
marks, stage-m faults and generations, and the configuration with the watchdog limit.
The fault manager's outputs then drive nine registers and ``uk_csr`` instead of 128
interfaces and 224 boxes, and each interface input starts at a register whose loads are
eight interfaces. The fault manager counts the extra cycle in its waits (see the fault
manager note, register stage).

From the field widths at 64 ports, a group stage holds 676 bits (88 of labels, 32 each
of enables and bypasses, 448 of purged links, 16 of generations and 60 of
configuration) and the fabric stage 688 bits, so the stages add 6,096 flip-flops. This
count is computed, not synthesized. No synthesis or timing run has been made since the
stages were added, so every row above is from the revision before them, and the
inter-unit paths they shorten are still covered only by the port budgets.

A path between two units uses the output logic of one and the input logic of the other.
Every unit run gives each side 2.5 ns outside the unit, so a failure can hide at a unit
boundary only where both sides are deep. The fabric and its boxes are the one place
where this was checked on a joined netlist.

Layout
======

``make pnr`` takes each unit through the whole OpenROAD flow (floorplan, placement, clock
tree, global and detailed routing, finishing) from the same ``syn/config.mk`` and
``syn/uk_min.sdc`` as ``make synth``. ``syn/synth.sh LAYOUT=1 UNIT=uk_box`` runs one unit
in ``build/pnr/<unit>_n<ports>``, and ``syn/summary.sh layout`` prints the table below
from the reports of every run. The summary fails unless every run signs off, and a run
with a missing report counts as failed.

Synthesis is the same as in ``make synth``. For the layout, the configuration adds the
following:

* OpenROAD reads the netlist flat (``OPENROAD_HIERARCHICAL = 0``).
* The core margin is 25 um instead of the platform's 17.5 um. With the platform margin
  the supply ring ended about 1 um from the die edge, and the side pins on Metal3 touched
  the via stacks that join the Metal1 rails to the ring. The first box run was stopped in
  detailed routing after 20 iterations at 9 such violations, all between a side pin and
  ``VDD``.
* ``syn/pdn.tcl`` adds a grid over each SRAM macro to the platform grid. Metal5 stripes
  join the macro's Metal4 straps (``VDD!``, ``VDDARRAY!`` and ``VSS!``) and reach up to
  the TopMetal1 stripes.
* The core utilization is 40% and the placement density 0.60 (shared settings). Hold is
  repaired with the 0.2 ns margin of ``HOLD_SLACK_MARGIN``.

A unit over 40,000 cells at 64 ports runs at 16 ports (``NUM_PORTS=16``). Of the units
this is only ``uk_fault_mgr`` (169,372 cells at 64 ports). The fabric also runs at 16
ports, with ``uk_box`` hardened once through the flow's ``BLOCKS`` mechanism and placed
for each of its 40 boxes. The flow builds the block from ``syn/block.mk``, which is a
link to ``syn/config.mk``, with ``DESIGN_NAME`` set to ``uk_box``. The box block keeps
``stage_i`` as a live input, has Metal1 rails and TopMetal1 stripes as its supply pins,
and adds the typical corner, because synthesis of the fabric reads the block's typical
timing view. Above it, the fabric's TopMetal2 stripes drop onto those pins.

Sign-off
--------

The timing script (``syn/timing.tcl``) reads the routed design (``6_final.odb``) with
the parasitics that the flow extracted (``6_final.spef``) and propagated clocks. A run
signs off with all of the following:

* every signal net with two or more pins has a wire,
* the detailed router's final violation count is 0,
* setup and hold slack are not negative at the slow and the fast corner, at 12.5 ns,
* recovery and removal slack at every asynchronous reset pin are not negative at either
  corner.

The port delays of the constraint file apply to every port, ``rst_ni`` included, so a
unit's reset is timed from its port through the buffered reset tree. The reset tree is
traced back from the reset pins through the buffers and inverters that the flow
inserted. The table gives the number of such cells and the largest fanout of a net in
the tree.

Results by unit
---------------

.. list-table:: Results of ``make pnr`` by unit
   :header-rows: 1

   * - unit
     - ports
     - cells
     - area (um2)
     - utilization
     - setup, slow
     - hold, slow
     - setup, fast
     - hold, fast
     - recovery / removal, slow
     - recovery / removal, fast
     - reset tree cells / fanout
     - routing violations
     - run (min)
     - result
   * - ``uk_box``, ``stage_i`` live
     - 64
     - 5,287
     - 90,539
     - 44.6%
     - 2.53
     - 0.44
     - 6.60
     - 0.19
     - 6.61 / 0.73
     - 8.68 / 0.40
     - 48 / 8
     - 0
     - 75
     - met
   * - ``uk_ni_rx``
     - 64
     - 5,323
     - 121,460
     - 43.7%
     - 4.21
     - 0.47
     - 6.95
     - 0.19
     - 6.22 / 0.98
     - 8.53 / 0.47
     - 151 / 8
     - 0
     - 64
     - met
   * - ``uk_box`` block of the fabric run
     - 16
     - 5,220
     - 89,377
     - 44.6%
     - 2.13
     - 0.39
     - 6.65
     - 0.17
     - 7.78 / 0.46
     - 9.15 / 0.26
     - 46 / 8
     - 0
     - 65
     - met

Slacks are in ns. Cells exclude filler and decap cells, and area is the sum of cell
and macro areas. Utilization is that area over the core area. Run time is the sum of the
flow's steps and the timing script on a shared machine, with one thread per run and up
to three runs side by side.

The rows come from ``syn/synth.sh LAYOUT=1`` on the RTL of revision ``c683124``, with
the configuration and constraints of the commit that adds this section, and were read
with ``syn/summary.sh layout``. The routing violation count is the detailed router's
final count, and its violation report is empty in every run. The flow's own final report
gives the same worst setup slack.

* ``uk_box``: the worst setup path runs from ``in_dead_i[1]`` to the credit counter of
  an output VC (``g_out[0].u_out/g_vc[1].count_q[0]``). The synthesis run of the same box
  with ``stage_i`` live kept 3.77 ns before placement. The worst hold slack is at the
  outputs that a flip-flop drives straight (``in_stale_o[1]``), against the 0.2 ns hold
  time at the receiver.
* ``uk_ni_rx``: the worst setup path runs from the data FIFO's read pointer to the
  acknowledgment queue (``u_data_fifo/read_ptr_q[0]`` to ``u_ack_queue/storage_q``).
* The box block of the fabric run is the same box at 16 ports, with its supply pins on
  TopMetal1 and no ring. Its worst setup path also starts at ``in_dead_i[1]`` and ends in
  an input FIFO's count (``g_in[0].u_in/g_vc[0].u_fifo/count_o[1]``). Its typical corner,
  which the fabric reads in synthesis, keeps 5.18 ns of setup and 0.30 ns of hold.
* In every run the reset tree is buffered to a fanout of at most 8, and recovery keeps
  more than 6 ns at the slow corner with the 2.5 ns input budget on ``rst_ni``.

The other runs had not finished when they were stopped. They are listed with the step
they had reached, and none of them has a figure.

* ``uk_ni_tx`` at 64 ports with its two SRAM macros: in detailed routing (pin access).
  After placement its power grid was checked with ``check_power_grid``, and every shape
  of ``VDD`` and ``VSS`` is connected, the macros' straps included.
* ``uk_part_ctl`` at 64 ports: in detailed routing, first iteration.
* ``uk_csr`` at 64 ports and ``uk_fault_mgr`` at 16 ports: not started. They run after
  ``uk_part_ctl`` and ``uk_ni_tx``.
* The fabric at 16 ports: its box block is routed and signs off (row above). The fabric
  above it has 13,048 cells of its own and the 40 boxes (10.0 mm2) on a 5.09 mm square
  die, and was in global placement. Until it is routed, the links between boxes are timed
  only by the port budgets of the box runs and by the ``make synth`` run of the fabric
  with its box netlists filled in.

The fabric was first synthesized directly with the box block, and Yosys stopped at its
hierarchy check, because the box instances from the slang front end carry parameters
that the block's Liberty view does not have. ``make pnr`` therefore synthesizes the
fabric with the box as a black box first, as ``make synth`` does, where
``syn/blackboxes.tcl`` drops those parameters, and passes that netlist to the layout
run (``NETLISTS``).

Two earlier attempts were stopped. The first box run with the platform core margin
was stopped in detailed routing at the 9 pin violations described above, and the first
receiver run, which had the same margin, was stopped in routing once their cause was
known. Both units were then run again
with the wider margin, and those are the rows above.


Gate-level checks
-----------------

``make pnr`` also synthesizes the whole block at 8 ports in one run
(``syn/synth.sh GATES=1 UNIT=uk_min NUM_PORTS=8``, 20 minutes, 204,729 cells and 4.22
mm2 before placement) and simulates that netlist in Icarus (``syn/gate_sim.py``). The
cell models are the PDK's standard-cell models, read with ``-gno-specify``, and its SRAM
models in their functional form, because their timing form takes its inputs through
the specify block. The fabric's link taps keep their names through synthesis
(``syn/blackboxes.tcl``), one net per bit, so the test forces a link where the RTL tests
do. The two tests are in ``syn/test_gates.py``.

.. list-table:: Gate-level tests at 8 ports
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``test_gates_reset_from_x``
     - The netlist starts from X with idle inputs. Before reset, 190 of the 199 control
       signals are unknown. After 5 reset cycles, every one is known in each of the 64
       cycles after release: ``tready``, status valid, ``tvalid`` and ``tlast`` of every
       port, ``pready``, ``pslverr``, ``irq_o`` and every bit of the responses (credit
       returns) of the 32 fabric links. The test fails on any X or Z.
     - passed
   * - ``test_gates_recovery_link_fault``
     - The recovery run of the top-level tests at 8 ports: 60% uniform load, then a bit
       stuck on stage-2 link 5. The fault manager labelled the link after 64 cycles and
       the 5 affected flows resumed within 226 cycles (limit 1,500). Every delivery is
       checked against the reference model by the testbench's scoreboard.
     - passed

Both tests passed on the netlist of revision ``c683124`` (``syn/gate_sim.py``, 256 s of
simulation). The assertion checkers are not part of the netlist, so credit conservation
is not checked in this run.


Not done
========

* The block was not synthesized or timed as one netlist, for the run time given above.
  Paths between the network interfaces, the fabric, the fault manager, partition control
  and the registers are covered only by the port budgets.
* Recovery and removal are checked only in the three layout runs that finished.
* ``uk_ni_tx``, ``uk_part_ctl``, ``uk_csr``, ``uk_fault_mgr`` at 16 ports and the fabric
  at 16 ports have no layout figures. Their runs were stopped with the session, at the
  steps listed above.
* Every layout and gate-level figure is from revision ``c683124``, before the fault state
  registers and the other review fixes. Neither ``make synth`` nor ``make pnr`` was run
  again on the fixed RTL.
* The whole-block run above is from an earlier revision and was not repeated.

=========
Synthesis
=========

We synthesize and time the block with the OpenROAD flow on IHP SG13G2 at 80 MHz
(12.5 ns), from one flow configuration (``syn/config.mk``) and one constraint file
(``syn/uk_min.sdc``). ``make synth`` runs the flow once for every distinct unit at
``NumPorts`` = 64 and prints a summary. The flow works in ``build/syn/<unit>`` and takes
the cell and macro views from the PDK where they lie.

Flow settings
=============

* The slang front end reads ``rtl/uk_min.f`` with ``UK_SRAM_MACRO`` defined.
* Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``) with ``SYNTH_ARGS = -noabc``.
  ABC still maps the logic to cells at the end, with the clock period as its target.
* Every retransmission buffer (``uk_ram_2p``, 64 words of 39 bits) is placed as two
  macros. ``RM_IHPSG13_2P_64x32_c2`` holds bits 31 to 0 and ``RM_IHPSG13_2P_64x22_c2``
  holds bits 38 to 32, so 15 of its 22 bits are unused. ``A_DLY`` and ``B_DLY`` are
  tied to 1.
* Timing uses the slow corner (1.08 V, 125 C) and the fast corner (1.32 V, -40 C for
  the cells, -55 C for the macros). The macro Liberty files are added per corner.
* A run uses at most 3 threads. All its tools share a 12 GB address-space limit, so a
  run that needs more stops with an allocation error.

A unit is selected by make variables of the configuration. ``UNIT`` names the top,
``STAGE`` sets the ``Stage`` parameter of ``uk_box`` and ``BLACKBOXES`` lists modules
that are left out. For example, ``syn/synth.sh UNIT=uk_fabric BLACKBOXES=uk_box``
synthesizes the fabric without its boxes.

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

There is one timing exception. ``rst_ni`` is a false path, because it is asserted
asynchronously and released through the two-flop reset synchronizer. Inside a unit run,
the unit's ``rst_ni`` stands for the synchronized reset, so the same exception applies.

Before placement the synchronized reset is one unbuffered net that reaches every
flip-flop. The timing script therefore turns off recovery and removal checks and times
data pins only. These checks come back once the reset tree is buffered in ``make pnr``.

Full block
==========

The block was first run whole (``syn/synth.sh UNIT=uk_min``). The slang front end with
kept hierarchy writes one module per instance, so the block became 4,960 modules and a
297 MB netlist. Reading and canonicalizing it took 29 minutes at 2.5 GB peak. The
synthesis step then ran for 51 minutes at 1.7 GB and had reached the FSM passes of its
first coarse run, with two more synthesis runs and the mapping still ahead, when it
was stopped. Memory was not the limit, run time was. Scaled from the Yosys times of the
units by their instance counts, the block would need over ten hours in one Yosys
process, so ``make synth`` synthesizes it unit by unit.

Results by unit
===============

.. list-table:: Results of ``make synth`` by unit at NumPorts = 64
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
     - 3,878
     - 75,597
     - 0
     - 4.06
     - 0.07
     - 7.16
     - -0.09
     - 1.2
     - 0.17
   * - ``uk_box``, stage 1
     - 32
     - 3,912
     - 75,953
     - 0
     - 4.07
     - 0.07
     - 7.16
     - -0.09
     - 1.4
     - 0.17
   * - ``uk_box``, stage 2
     - 32
     - 3,910
     - 75,864
     - 0
     - 4.07
     - 0.07
     - 7.16
     - -0.09
     - 0.9
     - 0.17
   * - ``uk_box``, stage 3
     - 32
     - 3,899
     - 75,853
     - 0
     - 4.06
     - 0.07
     - 7.16
     - -0.09
     - 1.0
     - 0.17
   * - ``uk_box``, stage 4
     - 32
     - 3,914
     - 75,907
     - 0
     - 4.07
     - 0.07
     - 7.16
     - -0.09
     - 1.1
     - 0.17
   * - ``uk_box``, stage 5
     - 32
     - 3,904
     - 75,856
     - 0
     - 4.05
     - 0.07
     - 7.16
     - -0.09
     - 0.9
     - 0.17
   * - ``uk_box``, stage 6 (m)
     - 32
     - 3,895
     - 75,751
     - 0
     - 4.06
     - 0.07
     - 7.16
     - -0.09
     - 0.9
     - 0.17
   * - ``uk_fabric`` with the 224 boxes above
     - 1
     - 922,400
     - 17,591,537
     - 0
     - 2.45
     - 0.07
     - 6.75
     - -0.09
     - 17.6
     - 5.13
   * - ``uk_ni_tx``
     - 64
     - 18,314
     - 382,782
     - 2
     - 2.53
     - -0.66
     - 6.86
     - -0.24
     - 3.2
     - 0.18
   * - ``uk_ni_rx``
     - 64
     - 4,610
     - 107,581
     - 0
     - 6.47
     - 0.07
     - 7.21
     - -0.09
     - 14.8
     - 0.17
   * - ``uk_fault_mgr``
     - 1
     - 23,118
     - 318,028
     - 0
     - 7.35
     - 0.07
     - 8.90
     - -0.09
     - 30.9
     - 0.49
   * - ``uk_part_ctl``
     - 1
     - 12,981
     - 182,583
     - 0
     - 7.02
     - 0.07
     - 8.77
     - -0.09
     - 2.0
     - 0.17
   * - ``uk_csr``
     - 1
     - 18,898
     - 277,565
     - 0
     - **-1.16**
     - 0.07
     - 5.32
     - -0.09
     - 3.3
     - 0.19

Slacks are the worst over all data paths of the unit, in ns, with ideal clocks and no
wire load. Cell counts include the macros, and area is the sum of cell and macro areas.
Run time and peak memory cover synthesis and timing of one unit on a shared machine.
The figures were measured on the RTL with the partition commands under traffic in
``uk_part_ctl``. ``syn/summary.sh`` prints them again from ``build/syn``, together with
hold at flip-flops and outputs alone and the slack of the paths that start at an input or
end at an output.

The fabric without its boxes (``UNIT=uk_fabric BLACKBOXES=uk_box``) maps to 48,416
cells and 606,535 um2 in Yosys. OpenROAD cannot load a black box, so this run stops at
the Yosys netlist. The fabric is then timed with the seven box netlists filled in, the
box modules renamed by stage. That row covers every box-to-box link. The glue in
``uk_min`` itself (reset synchronizer and port opening) is 6 cells and 169 um2, from a
run with every unit as a black box.

Multiplied by the instance counts, the units add up to about 2.44 million cells, 128
macros and 49.8 mm2 before placement. The boxes take 17.0 mm2, the tx interfaces 24.5
mm2 (5.9 mm2 of it in macros) and the rx interfaces 6.9 mm2. This total is computed from
the unit rows and was not measured on one netlist.

Timing notes
============

Setup is met at both corners in every unit but ``uk_csr``.

* ``uk_csr`` fails setup at the slow corner by 1.16 ns, from ``fabric_csr_firewall_i``
  to ``u_firewall/level_count_q``. Each stage's 64 firewall bits are summed in groups of
  eight and the eight group sums are then added through a chain of saturating adders,
  each a compare and a multiplexer. The path is about 70 cells and 10.9 ns deep. It
  passes at the fast corner with 5.3 ns to spare. A plain 7-bit population count per
  stage, saturated once at 16, gives the same value with a much shorter path. A
  register after the group sums would also do, if one more cycle before the count is
  seen is acceptable.
* The fabric with its boxes keeps 2.45 ns at the slow corner, against 4.06 ns for a box
  alone. The worst path starts at ``csr_fabric_watchdog_limit_i``, whose unbuffered net
  reaches every box and takes 4.0 ns to switch. Buffering in placement shortens this, but
  the net spans the fabric, so it stays the path to watch.
* ``uk_ni_tx`` has 2.5 ns of slack, and its worst path starts at a port. From
  ``fault_tx_stage0_bypass_i`` it runs through the multicast member logic, the send
  decision and the link credit logic back to ``u_mcast/copy_q``, 7.5 ns of logic. In the
  block that input comes from a register in ``uk_fault_mgr`` but reaches 64 interfaces
  spread over the die, so the 2.5 ns budget at the port is not assured. Registering the
  published fault state (labels, enables, bypasses and generation together) at each
  interface would remove the risk.
* Hold fails in two places, and neither needs an RTL change. Outputs driven straight
  from a flip-flop miss the 0.2 ns hold time at the receiver by 0.09 ns at the fast
  corner. The data and address pins of the SRAM macros miss their hold time by 0.24 ns
  at the fast corner (0.35 ns hold time) and by 0.66 ns at the slow corner, behind
  flip-flops with no logic in between. Both are for the hold buffers that the flow
  inserts after clock tree synthesis (``HOLD_SLACK_MARGIN`` is 0.2 ns).
* The reset net, with a fanout of up to 1,933 in one unit, and configuration inputs
  that fan out to tens of pins break the slew, capacitance and fanout limits before
  buffering. They are left to the buffering in placement.

A path between two units uses the output logic of one and the input logic of the other.
Every unit run gives each side 2.5 ns outside the unit, so a failure can hide at a unit
boundary only where both sides are deep. The fabric and its boxes are the one place
where this was checked on a joined netlist.

Not done
========

* The block was not synthesized or timed as one netlist, for the run time given above.
  Paths between the network interfaces, the fabric, the fault manager, partition control
  and the registers are covered only by the port budgets.
* Recovery and removal checks on the reset pins are left to ``make pnr``.
* ``make pnr`` at NumPorts = 16 was not run.

=============================
Lockstep controller synthesis
=============================

We synthesize and time ``uk_lockstep`` with the OpenROAD flow on IHP SG13G2 at 80 MHz
(12.5 ns), as one run from its own flow configuration (``syn/lockstep/config.mk``) and
constraint file (``syn/lockstep/uk_lockstep.sdc``). ``make synth-lockstep`` calls
``syn/synth.sh UNIT=uk_lockstep``, which picks that configuration and works in
``build/syn/uk_lockstep``, and then prints the row with ``syn/summary.sh``. ``make synth``
runs the same step after the interconnect's units, and ``make pnr`` lays the block out
and simulates its netlist. The cell and macro views are read from the PDK where they
lie.

Synthesis
=========

Flow settings
-------------

* The slang front end reads ``rtl/lockstep/uk_lockstep.f`` with ``UK_SRAM_MACRO``
  defined. Synthesis keeps the hierarchy and uses ``SYNTH_ARGS = -noabc``.
* The epoch buffer is one ``RM_IHPSG13_2P_1024x32_c2_bm_bist`` (RAM bits 31 to 0) and two
  ``RM_IHPSG13_2P_1024x16_c2_bm_bist`` (bits 47 to 32 and 63 to 48).
* Timing uses the slow corner (1.08 V, 125 C) and the fast corner (1.32 V, -40 C for the
  cells, -55 C for the macros).

Constraints
-----------

The replicas, the sink and the APB master are taken to launch and capture through their
own registers on the same edge, and a fifth of the period is left to them and to the
wires outside the block.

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

``rst_ni`` is a false path, because it is asserted asynchronously and released through
the two-flop reset synchronizer. Before placement the synchronized reset is one
unbuffered net to 1,073 pins, so the run times data pins only and leaves recovery and
removal out.

Results
-------

The figures come from ``make synth-lockstep`` on revision ``00be9e0`` with three threads.
Slacks are in ns and are the worst over all data paths, with ideal clocks and no wire
load. The cell count includes the macros, and the area is the sum of cell and macro
areas (the three macros take about 575,000 um2 of it).

============================== ===========
item                           value
============================== ===========
cells                          28,578
area (um2)                     1,158,115
macros                         3
setup, slow                    1.83
setup, fast                    8.25
hold, slow                     -0.57
hold, fast                     -0.20
hold at flip-flops and outputs 0.07 slow, -0.09 fast
run time                       1.1 min, 0.24 GB peak
============================== ===========

* The worst setup path starts at the port A read data of the 1024x32 macro, which comes
  out 7.44 ns after the clock at the slow corner. It runs through the syndrome of the
  replay reference in ``uk_ls_epoch`` (its uncorrected flag) and the replay mismatch to
  the enable of the write pointer (``write_ptr_q``).
* Hold misses at the data and address pins of the macros, behind the flip-flops of
  ``vote_epoch_beat`` with no logic in between. The 0.09 ns at the fast corner is on a
  path to a flip-flop or an output, which the report does not list. Both are left to the
  hold repair of the layout flow (``HOLD_SLACK_MARGIN`` is 0.2 ns).
* The reset net and other nets of high fanout break the slew, capacitance and fanout
  limits before buffering.

Replay compare
--------------

The first run, on revision ``85b46af``, missed setup at the slow corner by 0.87 ns at four
endpoints (fast corner 7.29 ns, 28,134 cells). Every failing path started at the same
macro output. It went through the full decode and correction of the replay reference,
the compare with the registered beat, the pointer next-state logic and, on the worst
path, the subtract and compare that loaded the ``replaying`` status flop. The release
pointer missed by 0.04 ns on the same path.

We changed two things in ``uk_ls_epoch``, and neither adds a cycle:

* The mismatch is taken from the code words. The check bits of the beat are registered
  with it, and a mismatch is a stored word that is not uncorrected and differs from the
  beat's code word in two or more bits. This equals the compare of the corrected beat
  for every stored word and beat. We proved it once with ``yosys-abc iprove`` on a miter
  of the two expressions over all 97 input bits, outside any make target. The same miter
  with the new expression inverted was found satisfiable.
* ``epoch_csr_status`` is decoded from the pointer and halt flops instead of flops
  loaded from their next state, which hold the same values in every cycle.

We did not add a pipeline stage to the compare. A mismatch must hold back the release
of the beat written in the cycle it is found and the commit of a marker that follows the
last replayed beat, and a compare one cycle later would miss both. The latency from the
last replica's beat to egress valid stays at 5 cycles (the target is at most 8), with
one beat per cycle.

Layout
------

``make pnr`` runs ``syn/synth.sh LAYOUT=1 UNIT=uk_lockstep`` in ``build/pnr/uk_lockstep``.
The configuration takes the interconnect's layout settings (core utilization 40%,
placement density 0.60, 25 um core margin, the routing tracks of
``syn/make_tracks.tcl``, half of every layer's tracks kept for the detailed router, the
macro power grid of ``syn/pdn.tcl`` and a 0.2 ns hold repair margin), and the run is
signed off by ``syn/timing.tcl`` and ``syn/summary.sh layout`` as the units are.

The first run, on ``a5260ee``, met setup at both corners but missed hold by 0.074 ns at
the slow corner and 0.014 ns at the fast corner, on the address pins of the macros. Hold
repair after global routing had left those pins at 0.2 ns or more, and the routed wires
raised the slew at the pins, and with it the macros' hold time, to 0.67 ns (slow).
``syn/lockstep/macro_hold.tcl`` now repairs the macros' inputs alone to a 0.5 ns margin
before global routing (``PRE_GLOBAL_ROUTE_TCL``), and legalizes the new buffers. It
buffered 680 macro input pins. A 0.4 ns
margin for every endpoint was tried first and stopped clock tree synthesis at the flow's
buffer limit after 6,993 hold buffers.

.. list-table:: ``uk_lockstep`` after routing, with the macro hold repair, on ``3a2f8be``
   :header-rows: 1

   * - figure
     - value
   * - cells, area, utilization
     - 35,784 cells, 1,223,598 um2, 42.4% of the core
   * - setup slow / fast
     - 0.71 / 6.55 ns
   * - hold slow / fast
     - 0.16 / 0.11 ns
   * - recovery / removal, slow
     - 8.36 / 0.67 ns
   * - recovery / removal, fast
     - 10.88 / 0.28 ns
   * - reset tree cells / fanout
     - 172 / 8
   * - unrouted nets, router violations
     - 0, 0
   * - run time
     - 92 minutes, beside three other layout runs
   * - result
     - met

Gate-level checks
-----------------

``make pnr`` synthesizes the block with ``syn/synth.sh GATES=1 UNIT=uk_lockstep``, which
stops at the Yosys netlist in ``build/gates/uk_lockstep``, and then simulates that netlist
in Icarus with ``python syn/gate_sim.py uk_lockstep``. The two commands can also be run by
hand in that order. The simulation reads the PDK's standard-cell models with
``-gno-specify`` and the functional models of the three buffer macros. No flip-flop or RAM
word has an initial value, so each one is X until it is reset or written. The tests are
in ``syn/test_gates_lockstep.py`` and use the lockstep testbench and reference model. The
bound checkers are not part of the netlist, so no assertion runs.

We ran both commands on revision ``4773a11``. The netlist has 28,565 cells with the
macros, synthesis took 1.7 min at 0.18 GB with two threads, and the simulation took under
10 seconds.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - ``test_gates_lockstep_reset_from_x``
     - The inputs are idle, and all 12 control output bits are X before reset. Reset is
       held for 5 cycles. In every reset cycle and in each of the 64 cycles after release,
       each of them must be 0 or 1: ``tready`` and ``request`` of the three replicas,
       ``tvalid``, ``tlast`` and the error flag ``tuser[6]`` of the egress, ``pready``,
       ``pslverr`` and ``irq_o``. The test also checks the levels the interface note
       gives: ``tready``, ``pready``, ``tvalid``, ``request`` and ``irq_o`` low up to the
       3rd edge after release, ``tready`` high from then on while every ingress aligns,
       and ``tlast`` and the error flag low while ``tvalid`` is low.
     - passed
   * - ``test_gates_lockstep_three_equal``
     - The stimulus and checks of ``test_ls_vote_three_equal``. Three equal replicas run
       8 epochs, and each of the 213 egress beats is compared with the reference model.
       No request may rise, and the registers are read back against the model.
     - passed

The egress ``tdata``, ``tdest`` and ``tuser[5:0]`` are still X after reset, which the
interface note allows while ``tvalid`` is low. The request's command, epoch and source
and ``apb_prdata_o`` are known. On copies of the netlist, we checked by hand that each
test can fail. With ``ls_sink_tlast_o`` no longer gated by ``tvalid``, the first test
found ``tlast`` at X in every cycle, and with two egress data bits swapped the second
test failed at the first egress beat.

Not done
--------

* Recovery and removal are checked only after layout, not by ``make synth-lockstep``.
* The gate-level simulation has no timing, and its functional test covers agreement only.
  Rollback, resync and memory errors are not simulated on the netlist.

# Uckfield-MIN

Uckfield-MIN is a 64-port, packet-switched, partitionable and single-fault-tolerant
Extra Stage Cube interconnect in SystemVerilog. It connects the 64 DSP tiles of a
radiation-tolerant on-board processor over 32-bit links with per-hop parity, two credited
virtual channels and end-to-end retransmission, and runs on one 80 MHz clock. The flow
targets IHP SG13G2.

The `VERSION` register at 0x008 reads 1.0 (0x0000_0100, major 1 and minor 0). The layout
of the whole block of this revision is not finished (Known issues), so it is not yet
signed off for tape-out.

```
 tile 0  ── uk_ni_tx ──┐                                              ┌── uk_ni_rx ── tile 0
 tile 1  ── uk_ni_tx ──┤ stage m   stage 5     ...    stage 1  stage 0 ├── uk_ni_rx ── tile 1
   ...                 ├─ mux/box ─ 32 boxes ─ ... ─ 32 boxes ─ box/demux┤      ...
 tile 63 ── uk_ni_tx ──┘                   uk_fabric                     └── uk_ni_rx ── tile 63
                            ▲ forced bits           ▲ dead links, enables, bypasses
                        uk_part_ctl ────────── uk_fault_mgr ────────── uk_csr ── APB4, irq_o
```

## Features

- Generalized Cube of 2x2 interchange boxes in seven stages, with the extra stage m, box
  bypassing at stage m and stage 0, and primary and secondary paths chosen by the source
  against up to eight fault labels ("Interconnection Networks", Siegel, Hsu and Jeng,
  sections 3 and 4).
- AXI4-Stream ingress and egress per tile, packets of 1 to 16 words, destination-tag
  routing with the source in the header, subcube multicast by a broadcast mask.
- Wormhole switching with two-cycle cut-through per box, two credited VCs (data and
  acknowledgments), odd parity on data and framing, misroute checks, credit watchdog.
- End-to-end CRC-32, go-back-N retransmission from a SECDED-protected two-port SRAM per
  tile, cumulative acknowledgments with their own CRC-6, generations across path changes.
- Fault labels made by the block itself from per-link parity, misroute, watchdog and
  overflow counts with a threshold and leak, or written by software, with box-fault
  inference, a two-step publication that switches stage-m boxes in before the labels
  steer traffic onto them, and generation bumps that wait until no head of the previous
  generation is held. A fault that finds the eight label slots full is purged, and the
  sources route around it like a label. The published fault state reaches the ports and
  the fabric through one register stage, copied per group of four ports, per port for the
  labels and per half stage for the fabric's watchdog limit. Signals between units leave
  their unit from a register with at most 64 loads, with the exceptions listed in
  `doc/architecture.rst`.
- Partitions set by free-bit masks, with a firewall in every forced box, a per-partition
  multicast token, and partition commands under traffic (hold, drain, switch, hold until
  the fault manager has published the new partitions, release), with a timeout, an abort
  by a label in the region and an abort by software.
- APB4 registers with shadowed configuration, a version register and an interrupt. Every
  transfer has one wait state, and the read data, `PSLVERR`, `PREADY` and `irq_o` leave
  from flops. The C header is `sw/uk_min_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file; `rtl/uk_min.f` is the file list |
| `dv/sva/` | bound checker modules with the concurrent assertions (`dv/sva/sva.f`) |
| `dv/model/` | the Python transaction-level reference model and its pytest checks |
| `dv/tests/top/` | the top-level cocotb tests at 64 ports |
| `dv/unit/` | unit testbenches of every unit, and the units' own tests |
| `dv/protocol/` | the Murphi models of the end-to-end protocol |
| `dv/mutants/` | the mutant table and the scripts that draw and run it |
| `dv/formal/` | the SymbiYosys harnesses and tasks of `make formal` |
| `dv/coverage/` | the coverage exclusions and the report script of `make coverage` |
| `doc/` | specification (`interface.rst`, `registers.rst`), architecture, unit notes, protocol, verification, synthesis and design review |
| `syn/` | OpenROAD flow configuration, SDC and scripts for `make synth` |
| `sw/` | the C register headers |
| `rtl/lockstep/`, `dv/lockstep/`, `doc/lockstep/`, `syn/lockstep/` | the lockstep controller (below) |

## Use

The test command is `make test`. CI runs `.ci/run`, which installs the Python packages,
starts `make lint`, `make elab`, `make formal` and `make mutants` at a lower priority
beside `make test`, then runs `make coverage` on the test run's data, and closes with
`N passed, N failed`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` on `uk_min` at 8 ports and on each unit alone at 64, slang on `uk_min` at 64 and 8 ports, both on `uk_lockstep` |
| `make elab` | Yosys through `read_slang`, flattened, checks for latches, loops, undriven and multiply driven nets (8 ports in CI; `ELAB_PORTS=64` for the full size), and the same checks on `uk_lockstep` |
| `make test` | the top-level tests at 64 ports, every unit testbench and the reference model's own tests (among them the C header and the register note against the model's map), on one coverage-instrumented build, and the lockstep controller's tests |
| `make test-units` | the unit testbenches alone (`python dv/unit/run_units.py <bench>` for one) |
| `make test-lockstep` | the lockstep controller's model checks and top-level tests alone |
| `make coverage` | merges the line, branch and cover-point counts of the test run and checks them against 90% and every cover point (`COVERAGE_REUSE=1` takes the data of the `make test` just run) |
| `make formal` | SymbiYosys proofs on one `uk_box`, on its contract, and on the fabric at 8 ports with the boxes replaced by that contract or concrete (`dv/formal`) |
| `make formal-deep` | the deeper bounded fabric tasks and the fabric proofs of the watched heads (outside CI, hours) |
| `make mutants` | applies every mutant of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make model` | the Murphi protocol models (outside CI) |
| `make synth` | OpenROAD flow on IHP SG13G2 to timing after synthesis, unit by unit, and of `uk_lockstep` (outside CI, about an hour) |
| `make synth-lockstep` | OpenROAD flow on IHP SG13G2 to timing after synthesis of `uk_lockstep` (outside CI, about 2 minutes) |
| `make pnr` | OpenROAD flow on IHP SG13G2 through routing, unit by unit and `uk_lockstep`, three runs at a time, and the gate-level checks of both blocks (outside CI, several hours) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices
and abc, rumur for `make model`, Icarus Verilog for the gate-level checks, and Python
with the packages in `dv/requirements.txt` (cocotb 2.1, cocotbext-axi, cocotbext-apb).

The port count is the package constant `uk_pkg::NumPorts`, 64 unless the define
`UK_NUM_PORTS` sets it (`+define+UK_NUM_PORTS=8` in Verilator, `-DUK_NUM_PORTS=8` in
slang and Yosys). The repeated units have no parameters, so the simulation build compiles
`uk_box`, `uk_ni_tx` and `uk_ni_rx` once each as Verilator hierarchical blocks
(`doc/verification.rst`).

## Measured results

Figures from `make test` at 64 ports in Verilator, against the requirements' targets
(which run each comes from is said under CI time, below).

| figure | target | measured |
|---|---|---|
| zero-load latency, ingress valid to egress valid, stage m bypassed (`test_perf`) | at most 18 cycles | 18 cycles (8 pairs) |
| zero-load latency, stage m enabled (`test_perf`) | at most 20 cycles | 20 cycles (8 pairs) |
| j to j+1 mod 64, 16-beat packets, data-packet flits per egress link per cycle (`test_perf`) | at least 0.90 | 0.947 worst link (payload only 0.842) |
| worst packet over its zero-load latency in that run (`test_perf`) | at most 4 cycles | 3 cycles |
| cycle-identical delivery in one partition (`test_isolation`) | identical | identical: 0 of 1,667 egress beats of partition 0-15 moved while the others were saturated, reconfigured, firewalled and faulted |
| recovery after a link fault under 60% offered load (`test_recovery`) | 1,500 cycles | 279 cycles for 5 flows (offered 0.59, accepted 0.289 before and 0.273 after) |
| recovery after a box fault under 60% offered load (`test_recovery`) | 1,500 cycles | 509 cycles for 11 flows (offered 0.60, accepted 0.288 before and 0.264 after) |
| flows across a software label on a level-m link, committed under 60% offered load while the link's stage-m box is bypassed (`test_recovery`) | 1,500 cycles | 308 cycles for 3 flows and 529 cycles for 5 flows (two ports), no link event |

Every row of the table is from the `make test` of the CI run of this landing (CI time,
below).

The unit tests measure 2 cycles per box (`test_box.zero_load_latency`) and 4 cycles from
head to first egress beat (`ni_rx_smoke.zero_load_latency`).

Coverage and proofs (`doc/verification.rst`):

| figure | target | measured |
|---|---|---|
| line coverage of `rtl/`, top-level tests and unit benches merged (`make coverage`) | at least 90% | 98.2% (722 of 735 statement blocks), excluded lines with reasons in `dv/coverage/exclusions.tsv` |
| branch coverage (`make coverage`) | at least 90% | 98.0% (866 of 884) |
| cover points of the test plan (`make coverage`) | every one hit | 34 of 34 |
| credit conservation, one `uk_box` at 8 ports, every stage (`make formal`) | proved | proved, unbounded (abc pdr) |
| exactly-once and in-order delivery and the firewall, one `uk_box` (`make formal`) | proved | proved, unbounded (k-induction, k = 5, with helper invariants) |
| credit conservation and the partition boundary on the fabric at 8 ports (`make formal`) | proved | proved, unbounded (k-induction, k = 4, each box replaced by its proved contract, with switch enables, faults, bypasses and dead marks free) |
| the box contract's watched-head rule: a watched head leaves only as an entry popped from a live input with that header, on its route, once and in order (`make formal`, task `watch`) | proved | proved on the real `uk_box`, unbounded (k-induction, k = 5) |
| exactly-once, in-order delivery of a watched pair across the fabric at 8 ports (`make formal`) | proved | bounded: 7 cycles with free dead marks, 8 cycles for order with dead marks low, through bypassed stage-m and stage-0 boxes only. The compositional tasks `heads` and `pairorder` (`make formal-deep`) did not close |
| a two-flit worm through all four stages of the fabric at 8 ports, stage m and stage 0 in the path (`make formal`) | crosses with its credits returned | one source, fixed enables, no fault: credits, delivery and order checked for 13 cycles, the tail's crossing with every credit home covered at cycle 14. Outside CI (`make formal-deep`), 16 cycles found a counterexample at cycle 14 to the harness's order check across two stage-m paths, and the same-path task had no counterexample to cycle 12 when it was stopped |
| mutants (`make mutants`, deliberate test bugs) | every one killed, at most two waived with a reason | 35 of 37 killed, M14 and M31 waived as equivalent (`doc/verification.rst`) |

Synthesis figures are in `doc/synthesis.rst` (`make synth` on revision 4773a11, unit by
unit before placement, then the unit netlists stitched into one netlist of the block at
64 ports and timed in OpenSTA; the lockstep block's run is in its own table below):

| figure | target | measured |
|---|---|---|
| worst setup slack of a unit run, slow corner (1.08 V, 125 C) (`make synth`) | at least 0 at 12.5 ns | 1.96 ns (`uk_fault_mgr`) |
| worst setup slack of a unit run, fast corner (`make synth`) | at least 0 at 12.5 ns | 6.60 ns (`uk_fault_mgr`) |
| worst hold slack of a unit run, slow / fast (`make synth`) | at least 0 | -0.66 / -0.24 ns at the transmitters' SRAM pins, -0.09 ns at outputs, left to hold buffering after clock-tree synthesis |
| whole block stitched from the unit netlists at 64 ports, setup slow / fast (`make synth`, OpenSTA) | at least 0 at 12.5 ns | 2.95 / 8.32 ns before placement; the worst path between units has 4.05 ns (into `uk_fault_mgr`) |
| whole block, hold slow / fast (`make synth`) | at least 0 | -0.66 / -0.24 ns, at the SRAM pins only |
| cells, area, macros of the stitched block (`make synth`) | | 3,108,143 cells, 59.37 mm², 128 SRAM macros (timed in 13 min at 12.3 GB) |

`make synth` passed in 68 minutes with two threads per run on an 8-core machine that also
ran four layouts.

Layout (`make pnr`, `doc/synthesis.rst`, Layout). A met row has every net routed with no
router DRC violation, and setup, hold, recovery and removal met at both corners at
12.5 ns with the reset tree buffered. `make pnr` runs three layouts at a time and fails
unless every row is met and both gate-level checks pass. The rows below are of the
runs made in this landing (on a5260ee, the fabric and the lockstep block with this
landing's settings):

| unit | ports | cells | area (um²) | utilization | setup slow / fast (ns) | hold slow / fast (ns) | run (min) | result |
|---|---|---|---|---|---|---|---|---|
| `uk_part_ctl` | 64 | 15,059 | 206,789 | 45.5% | 1.78 / 6.74 | 0.46 / 0.19 | 33 | met |
| `uk_box`, `stage_i` live | 64 | 5,278 | 90,201 | 44.4% | 1.65 / 6.67 | 0.38 / 0.19 | 14 | met |
| `uk_ni_rx` | 64 | 5,331 | 121,436 | 43.7% | 4.17 / 6.92 | 0.47 / 0.20 | 14 | met |
| `uk_fault_mgr` | 16 | 29,361 | 392,551 | 43.1% | 2.11 / 5.80 | 0.46 / 0.18 | 97 | met |
| `uk_ni_tx` with two SRAM macros | 64 | 25,219 | 481,232 | 41.6% | 0.69 / 6.37 | 0.19 / 0.12 | 69 | met |
| `uk_csr` | 64 | 38,752 | 545,997 | 45.9% | 1.20 / 6.53 | 0.47 / 0.19 | 118 | met |
| `uk_fabric`, its box block | 16 | 5,255 | 90,236 | 37.8% | 2.03 / 6.70 | 0.48 / 0.19 | | met |
| `uk_fabric` above its 40 box blocks, boxes placed by stage | 16 | 27,707 | 12,017,828 | 66.1% | **-1.00** / 3.40 | 0.33 / 0.14 | 162 | missed in two attempts with this floorplan (best figure; the first had -1.17 ns), on input paths into the boxes' dead-mark pins |
| `uk_lockstep` with three SRAM macros | | 35,784 | 1,223,598 | 42.4% | 0.71 / 6.55 | 0.16 / 0.11 | 92 | met |

The fabric routes with no violation and meets hold, recovery and removal, but setup at
the slow corner misses by 1.00 ns (TNS -22.5 ns) on paths from `fault_fabric_dead_i` into
the boxes' `in_dead_i` and `out_dead_i`, which carry delay cells that hold repair added
on an estimate of the clock latency that routing did not bear out (Known issues). No ECO
or metal change was made, so no ECO script is kept.

The gate-level checks of `make pnr` passed on both netlists of the RTL of this landing
(`syn/gate_sim.py`, `2 passed, 0 failed` each). On the block's netlist at 8 ports
(207,769 cells), from X in Icarus every control output is known after reset, and a bit
stuck on stage-2 link 5 under 60% load was labelled and the 5 affected flows resumed
within 238 cycles (limit 1,500), with every delivery checked against the reference
model. On the lockstep netlist (28,565 cells) the 12 control output bits are known in
reset and for 64 cycles after it, and three equal replicas give the model's 213 egress
beats. The bound checkers are not in the netlists, so their assertions are not checked
there.

Simulation speed and CI time:

| figure | target | measured |
|---|---|---|
| `.ci/run` from a clean clone, 2 cores (`taskset -c 0,1`) | at most 75 minutes, cut at 120 | missed: 82 min 43 s, `646 passed, 0 failed` (the coverage-instrumented top-level build took about 39 minutes of it) |
| `.ci/run` from a clean clone, 6 of 8 cores (`taskset -c 2-7`) | about 30 minutes on 8 cores | 28 min 0 s, `646 passed, 0 failed` (185 top-level tests, 572 in `make test` with the unit benches, the model's and the lockstep controller's tests, 35 mutants killed, coverage, lint, elab and formal) |

Both runs were made with `env -u HOME bash .ci/run` from clean clones of d72b7fb, whose
lockstep egress differs from this landing's in two output lines, at once on one 8-core machine, the two-core run on cores 0
and 1 and the other on cores 2 to 7. For its first 28 minutes the two-core run shared
the machine's memory and disk with the other run. This landing's
`.ci/run` (`env -u HOME CI=true bash .ci/run` from a clean clone of 2db4feb, whose RTL, tests and
CI scripts are this landing's) gave `646 passed, 0 failed` in 42 min 34 s on an 8-core
machine that also ran three layouts. It was not measured on two cores.

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason.
Tests that fail stay in the suite and are listed in `dv/known_issues.txt`.

Failing tests (`dv/known_issues.txt`): none at this landing.

Known defects of the interconnect: none open. The defects of stage-m box labels in path
choice, injection credits behind a dead level-m link, the multicast token of a head that
leaves without a tree and the ports' stage-m enables during a fault update are mended,
each with a top-level test that fails on the RTL before its mend (`test_faults.test_stagem_box_label_refuses_both_ports`,
`test_faults.test_stagem_box_and_link_labels_refuse_only_cut_pairs`,
`test_end_to_end.test_multicast_token_after_refused_head`,
`test_end_to_end.test_multicast_token_after_copies_only_head`,
`test_recovery.test_stagem_link_label_under_traffic`,
`test_fault_events.test_box_fault_with_label_removed`).

Not built yet:
- The watched pair's exactly-once, in-order delivery across the fabric is proved only to
  7 cycles in CI (8 for order with every dead mark low), so it reaches an egress port only
  through bypassed stage-m and stage-0 boxes, and task `path` (one source, fixed enables)
  reaches 13 cycles, one short of its cover of the worm's credits coming home. The box
  contract now has a watched-head rule, proved unbounded on the real box (task `watch`),
  but the abstract fabric that uses it did not close in two attempts: `heads` did not
  finish its base case in 75 minutes, and `pairorder` fails its induction step from
  states that we believe no reset reaches (reasoned, not proved). The deeper bounded
  tasks of `make formal-deep` did not reach their depths: `pathdeep` (16 cycles) found a
  counterexample at cycle 14 to the harness's order check for two packets on different
  stage-m paths, which the fabric does not order (the ports' order check and
  retransmission do), `pathsame` (same path only) and `bmcdeep` were stopped with no
  counterexample to cycles 12 and 6, and `orderdeep` was not run. Delivery and order
  across the fabric rest on the unbounded box proofs, the box checkers on all 224 boxes
  in simulation and the tests (`doc/verification.rst`, Formal proofs).
- `make pnr` fails, because the fabric at 16 ports misses setup at the slow corner by
  1.00 ns (TNS -22.5 ns), the best of two attempts with the boxes placed by stage
  (`doc/synthesis.rst`, Fabric at 16 ports). It routes with no violation and meets
  hold, recovery and removal. Every failing path starts at an input port, mostly
  `fault_fabric_dead_i`, and ends at a box's `in_dead_i` or `out_dead_i`, which have
  about 8 ns of setup time in the box's timing model because the purge logic follows
  them. Hold repair after clock-tree synthesis put up to five delay cells on these paths
  for a clock that the placement estimate had at the boxes 3.5 ns after `clk_i`. After
  routing the clock arrives about 1.6 ns after `clk_i`, and setup misses. The same dead
  marks reach `fabric_tx_rsp_o` in the same cycle through the box's response, so the
  delay cannot go elsewhere. Not tried yet: a register on the dead marks ahead of the
  purge logic (it moves the cycle a label takes effect), hold repair on the routed clock
  tree, and shorter paths behind the dead-mark pins in the box. Every other unit, the
  box block of the fabric and the lockstep block are met (Layout above).
- The glue of `uk_min` (reset synchronizer and the copies of the fault state) has no
  layout run of its own, and the links between units are timed only by `make synth`,
  before placement. The fabric at 8 ports was not run. The box block's timing model has
  no coupling from the fabric's wires over it.
- The fast-corner hold slack after layout is 0.12 ns in `uk_ni_tx` and 0.18 ns in
  `uk_fault_mgr`: met, but under the flow's 0.2 ns repair margin.

Missed targets:
- `.ci/run` takes 82 min 43 s on two cores (Measured results), against 75 minutes for
  the whole run, and ends within the CI cut at 120. Of the top build's CPU time, most
  goes to the parent's C++ of the hierarchical build, and a top-level test spends 96% of
  its time in the simulator. No step was cut to meet the target.
- `make elab` runs at 8 ports in CI. At 64 ports Yosys needs about 8 minutes and 5 GB to
  read the design.
- Hold misses before placement at the SRAM pins of the transmitters (-0.66 ns slow,
  -0.24 ns fast, `make synth`), left to the layout flow's hold repair as before.

Weaknesses found by the designers, the verifiers and review:
- The simulation build sees each hierarchical block as one function of all its inputs,
  so the parent settles false combinational loops by iterating (`UNOPTFLAT` is waived for
  that build), and the interfaces of the block instances are a large part of the parent's
  C++. The model takes most of a test's run time.
- Verilator lints the fabric with its 224 boxes only at 8 ports; at 64 ports the fabric
  is checked by slang and by the unit lint of `uk_box`. The bound checkers are not linted
  by slang, which reports an enum bound to a plain vector in `uk_fault_mgr_chk`.
- The parent pass of the hierarchical build first stops at the binds of the blocks'
  checkers, which is expected, and is rerun with `UK_HIER_PARENT`
  (`dv/verilator_hier.py`).
- A box entering the path, or a stage-0 box returning, holds the fabric's switch done
  until its senders reach a worm boundary. If one update carries changes of two
  partitions, a stalled consumer in one delays the other's publication, up to the fault
  manager's bound of 16,383 cycles. A healthy box leaving the path no longer does.
- The generation bump's wait for stale heads holds back the whole second step of a table
  update, so another partition's change in the same update waits too. A partition
  command no longer waits for it (the region update after a switch). Its effect on
  recovery time was not measured, and a restarted update can now add bumps that each
  wait.
- Partition commands end within the fault manager's bound after the switch
  (2 x 16,383 + 16 cycles, reasoned through its states and asserted in the checkers, not
  proved). Only the publication or a reset ends a command once its masks have switched.
- Behind a bypassed stage-m box whose level-m link is marked dead, the port's flits are
  purged at the stage-m multiplexer with their credits returned, so the port reports
  idle to a partition command. That it does is reasoned and seen in the fabric bench,
  not checked by a top-level partition test. A box enabled with such a mark switches in
  only once both of its ports reach a worm boundary (about 90 cycles under the bench's
  heavier load).
- A port of a stage-m box declared faulty holds the acknowledgments that need its own
  box until the labels change. If they fill its queues while the update waits for a
  FIFO that drains towards that port, the update waits up to the switch bound (16,383
  cycles). Reasoned, not seen in any run.
- The test of a box fault that replaces a label offers its heads 4 to 34 cycles after
  the commit, the window in which the earlier RTL refused them; a design that refused
  later would pass it.
- A multicast head accepted before a fault commit is sent as a tree under the new state
  even when the new labels cut its pair, and its members are then given up with code 5
  rather than the packet being refused once with code 2. The interface note lets a
  packet at the ingress during an update meet either state, so this is not counted as a
  failure. A waiting multicast head refused at the ingress could not be produced from
  outside the block, so that route of the token mend is covered only through the
  stage-0 bypass case and the transmitter's bench. The 17-beat and reset tests of the
  token pass on the RTL before the mend too.
- After a faulty stage-m box is cut, a head its port had already committed to the exchange
  path goes to stage m-1 and is dropped as a misroute counted against the port's
  injection link. The exchange flag is broader than needed: an acknowledgment with no
  clean path holds it until sent or dropped.
- With several purged links, a commit's release and the new purge can take two step twos,
  so a partition is bumped twice. Box faults are inferred from two links only at stage 0
  and at stage m.
- Labels that the fault manager makes from error counts are not refused while the
  watchdog limit is zero; only software commits are (`test_fault_events`).
- An event in a leak-tick cycle is neither counted nor leaked by the fault manager's
  counters.
- A `PORT_FAULT` bit is the OR of a port's two links; software reads `LINK_EVENT[p]` to
  tell which. An ejection watchdog is counted against the port and against the level-0
  link (level 1 behind a bypassed stage-0 box), because the sender cannot tell a stopped
  box from a port that returns no credits.
- A unicast that waits for its stage-m box blocks the tile's later packets to other
  destinations, a waiting resend blocks the buffer worms behind it, and a multicast tree
  waits while any member's box switches in. A held acknowledgment can be overtaken by a
  younger one.
- Only expiries of a packet's own timer count towards the retry limit, so the fourth
  packet queued to one slow destination is reported only after about four times the
  limit's timeouts. With the retry limit on after reset (4), a consumer that stalls for
  more than about 4,096 cycles can see packets reported that are still delivered later.
- The copy mark of a multicast copy in the unicast space (the top `seq` bit) is defined
  in `uk_ni_tx_pkg` and again as `SeqWidth-1` in `uk_ni_rx`.
- The top-level test of the stage-m leave (`test_review_fixes.test_cr11_labels_toggled_under_traffic`)
  also passed on the revision before the fix, so the fault is shown only by the fabric
  bench (`fabric_smoke.exchange_head_around_healthy_leave`).
- No test catches the removal of the stale bit's last cycle of stretch in the fabric.
- The fabric bench's directed switching cases use one or two boxes of each role, it has
  no reset under traffic and it never forces `tap_rsp`.
- The zero-load latencies sit exactly on their targets (18 and 20 cycles), with no margin.
- Some signals between units still leave through logic (the link multiplexers and credit
  bits, the handshakes between the two interfaces of a port, the idle and stale bits, the
  partition abort condition and busy, and the OR of a port link's two event reports), and
  the published labels' register drives 66 loads (`doc/architecture.rst`, Signals between
  units). The loads were counted on unit netlists before placement.
- A port sees a stage-m box's flag one cycle after the fabric, so a head waiting for a box
  that enters is sent one cycle later than before, and a leaving box reads inactive from
  the cycle in which both VCs are held.
- Every APB transfer now takes one wait state, so polling loops are a third slower. A
  `PART_CMD` write that sees busy in its wait state is taken as an abort even if the
  command ends before the write completes. Two checker assertions of `uk_csr` compare
  `prdata` with the block's own read multiplexer, so they check the timing and not the
  values, and the top-level check of the sample edge uses one register
  (`PART_MASK_ACTIVE48`).
- Switch done leaves the fabric one cycle later than before, which adds a cycle to each
  table update that switches boxes. The fault manager's minimum wait of five cycles
  covers it by reasoning, with no test of its own.
- While a broadcast head waits in a box, unicast data heads wait on both outputs.
- The fault manager's 448 link counters are about 113,000 cells.
- The mutant runner's output reader can raise `ProcessLookupError` when it stops a row
  whose process group has already exited (seen in the CI runs of the last two landings,
  four times in the latest, row verdicts unaffected: 35 killed).
- Some lines that every test runs are counted as never reached by Verilator's coverage
  (loop bodies in `always_comb` blocks and lines in functions), and a few arms have no
  test yet (`doc/verification.rst`, Coverage).
- Two claims of the interface note are tested only in the unit benches. Status code 6
  (memory error) needs a bad word in the retransmission buffer, which sits inside
  `uk_ni_tx`, a hierarchical block whose internals the top-level build does not expose.
  Injection-link events with the stage-m box in the path need the link from a transmitter
  to its stage-m box, which is not a fabric link tap (`fabric_smoke.port_link_events`).
- The multicast token's quiet time of 8 cycles is checked at the top level only as a lower
  bound, and that two reports of one port fell due in one cycle is inferred from each
  report's latency measured alone (`test_partition_events`, `test_end_to_end`).
- No test reaches the command bound after a switch (2 x 16,383 + 16 cycles). It would need
  about 32,800 cycles, or about 34 minutes of the two-core CI.
- A label commit racing a partition command aborts it only while the label's update is
  between its two steps in a wait cycle, or when its first step comes out on the switch
  edge (`doc/registers.rst`, Partition commands). For a
  label published exactly on the edge the hold begins, abort or switch is left open.
- The protocol models are bounded (at most five packets per pair, one loss, two faults,
  two members with three multicast values).

## Lockstep controller (`uk_lockstep`)

`uk_lockstep` is the first companion block. It sits behind the three replicas of a
triplicated command partition, votes on their AXI4-Stream output beat by beat, forwards
each beat that two in-sync replicas agree on, and restores a replica that diverged. When
no two agree it rolls every live replica back to the last checkpoint and drops the beats
that the re-execution sends again. It is usable alone: its own top, package
(`uk_ls_pkg`), file list `rtl/lockstep/uk_lockstep.f`, checkers, model, tests,
specification (`doc/lockstep/`) and C header `sw/uk_lockstep_regs.h`. Of the interconnect
it uses only the generic reset synchronizer.

```
 replica 0 ── uk_ls_ingress ──┐                                    
 replica 1 ── uk_ls_ingress ──┼── uk_ls_vote ── uk_ls_epoch ── uk_ls_egress ── sink
 replica 2 ── uk_ls_ingress ──┘        │        (3 SRAM macros,        
   ▲ request, command, epoch,          │         SECDED)               
   │ source / acknowledge         uk_ls_recovery ─────── uk_ls_csr ── APB4, irq_o
```

Features, all in RTL and exercised by the block's top-level tests:
- Three AXI4-Stream ingresses with the framing rules (marker only between packets, last
  on a marker, 256-beat packets), 32-beat skew FIFOs, and run, align, discard and hold
  modes.
- The voting table of the plan, including the lone head outvoted by two timed-out peers,
  a skew timer that never counts under egress back-pressure, and a restart timeout for a
  restored replica.
- An epoch buffer of 1,024 beats behind a RAM wrapper of one 1024x32 and two 1024x16
  two-port macros with SECDED, release on agreement, commit at an agreed marker, replay
  compare after a rollback, the epoch limit, and the error flag on the last beat of a
  packet with a double error.
- Rollback, resync (retried once from the other source), retire by timeout and by dissent
  score, readmit, restart with readmitted replicas resynced, single-replica operation and
  the stop, through a four-phase handshake per replica.
- APB4 registers with shadowed configuration, commands, status, event records, counters
  and an interrupt.

Build and test it alone: `make lint` and `make elab` check it beside the interconnect,
`python dv/lockstep/run_tests.py` (or `make test-lockstep`) builds it in Verilator and
runs its model's pytest checks and its top-level cocotb tests (`--only <test>` for one),
and `MODEL_ONLY=ls_ make model` runs its Murphi protocol models. `make test` runs its
tests too.

Measured results of the lockstep controller, against the targets of its plan:

| figure | target | measured |
|---|---|---|
| beats through the block, three in-step replicas, ready sink (`test_ls_perf.test_ls_perf_throughput`, `make test`) | one beat per cycle, a marker costs at most one cycle | 1,087 beats in 1,103 cycles over 17 markers, no ingress stall |
| last replica's beat valid to that beat's egress valid (`test_ls_perf.test_ls_perf_latency`) | at most 8 cycles | 5 cycles, worst over 25 beats |
| one faulty replica in three (corrupted beat or marker, missing beat, stall past the skew limit, no acknowledge) (`test_ls_faults`) | egress identical to the fault-free run, replica resynced at the next commit | identical, checked beat by beat against the model in each test |
| two replicas that disagree, or a split of three (`test_ls_voting`, `test_ls_random`) | rollback, egress still the fault-free stream once and in order | as the target, on the fixed seeds of the tests |
| the block's top-level tests and model checks (`make test-lockstep`) | all pass | 220 passed, one listed known issue (`python dv/lockstep/run_tests.py` on this revision's lockstep RTL) |
| Murphi protocol models (`MODEL_ONLY=ls_ make model`, `doc/lockstep/protocol.rst`) | every check holds, each run under 5 minutes | 7 runs pass (708 to 419,604 states, at most 30 s each on 2 threads of a loaded machine), and each of the 9 variant runs that leave out one rule fails with its named error |
| setup slack at 12.5 ns, slow / fast corner, before placement (`make synth-lockstep`) | at least 0 | 1.83 / 8.25 ns (28,578 cells, 1.16 mm², three SRAM macros) |
| hold slack before placement, slow / fast (`make synth-lockstep`) | at least 0 | -0.57 / -0.20 ns at the macros' data and address pins, left to the layout flow's hold repair |
| layout, setup and hold slow / fast (`make pnr`, `doc/lockstep/synthesis.rst`, Layout) | every net routed, no router violation, no negative slack at either corner | met: setup 0.71 / 6.55 ns, hold 0.16 / 0.11 ns, recovery and removal met, 35,784 cells, 1.22 mm² at 42.4% |
| gate-level checks of the netlist in Icarus (`make pnr`, `syn/gate_sim.py uk_lockstep`) | control outputs known from reset, one top-level test passes | `2 passed, 0 failed` |

The test figures are from `python dv/lockstep/run_tests.py`, the synthesis figures from
`make synth-lockstep` and `make synth`, and the layout and gate-level figures from `make
pnr`, all on the current lockstep RTL. The
replay compare of `uk_ls_epoch` was restructured to meet setup (`doc/lockstep/synthesis.rst`),
with no cycle added.

Known issues of the lockstep controller:
- Its coverage is not measured yet: `make coverage` counts only `rtl/*.sv` of the
  interconnect, and the lockstep tests run on a build without coverage and have no cover
  points of their own.
- The SymbiYosys proofs on `uk_ls_vote` (nothing released without agreement of two
  in-sync replicas) and `uk_ls_epoch` (every released beat leaves once and in order, and
  a replay never releases a beat again) are not in `make formal` yet. The properties are
  written in proof form in the checkers (`dv/lockstep/sva`) and run as concurrent
  assertions in every lockstep test, but they were only tried in bounded runs that are
  not part of the repository.
- The block has no rows in the mutant table yet.
- `test_ls_registers.test_ls_reg_readmit_is_pending_until_commit` fails and is listed in
  `dv/lockstep/tests/known_issues.txt`: it reads `STATUS` in the cycle before the
  register note has a command reach the controller.
- LS-5, LS-10 and LS-11 of the protocol model have no directed test (lockstep design
  review). A replay mismatch needs a replica whose re-execution differs, which the
  testbench's replicas never do, and memory errors are not injected at the top level.
- Not tested: a configuration commit while voting and clearing `SINGLE_ENABLE` while one
  replica runs alone.
- An alignment that leaves fewer than two live replicas, with single-replica operation
  not allowed, stops again at once with too few live replicas.
- A retired replica that holds acknowledge high blocks a restart, and if it is readmitted
  it is never requested and never times out, so the block waits in the resync.
- With three live replicas of which two go silent for good, the third's lone beats are
  discarded and nothing is voted again, with no stop or interrupt.
- Two replicas that lose the same beat, or corrupt it to the same value, outvote the
  third, which no voter can detect.
- The protocol models are bounded (epochs of two beats, FIFOs of two, one fault and one
  second fault during a rollback or resync). They are untimed, so the restart timeout and
  the progress bound in cycles are not checked by them, and they leave out the egress, the
  epoch limit, framing and single-replica operation.
- The progress bound of the interface note and the handshake limits come from reasoning,
  not proof.

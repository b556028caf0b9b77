# Uckfield-MIN

Uckfield-MIN is a 64-port, packet-switched, partitionable and single-fault-tolerant
Extra Stage Cube interconnect in SystemVerilog. It connects the 64 DSP tiles of a
radiation-tolerant on-board processor over 32-bit links with per-hop parity, two credited
virtual channels and end-to-end retransmission, and runs on one 80 MHz clock. The flow
targets IHP SG13G2.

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
  generation is held.
- Partitions set by free-bit masks, with a firewall in every forced box, a per-partition
  multicast token, and partition commands under traffic (hold, drain, switch, release,
  timeout and abort by a label in the region).
- APB4 registers with shadowed configuration and an interrupt. The C header is
  `sw/uk_min_regs.h`.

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
| `doc/` | specification (`interface.rst`, `registers.rst`), architecture, unit notes, protocol, verification, synthesis and design review |
| `syn/` | OpenROAD flow configuration, SDC and scripts for `make synth` |
| `sw/` | the C register header |

## Use

The test command is `make test`. CI runs `.ci/run`, which installs the Python packages,
then runs `make lint`, `make elab` and `make test` and closes with `N passed, N failed`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` on `uk_min` at 8 ports and on each unit alone at 64, slang on `uk_min` at 64 and 8 ports |
| `make elab` | Yosys through `read_slang`, flattened, checks for latches, loops, undriven and multiply driven nets (8 ports in CI; `ELAB_PORTS=64` for the full size) |
| `make test` | the top-level tests at 64 ports and every unit testbench |
| `make test-units` | the unit testbenches alone |
| `make model` | the Murphi protocol models (outside CI) |
| `make mutants` | applies every mutant of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make synth` | OpenROAD flow on IHP SG13G2, unit by unit (outside CI, about 50 minutes) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, rumur for `make model`,
and Python with the packages in `dv/requirements.txt` (cocotb 2.1, cocotbext-axi,
cocotbext-apb).

The port count is the package constant `uk_pkg::NumPorts`, 64 unless the define
`UK_NUM_PORTS` sets it (`+define+UK_NUM_PORTS=8` in Verilator, `-DUK_NUM_PORTS=8` in
slang and Yosys). The repeated units have no parameters, so the simulation build compiles
`uk_box`, `uk_ni_tx` and `uk_ni_rx` once each as Verilator hierarchical blocks
(`doc/verification.rst`).

## Measured results

Figures from `make test` at 64 ports in Verilator, against the requirements' targets.

| figure | target | measured |
|---|---|---|
| zero-load latency, ingress valid to egress valid, stage m bypassed (`test_perf`) | at most 18 cycles | 18 cycles (8 pairs) |
| zero-load latency, stage m enabled (`test_perf`) | at most 20 cycles | 20 cycles (8 pairs) |
| j to j+1 mod 64, 16-beat packets, data-packet flits per egress link per cycle (`test_perf`) | at least 0.90 | 0.947 worst link (payload only 0.842) |
| worst packet over its zero-load latency in that run (`test_perf`) | at most 4 cycles | 3 cycles |
| cycle-identical delivery in one partition (`test_isolation`) | identical | identical: 0 of 1,667 egress beats of partition 0-15 moved while the others were saturated, reconfigured, firewalled and faulted |
| recovery after a link fault under 60% offered load (`test_recovery`) | 1,500 cycles | 408 cycles for 5 flows (offered 0.59, accepted 0.289 before and 0.273 after) |
| recovery after a box fault under 60% offered load (`test_recovery`) | 1,500 cycles | 563 cycles for 11 flows (offered 0.60, accepted 0.288 before and 0.257 after) |

The unit tests measure 2 cycles per box (`test_box.zero_load_latency`) and 4 cycles from
head to first egress beat (`ni_rx_smoke.zero_load_latency`). Mutant results are in
`doc/verification.rst` (`make mutants`). Synthesis figures per unit are in
`doc/synthesis.rst` (`make synth`, unit by unit, before placement):

| figure | target | measured |
|---|---|---|
| worst setup slack, slow corner (1.08 V, 125 C) | at least 0 at 12.5 ns | 1.62 ns (`uk_fault_mgr`) |
| worst setup slack, fast corner | at least 0 at 12.5 ns | 6.46 ns |
| worst hold slack, slow / fast corner | at least 0 | -0.66 / -0.24 ns at the transmitters' SRAM pins, -0.09 ns at outputs, left to hold buffering after clock-tree synthesis |
| cells, area, macros (sum of the unit runs) | | about 2.98 million cells, 56.2 mm², 128 SRAM macros |

Simulation speed and CI time:

| figure | target | measured |
|---|---|---|
| `.ci/run` from a clean clone, 8 cores | about 10 minutes | 16 min 14 s (33 min at the previous landing): build 275 s (lint, elaboration and the unit benches beside it), top-level tests and unit benches 5 min, mutants 6 min 21 s |
| `.ci/run` from a clean clone, 2 cores (`taskset -c 0,1`) | at most 60 minutes | 47 min 4 s: build 1,364 s (lint, elaboration and the unit benches beside it), top-level tests 6 min, mutants 18 min |
| top-level simulation speed (`test_perf`, `make test`) | | 1,170 ns of simulated time a second, 94 cycles (the flat build before it: 815 ns, 65 cycles; measured back to back) |

The CI runs were measured from a clean clone on an otherwise idle machine with
`time env -u HOME bash .ci/run` (8 cores) and `time taskset -c 0,1 env -u HOME bash
.ci/run` (2 cores). Job counts follow the cores the run may use.

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason.
Tests that fail stay in the suite and are listed in `dv/known_issues.txt`.

Failing tests (`dv/known_issues.txt`): none at this landing.

Not built yet:
- Formal proofs (SymbiYosys), coverage measurement and `make pnr` are not set up.
- The ejection link's own watchdog and the injection link's receiver events do not reach
  `LINK_EVENT`.

Missed targets:
- CI aims at about ten minutes on 8 cores. It took 16 min 14 s (figures above). On 2 cores
  it took 47 min, within the 60-minute limit but with a margin of only 13 minutes. The
  remaining time is mostly the unit benches, the 117 MB parent of the top-level model
  and the mutants that rebuild a bench.
- `make elab` runs at 8 ports in CI. At 64 ports Yosys needs about 8 minutes and 5 GB to
  read the design.
- `make synth` runs unit by unit in about 50 minutes (3 threads, 5.5 GB peak); the whole
  block as one netlist was estimated at over ten hours. Paths between units other than
  the fabric and its boxes are covered only by the 2.5 ns port budgets.

Weaknesses found by the designers, the verifiers and review:
- The simulation build sees each hierarchical block as one function of all its inputs,
  so the parent settles false combinational loops by iterating (`UNOPTFLAT` is waived for
  that build), and the interfaces of the block instances are a large part of the parent's
  C++ (about 40% of the variable references in the fabric bench's parent). The model
  itself takes about 87% of a test's run time and the testbench's Python about 8%
  (`perf` over `test_perf`).
- Verilator lints the fabric with its 224 boxes only at 8 ports; at 64 ports the fabric
  is checked by slang and by the unit lint of `uk_box`.
- The parent pass of the hierarchical build first stops at the binds of the blocks'
  checkers, which is expected, and is rerun with `UK_HIER_PARENT`
  (`dv/verilator_hier.py`).
- A partition command with timeout 0 waits for ever behind a stopped tile or a consumer
  that holds `tready` low. Only a reset ends it, because `PART_CMD` is refused while busy.
- The transmitter reports idle to the partition controller with a watchdog aborted tail
  pending or injection credits not home (found by reading); such a tail can enter the
  fabric after the switch.
- After a partition switch a new partition runs with the enables of its old parts until
  its update is published, so a pair that needs a newly enabled box is refused for a few
  tens of cycles.
- A purged (ninth) link has no label, so pairs across it lose packets until software
  acts. Box faults are inferred from two links only at stage 0 and at stage m.
- The generation bump's wait for stale heads holds back the whole second step of an
  update, so another partition's change in the same update waits too; its effect on
  recovery time was not measured.
- Labels that the fault manager makes from error counts are not refused while the
  watchdog limit is zero; only software commits are.
- An event in a leak-tick cycle is neither counted nor leaked by the fault manager's
  counters; the notes call this "cancels the tick", which could be read otherwise.
- A `PORT_FAULT` bit is the OR of a port's two links; software reads `LINK_EVENT[p]` to
  tell which.
- A unicast that waits for its stage-m box blocks the tile's later packets to other
  destinations, a waiting resend blocks the buffer worms behind it, and a multicast tree
  waits while any member's box switches in. A held acknowledgment can be overtaken by a
  younger one.
- Only expiries of a packet's own timer count towards the retry limit, so the fourth
  packet queued to one slow destination is reported only after about four times the
  limit's timeouts.
- The copy mark of a multicast copy in the unicast space (the top `seq` bit) is defined
  in `uk_ni_tx_pkg` and again as `SeqWidth-1` in `uk_ni_rx`.
- After a healthy stage-m box leaves, a head still sent on the exchange path is dropped
  as a misroute at stage m-1 and counted against a healthy link. An overflow on an
  injection link reaches only the box overflow record, not the link counters.
- No test catches the removal of the stale bit's last cycle of stretch in the fabric.
- The fabric bench's directed switching cases use one or two boxes of each role, it has
  no reset under traffic and it never forces `tap_rsp`.
- The zero-load latencies sit exactly on their targets (18 and 20 cycles), with no margin.
- While a broadcast head waits in a box, unicast data heads wait on both outputs.
- Synthesis is before placement with ideal wires. The fault manager's published state
  and the watchdog limit fan out unregistered to every interface and box (2.44 ns of
  slow-corner slack in `uk_ni_tx`, 4.55 ns in the fabric with its boxes). The fault
  manager's 448 link counters are about 113,000 cells.
- The protocol models are bounded (at most five packets per pair, one loss, two faults,
  two members with three multicast values).

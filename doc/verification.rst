============
Verification
============

The block is checked at its ports against one transaction-level reference model. The
model and the top-level tests are written from the interface specification and the
register map, not from the RTL. Where the two disagree, the specification decides which
side is fixed.

Reference model
===============

The model is the Python package ``uk_model`` in ``dv/model`` and has no timing. From the
partition masks, labels, box faults and ``STAGEM_FORCE`` it derives the stage-m enables,
stage-0 bypasses and forced boxes, the primary and secondary links of every pair, the
pairs that are unreachable over the data or the acknowledgment path, and the criterion
for each pair of labels ("Interconnection Networks", Siegel, Hsu and Jeng, section 4.3).
For each ingress packet it gives the delivery set, the multicast members that get
unicast copies or that have no path (each reported with code 5), or the status code. It also holds the header encoding, the CRCs
(``zlib.crc32`` for packets), the register reset values and a scoreboard for
exactly-once, in-order delivery per pair.

Its pytest tests (``dv/model/test_*.py``) hold cases worked by hand from the reference at
N = 8, the DR-9 case and the CRC check value. They compare the criterion with an
exhaustive search over every pair of link and box labels at N = 8 and 16, which shares the
model's reading of the path formulas, so it checks the formula and not that reading.

Testbench
=========

The top-level testbench (``dv/tests/top``) runs cocotb on one Verilator build of
``uk_min`` at 64 ports, with assertions on and random initial values. ``uk_box``,
``uk_ni_tx`` and ``uk_ni_rx`` have no parameters and are compiled once each as
hierarchical blocks (``dv/verilator_hier.py``), with their checkers bound in their own
passes (``UK_HIER_PARENT`` skips the binds in the parent). The parent sees each block as
one function of its inputs, so ``UNOPTFLAT`` is waived for this build.

* One coroutine drives every ingress port and one watches every egress and status port.
  ``ApbMaster`` drives the APB4 port with a privileged ``PPROT``.
* Each packet gets its outcome from the model when its first beat is offered. A good
  egress packet must be the next one expected for its pair, with the right payload,
  ``tid`` and multicast bit, and status reports must match in code, destination and
  order. A packet with ``tuser[0]`` set is an error unless the model allows it (a packet
  aborted at its 17th beat, at its ``tdest`` or at any member of such a multicast).
* ``tuser`` is zero on beats that are not last and ``tid`` holds within a packet. Egress
  ``tvalid`` is low in reset, and ``tx_tile_tready_o`` and ``apb_pready_o`` are low in
  reset and in the first cycle after it.
* Every test ends with a drain check. A cycle watchdog fails a test whose accepted
  packets are undelivered at its cycle limit, and no test may run past 240,000 cycles.
* Random tests use fixed seeds. ``UK_TEST_SCALE`` scales the traffic, and CI runs at 1.0.

Faults are injected by forcing the fabric's link taps (Fabric, Fault injection), and the
product has no fault-injection switch. A test that forces a link's flit or response marks
that link in the fabric checker from the first forced cycle until the release. The checker
then leaves out the credit checks of that link alone until its credits are home, which
after a lost flit or credit takes the watchdog or a resync. Behind a bypassed stage-m or
stage-0 box the tap carries the injection or ejection link, so that link is the one left
out. Every other link stays checked, and a reset ends the exemption of every link that
is no longer forced. A drain also waits until every such link has its credits home, and
its cycle watchdog fails the test if one never does.

``make test`` calls ``dv/run_tests.py``, which builds once and runs the test modules side
by side on that build, beside the unit benches (``UK_BUILD_JOBS``, ``UK_TEST_JOBS``). A
test that crashes or leaves no result counts as failed. Tests named in
``dv/known_issues.txt`` run and are printed, but their failures are counted apart and do
not fail CI, except under ``--only``.

Tests
=====

Each test checks delivery against the model as above, and the outcome named here.

.. csv-table::
   :header: module, what it covers
   :widths: 24, 76

   ``test_traffic``, "Six random unicasts per port of 1 to 16 beats, with random ingress
   gaps and egress ``tready`` about 70%. Packets to the own port and its cube_0 neighbour.
   Multicasts with 1 to 6 free bits, and between unicasts to their members."
   ``test_partitions``, "Partitions of 32, 16, 8, 4, 2 and 2 ports with refusals (code 1)
   and ``STATUS_COUNT``. A region that cuts a partition (code 1). Split and merge under
   traffic with every head on all 448 links checked, timeout (code 2), abort by a label
   (code 3) and the DR-5 merge."
   ``test_faults``, "Software labels that meet the criterion, and two that fail it (code 2).
   A software stage-0 bypass. A worm dropped by a forced box and reported in
   ``FIREWALL_EVENT``. The corner cases of the requirements: a stage-0 fault, a fault that
   cuts a packet, a multicast branch and an acknowledgment path behind a fault, failing
   labels under traffic. A stage-m box label, and link labels on both links of a stage-m
   box, which refuse every pair of the box's two ports (code 2). Upsets that make no
   label, and a slow consumer."
   ``test_recovery``, "A stuck data bit on one link and on a whole stage-3 box under 60%
   uniform offered load. Every affected flow (every packet outstanding at the fault and the
   next one) must resume in order within 1,500 cycles. A reset in mid-recovery. A software
   label on the stage-m output link of a sending port whose stage-m box is bypassed, under
   the same load, with no link event on any port."
   ``test_isolation``, "One partition's fixed traffic run twice, with the others idle and
   with them saturated, reconfigured, firewalled and faulted. Its ingress and egress cycle
   stamps must be identical."
   ``test_review``, "CR-1 to CR-4, CR-6, DR-1, DR-2, DR-4 to DR-7, DR-9, DR-12 and DR-13
   (see Design review)."
   ``test_review_fixes``, "CR-7 to CR-12 (see Design review). A split after a worm's tail is
   lost, followed flit by flit on all 448 links. A merge that needs stage-m boxes while an
   earlier update waits. Nine stuck links, the ninth purged. Parity and lost credits on the
   port links. Stage-1 labels set and cleared six times under traffic. A split aborted by
   ``PART_CMD`` bit 30, with partition 0-15 cycle-identical. Stage-m labels cleared before
   they are published."
   ``test_protocol``, "The counterexamples of the protocol models (see Protocol models),
   written as the directed cases PC-1 to PC-8 in ``dv/tests/cases/protocol_cases.rst``."
   ``test_registers``, "Reset values, field masks, ``PSLVERR`` on unmapped addresses,
   read-only registers and unprivileged writes, strobes, shadow and active copies,
   ``irq_o``, write-one-to-clear and interrupt collisions. One wait state on every transfer
   seen on the bus, and a read sampling on the edge before it completes."
   ``test_reset``, "Reset with 16-beat worms in flight, in mid-command and in mid-recovery.
   Ports not ready in reset and in the first cycle after it, registers at reset values, and
   an APB access and an AXI beat in that first cycle that both complete."
   ``test_perf``, "Zero-load latency on eight pairs, stage m bypassed and enabled. The
   permutation j to j+1 mod 64 with 16-beat packets. Its excess is taken over the zero-load
   latency of every fourth pair, the smallest standing for the pairs not measured."
   ``test_release``, "The register header after reset, ``VERSION``, reset asserted between
   edges, the edges of partition commands, busy rules, label commits swept across a
   command, and the ejection-link events."
   ``test_end_to_end``, "Acknowledgments with a bad CRC-6, four outstanding packets per
   source, status reports of many ports and of one port meeting in a cycle, a code-4
   report followed by a late delivery, and one report for a multicast at the retry limit.
   The multicast token after a commit that cuts every pair of a port under mixed traffic,
   after a waiting head that a new stage-0 bypass leaves to copies, after 17-beat
   multicasts and after a reset."
   ``test_fault_events``, "Labels from error counts with the watchdog limit 0, injection
   misroute and overflow events with their clear rules, ``OVERFLOW_EVENT``,
   ``FAULT_STATUS`` bits 0 and 1, and a threshold of 0."
   ``test_partition_events``, "Software and label aborts against the timeout and the
   switch at exact edges, both aborts together, and the multicast token across a split
   and a merge."

Measurements
============

Latency counts from the cycle in which the first ingress beat is valid to the cycle in
which the first egress beat is valid. Throughput at each egress port is the rate of
packet starts after the first quarter of the packets, times 18 flits, and the worst port
counts. The measured figures are in the README.

.. csv-table::
   :header: figure, target, test (``make test``)

   "zero-load latency, stage m bypassed / enabled", 18 / 20 cycles, ``test_perf.test_zero_load_latency``
   "data-packet flits per egress link per cycle, j to j+1 mod 64", at least 0.90, ``test_perf.test_permutation_throughput``
   worst excess over zero-load latency in that run, at most 4 cycles, ``test_perf.test_permutation_throughput``
   egress beats of one partition that move when others are loaded, 0, ``test_isolation``
   "recovery after a link or a stage-3 box fault, 60% offered load", "1,500 cycles", ``test_recovery``

Coverage
========

``make coverage`` needs 90% of the lines and branches of ``rtl/`` and every cover point,
over every top-level test and unit bench. The test build is instrumented, and CI runs
``make coverage COVERAGE_REUSE=1`` on the data of its ``make test``. Instrumentation costs
about a third more build time and half again the simulation time, less than a second
build would. Missed points are listed in ``build/coverage/missed.txt``.

* Every instance of a module folds into one point per source position, and the report
  sums the points of all parameter sets. A point is reached when any instance ran it.
* ``dv/sva/uk_cov_start.sv`` clears the counts at the first clock edge in reset, so the
  settling of random initial values counts for nothing.
* Exclusions are rows of ``dv/coverage/exclusions.tsv`` with the file, the exact line text
  and the reason. A stale row or an excluded line that ran fails the target. Only code
  that cannot run is excluded (default arms of state cases, the function ``box_label``).

The cover points are ``cover property`` statements in bound modules
(``dv/sva/*_cov.sv``). A point missing from the database or never hit fails the target.

.. csv-table::
   :header: cover point, reached when
   :widths: 40, 60

   ``uk_min_cov.c_stage0_fault_delivery``, a packet ends at a port whose stage-0 box is bypassed
   ``uk_fabric_cov.c_fault_cuts_worm``, a link is declared dead while a data worm is open on it
   ``uk_ni_tx_cov.c_mcast_branch_behind_fault``, a launched tree leaves a member to a unicast copy while a label is published
   ``uk_min_cov.c_ack_across_fault``, an acknowledgment leaves on the secondary path while a label is published
   ``uk_min_cov.c_criterion_fail_refusal``, a packet is refused with code 2 while ``CRITERION_FAIL`` is not zero
   "``uk_min_cov.c_part_done``, ``c_part_error_region``, ``c_part_error_timeout``, ``c_part_error_abort``", "a partition command ends done, or with error code 1, 2 or 3"
   "``uk_min_cov.c_reset_in_traffic``, ``c_reset_in_command``, ``c_reset_in_recovery``, ``c_reset_packets_open``", "reset with ingress valid or packets outstanding, with a command busy, with a label published and packets outstanding, and with a packet open at a port"
   "``uk_min_cov.c_status_outside``, ``c_status_unreachable``, ``c_status_overlength``, ``c_status_retry_limit``", "a status report with code 1, 2, 3 and 4"
   ``uk_fault_mgr_cov.c_ninth_label``, a label arrives while the table holds eight (fault manager bench only)
   "``uk_box_cov.c_straight_data``, ``c_straight_ack``, ``c_exchange_data``, ``c_exchange_ack``, ``c_upper_bcast_data``, ``c_lower_bcast_data``", a box sends on a VC in each state (acknowledgments never broadcast)
   ``uk_min_cov.c_mcast_2_members`` to ``c_mcast_64_members``, "a multicast enters with 2, 4, 8, 16, 32 or 64 members"
   "``uk_min_cov.c_unicast_primary``, ``c_unicast_secondary``", a unicast head leaves its tx on the primary or the secondary path
   "``uk_min_cov.c_egress_backpressure``, ``c_ingress_gap``", "egress ``tready`` low on a valid beat, ingress ``tvalid`` low inside a packet"

Two cases are reached by construction and not counted: an access in the first cycle after
reset, and partitions of every size from 2 to 32 at once.

The split by unit counts the files named after each unit, and a line is a statement
block. The figures are from the ``make coverage`` of the two-core ``.ci/run`` of this
revision.

.. csv-table:: Coverage of ``rtl/`` by unit (``make coverage``)
   :header: unit, lines, branches

   ``uk_box``, 97.5% (79/81), 100.0% (94/94)
   ``uk_ni_tx``, 98.7% (154/156), 97.3% (290/298)
   ``uk_ni_rx``, 95.7% (45/47), 97.4% (76/78)
   ``uk_fabric``, 100.0% (47/47), 100.0% (60/60)
   ``uk_fault_mgr``, 97.4% (148/152), 95.6% (153/160)
   ``uk_part_ctl``, 100.0% (55/55), 98.0% (49/50)
   ``uk_csr``, 98.2% (163/166), 98.9% (89/90)
   "shared (``uk_fifo``, ``uk_rr_arb``, ``uk_ram_2p``, ``uk_reset_sync``, ``uk_pkg``, ``uk_min``)", 100.0% (17/17), 100.0% (32/32)
   block (target 90%), 98.2% (708/721), 97.8% (843/862)

Some missed points are lines that every test runs (loop bodies in ``uk_box`` and
``uk_ni_rx``, ``subcube_or`` in ``uk_fault_mgr``, ``is_read_only`` in ``uk_csr``), which
Verilator reports with a count of zero for reasons we did not find. They stay missed. The
rest are branches no test takes yet.

Not covered yet
===============

* Memory errors (code 6) at the top level (unit tests only).
* A misrouted head forced on a link, and a dead box found by the watchdog.
* The multicast token across a merge, ``STATUS_COUNT`` saturation, and two stages
  reporting firewall events in one cycle.
* Credit conservation on a link while a test forces it and until its credits are home
  again. The port counter of an injection link is hidden, so its check resumes at the
  first empty link and cannot see a count that the force left short.

Mutants
=======

``dv/mutants/mutants.tsv`` holds the deliberate test bugs, each with its line, old text,
new text and test. ``dv/mutants/draw.py`` drew the lines with ``shuf`` across the units
and took each fault from a fixed list of operators. The table was committed before any
run, and M08, M10 and M17 have left it because their lines are gone. ``make mutants``
applies each row to a copy of the tree under ``build/mutants`` and runs its test. A
mutant is killed when the test fails through its own checks, an assertion or the cycle
watchdog, never through a build error or a wall-clock time-out. A row that runs a whole
bench stops at the bench's first failing test, which already kills it, and the first row
of each bench builds before the bench's other rows so that they take its unchanged
objects from ccache. The results below are
from one ``make mutants`` run in ``.ci/run``, over 37 rows, 20 of them on control lines.

.. csv-table:: Deliberate test bugs and their results (``make mutants``)
   :header: unit, rows, test bench, killed, survived

   ``uk_box``, M01 to M07, ``unit:box``, 7, none
   ``uk_ni_tx``, "M09, M11 to M15", ``unit:ni_tx``, 5, "M14, waived"
   ``uk_ni_rx``, "M16, M18 to M20", ``smoke:ni_rx``, 4, none
   ``uk_fabric``, M21 to M25, ``smoke:fabric``, 5, none
   ``uk_csr``, M26 to M30, ``smoke:ctrl``, 5, none
   ``uk_fault_mgr``, M31 to M35, ``smoke:fault``, 4, "M31, waived"
   ``uk_part_ctl``, M36 to M40, ``smoke:part``, 5, none

The two survivors are waived as equivalent:

* M14 changes the reset value of a flop that is loaded every cycle and read only with a
  valid flag that resets to 0. It is waived by reading and was not proved with eqy.
* M31 clears a table entry that is already zero. A k-induction proof of that invariant
  with SymbiYosys on a copy of ``uk_fault_mgr_table`` at 8 and 64 ports shows it
  equivalent (eqy was not run).

Formal proofs
=============

``make formal`` runs SymbiYosys on one ``uk_box`` and on ``uk_fabric`` at 8 ports, with
the harnesses in ``dv/formal``. Each harness states its properties as expressions checked
every cycle, which is what ``read_slang`` accepts, and the same properties are concurrent
SVA in ``dv/sva/uk_box_inv_chk.sv``, ``dv/sva/uk_box_watch_chk.sv`` and
``dv/sva/uk_fabric_inv_chk.sv``, bound in every top-level test. Any task result other
than PASS, or a missing tool, fails the target.

Box harness
-----------

``uk_box_formal`` resets one box in the first cycle only. Stage and box number are free
constants, so one run covers every box of an 8-port fabric. Other inputs are free every
cycle, within these rules:

* Each input link has a credited sender that sends anything while the link is dead and
  follows the resync rule after it (Fabric, Dead links). A flit with bad framing parity is
  lost with its credit.
* Each output ends in a credited FIFO of the box's depth that pops at will. A dead
  output's receiver flushes one entry a cycle and returns no credit, and ``out_resync_i``
  follows the fabric's rule.
* ``forced_i`` changes only while the box is drained.

``uk_box_watch`` (``dv/sva``) follows a watched flit, any accepted flit for which the
free input ``pick_i`` is high. It infers pops from the occupancy and keeps a shadow queue
per input and VC with each entry's allowed outputs, a drop mark and a watch mark. An
output is exempt for the watched flit once a dead mark or resync has touched it since
its worm's head arrived.

* Credit conservation on each input and output link and VC, outside a dead mark and the
  resync after it.
* Accounting: every output flit except the box's own aborted tails is an entry popped in
  the cycle before, not marked for dropping, whose outputs include that one.
* Delivery: in the cycle after the watched flit leaves its FIFO, every allowed output
  that is not exempt carries it unchanged.
* Firewall: while ``forced_i`` is high, every flit on output k comes from input k.

Because the watched flit is any flit, accounting and delivery together give exactly-once
delivery in order per input and VC. Strengthening assertions that read the FIFO slots and
output state by hierarchical name make them inductive. They exist only in the proof.

Task ``contract`` proves ``uk_box_contract`` (``dv/formal``) on the same box with every
input free, except that ``forced_i`` changes only while the box is drained. The contract
covers FIFO counting, credit return and the empty bit per input and VC, the output
credit counter (a flit leaves only with a credit, the counter is zero in resync and full
after it), output worm state, framing, parity and reset values, and the source bit of a
head leaving a forced box. The same module is included in ``uk_box_inv_chk``, so it also
runs on all 224 boxes in every top-level test.

Task ``watch`` proves the contract's watched-head rule (``uk_box_watch_contract``) on the
same box with every input free. Two distinct header words are chosen once as free
constants. They carry the watched source and sequence value together with the tag, so
every copy of a watched head keeps its route. The rule keeps a mark queue per input and
VC, one cycle behind the FIFO like ``uk_box_watch``, with a mark for each watched head
the box accepts. It states:

* A watched head on an output is the entry that one input popped in the cycle before,
  on the same VC, marked with that header, while that input was live, and the output is
  in the route its tag selects from that input. The route is empty where the box's own
  link label shows the head as misrouted.
* A dead input drops one entry each cycle until its FIFO is empty.

Every mark leaves its queue once and in queue order, so a watched head leaves each box
once, in order, and only on its route, and no other flit becomes a watched head.
Strengthening assertions tie each mark to the FIFO slot it stands for, with the route
and drop bits the box stored. ``uk_box_watch_chk`` (``dv/sva``) states both rules as
concurrent SVA on every box in simulation. There each input's next head becomes a
watched header whenever the box is empty, because simulated headers are not unique.

Fabric harness
--------------

Task ``links`` proves the fabric with every ``uk_box`` replaced by ``uk_box_abstract``,
whose outputs are free in every cycle and bound only by ``uk_box_contract``. Task
``contract`` proves the same module on the concrete box, and the fabric harness holds
the partition masks, so every box of the fabric meets the contract's one input rule.
Every run of the concrete fabric is then a run of the abstract one, and what ``links``
proves holds for the concrete fabric with no depth bound. The multiplexers,
demultiplexers, switch sequencers, revival, drain and status logic stay concrete, and
dead marks, stage-m enables and faults, stage-0 bypasses and exchange flags are free in
every cycle. ``read_slang`` drops ``anyseq`` attributes, so the free outputs come from
the empty module ``uk_free``, which the script cuts to free inputs.

Task ``heads`` runs the abstract fabric of ``links`` with each box also bound by the
watched-head rule that task ``watch`` proves on the concrete box, so the rule is added
only where it is used. The harness chooses two distinct watched header words once and
holds every box's copy of them equal to its own. It assumes:

* Each watched header is unicast, an acknowledgment or a data header with a zero
  broadcast mask, because a multicast head is copied at a box and its copies go to
  different ports.
* Each is sent at most once, only as a head on the watched port and VC, and the first
  is sent before the second. Every other source sends any other heads.

It then checks that over every input queue, output flop and the injection link there
is at most one copy of each watched head, none before it is sent and none once it has
reached an egress port, so each reaches an egress port at most once.

Task ``pairorder`` adds the order of the pair. It also assumes that both headers share
the packet type, destination, source, broadcast mask and path bit, as the packets of one
pair on one path do. A live copy is one in an output flop that reaches a receiver, or in
a queue of a live input whose route is not empty. Each live copy has a rank that falls
along the links, from the injection link through the input queue and the output flop of
each stage. The first header must be strictly ahead of the second, or ahead of it in
the same queue, and no live copy of it may be left once the second has arrived.

The other fabric tasks run the concrete boxes.

``uk_fabric_formal`` connects each port to a sender that obeys its credits and to a
receiver FIFO that pops at will. Partition masks, stage-m enables, stage-m faults and
stage-0 bypasses are free at reset and held after it, and ports send nothing in the
first two cycles while the bypass state settles. Dead marks, exchange flags,
generations, watchdog limit and region are free every cycle. A watched pair is two
distinct data words sent once each, in order, on one port and VC.

* Credit conservation on every link from level m to the ejection links and on the
  injection links into stage-m boxes in the path, exempt around a dead mark and resync.
* A head leaving a forced stage-i box keeps bit i of its link equal to its source's.
* Each word of the watched pair reaches an egress port at most once, only a port that
  its header can reach inside its partition, and never after the second word.

Results
-------

.. csv-table:: Formal proofs (``make formal``)
   :header: property, unit, size, engine, depth, result, run time
   :widths: 30, 8, 12, 14, 12, 14, 10

   "credit conservation, both input links, per VC", ``uk_box``, "8 ports, every stage and box", abc pdr, unbounded, proved, "34 s (task ``credits``)"
   "credit conservation, both output links, per VC", ``uk_box``, "8 ports, every stage and box", abc pdr, unbounded, proved, in ``credits``
   FIFO occupancy moves by the push less 0 or 1, ``uk_box``, "8 ports, every stage and box", abc pdr, unbounded, proved, in ``credits``
   accounting of every output flit (exactly once), ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, "59 s (task ``delivery``)"
   "watched-flit delivery (exactly once, in order)", ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, in ``delivery``
   "firewall: a forced box sends input k only to output k", ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, in ``delivery``
   "strengthening: FIFO slots against shadow entries, pointers, occupancies", ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, in ``delivery``
   strengthening: watch marks and the watched slot's contents, ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, in ``delivery``
   strengthening: input worms and routes along each queue, ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, in ``delivery``
   strengthening: output ownership and the forced box's queues, ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, in ``delivery``
   reachability covers, ``uk_box``, 8 ports, smtbmc yices, 11 cycles, all reached by cycle 3, "9 s (task ``reach``)"
   "contract: input FIFO counting, credit return and empty bit, per input and VC", ``uk_box``, "8 ports, every stage and box, every input free but the firewall bit", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, "55 s (task ``contract``)"
   "contract: output credit counter, zero in resync and full after it", ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, in ``contract``
   "contract: output worm state, framing, parity and reset values", ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, in ``contract``
   "contract: a head leaving a forced box keeps its input's source bit", ``uk_box``, "8 ports, every stage and box", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, in ``contract``
   "contract: a watched head leaves only as an entry popped from a live input with that header, on its route, and a dead input drops one entry a cycle", ``uk_box``, "8 ports, every stage and box, every input free but the firewall bit, two free watched headers", "smtbmc yices, k-induction", "unbounded (k = 5)", proved, "33 s CPU (task ``watch``)"
   "credit conservation on every link and every injection link into an active stage-m box, per VC", "``uk_fabric``, boxes replaced by the contract", "8 ports, 16 boxes, dead marks, enables, faults, bypasses and exchange flags free every cycle, partitions held", "smtbmc yices, k-induction", "unbounded (k = 4)", proved, "47 s (task ``links``)"
   "a head leaving a forced box keeps its source bit (partition boundary)", "``uk_fabric``, boxes replaced by the contract", same, "smtbmc yices, k-induction", "unbounded (k = 4)", proved, in ``links``
   "reachability with switching: a checked flit behind a stage-m box that switched in, the same at level 0, a head leaving a forced box", "``uk_fabric``, boxes replaced by the contract", "8 ports, 16 boxes", smtbmc yices, 10 cycles, all reached by step 9, "58 s (task ``switch``)"
   "credit conservation on every link, per VC", ``uk_fabric``, "8 ports, 16 boxes", abc bmc3, 7 cycles from reset, no counterexample, "168 s (task ``bmc``)"
   a head leaving a forced box keeps its source bit, ``uk_fabric``, "8 ports, 16 boxes", abc bmc3, 7 cycles from reset, no counterexample, in ``bmc``
   "watched pair: at most once per port, only reachable ports, only inside the partition", ``uk_fabric``, "8 ports, 16 boxes", abc bmc3, 7 cycles from reset, no counterexample, in ``bmc``
   watched pair: order per egress port, ``uk_fabric``, "8 ports, 16 boxes", abc bmc3, 7 cycles from reset, "vacuous (the second word cannot reach a port by cycle 6)", in ``bmc``
   "watched pair, all four checks, with no dead mark", ``uk_fabric``, "8 ports, 16 boxes", abc bmc3, 8 cycles from reset, "no counterexample, order cover hit at cycle 7", "210 s (task ``order``)"
   reachability covers, ``uk_fabric``, "8 ports, 16 boxes", smtbmc yices, "8 cycles, no dead mark", all reached by cycle 7, "161 s (task ``reach``)"
   "credit conservation on every link, switch states, watched pair (once per port, reachable ports, partition, order), one source with stage m and stage 0 in the path", ``uk_fabric``, "8 ports, 16 boxes, port 0 sends at most three flits, one partition, every stage-m box enabled, no bypass, fault or dead mark", abc bmc3, 13 cycles from reset, no counterexample, "96 s (task ``path``)"
   "cover: a two-flit worm's tail through an enabled stage-m box and an in-path stage-0 box, every credit home", ``uk_fabric``, "same as ``path``", smtbmc boolector, 15 cycles, reached at cycle 14, "135 s (task ``pathreach``)"
   "cover: that tail's arrival at its egress port", ``uk_fabric``, "same as ``path``", smtbmc boolector, 15 cycles, reached at cycle 11, in ``pathreach``
   "watched heads: at most one copy of each over every queue, output flop and the injection link, none before it is sent, none after it arrives, so each reaches an egress port at most once", "``uk_fabric``, boxes replaced by the contract and its watched-head rule", "8 ports, 16 boxes, as ``links``, two unicast watched headers", "smtbmc yices, k-induction", "unbounded (k = 4)", "not finished (Deeper runs)", "see Deeper runs"

The whole target took 7 min 10 s under ``taskset -c 2,3`` on a machine with a load
average of 18 to 25, before ``path`` and ``pathreach`` (231 s more on one core at a load
of 23) were added. The target was not timed again after ``watch`` was added. On a
machine with a load average of 40 to 50, ``watch`` took 33 s of CPU time, ``links`` 19 s
and the box's ``reach`` 4 s, measured with ``/usr/bin/time`` around ``sby``. The box's ``delivery`` task uses k = 5 so that a fault within four
cycles of reset shows as a counterexample rather than as a failed induction step.

Credit conservation and the partition boundary on the fabric are proved unbounded by
composition. The watched-head rule carries flit identity into the same abstract fabric
(task ``heads``), but that proof did not finish at this revision (Deeper runs), so the
watched pair's delivery and order across the fabric are not yet proved unbounded. They
rest on the bounded tasks, the box proofs, the box checkers on all 224 boxes in every
top-level test, and the tests.

Within 7 cycles (8 with no dead mark) a concrete packet reaches a port only through
bypassed stage-m and stage-0 boxes. Tasks ``path`` and ``pathreach`` constrain the
fabric to one source and fixed enables so that a two-flit worm crosses all four stages,
stage m and stage 0 in the path. The worm's tail first reaches its egress port at cycle
11, because ports send nothing in the first two cycles and every box adds two, and its
credits are all home at cycle 14. In CI the assertions of ``path`` reach 13 cycles.

Deeper runs
-----------

``make formal-deep`` runs, outside CI and one after another on one core each, the
concrete tasks past those cycles and the watched-head tasks of the abstract fabric. A bound of 12 cycles checks the tail's arrival through an enabled
stage-m box and an in-path stage-0 box. In ``bmcdeep`` and ``orderdeep`` the enables and
bypasses are free at reset and held, so the solver may put both boxes in the path, and
the box takes its target in the first cycle after reset. A switch in mid-run passes
the hold, drain, switch and resync states before a port may send a head, which pushes
such a crossing well past 12 cycles, so that case is left to the compositional proof.

.. csv-table:: Runs outside CI (``make formal-deep``), abc bmc3 unless noted
   :header: task, configuration, depth, result, time

   ``pathdeep``, "as ``path``", 16 cycles, "counterexample at cycle 14 on the order check", "790 s of abc to the counterexample"
   ``pathsame``, "as ``path``, order checked only for two words whose worms share the stage-m path bit", 16 cycles, "not finished: no counterexample in cycles 0 to 12, stopped in cycle 13 after 22 min on a loaded machine", "276 s of abc to cycle 12"
   ``bmcdeep``, "as ``bmc``", 12 cycles, "not finished: no counterexample in cycles 0 to 6, stopped in cycle 7 after 27 min on a loaded machine", "5 s of abc to cycle 6"
   ``orderdeep``, "as ``order``", 12 cycles, not run in this revision, none
   ``heads``, "as ``links``, with the watched heads, smtbmc yices", unbounded (k = 4), "not finished: the base case was still in step 3 after 75 min on a loaded machine, and a trial at k = 3 passed its base case but its induction step was still in the solver after 50 min", "no figure"
   ``pairorder``, "as ``heads``, with the order of the pair", unbounded (k = 4), "induction step fails: the first run on a start state with the second header sent before the first, the run with that strengthening on a start state with the two copies in one queue pair on different VCs", "36 min wall on a loaded machine for the second run"

Both induction failures of ``pairorder`` start from states that, by our reading of the
harness's rules, no reset reaches, so we take them as missing strengthening rather than
a fault. This was reasoned, not proved. The next invariant it needs is that every
copy of a watched header stays on the watched VC.

The counterexample of ``pathdeep`` is a limit of the harness's order check, not a lost or
duplicated flit. Port 0 opens a worm A with path bit 0 and, before A's tail, sends a
single-flit packet B whose header is the first watched word, with path bit 1, then a
single-flit packet C, the second watched word, with path bit 0 and a broadcast mask that
forks at stage 0. The box closes A with an aborted tail. B is exchanged at stage m and C
goes straight, so they meet only at the stage-0 box of port 0, on different inputs, and
C, a broadcast head, leaves first. The fabric alone does not keep the order of two
packets on different paths, as this trace shows. The ports' order per pair is kept end
to end by the order check per source in ``uk_ni_rx`` and by retransmission, and task
``pathsame`` restricts the harness's check to one path.

In simulation each checker covers the antecedent of each of its implications. The counts
below are summed over every instance, from passing runs of the coverage build.

.. csv-table:: Checker covers in simulation (cycles hit)
   :header: cover, ``test_unicast_random_backpressure``, ``test_mixed_partitions``, box bench

   ``c_accounted``: plain flit on a box output, "26,940", "47,693", "36,290"
   ``c_watched_delivered``: watched flit due and seen, "5,561", "8,765", "3,724"
   ``c_firewall_checked``: plain flit out of a forced box, 0 (no partition), "4,887", "5,656"
   ``c_link_checked``: flit on a live link under the conservation check, "22,450", "29,055", (no fabric)
   ``c_forced_head``: head leaving a forced box, 0 (no partition), "2,226", (no fabric)

Limits of the harnesses
-----------------------

* Progress is not proved. A flit that never leaves its FIFO breaks no property.
* The box harness never corrupts an output link, so the watchdog's credit reload is not
  taken.
* Exempt outputs are coarser than the purge rules, and output flits equal to an aborted
  tail are left out of the accounting, a real poisoned tail with zero data among them.
* The fabric harness holds the partition masks after reset. In tasks ``links`` and
  ``switch`` the stage-m enables, faults, bypasses and dead marks switch freely, in the
  concrete tasks they are held, and the ports send good framing.
* The watched-head rule follows heads only. Payload words across the fabric are
  checked by the bounded tasks alone, and the watched heads of ``heads`` and
  ``pairorder`` are unicast.
* In simulation ``uk_box_watch_chk`` picks its watched headers only while the box is
  empty. Its cover counts were not measured.
* The fabric checker in simulation checks conservation only between two boxes and skips
  a link after a parity, overflow or watchdog event, or from a test's force on it, until
  its credits are home. The watched pair and the watched heads of ``heads`` have no
  simulation form, because simulated data words and headers are not unique.

.. csv-table:: Deliberate test bugs in copies of the RTL against ``make formal`` tasks
   :header: test bug, task, result

   "route swap of a stage-m head in ``uk_box_in``", ``delivery``, "fails at step 2 (shadow
   route against the FIFO slot)"
   "firewall drop skipped at stage m in ``uk_box_in``", ``delivery``, "fails at step 2
   (forced box's queued head goes straight)"
   "flit sent without its pop in ``uk_box``", ``delivery``, "fails at step 4 (accounting)"
   "poison bit dropped from forwarded flits in ``uk_box``", ``delivery``, "fails at step 3
   (watched-flit delivery)"
   "no owner release on a dead input in ``uk_box``", ``delivery``, "undecided (induction
   step fails, no counterexample within 5 cycles)"
   "data FIFO that refuses its 4th entry", ``credits``, "fails at cycle 6 (earlier run)"
   "one credit too many on a watchdog reload in the sending cycle", ``credits``, "passes,
   because output links are never corrupted (earlier run)"
   "route swap of a stage-m head in ``uk_box_in``", ``watch``, "fails at step 2 (stored
   route against the tag, run before the flush rule was added)"
   "forwarded data taken from the other input in ``uk_box``", ``watch``, "fails at step 3
   (watched-head rule, run before the flush rule was added)"

We did not find out whether the owner-release test bug can lose or misroute a flit, or
only breaks a strengthening assertion.

CI cost
=======

``.ci/run`` starts ``make lint``, ``make elab``, ``make formal`` and ``make mutants`` at
``nice -n 10`` and runs ``make test`` and ``make coverage`` in the foreground. The
top-level build and the top-level tests are the longest chain of the run, so they get the
cores first, and the background targets take what the chain leaves idle. Mutants do not
wait for the top level. The runners take their job counts from the cores the process may
use (``os.sched_getaffinity``, which ``taskset`` limits):

* the top-level build runs one make job per core, and the test modules one simulator per
  core, in order of file size;
* the unit benches run on half the cores, with two compiler threads each;
* the mutant rows run on two workers or half the cores, whichever is more. The first row
  of each bench builds alone, and the others take its unchanged objects from ccache;
* the proofs run in two lanes.

The runners print the CPU time (user and system) of every build, test module, unit bench,
mutant row and proof, because the CI machines are shared and wall time says little. On
two free cores a run takes about its total CPU time over two, plus the serial stretches.
The sources are named relative to the build folder, so a mutant's copy of the tree
compiles to the same objects as the original except where its line changed.

Nearly all of a top-level test's time is spent in the simulator. In
``test_perf.test_zero_load_latency`` (1,351 cycles, about 25 s), cProfile counts 1.2 s in
Python (``COCOTB_ENABLE_PROFILING=1``) and ``perf record`` puts 96% of the samples in the
simulator, most of them in the input evaluation of the hierarchical blocks (``uk_ni_tx``
24%, ``uk_box`` 16%). Each block is evaluated on both clock edges and at every change of
its inputs. The blocks are compiled at ``-O2`` and the parent at ``-O1``.

.. csv-table:: CPU seconds of the CI steps
   :header: step, CPU (s), measured with

   "top-level build with coverage, C++ of the parent (117 files at ``-O1``, 49 at ``-O0``, runtime and headers)", "870 (655, 159, 56)", compiler calls under ``/usr/bin/time`` (``OBJCACHE``)
   "top-level build, C++ of the blocks at ``-O1`` (``uk_box``, ``uk_ni_tx``, ``uk_ni_rx``)", "63 (23, 33, 6)", same
   "top-level build, C++ of the blocks at ``-O2``", "64 (25, 32, 6)", same
   "top-level build, verilation and link", about 110, "``/usr/bin/time -v`` on ``run_tests.py --coverage --only test_perf.test_zero_load_latency``, less the above"
   "``test_perf.test_zero_load_latency``, blocks at ``-O1`` / ``-O2`` (mean of 4 and 5 runs)", 26.7 / 25.1, ``/usr/bin/time`` on ``run_tests.py --coverage --no-build --only ...``
   "``test_fault_events``, 7 tests, 5,974 cycles, blocks at ``-O2``", about 96, "``/proc`` of the simulator, read every 5 s"
   "unit bench ``box``, build and tests", 73 + 25, ``run_units.py --coverage --jobs 1``
   "unit bench ``ni_tx``", 67 + 8, same
   "unit bench ``box_smoke`` (four runs)", 53 + 4, same
   "unit bench ``ni_tx_smoke``", 52 + 6, same
   "unit bench ``fabric_smoke``", 591 + 336, same
   reference model tests (``pytest dv/model``), 9, ``/usr/bin/time``
   ``make lint``, 39, ``/usr/bin/time``
   ``make elab`` (8 ports), 26, ``/usr/bin/time``
   "mutant rows of ``uk_box`` (M01 first, then M02 to M07)", "78, then 15 to 40", "``mutants/run.py --unit box --unit part``, empty cache"
   "mutant rows of ``uk_part_ctl`` (M36 first, then M37 to M40)", "75, then 14 to 21", same

These figures come from one machine whose other cores carried other work (load average
25 to 42), which inflates CPU time by an unknown amount. A top-level test costs about 16 to
23 ms of CPU time per cycle. The CPU time of the other top-level test modules, of the
other unit benches and of each proof was not measured on this revision. ``make test``
and ``make formal`` print it.

============
Verification
============

The block is checked at its ports against one transaction-level reference model. The
model and the top-level tests are written from the interface specification and the
register map, and not from the RTL. Where the two disagree, the specification decides
which side is fixed.

Reference model
===============

The model is the Python package ``uk_model`` in ``dv/model``. It holds no timing. For a
given configuration it answers what every packet must do.

* Configuration: free-bit masks per port, the eight label slots, stage-m box faults,
  stage-0 box faults and ``STAGEM_FORCE``, and from them the stage-m enables, stage-0
  bypasses, forced boxes and the loss of cube_0.
* Routing: the primary link ``d[m-1..i] s[i-1..0]`` and secondary link
  ``d[m-1..i] s[i-1..1] ~s0`` at each stage, whether a path is clean and usable, the
  path a pair takes and the pairs that are unreachable over the data or the
  acknowledgment path.
* The criterion of "Interconnection Networks" (Siegel, Hsu and Jeng), section 4.3, for
  each pair of labels, with the bit layout of ``CRITERION_FAIL``.
* Multicast: the member set of a broadcast mask after the partition mask is applied, and
  the members that get unicast copies instead of the primary tree.
* The outcome of each ingress packet: its delivery set and multicast flag, or the status
  code it must be refused or aborted with.
* A scoreboard that takes egress packets and status reports and checks exactly-once,
  in-order delivery per pair.
* The header encoding, the packet CRC (``zlib.crc32``), the acknowledgment CRC-6, the
  register map with reset values, and the zero-load latency budget.

The model's own tests (``dv/model/test_*.py``, run with pytest) check it against cases
worked by hand: the reference's paths from 2 to 4 and from 6 to 3 at N = 8, its box label
``(2, X10)`` that moves 6 to 3 onto the secondary path, the stage-0 bypass case of DR-9,
and the CRC check value. The criterion formula is compared with an exhaustive search over
every pair of link and box labels at N = 8 and N = 16, which walks both paths of every
source and destination. Both sides rest on the same reading of the path formulas, so
this comparison checks the formula and not that reading.

Testbench
=========

The top-level testbench (``dv/tests/top``) runs cocotb on a Verilator build of ``uk_min``
at NumPorts = 64 with assertions on and random initial values. Everything is built once
and every test module runs against that build (``make test``, which calls
``dv/run_tests.py``).

The build compiles each repeated unit once. ``uk_box``, ``uk_ni_tx`` and ``uk_ni_rx`` are
Verilator hierarchical blocks (``hier_block`` in ``dv/tests/top/uk_min_tb.vlt``,
``--hierarchical``), so the 224 boxes and the 128 interfaces share three compiled models
and the parent holds the fabric wiring, the controllers and their checkers. Verilator
reuses a block only when its module has no parameters, which is why the port count is
the package constant ``uk_pkg::NumPorts`` (define ``UK_NUM_PORTS``) and the box takes its
stage on the tied input ``stage_i``. The parent's pass sees only the ports of a block, so
the checkers bound into the blocks are compiled in the blocks' own passes and the
parent's pass is given ``UK_HIER_PARENT`` to skip those binds (``dv/verilator_hier.py``).
The parent treats each block as one function of all its inputs, which Verilator reports
as combinational loops (``UNOPTFLAT``, waived for this build); the model settles them by
iterating.

* One coroutine drives all 64 ingress ports on each clock edge, and one watches all 64
  egress ports and status ports. Port arrays are driven and read as whole vectors.
  Packets are ``AxiStreamFrame`` objects.
* The APB4 port is driven by ``ApbMaster`` from cocotbext-apb, with its signal names
  mapped onto the ``_i`` and ``_o`` port names. Writes use a privileged ``PPROT``.
* Every packet gets an outcome from the model when its first beat is offered. The
  scoreboard checks that each good egress packet is the next one expected for its pair,
  with the right payload, ``tid`` and multicast bit, that no copy arrives twice or
  outside its delivery set, and that each status report has the expected code and
  destination in order.
* An egress packet flagged with ``tuser[0]`` is discarded, as a consumer would. It is an
  error unless the model allows it (a packet aborted at its 17th beat).
* The testbench also checks that ``tuser`` is zero on beats that are not last, that
  ``tid`` holds within a packet, that egress ``tvalid`` stays low in reset, and that
  ``tx_tile_tready_o`` and ``apb_pready_o`` stay low in reset and in the first cycle
  after it.
* Every test ends with a drain check. A cycle watchdog fails the test when accepted
  packets are still undelivered after the test's cycle limit, and every test also has a
  simulated-time limit of 240,000 cycles.
* Random tests use fixed seeds. ``UK_TEST_SCALE`` scales the traffic volume, and CI
  runs at 1.0.

Faults are injected from outside the design by forcing the fabric's link signals
(``u_fabric.g_tap[level].g_link[link].tap_flit`` and ``.tap_rsp``, level i holding the
stage-i output links). The Verilator control file ``dv/tests/top/uk_min_tb.vlt`` makes
them public and forceable and makes the top's ports public, so the build needs no global
``--public-flat-rw``. The product has no
fault-injection switch. While a test injects a worm, it clears the fabric checker's
``credit_check_enable``, because the injected flits break credit conservation on purpose.

Running
=======

``dv/run_tests.py`` builds with ``--assert``, random initial values and ``-O1`` on every
core (``UK_BUILD_JOBS`` limits it on a shared machine), then runs the test modules side by
side on that one build, one simulator process per module (``UK_TEST_JOBS``), each with its
log in ``build/top/<module>/sim.log``. The unit testbenches build and run beside the
top-level build. Where ccache is installed, the Makefile passes Verilator's C++ through
it, which mostly helps the mutant copies. It prints one line per test and closes with
``N passed, N failed``. Tests named in ``dv/known_issues.txt`` still run
and their results are printed, but their failures are counted on a line of their own and
not in the closing line, so they do not fail CI. A known issue that passes is reported
so that it can leave the list. With ``--only``, every failure of the chosen tests counts,
known or not. A test that crashes or leaves no result counts as failed.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it covers
   * - ``test_traffic.test_unicast_random_backpressure``
     - Six random unicast packets per port to random destinations, 1 to 16 beats, with
       random ingress gaps between and inside packets and random egress ``tready``
       (about 70%).
   * - ``test_traffic.test_self_addressed``
     - Packets from every port to itself and to its cube_0 neighbour.
   * - ``test_traffic.test_multicast_every_size``
     - Multicasts with 1 to 6 free bits in random positions, and a multicast between
       unicasts from one source to its members.
   * - ``test_partitions.test_mixed_partitions``
     - Partitions of 32, 16, 8, 4, 2 and 2 ports through ``PART_MASK`` and ``PART_CMD``.
       Random destinations are refused with code 1 outside the partition, broadcasts stay
       inside it, and ``STATUS_COUNT`` matches the refusals and clears on read.
   * - ``test_partitions.test_partition_command_error``
     - A region that cuts a current partition is refused with error code 1, and the
       active masks stay as they were.
   * - ``test_faults.test_labels_secondary_paths``
     - Four software labels that meet the criterion (``SW_LABEL``, ``FAULT_COMMIT``).
       Published labels, enables and ``CRITERION_FAIL`` are compared with the model,
       and traffic on pairs whose primary path is labelled arrives exactly once.
   * - ``test_faults.test_stage0_bypass``
     - Stage-0 box 2 bypassed through ``STAGE0_BOX_FAULT``. Stage m takes over bit 0
       and every source reaches ports 4 and 5.
   * - ``test_faults.test_criterion_fail_refusals``
     - Two labels that fail the criterion. ``CRITERION_FAIL`` has the pair's bit, every
       affected pair is refused with code 2 and the other pairs are delivered.
   * - ``test_faults.test_firewall_drop``
     - A worm from port 3 to port 35 is forced onto the stage-m output link 3 with the
       fabric split on bit 5. The forced stage-5 box drops it, ``FIREWALL_EVENT``
       reports stage 5, box 3, input 0 and clears on read, and nothing is delivered.
   * - ``test_review.test_dr6_multicast_trees_fork_and_meet``
     - Sources 1 and 3 multicast to {0, 32}. The trees fork at stage 5 and meet in two
       stage-1 boxes. Both complete.
   * - ``test_review.test_dr7_broadcast_heads_compete``
     - Eight sources broadcast to all 64 ports at once, beside unicast traffic.
   * - ``test_review.test_dr9_bypassed_stage0_multicast``
     - Stage-0 box 2 bypassed, port 0 multicasts to {5, 7}. Each member gets one copy,
       and no head for another port appears on stage-1 output link 4.
   * - ``test_review.test_dr13_overlength_packet``
     - A 17-beat packet is reported with code 3 and never delivered good, and the next
       packet to the same destination is delivered.
   * - ``test_reset.test_reset_mid_traffic``
     - Reset with 16-beat worms in flight everywhere. Ports stay not ready in reset and
       in the first cycle after it, registers return to reset values, and the traffic
       offered from the first cycle after reset arrives intact with nothing from
       before the reset.
   * - ``test_reset.test_access_first_cycle_after_reset``
     - An APB read whose setup phase is the first cycle after reset, and a packet
       offered in that cycle. Both complete.
   * - ``test_registers.test_register_reset_values``
     - Every readable register that the map gives a reset value.
   * - ``test_registers.test_register_access_rules``
     - Field masks of the read-write registers, ``PSLVERR`` on unmapped addresses, on
       writes to read-only registers and on an unprivileged write.
   * - ``test_registers.test_status_interrupt``
     - The ingress status interrupt, ``irq_o``, write-one-to-clear and ``STATUS_COUNT``.
   * - ``test_perf.test_zero_load_latency``
     - Isolated packets on eight pairs, with stage m bypassed and then enabled by
       ``STAGEM_FORCE``. Fails above 18 and 20 cycles.
   * - ``test_perf.test_permutation_throughput``
     - The permutation j to j+1 mod 64 with 16-beat packets. Fails below 0.90
       data-packet flits per egress link per cycle on any link, or when a packet is more
       than 4 cycles over the zero-load latency of its pair. The payload-only figure is
       printed beside it. The zero-load latency is measured on every fourth pair, and the
       smallest figure stands for the pairs not measured.

Fault, recovery and partition tests
-----------------------------------

The modules below were added with the fault-tolerance and partition work. Each test
checks delivery against the model (exactly once and in order per pair, or a status
report where the model allows one) and the specific outcome named here. Faults are
forced on the links by ``dv/tests/top/faults.py``, partition helpers and the link
monitor are in ``dv/tests/top/partitions.py``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - what it covers
   * - ``test_faults``
     - The corner cases of the requirements: a stage-0 box fault labelled by the block
       with stage m taking over bit 0, a fault that cuts a packet in flight, a multicast
       branch behind a fault, an acknowledgment path across the fault, two labels that
       fail the criterion under traffic. Isolated upsets on data, framing and credit
       wires that make no label and keep the link at full rate, and a slow consumer that
       fires no watchdog.
   * - ``test_recovery``
     - A stuck data bit on one link and on a whole stage-3 box under 60% uniform offered
       load. Every affected flow must resume (every packet outstanding at the fault and
       the next one delivered in order) within 1,500 cycles. The accepted load is printed
       beside it. A reset in mid-recovery.
   * - ``test_review``
     - CR-1 to CR-4 and CR-6, DR-1, DR-2, DR-4, DR-5, DR-6, DR-7, DR-9, DR-12 and DR-13.
   * - ``test_review_fixes``
     - CR-7 to CR-12. A split right after a worm's tail is lost on an injection link, with
       every flit on all 448 links followed worm by worm: no flit of a worm across the new
       boundary and no flit of an older worm in the region after the switch. A merge whose
       new partition needs stage-m boxes, first while the fault manager still waits on an
       earlier update, then a split and a second merge, with no refusal. Nine stuck links
       under 60% load, the ninth purged (found from ``LABEL``), with the model routing
       around it and the 32 pairs it cuts with the criterion refused or dropped. Parity on
       an injection link and lost credits on an ejection link, read as the exact
       ``LINK_EVENT`` bit, ``PORT_FAULT`` at ``FAULT_THRESHOLD`` and interrupt bits 6 and 8.
       Eight stage-1 labels set and cleared six times under light traffic on the exchange
       paths of all 32 even sources, with a threshold of one: no head with the path bit set on its own source's
       level-m link, no label, no port link event and no error copy while the labels are
       cleared. A split behind a held consumer with ``PART_TIMEOUT`` 0, aborted by
       ``PART_CMD`` bit 30: code 3, the old masks, and the egress of partition 0-15
       cycle-identical to a run without it. Last, six stage-m labels on saturated sources
       set while stage m is bypassed and cleared before they are published.
   * - ``test_protocol``
     - The protocol cases PC-1 to PC-8 of ``dv/tests/cases/protocol_cases.rst``.
   * - ``test_partitions``
     - Split and merge under traffic with a link monitor that checks every head on all
       448 links against the partition map, region rules, timeout (code 2), abort by a
       label (code 3) and the DR-5 merge.
   * - ``test_isolation``
     - One partition's fixed traffic run twice, once with the others idle and once with
       them saturated, reconfigured, dropped by firewalls and faulted. Its egress and
       ingress cycle stamps must be identical.
   * - ``test_registers``, ``test_reset``
     - Reset values and access rules of every register, strobes, shadow and active
       copies, interrupt collisions, and reset in mid-traffic, mid-command and
       mid-recovery with an APB access and an AXI beat in the first cycle after it.

Measurements
============

Latency counts from the cycle in which the first ingress beat is valid to the cycle in
which the first egress beat is valid. The throughput figure takes, at each egress port,
the rate of packet starts after the first quarter of the packets and multiplies it by 18
flits. The worst port is compared with the target. The targets are the requirements'
figures.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - plan budget
     - measured (``make test``)
   * - zero-load latency, stage m bypassed
     - 18 cycles
     - 16 cycles
     - 18 cycles on 8 pairs
   * - zero-load latency, stage m enabled
     - 20 cycles
     - 18 cycles
     - 20 cycles on 8 pairs
   * - data-packet flits per egress link per cycle, j to j+1
     - 0.90
     - 0.947
     - 0.947 worst link (payload only 0.842)
   * - worst excess over zero-load latency in that run
     - 4 cycles
     -
     - 3 cycles
   * - egress beats of one partition that move when the others are loaded
       (``test_isolation``)
     - 0
     -
     - 0 of 1,667
   * - recovery after a link fault, 60% offered load (``test_recovery``)
     - 1,500 cycles
     -
     - 408 cycles (5 flows)
   * - recovery after a stage-3 box fault, 60% offered load (``test_recovery``)
     - 1,500 cycles
     -
     - 563 cycles (11 flows)

The registered egress of the receiver added one cycle to both latencies, which now sit on
their targets.

Coverage
========

``make coverage`` measures line and branch coverage of ``rtl/`` with Verilator
(``--coverage-line``) and counts the cover points of the test plan
(``--coverage-user``). The data come from every top-level test at NumPorts = 64 and from
every unit bench. The targets are the requirements' figures: 90% of the lines and 90% of
the branches of the block, and every cover point reached.

The model that ``make test`` builds is already instrumented, so one build serves both
targets, and CI runs ``make coverage COVERAGE_REUSE=1`` to merge and check the data of
the ``make test`` it has just run. ``make coverage`` alone runs the whole suite with
coverage first. ``dv/coverage/report.py`` merges the data, prints the figures per file
and per unit, lists every point never reached in ``build/coverage/missed.txt`` and closes
with ``N passed, N failed`` (two targets and one line per cover point).

Cost of instrumentation
-----------------------

We measured both builds and a few test modules on each, on the shared 8-core machine
under a load of 13 to 17, so CPU time is the figure to compare. Each build ran with two
jobs and includes one short test.

.. list-table::
   :header-rows: 1

   * - measured with
     - without coverage
     - with coverage
   * - ``dv/run_tests.py --only test_perf.test_zero_load_latency`` (build)
     - 652 s CPU (1,020 s wall)
     - 867 s CPU (645 s wall)
   * - ``test_perf``, ``test_traffic`` and ``test_reset``, three at once, ``--no-build``
     - 52.8 s CPU
     - 80.8 s CPU
   * - every top-level test, three at once, ``--coverage --no-build``
     -
     - 625 s CPU (342 s wall)

Instrumentation costs about a third more build time and half again the simulation time.
A second, uninstrumented build beside it would cost a whole build and a second run of
the suite, so ``make test`` uses the instrumented build.

Merging
-------

Each simulator process writes one database (``coverage.dat`` in its test folder).
Verilator folds the counts of every instance of a module into one point per source
position, so the 224 boxes and the 64 pairs of network interfaces give one set of points
each, and a hierarchical block, compiled once, folds the same way. Per-instance data is
not kept. A parameterized module comes out once per parameter set
(``uk_fault_mgr_count`` at two widths), so the report merges the files with
``verilator_coverage --write`` and then sums the points by file, line, column and kind.
A line or branch counts as reached when any instance under any parameter set ran it.

Random initial values run every block once before the first reset, and those counts
would stand for branches that no test reaches. ``dv/sva/uk_cov_start.sv`` is bound into
the top and into each unit and clears the counts of the whole model at the first clock
edge seen in reset (only in coverage builds, define ``UK_COVERAGE``).

Exclusions
----------

Every exclusion is a row of ``dv/coverage/exclusions.tsv``: the file, the exact text of
the excluded line (with the lines after it where that text is not unique) and the reason.
Rows name text and not line numbers, so they stay on their lines while the RTL is
edited. A row whose text is gone or found twice fails ``make coverage``, and so does an
excluded line that ran. Only code that cannot run is excluded. The file holds seven
rows: the default arms of five state cases, whose registers are reset and loaded only
with named states, and the constant function ``box_label`` of ``uk_fabric``, which runs
during elaboration only.

Cover points
------------

The cover points are ``cover property`` statements in bound modules of their own
(``dv/sva/*_cov.sv``, listed in ``dv/sva/sva.f``), so they are counted by Verilator and
read from the merged database. A cover point that is missing from the database or has
no hit fails ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - cover point
     - reached when
   * - ``uk_min_cov.c_stage0_fault_delivery``
     - a packet ends at a port whose stage-0 box is bypassed
   * - ``uk_fabric_cov.c_fault_cuts_worm``
     - a link is declared dead while a data worm is open on it
   * - ``uk_ni_tx_cov.c_mcast_branch_behind_fault``
     - a launched multicast tree leaves a member to a unicast copy on its own path
       while a label is published
   * - ``uk_min_cov.c_ack_across_fault``
     - an acknowledgment leaves on the secondary path while a label is published
   * - ``uk_min_cov.c_criterion_fail_refusal``
     - a packet is refused with code 2 while ``CRITERION_FAIL`` is not zero
   * - ``uk_min_cov.c_part_done``, ``c_part_error_region``, ``c_part_error_timeout``,
       ``c_part_error_abort``
     - a partition command ends done, or with error code 1, 2 or 3
   * - ``uk_min_cov.c_reset_in_traffic``, ``c_reset_in_command``,
       ``c_reset_in_recovery``, ``c_reset_packets_open``
     - reset is asserted with ingress valid or packets outstanding, with a partition
       command busy, with a label published and packets outstanding, and with a packet
       open at an ingress or egress port
   * - ``uk_min_cov.c_status_outside``, ``c_status_unreachable``,
       ``c_status_overlength``, ``c_status_retry_limit``
     - a status report with code 1, 2, 3 and 4
   * - ``uk_fault_mgr_cov.c_ninth_label``
     - a label arrives while the table holds eight
   * - ``uk_box_cov.c_straight_data``, ``c_straight_ack``, ``c_exchange_data``,
       ``c_exchange_ack``, ``c_upper_bcast_data``, ``c_lower_bcast_data``
     - a box sends on a VC in the straight, exchange, upper broadcast or lower broadcast
       state
   * - ``uk_min_cov.c_mcast_2_members`` to ``c_mcast_64_members``
     - a multicast enters with a member set of 2, 4, 8, 16, 32 or 64 ports
   * - ``uk_min_cov.c_unicast_primary``, ``c_unicast_secondary``
     - a unicast head leaves its tx on the primary or the secondary path
   * - ``uk_min_cov.c_egress_backpressure``, ``c_ingress_gap``
     - egress ``tready`` low on a valid beat, and ingress ``tvalid`` low inside a packet

Acknowledgments are single-flit unicasts and never take a broadcast state, so the
acknowledgment VC has no broadcast cover point. Two cases are reached by construction and
not counted: an access in the first cycle after reset, and partitions of every size from
2 to 32 at once.

Results
-------

Measured with ``dv/run_tests.py --coverage`` (every top-level test, three at once) and
``dv/unit/run_units.py --coverage`` (every unit bench), then ``dv/coverage/report.py``,
which is what ``make test`` and ``make coverage COVERAGE_REUSE=1`` run. Every top-level
test and every unit test passed in that run. A unit's figure counts the files named after
it (``uk_box*`` and so on); ``uk_fifo``, ``uk_rr_arb``, ``uk_ram_2p``, ``uk_reset_sync``,
``uk_pkg`` and ``uk_min`` are shared.

.. list-table:: Coverage of ``rtl/`` (``make coverage``)
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - ``uk_box``
     - 97.5% (79/81)
     - 100.0% (94/94)
   * - ``uk_ni_tx``
     - 98.6% (146/148)
     - 97.3% (284/292)
   * - ``uk_ni_rx``
     - 95.7% (45/47)
     - 97.4% (76/78)
   * - ``uk_fabric``
     - 95.6% (43/45)
     - 100.0% (56/56)
   * - ``uk_fault_mgr``
     - 96.9% (127/131)
     - 94.6% (123/130)
   * - ``uk_part_ctl``
     - 100.0% (59/59)
     - 98.0% (49/50)
   * - ``uk_csr``
     - 98.2% (161/164)
     - 98.9% (89/90)
   * - shared
     - 100.0% (16/16)
     - 100.0% (30/30)
   * - block (target 90%)
     - 97.8% (676/691)
     - 97.7% (801/820)

All 34 cover points were reached. The ninth label is reached only in the fault manager's
bench (``fault_smoke``), and the others at the top level. Verilator counts a line as a
statement block, so the line figures count blocks.

Of the 34 points never reached, some are lines that every test runs: the loop bodies at
``uk_box.sv`` lines 279 and 281, ``uk_ni_rx.sv`` line 445, the function ``subcube_or`` of
``uk_fault_mgr`` and the case arms of the function ``is_read_only`` of ``uk_csr``.
Verilator reports them with a count of zero. We did not find out why, and they stay
counted as missed. The rest are branches no test takes yet, among them a switch of
``uk_fabric_switch`` that returns to its old path while it holds a VC, the criterion's
box-label arms at lines 88 and 91, and several ``else`` arms of ``uk_ni_tx_send``. The
full list is written to ``build/coverage/missed.txt``.

Not covered yet
===============

* Memory errors (code 6) at the top level (unit tests only).
* A misrouted head forced on a link, and a dead box found by the watchdog in the
  recovery test.
* The multicast token across a merge, ``STATUS_COUNT`` saturation and two stages
  reporting firewall events in one cycle.
* Credit conservation while a test forces links: the fabric checker's check is held off
  for those tests.

Mutants
=======

``dv/mutants/mutants.tsv`` lists 37 deliberate test bugs. They are one-line faults on
lines drawn with ``shuf`` across the units by ``dv/mutants/draw.py``, each fault taken
from a fixed list of operators, about half on control lines. The table was committed
before any run. ``make mutants`` (``dv/mutants/run.py``) applies each to a copy of the
tree under ``build/mutants`` and runs the test named in its row. A mutant is killed when
that test fails, through its own checks, an assertion or the cycle watchdog. A build
error or a wall-clock time-out is no kill. A row may name one test of its bench after a
second colon (``smoke:fault:test_box_inference``). Then only that test runs, through
``COCOTB_TEST_FILTER``, and its own verdict decides. We name the test that killed the
row in a full run, which keeps the long benches out of the mutant time. The results of
the last run are in the table below.

The first run let five mutants live. M09 (the transmitter's oldest-slot choice) is now
killed by ``test_ni_tx.resend_order_reused_slots`` and ``retry_drop_resync_oldest``, and
M21, M23 and M25 (the fabric's switch sequence) by the three switching tests added to
``fabric_smoke``. M14 changes the reset value of a flop that is loaded every cycle and
read only with a valid flag that resets to 0. It is waived as equivalent by reading; it
was not proved with eqy. The table first held 30 rows. M10 (a transmitter copy-selection
line) and M17 (the receiver's combinational ``tuser`` line, now a flop) left it because
their lines are gone, and so did M08 (the transmitter's partition idle line) when that
line was rewritten. Rows whose lines only moved keep their text and test, and
``run.py`` finds a moved line by its text when it is unique. A line whose text appears
several times keeps its row only with its line number updated. M31 to M40 cover the
fault manager and the partition controller. M31 clears a table entry that is already
zero; it is waived as equivalent after a k-induction proof of that invariant with
SymbiYosys on a scratch copy of ``uk_fault_mgr_table`` at 8 and 64 ports (eqy was not
run). The results below come from one ``make mutants`` run inside ``.ci/run`` on the RTL
of this landing.

.. list-table:: Deliberate test bugs and their results (``make mutants``)
   :header-rows: 1
   :widths: 6 8 40 14 32

   * - id
     - unit
     - line and change
     - test
     - result
   * - M01
     - box
     - ``rtl/uk_box_out.sv:70``: ``assign credit_ok_o[vc] = (count_q != '0) && !resync_i;`` to ``assign credit_ok_o[vc] = (count_q == '0) && !resync_i;``
     - ``unit:box``
     - killed
   * - M02
     - box
     - ``rtl/uk_box_in.sv:351``: ``parity_error_q <= arrive && (frame_bad || (data_bad && accepted));`` to ``parity_error_q <= arrive || (frame_bad || (data_bad && accepted));``
     - ``unit:box``
     - killed
   * - M03
     - box
     - ``rtl/uk_box.sv:138``: ``(owner_q[out_side][vc] == 1'(in_side));`` to ``(owner_q[out_side][vc] != 1'(in_side));``
     - ``unit:box``
     - killed
   * - M04
     - box
     - ``rtl/uk_box_out.sv:35``: ``CreditWidth'((vc == VcData) ? DataFifoDepth : AckFifoDepth);`` to ``CreditWidth'((vc != VcData) ? DataFifoDepth : AckFifoDepth);``
     - ``unit:box``
     - killed
   * - M05
     - box
     - ``rtl/uk_box_in.sv:328``: ``mcast_count_q <= mcast_push ? mcast_count_q + 1'b1 : mcast_count_q - 1'b1;`` to ``mcast_count_q <= mcast_push ? mcast_count_q - 1'b1 : mcast_count_q - 1'b1;``
     - ``unit:box``
     - killed
   * - M06
     - box
     - ``rtl/uk_box_in.sv:346``: ``parity_error_q <= 1'b0;`` to ``parity_error_q <= 1'b1;``
     - ``unit:box``
     - killed
   * - M07
     - box
     - ``rtl/uk_box_in.sv:347``: ``misroute_q <= 1'b0;`` to ``misroute_q <= 1'b1;``
     - ``unit:box``
     - killed
   * - M09
     - ni_tx
     - ``rtl/uk_ni_tx_slots.sv:136``: ``if (j != i && members[j] && older[j][i]) begin`` to ``if (j == i && members[j] && older[j][i]) begin``
     - ``unit:ni_tx``
     - killed
   * - M11
     - ni_tx
     - ``rtl/uk_ni_tx_path.sv:72``: ``(((labels_i[label].link[LogPorts-1:0] ^ secondary_link) & care_mask) == '0);`` to ``(((labels_i[label].link[LogPorts-1:0] ^ secondary_link) & care_mask) != '0);``
     - ``unit:ni_tx``
     - killed
   * - M12
     - ni_tx
     - ``rtl/uk_ni_tx_slots.sv:417``: ``next_seq_q[dest_q[complete_slot_i][LogPorts-1:0]] <= seq_q[complete_slot_i] + 1'b1;`` to ``next_seq_q[dest_q[complete_slot_i][LogPorts-1:0]] <= seq_q[complete_slot_i] - 1'b1;``
     - ``unit:ni_tx``
     - killed
   * - M13
     - ni_tx
     - ``rtl/uk_ni_tx_send.sv:412``: ``crc_head_load = 1'b1;`` to ``crc_head_load = 1'b0;``
     - ``unit:ni_tx``
     - killed
   * - M14
     - ni_tx
     - ``rtl/uk_ni_tx_send.sv:238``: ``prep_copy_q <= 1'b0;`` to ``prep_copy_q <= 1'b1;``
     - ``unit:ni_tx``
     - survived, waived as equivalent (reason above)
   * - M15
     - ni_tx
     - ``rtl/uk_ni_tx_send.sv:176``: ``resend_header.retransmit = 1'b1;`` to ``resend_header.retransmit = 1'b0;``
     - ``unit:ni_tx``
     - killed
   * - M16
     - ni_rx
     - ``rtl/uk_ni_rx.sv:211``: ``assign head_mcast_duplicate = order_mcast_valid_q[head_source_index] &&`` to ``assign head_mcast_duplicate = order_mcast_valid_q[head_source_index] ||``
     - ``smoke:ni_rx``
     - killed
   * - M18
     - ni_rx
     - ``rtl/uk_ni_rx.sv:337``: ``if (!rst_ni) begin`` to ``if (rst_ni) begin``
     - ``smoke:ni_rx``
     - killed
   * - M19
     - ni_rx
     - ``rtl/uk_ni_rx.sv:313``: ``data_pop = 1'b1;`` to ``data_pop = 1'b0;``
     - ``smoke:ni_rx``
     - killed
   * - M20
     - ni_rx
     - ``rtl/uk_ni_rx.sv:279``: ``head_fire = 1'b1;`` to ``head_fire = 1'b0;``
     - ``smoke:ni_rx``
     - killed
   * - M21
     - fabric
     - ``rtl/uk_fabric.sv:352``: ``assign upstream_drained[side][vc] = !inject_worm_open_q[Port][vc] &&`` to ``assign upstream_drained[side][vc] = !inject_worm_open_q[Port][vc] ||``
     - ``smoke:fabric:switch_in_at_every_worm_phase``
     - killed
   * - M22
     - fabric
     - ``rtl/uk_fabric.sv:660``: ``assign stage_mcast[stage] = box_in_mcast_present[stage][label] && box_counted;`` to ``assign stage_mcast[stage] = box_in_mcast_present[stage][label] || box_counted;``
     - ``smoke:fabric:drain_and_multicast_presence``
     - killed
   * - M23
     - fabric
     - ``rtl/uk_fabric_switch.sv:89``: ``assign quiet        = quiet_now && quiet_q;`` to ``assign quiet        = quiet_now || quiet_q;``
     - ``smoke:fabric:dead_stagem_resync_release``
     - killed
   * - M24
     - fabric
     - ``rtl/uk_fabric_switch.sv:189``: ``connect_d = 1'b1;`` to ``connect_d = 1'b0;``
     - ``smoke:fabric:zero_load_latency``
     - killed
   * - M25
     - fabric
     - ``rtl/uk_fabric_switch.sv:133``: ``connect_d = 1'b0;`` to ``connect_d = 1'b1;``
     - ``smoke:fabric:switch_cycle_cuts_both_paths``
     - killed
   * - M26
     - ctrl
     - ``rtl/uk_csr.sv:167``: ``assign read_ok       = access && !access_write_q && !access_error;`` to ``assign read_ok       = access || !access_write_q && !access_error;``
     - ``smoke:ctrl:test_register_header``
     - killed
   * - M27
     - ctrl
     - ``rtl/uk_csr_decode.sv:70``: ``if ((word_addr & 12'hFE0) == AddrSwLabel) begin`` to ``if ((word_addr & 12'hFE0) != AddrSwLabel) begin``
     - ``smoke:ctrl:test_register_basics``
     - killed
   * - M28
     - ctrl
     - ``rtl/uk_csr.sv:148``: ``if (access_reg_q == REG_NONE) begin`` to ``if (access_reg_q != REG_NONE) begin``
     - ``smoke:ctrl:test_register_basics``
     - killed
   * - M29
     - ctrl
     - ``rtl/uk_csr.sv:156``: ``access_error = 1'b1;`` to ``access_error = 1'b0;``
     - ``smoke:ctrl:test_register_header``
     - killed
   * - M30
     - ctrl
     - ``rtl/uk_csr.sv:138``: ``assign write_bits = apb_pwdata_i & strobe_mask;`` to ``assign write_bits = apb_pwdata_i | strobe_mask;``
     - ``smoke:ctrl:test_register_basics``
     - killed
   * - M31
     - fault
     - ``rtl/uk_fault_mgr_table.sv:207``: ``if (request_queued && request_valid) begin`` to ``if (request_queued || request_valid) begin``
     - ``smoke:fault:test_box_inference``
     - survived, waived as equivalent (reason above)
   * - M32
     - fault
     - ``rtl/uk_fault_mgr_table.sv:124``: ``if (held.valid && auto_q[slot-1] && !held.box && (held.stage == StageWidth'(1)) &&`` to ``if (held.valid && auto_q[slot-1] && !held.box && (held.stage != StageWidth'(1)) &&``
     - ``smoke:fault:test_box_inference``
     - killed
   * - M33
     - fault
     - ``rtl/uk_fault_mgr.sv:89``: ``if (!rst_ni) begin`` to ``if (rst_ni) begin``
     - ``smoke:fault:test_threshold_and_leak``
     - killed
   * - M34
     - fault
     - ``rtl/uk_fault_mgr_table.sv:104``: ``free_found      = 1'b0;`` to ``free_found      = 1'b1;``
     - ``smoke:fault:test_ninth_label``
     - killed
   * - M35
     - fault
     - ``rtl/uk_fault_mgr_table.sv:112``: ``merge_out  = 1'b1;`` to ``merge_out  = 1'b0;``
     - ``smoke:fault:test_box_inference``
     - killed
   * - M36
     - part
     - ``rtl/uk_part_ctl_token.sv:104``: ``if (!rst_ni) begin`` to ``if (rst_ni) begin``
     - ``smoke:part:test_token``
     - killed
   * - M37
     - part
     - ``rtl/uk_part_ctl_token.sv:55``: ``if (!rst_ni) begin`` to ``if (rst_ni) begin``
     - ``smoke:part:test_token``
     - killed
   * - M38
     - part
     - ``rtl/uk_part_ctl.sv:190``: ``if (abort || timeout) begin`` to ``if (abort && timeout) begin``
     - ``smoke:part:test_timeout``
     - killed
   * - M39
     - part
     - ``rtl/uk_part_ctl_token.sv:61``: ``cooling_q[port]     <= 1'b1;`` to ``cooling_q[port]     <= 1'b0;``
     - ``smoke:part:test_token``
     - killed
   * - M40
     - part
     - ``rtl/uk_part_ctl.sv:112``: ``neighbour = port ^ (32'd1 << bit_index);`` to ``neighbour = port ^ ~(32'd1 << bit_index);``
     - ``smoke:part:test_token``
     - killed

Protocol models
===============

The end-to-end protocol is model-checked in Murphi (``make model``, outside CI). What
each model covers and leaves out, its size and its run time are in ``doc/protocol.rst``.
The counterexamples the models found are written as directed top-level cases PC-1 to
PC-8 in ``dv/tests/cases/protocol_cases.rst`` and run as ``test_protocol``. All of them
pass. PC-2 and PC-3 first failed on two questions the specification left open, which
``doc/interface.rst`` now settles: only a packet's own timer expiries count towards its
retry limit, and a multicast copy sent in the unicast space carries a mark so that it
leaves the egress as multicast.

Formal proofs
=============

``make formal`` runs SymbiYosys on one ``uk_box`` and on ``uk_fabric``, both at 8 ports
(``-DUK_NUM_PORTS=8``). The harnesses are in ``dv/formal`` and read the RTL through
``read_slang``. Yosys takes only immediate assertions there, so each harness states its
properties as plain expressions checked every cycle. The same properties are written as
concurrent SVA in two bound checkers, ``dv/sva/uk_box_inv_chk.sv`` and
``dv/sva/uk_fabric_inv_chk.sv``, which are listed in ``dv/sva/sva.f`` and so run in every
top-level test of ``make test``. Every task must end in PASS. A counterexample, an
undecided or unknown result, an error or a missing tool fails the target.

Box harness
-----------

``uk_box_formal`` drives one box with a reset in the first cycle and none after. Stage and
box number are free constants, so one run covers every box of an 8-port fabric (stages 0
to 3, stage 3 being stage m). Every other input is free in every cycle, constrained only
by these rules of the specification:

* Each input link has a sender that spends one credit per flit. While the link is dead
  the sender may put anything on it. From the cycle after the mark falls it is in resync
  and sends nothing until the box reports both FIFOs empty with the link idle for two
  cycles, and then it starts full (Fabric, Dead links). A flit whose framing parity fails
  is lost with its credit.
* Each output link ends in a credited FIFO of the box's depth that pops at will, with a
  free blocked bit. A dead output's receiver ignores the link, flushes one entry a cycle
  and returns no credit.
* ``out_resync_i`` is free, but it is high from the cycle after an output's dead mark
  falls until the receiver is quiet, and it falls only after two quiet cycles, as the
  fabric drives it.
* ``forced_i`` changes only while the box is drained (Interchange box, Partition
  firewall).
* Dead marks, holds, watchdog limit, generations, flit contents and framing are free.

The watched flit is tracked by ``uk_box_watch`` (``dv/sva``), which sees only the box's
ports. A pop is not visible at the ports, so it is worked out from the FIFO occupancy:
the pop of cycle t is the occupancy at t plus the push at t less the occupancy at t+1. A
shadow queue per input and VC runs one cycle behind the FIFO and holds, for every entry,
the outputs it may go to (from the header by the routing rules, and from the worm's head
for a body), a drop mark and a watch mark. The drop mark is set for a head that raised a
parity, misroute or firewall event and for a body of such a worm or with no open worm.
The watched flit is any accepted flit for which the free input ``pick_i`` is high. Its
outputs are exempt from delivery once a dead input, a dead output or a resync of that
output has been seen since its worm's head arrived.

* Credit conservation, each input link and VC: sender credits, FIFO entries, the credit
  on its way back and credits lost to framing errors add up to the depth, outside a dead
  mark and the resync after it.
* Credit conservation, each output link and VC: box credits, the flit in the output flop,
  receiver entries and the credit on its way back add up to the depth, outside a dead
  mark, the cycle after it, its resync and the cycle after the resync.
* The occupancy moves by the push less 0 or 1 each cycle.
* Accounting: every flit on an output, except the box's own aborted tails, is an entry
  popped in the cycle before, not marked for dropping, whose outputs include that one.
* Delivery: in the cycle after the watched flit leaves its FIFO, every output it may go
  to and that is not exempt carries it, with the same VC, head, tail, data and poison
  (poison set for a body with bad data parity).
* Firewall: while ``forced_i`` is high, every flit on output k is explained by a pop of
  input k.

Because the watched flit is any flit, accounting and delivery together give
exactly-once delivery and order per input and VC: a flit leaves in the cycle after its
own pop and in no other cycle, and the shadow queue pops in arrival order, so a flit that
left out of order, twice or never would fail one of the two.

The accounting, delivery and firewall properties are not inductive by themselves, because
an unreachable state can hold a shadow entry that disagrees with the FIFO slot it stands
for. The harness therefore adds strengthening assertions, proved together with the three
properties by k-induction (task ``delivery``). They read the FIFO slots and the output
state of the box by hierarchical name, so they exist only in the proof.

* FIFO slots: occupancies are at most the depth, the write pointer is the read pointer
  plus the occupancy, a pop was seen only from a nonempty FIFO, and every shadow entry
  (and the arrival waiting to be written) has the head bit, drop mark and, for a head,
  the route of its FIFO slot.
* Watch marks: while a flit is watched exactly one entry of its input and VC carries the
  mark, and no other entry does. That entry's slot holds the watched data, head, tail and
  poison bits.
* Input worms: the tracker's open and discard state of each input worm equals the box's.
  While a worm is open and not discarded, the last queued entry is not dropped, is no
  tail and has the worm's route. A body that is not dropped follows an entry of its own
  worm that is not dropped, is no tail and has the same route.
* Output ownership: an output VC owned by an input is always an open output worm, and a
  pending aborted tail has neither owner nor open worm. An output owned by an input is in
  the route of the body at the front of that input's queue (or of the open worm when the
  queue is empty). Conversely, a watched body with no head ahead of it owns every output
  of its route that is not exempt, and an open worm whose head has left owns every output
  of its route that saw no fault since the head arrived.
* Firewall: while the box is forced, every queued head that is not dropped, every open
  worm and every owned output go straight.

Fabric harness
--------------

``uk_fabric_formal`` connects every port to a sender that obeys its credits, hold and
resync and sends good framing, and to a receiver FIFO that pops at will. Partition
masks, stage-m enables, stage-m faults and stage-0 bypasses are free at reset and held
after it, so no switch sequence runs. Ports send nothing in the first two cycles, while
the bypass state takes its target. Dead marks at levels 1 to m, the ports' exchange
flags, generations, watchdog limit and region are free in every cycle. The exchange
flags only hold a stage-m box in the path during a switch, which does not run here.

* Credit conservation on every link from level m to the ejection links and on the
  injection links into stage-m boxes in the path, per VC, with the sender that is
  selected at the time (box or port) and the receiver (box FIFO or port FIFO). A link is
  exempt while it is dead, in the cycle after, and while its sender is in resync or has
  just left it.
* Partition: a head leaving a forced stage-i box keeps bit i of its link equal to bit i of
  its source.
* Watched pair: two distinct nonzero data words on one port and VC, each sent at most
  once and the first before the second. Each reaches an egress port at most once, only a
  port that its header can reach by the routing rules (bit 0 from the stage-0 box when it
  is in the path, otherwise from the source after the stage-m exchange), only a port
  inside its partition (equal in bit i wherever the stage-i box on its way is forced),
  and the first never reaches a port after the second.

The fabric runs in two bounded tasks. Task ``bmc`` checks all of the above with dead
marks free, to 7 cycles. Task ``order`` holds every dead mark low and checks only the
watched pair, to 8 cycles, which is the first depth at which the second word can reach a
port after the first.

Each harness also has reachability covers, run as their own task (``reach``), which must
all be hit. In the box the watched flit is delivered on both outputs, delivered while
the box is forced, and leaves its FIFO with no output to reach (dropped or exempt). In
the fabric, with dead marks held low, the first watched word reaches an egress port (at
cycle 6), a head leaves a forced box (at cycle 4), and the second word reaches a port
that the first reached before (at cycle 7).

Results
-------

.. list-table:: Formal proofs (``make formal``)
   :header-rows: 1

   * - property
     - unit
     - size
     - engine
     - depth
     - result
     - run time
   * - credit conservation, both input links, per VC
     - ``uk_box``
     - 8 ports, every stage and box
     - abc pdr
     - unbounded
     - proved
     - 10 s (task ``credits``, with the next two)
   * - credit conservation, both output links, per VC
     - ``uk_box``
     - 8 ports, every stage and box
     - abc pdr
     - unbounded
     - proved
     - in ``credits``
   * - FIFO occupancy moves by the push less 0 or 1
     - ``uk_box``
     - 8 ports, every stage and box
     - abc pdr
     - unbounded
     - proved
     - in ``credits``
   * - accounting of every output flit (exactly once)
     - ``uk_box``
     - 8 ports, every stage and box
     - smtbmc yices, k-induction
     - unbounded (k = 5)
     - proved
     - 24 s (task ``delivery``, with the next six)
   * - watched-flit delivery (exactly once, in order)
     - ``uk_box``
     - 8 ports, every stage and box
     - smtbmc yices, k-induction
     - unbounded (k = 5)
     - proved
     - in ``delivery``
   * - firewall: a forced box sends input k only to output k
     - ``uk_box``
     - 8 ports, every stage and box
     - smtbmc yices, k-induction
     - unbounded (k = 5)
     - proved
     - in ``delivery``
   * - strengthening: FIFO slots against shadow entries, pointers, occupancies
     - ``uk_box``
     - 8 ports, every stage and box
     - smtbmc yices, k-induction
     - unbounded (k = 5)
     - proved
     - in ``delivery``
   * - strengthening: watch marks and the watched slot's contents
     - ``uk_box``
     - 8 ports, every stage and box
     - smtbmc yices, k-induction
     - unbounded (k = 5)
     - proved
     - in ``delivery``
   * - strengthening: input worms and routes along each queue
     - ``uk_box``
     - 8 ports, every stage and box
     - smtbmc yices, k-induction
     - unbounded (k = 5)
     - proved
     - in ``delivery``
   * - strengthening: output ownership and the forced box's queues
     - ``uk_box``
     - 8 ports, every stage and box
     - smtbmc yices, k-induction
     - unbounded (k = 5)
     - proved
     - in ``delivery``
   * - reachability covers
     - ``uk_box``
     - 8 ports
     - smtbmc yices
     - 11 cycles
     - all reached by cycle 3
     - 4 s (task ``reach``)
   * - credit conservation on every link, per VC
     - ``uk_fabric``
     - 8 ports, 16 boxes
     - abc bmc3
     - 7 cycles from reset
     - no counterexample
     - 58 s (task ``bmc``, with the next two)
   * - a head leaving a forced box keeps its source bit
     - ``uk_fabric``
     - 8 ports, 16 boxes
     - abc bmc3
     - 7 cycles from reset
     - no counterexample
     - in ``bmc``
   * - watched pair: at most once per port, only reachable ports, only inside the
       partition
     - ``uk_fabric``
     - 8 ports, 16 boxes
     - abc bmc3
     - 7 cycles from reset
     - no counterexample
     - in ``bmc``
   * - watched pair: order per egress port
     - ``uk_fabric``
     - 8 ports, 16 boxes
     - abc bmc3
     - 7 cycles from reset
     - vacuous at this depth (the second word cannot reach a port by cycle 6)
     - in ``bmc``
   * - watched pair, all four checks, with no dead mark
     - ``uk_fabric``
     - 8 ports, 16 boxes
     - abc bmc3
     - 8 cycles from reset
     - no counterexample, order check reachable (cover at cycle 7)
     - 79 s (task ``order``)
   * - reachability covers
     - ``uk_fabric``
     - 8 ports, 16 boxes
     - smtbmc yices
     - 8 cycles, no dead mark
     - all reached by cycle 7
     - 76 s (task ``reach``)

The run times are from one ``make formal`` on a shared 8-core machine under a load
average of about 9, where the whole target took 2 min 19 s. Under ``taskset -c 0,1`` it
took 2 min 20 s, so it fits the CI budget of about 5 minutes on 2 cores. The fabric's
``bmc`` and ``order`` tasks run in one lane and the other four tasks in the second.

Checkers in simulation
----------------------

Each checker has a cover on the antecedent of each of its implications, so a run shows
that the properties were checked and not met vacuously. The counts below are summed over
every instance and were read from the coverage data of single runs of the coverage build
that ``make coverage`` uses (``dv/run_tests.py --coverage --only <test>`` and
``dv/unit/run_units.py box --coverage``). Every run passed with the checkers bound.

.. list-table:: Checker covers in simulation (cycles hit)
   :header-rows: 1

   * - cover
     - ``test_unicast_random_backpressure``
     - ``test_mixed_partitions``
     - box bench (19 tests)
   * - ``c_accounted``: plain flit on a box output
     - 26,940
     - 47,693
     - 36,290
   * - ``c_watched_delivered``: watched flit due and seen
     - 5,561
     - 8,765
     - 3,724
   * - ``c_firewall_checked``: plain flit out of a forced box
     - 0
     - 4,887
     - 5,656
   * - ``c_link_checked``: flit on a live link under the conservation check
     - 22,450
     - 29,055
     - (no fabric)
   * - ``c_forced_head``: head leaving a forced box
     - 0
     - 2,226
     - (no fabric)

The unicast test runs with no partition, so its firewall and partition covers are 0 as
expected, and the partition test covers them.

Depths and what did not close
-----------------------------

* Credit conservation closes unbounded with abc pdr in seconds, because the counters,
  occupancies and the harness's partner models relate by plain arithmetic.
* The box's accounting, delivery and firewall properties close unbounded by k-induction
  with k = 5, together with the strengthening assertions listed under Box harness. At
  k = 3 the induction step already holds, and k = 5 is used so that a fault within four
  cycles of reset shows as a counterexample rather than as a failed induction step. The
  pdr run of the earlier, bounded proof (9 minutes without the strengthening, nothing
  closed) was not repeated with it.
* The fabric is bounded at 7 cycles. Its 8th cycle did not finish in nearly 3 minutes
  with bmc3, nor in 4 minutes with smtbmc and yices, and with the exchange flags in
  place bmc3 was again stopped by a 7-minute limit, more than 5 minutes into the 8th
  cycle. A flit needs two cycles
  per box, so within 7 cycles only a packet through a bypassed stage-m box and a
  bypassed stage-0 box reaches an egress port, and the order check of the watched pair
  is never exercised.
* Task ``order`` reaches 8 cycles by holding every dead mark low and dropping the link
  and partition checks, so the solver only carries the watched pair. The order check is
  then exercised (its cover is hit at cycle 7), but only on the shortest paths and with
  no fault. The fabric's own properties therefore remain weak.

Delivery and order across the fabric rest on the box proof, which covers every stage and
box number of an 8-port fabric, and on the box checker, which runs on all 224 boxes in
every top-level test. The composition is not proved. An assume-guarantee proof of the
fabric would replace each box by the box proof's properties and prove the wiring and the
stage-m and stage-0 glue, and it would also have to show that every box's surroundings
in the fabric meet the box harness's rules (credited senders and receivers of the box's
depth, the resync sequence after a dead mark, and a firewall bit that changes only while
the box is drained). The last of these is the partition controller's job during a
switch, which the fabric harness does not run. That proof was not built.

Known limits of the harnesses
-----------------------------

* The box's output links are never corrupted, so the watchdog's credit reload is never
  taken in the proof. A deliberate test bug that reloads one credit too many on a reload
  in the sending cycle was not caught. Credits lost on an input link are modelled.
* Progress is not proved. A flit that never leaves its FIFO breaks no property.
* An output that saw a dead mark or a resync since the watched flit's worm began is
  exempt from delivery for that flit, which is coarser than the purge rules.
* Output flits equal to an aborted tail (head 0, tail 1, poison 1, data 0) are left out of
  the accounting, including a real poisoned tail with zero data.
* The fabric holds partitions, stage-m enables and stage-0 bypasses fixed after reset, so
  the switch sequences and a firewall mask change are not covered. Its ports send good
  framing.
* The strengthening assertions read the box's FIFO slots and output state by
  hierarchical name, so they exist only in the proof and have no simulation form.
* In simulation the watched flit is the next accepted flit once the last one has left,
  with the preferred input alternating every cycle. The fabric checker checks
  conservation only on links between two boxes, because the ports' counters are inside
  the port units, and it leaves a link out after a parity, overflow or watchdog event
  until it is next empty with its credits home, because tests corrupt links on purpose.
  It also honours ``uk_fabric_chk.credit_check_enable``. The watched pair of the fabric
  proof has no simulation form, because simulated data words are not unique.

Deliberate test bugs were applied to copies of the RTL to check that the proofs can fail.
These are test bugs, never switches in the product.

.. list-table:: Deliberate test bugs against ``make formal`` tasks
   :header-rows: 1

   * - test bug
     - task
     - result
   * - route swap of a stage-m head in ``uk_box_in``
     - ``delivery``
     - fails, counterexample at step 2 (shadow route against the FIFO slot)
   * - firewall drop skipped at stage m in ``uk_box_in``
     - ``delivery``
     - fails, counterexample at step 2 (forced box's queued head goes straight)
   * - flit sent without its pop in ``uk_box``
     - ``delivery``
     - fails, counterexample at step 4 (accounting)
   * - poison bit dropped from forwarded flits in ``uk_box``
     - ``delivery``
     - fails, counterexample at step 3 (watched-flit delivery)
   * - no owner release on a dead input in ``uk_box``
     - ``delivery``
     - fails as undecided (induction step fails, no counterexample within 5 cycles)
   * - data FIFO that refuses its 4th entry
     - ``credits``
     - fails, counterexample at cycle 6 (earlier run)
   * - one credit too many on a watchdog reload in the sending cycle
     - ``credits``
     - passes, because output links are never corrupted in the harness (earlier run)

The first four rows were run at k = 5. At k = 3 the third and fourth failed only as
undecided. We did not find out whether the owner-release test bug can lose or misroute
a flit, or only breaks a strengthening assertion.

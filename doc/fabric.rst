======
Fabric
======

``uk_fabric`` holds the m + 1 box stages of the Extra Stage Cube and the links between
them. Stage m sits at the injection side and stage 0 at the ejection side. Every stage
has N/2 boxes, and link j at each level joins the box output that carries label j to the
next box input that carries label j. Input and output k of a stage-i box b carry b with
bit value k inserted at bit position i. At stage m the labels are ``{b, k}``, so stage-m
and stage-0 box b both pair ports 2b and 2b+1.

The fabric adds no pipeline stage of its own. A head takes two cycles per box, so it
crosses the fabric in 2m cycles with stage m bypassed and 2(m + 1) with it in the path.

Files
=====

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``rtl/uk_fabric.sv``
     - box stages, stage-m multiplexers, stage-0 demultiplexers, per-label status
   * - ``rtl/uk_fabric_switch.sv``
     - switch sequencer, one per stage-m box and one per stage-0 box
   * - ``rtl/uk_fabric_report.sv``
     - switch done, link events gated by the bypass state, output registers of the events
       and of the box firewall and overflow flags
   * - ``rtl/uk_fabric_status.sv``
     - drain and multicast presence reduction
   * - ``dv/sva/uk_fabric_chk.sv``
     - bound checker

Bypass
======

Stage m-1 input j takes either stage-m box output j or injection link j. Stage-1 output j
feeds either stage-0 box input j or ejection link j. Credits and status follow the
selected source. The selection is held per box in ``fabric_all_stagem_active_o`` and
``fabric_all_stage0_active_o`` (1 = box in the path). A stage-m box that leaves the path
reads 0 from its switch cycle on, one cycle before it is out, because the leave cannot be
undone from then. After reset both take the values of
``fault_fabric_stagem_enable_i`` and ``~fault_fabric_stage0_bypass_i`` in the first cycle,
with no sequence. A box out of the path has its inputs and outputs declared dead and its
outputs held in resync, so it holds no state that can leak into the path later.

Switching
=========

A target change starts the sequencer of that box. Both ports of the box always switch
together, because a worm can cross the box.

A box that enters the path (a stage-m enable rises, a stage-0 bypass falls) is switched
at a worm boundary:

#. The senders that feed the affected links are held on the data VC. These are the two
   injection links for a stage-m box (``fabric_tx_hold_o``) and the two stage-1 outputs
   for a stage-0 box (``out_hold_i``). Acknowledgments keep flowing.
#. Once both data VCs are outside a worm with their credits home for two cycles in a
   row, the acknowledgment VC is held too, until its credits are home for two cycles.
#. Both paths are cut for one cycle while every new sender enters resync. Then the new
   path is connected.
#. Each new sender leaves resync, and so loads its counters full, once its new receiver
   reports both FIFOs empty with no flit on the link for two cycles. The holds are
   released at the same time.

We cannot see the credit counters of a port, so an injection link counts as drained when
the fabric has seen its last worm close, the receiver reports the VC empty, and no flit
or credit is on the link.

A healthy stage-m box that leaves the path (its enable falls while
``fault_fabric_stagem_fault_i`` is low, as when the last label of a partition is cleared)
goes through the same four steps. Its injection links are held, and a VC counts as
drained only when, in addition, the box output of that VC is outside a worm and holds no
flit. No worm is cut and nothing is resent.

Such a box must also not strand a head that a port has sent, or is about to send, to the
exchange path. A port raises ``tx_fabric_exchange_i[p]`` from the cycle after it commits
a head with the path bit until that worm's tail has left on its link. The port sees the
enable fall in the same cycle as the fabric, so it may have committed such a head in the
cycle before. The fabric therefore keeps the sequencer's target at "in the path" until a
cycle in which

- the enable has been low for that cycle and the two before it, and
- ``tx_fabric_exchange_i`` is low for both ports of the box in that cycle and the one
  before.

Only then does the hold of step 1 start, so a port with a committed exchange head is never
held. If the flag rises again before the switch, the target returns and the sequence ends
with nothing switched, as for any reverting target. Together with the drain condition the
box leaves only at a worm boundary of both inputs with its input FIFOs empty. The wait has
no bound of its own. A port that keeps the flag high keeps the box in the path, and a
receiver that stops keeps the drain waiting. Neither holds up the fault manager, because
switch done leaves such a box out (below).

A box that leaves the path as faulty (a stage-m enable falls with
``fault_fabric_stagem_fault_i`` set, or a stage-0 bypass rises) is cut, because its links
cannot drain. A fault declared while a healthy box is still draining cuts it from the
hold states as well.

#. The box is cut off and declared dead. Its former senders are held and put in resync.
#. Each receiver that the box fed may hold the front of a worm. Once that receiver
   reports its data FIFO empty for two cycles, the fabric sends it one aborted tail
   (head 0, tail 1, poison 1) on the data VC. A receiver with an open worm closes it,
   and one without drops the flit and returns its credit.
#. The former senders are connected directly and stay in resync until the receiver is
   empty for two cycles, as above. Credits returned meanwhile are discarded by the
   sender.

A worm cut this way is lost past the cut and delivered again by retransmission. A target
that reverts while the data or acknowledgment VC is still draining ends the sequence with
nothing switched. A faulty box that is dropped while it is still entering the path goes
through the cut sequence once it is in.

``fabric_fault_switch_done_o`` is high when every stage-0 box, and every stage-m box whose
enable or fault is set, has its sequencer idle and is in its target state. A healthy
stage-m box whose enable is low is left out, whether it still waits for an exchange flag,
drains or is out already. No port commits a new head to such a box, because a port
takes the exchange path only while the enable is high, and the box finishes its leave on
its own once the heads committed before the fall have passed. A leave
that waits for a stopped receiver in one partition therefore does not hold up the fault
updates of the others. A faulty box is cut at once and counts until it is settled. The
bit is low in the cycle in which a target changes, and it compares with the enables and
bypasses at the fabric's own inputs, not with the delayed target of a healthy stage-m box
that waits for an exchange head.

An enable that rises again while its box is still leaving makes the box count again in
the same cycle. A box that waits for a flag or is in the hold states stays in the path,
and the sequence ends with nothing switched. From the switch cycle on the leave completes,
and the box then enters the path again through the usual sequence, with switch done low
until it is in. Because ``fabric_all_stagem_active_o`` reads 0 from the switch cycle, a
port sees the box enabled but not active and waits, as for any box that enters the path.

The fault state and the watchdog limit reach the fabric through one register stage in
``uk_min``, so the fabric sees a change one cycle after the fault manager makes it. In
that first cycle ``fabric_fault_switch_done_o`` still describes the old targets. It is
correct from the cycle in which the fabric sees the new ones, so the fault manager must
not trust it in the cycle right after it changes an enable or bypass. Its minimum wait of
five cycles (four plus the register stage) covers this.

Dead links
==========

``fault_fabric_dead_i[i][j]`` (i = 1 to m) makes the sender of stage-i output link j purge
and its receiver abort and ignore it. Level m is the multiplexer output, so a dead
level-m link also cuts the injection link while the stage-m box is bypassed. Level 0 is
unused.

While a link is dead its receiver flushes its FIFOs without returning credits, and the
purging sender may still send an aborted tail into it, so the sender's counters are short
when the mark clears. The sender is therefore held in resync from the cycle after the mark
falls until the receiver has reported both FIFOs empty, with no flit on the link, for two
cycles in a row. It then loads both counters full. For a level-m link behind a bypassed
stage-m box the sender is the port (``fabric_tx_resync_o``).

Limits
======

- An injection link counts as drained only after the fabric has seen its worm's tail.
  If a framing error drops that tail, a stage-m box waits to enter the path until the
  port's watchdog sends its aborted tail, so the wait is unbounded with the watchdog off.
  The same holds for a stage-1 output whose credit is lost while a stage-0 box waits to
  return.
- ``fabric_fault_switch_done_o`` is combinational from the targets, so the fault manager
  must not feed it back into a target in the same cycle.
- A healthy stage-m box waits for ``tx_fabric_exchange_i`` only for heads that a port
  committed up to the cycle before the fabric saw the enable fall. A port that commits
  an exchange head later, or a head that is not flagged, is dropped as a misroute at
  stage m-1 once the box is out, and counts against the injection link.
- A stage-m box that enters the path, and a stage-0 box that returns, still hold switch
  done until their senders reach a worm boundary. A worm stalled behind a stopped receiver
  of one partition therefore delays a change of another partition if the fault manager
  publishes both in the same update.
- A faulty stage-m box is cut whatever the flag. A head that its port has committed to
  the exchange path and sends after the cut is dropped as a misroute at stage m-1 and
  counts against the injection link, unless the port chooses its path again.

Events
======

``fabric_fault_event_o[i][j]`` is registered once. It carries parity and misroute events
from the receiver of stage-i output link j and watchdog events from its sender.

- Level 0 carries the stage-0 box watchdogs only. Parity and misroute on the ejection
  links come from the port receivers.
- Level 1 carries receiver events only while the stage-0 box is in the path.
- Level m carries receiver events only while the stage-m box is in the path, because a
  bypassed box leaves the injection link, which belongs to the port.
- A sender in resync and a box out of the path report nothing.

The overflow bit reports a flit dropped at a full box input FIFO, on the link that feeds
that input, with the same gating as parity and misroute. Level 0 carries none, because
the ejection link's receiver is the port. An overflow at a stage-m box input comes from
the injection link and is reported with the port link events below.

The box reports an event one cycle after the flit arrives, so the gating of receiver
events uses the bypass state of the arrival cycle (registered). A receiver event is
therefore attributed to the link the flit came in on, also across a switch.

Port link events
----------------

The injection and ejection links belong to the port, so their events leave on two
vectors of their own, registered like ``fabric_fault_event_o``.

.. list-table::
   :header-rows: 1

   * - output
     - bits
     - reported by
   * - ``fabric_fault_inject_event_o[p]``
     - parity, misroute, overflow
     - the receiver of injection link p. This is input p of stage-m box p/2 while the box
       is in the path, and input p of stage m-1 while it is bypassed.
   * - ``fabric_fault_eject_event_o[p]``
     - watchdog
     - the sender of ejection link p. This is output p of stage-0 box p/2 while the box is
       in the path, and output p of stage 1 while it is bypassed.

The other bits are always 0. The port reports the injection link's watchdog and the
ejection link's receiver events itself. A receiver event appears two cycles after its
flit is on the injection link, and a watchdog event two cycles after the expiry.

Nothing is reported while the link is cut (the switch cycle and the abort sequence) or
while the port is held in resync, because any flit that arrives then did not come from
the port. A level-m link that is marked dead behind a bypassed box makes stage m-1 ignore
the injection link, so it reports nothing either. The aborted tails that the fabric sends
after a cut are never reported.

An ejection watchdog also stays on ``fabric_fault_event_o`` as the sender's own event
(level 0 from a stage-0 box, level 1 from stage 1 behind a bypassed stage-0 box), because
the sender cannot tell a stopped box from a port that does not return credits. The fault
manager counts it once against the port and once against that level's link.

``fabric_csr_firewall_o[i][b][k]`` and ``fabric_csr_overflow_o[i][b][k]`` are the
per-input pulses of stage-i box b, registered once.

Drain and multicast presence
============================

Every cycle the fabric samples, for each label, the state of every link and FIFO that
carries it. These are the injection link, the box inputs and outputs at every level, the
level-m and ejection links and the port receiver's FIFOs. A label is idle when no flit is
on any of its links, every box FIFO is empty and every box output has its credits home.
The injection link also needs no credit pulse on the way back. A box out of the path and
the output of a dead link are left out. All labels and the region are sampled in the same
cycle, then reduced over groups of eight labels and once more.

``fabric_part_drained_o`` is high in cycle t only when every label in the region
(``(q & ~mask) == (base & ~mask)``) was idle in both cycles t-4 and t-3. The region must
be held for four cycles before the bit is read. The lag is fixed at three cycles, so a
flit injected after cycle t-3 is not covered, and the bit means drained only once the
region's ports have put nothing on their injection links for four cycles.

``fabric_part_mcast_present_o[j]`` is high in cycle t when, in cycle t-2 or t-1, a box
input of label j held or had open a multicast worm (``in_mcast_present_o``), or a
multicast worm was on injection link j. A multicast worm is a data worm whose head has a
nonzero broadcast mask.

Previous-generation presence
============================

``fabric_fault_stale_o[p]`` is high while a head flit (either VC) whose generation field
(header bits [1:0]) equals ``fault_fabric_gen_i[p] - 1`` (mod 4) is held in a box input
FIFO of label p or is on a link of label p. Every link of a packet inside a partition
carries a label of that partition, so the generation of label p is the partition's own.
The fault manager defers the partition's next bump while the bit is set.

The bit is built in two registered steps. Each box input compares its FIFO shadow with
the generation and registers the result (``in_stale_o``), the fabric compares every link
and registers it, and then all of one label are ORed and registered again. The timing is
as follows.

- A head on injection link p in cycle t is reported in cycles t+1 and t+2. The port
  reports its own queued heads one cycle late, so the two bits overlap at the handover.
- A head in a box FIFO or on any other link in cycle t is reported in cycle t+2.
- After the last such head has left (the ejection link in cycle t), the bit stays high
  up to cycle t+3, which covers the handover to the port receiver.
- In the cycle in which ``fault_fabric_gen_i[p]`` changes and in the next one the bit is
  high, because the registered compares still used the old value.

A head that is in the fabric is therefore never missed. The bit can only be late for a
head that the port puts on the injection link in the current cycle, which the port's own
bit covers.

Fault injection
===============

Every link passes through a signal of its own, ``g_tap[level].g_link[label]``, between
its driver and the arrays ``link_flit`` and ``link_rsp`` that the fabric reads. The
testbench forces these tap signals. The Verilator control files make them
``public_flat_rw`` and ``forceable`` (without ``forceable`` a force through VPI is
silently ignored). The arrays themselves are not forced, because Verilator recomputes a
whole forceable array after every write of an element, which made 160 MB of the
top-level model's C++ when the two arrays were forceable.

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - ``u_fabric.g_tap[i].g_link[j].tap_flit``
     - ``uk_flit_t``
     - stage-i output link j as its receiver sees it
   * - ``u_fabric.g_tap[i].g_link[j].tap_rsp``
     - ``uk_link_rsp_t``
     - the response of that link as its sender sees it

Level m is the stage-m multiplexer output, which carries the injection link while the
box is bypassed. Level 0 is the ejection link to port j. Level 1 feeds both stage-0 box
input j and, while that box is bypassed, the ejection link.

Force and release at the falling clock edge. A force written just after a rising edge
reaches the box logic, but the box checker's sampled values can miss it and report a
firewall event without a cause.

Checker
=======

``uk_fabric_chk`` is bound to the fabric. It reads the box credit counters and FIFO
occupancies from the box status outputs (``out_credit_count_o``, ``in_fifo_count_o``)
and never looks inside a box, so the box can be built as a separate Verilator block.

- Credit conservation on every box-to-box link and VC while both ends are in the path:
  sender credits, flit on the link, receiver FIFO occupancy and credit pulse add up to the
  FIFO depth. Resync, dead links and links after a parity, overflow or watchdog event are
  exempt until the link is next empty with its credits home.
- On injection links the port counter is replaced by the depth less the flits sent plus
  the credits seen since the last resync. A port leaves resync only with its receiver
  empty. Behind a bypassed stage-m box the check also skips the cycle in which a level-m
  mark falls, because the port enters resync only in the next one.
- On ejection links a sender with every credit home must see the port's FIFO empty.
- A head leaving a forced stage-i box keeps link bit i equal to its source bit i, so no
  flit crosses a partition boundary.
- A box enters the path only when no worm is open on its senders, and every receiver of a
  dead box gets an aborted tail before the new sender is connected. No other flit reaches
  a cut link.
- A stage-m box is cut only when it was declared faulty, and a healthy one leaves only
  with no worm open on its injection links or outputs. Aborted tails come only from a cut.
- ``fabric_fault_switch_done_o`` is high only while every box is in the state that the
  enables and bypasses at the fabric's inputs ask for in that cycle, connected and with no
  sender held. A healthy stage-m box whose enable is low is exempt.
- A stage-m box that reads active with its enable high is still in the path in the next
  cycle, so a head that a port commits to its exchange path finds it there.
- A healthy stage-m box leaves only if ``tx_fabric_exchange_i`` of both its ports was
  low in its decision cycle and the cycle before, and its enable low since two cycles
  before the decision.
- A receiver event on an injection link needs a flit at the stage-m box input or on the
  level-m link two cycles before. The injection events never carry a watchdog and the
  ejection events carry nothing else.
- The acknowledgment VC of a held sender is held only together with the data VC, and a
  drained switch holds it only once the data VC is outside a worm.
- A previous-generation head on a link, or reported by a box FIFO, is seen on
  ``fabric_fault_stale_o`` within the lag above. The box checker predicts each box's
  ``in_stale_o`` from a queue model of its FIFOs.

A test that forces flits or credits away on a link breaks conservation on purpose. It
clears ``u_fabric.u_fabric_chk.credit_check_enable`` for that time.

Smoke test
==========

``dv/unit/fabric_smoke`` builds the fabric at the shipped size of 64 ports with real boxes
and both checkers and runs eighteen cocotb tests against Python port models (``python
dv/unit/run_units.py fabric_smoke``, build folder ``build/unit/fabric_smoke``). A test
named with ``--test`` runs alone. ``make test`` runs it beside the
top-level tests. ``uk_box`` is a Verilator hierarchical block, so the
224 boxes share one compiled model.

Every port has a sender model that obeys credits, hold and resync and drives
``tx_fabric_exchange_i`` from the worm it has committed, and a receiver model with one
FIFO per VC that fails the test on an overflow or a credit returned above the
depth. A packet must reach exactly the ports its tag names, whole and once. The links of a
path come from the reference model, and every box number, mask, region and partition is
derived from the port count. Acknowledgments are single flits, so the testbench makes each
one unique through the header fields that no box reads.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks at 64 ports
   * - ``zero_load_latency``
     - 277 pairs, one packet at a time, with stage m bypassed and enabled. The test first
       checks from the model's links that the pairs cross every box of every stage both
       straight and exchanged. A head takes two cycles per box, so 12 and 14 cycles.
   * - ``drained_switching_under_traffic``
     - random traffic from every port while 31 stage-m boxes enter the path (box 2 stays
       out) and stage-0 box 2 returns, with nothing lost, duplicated, aborted or misrouted
   * - ``dead_box_bypass_under_traffic``
     - stage-m box 1 cut as faulty and stage-0 box 1 bypassed under heavy traffic. Only
       packets from or to ports 2 and 3 may be lost, and later traffic arrives whole.
   * - ``dead_stage0_with_full_receiver``
     - every port sends into ports 2 and 3, which stop reading, and stage-0 box 1 is
       bypassed while their FIFOs are full. The switch must wait for them.
   * - ``drain_and_multicast_presence``
     - drain of the upper half under traffic (never drained with a flit in flight) and of
       the idle lower half (always drained), then presence of a multicast to all 32 ports
       of the upper half
   * - ``forced_link_reaches_firewall``
     - an exchange head forced onto stage-2 link 0 into forced stage-1 box 0 is dropped,
       reported once, and reaches no port
   * - ``switch_in_at_every_worm_phase``
     - stage-m box 0 enters, and stage-0 box 2 returns, at ten phases of a 16-beat worm,
       with back-pressure and with a gappy sender, every packet whole, once and in order
   * - ``dead_stagem_resync_release``
     - stage-m box 1 cut at seven phases, and each new sender leaves resync only after
       its receiver has been empty for two cycles
   * - ``switch_cycle_cuts_both_paths``
     - an aborted tail swept over twelve delays around the switch of stage-m box 0 never
       reaches the new receiver
   * - ``healthy_stagem_leave_under_traffic``
     - stage-m boxes 1 and 2 leave under random traffic, box 1 at ten phases of a 16-beat
       worm, with nothing lost or aborted, and a fault declared during the drain cuts the
       box
   * - ``previous_generation_presence``
     - the two halves run as partitions with their own generations, and a per-cycle model
       of the heads in flight checks the stale bits both ways across a bump
   * - ``overflow_event_on_full_fifo``
     - a flit forced onto stage-2 link 0 into the full input FIFO of stage-1 box 0 is
       reported once as a link event and in the box status
   * - ``dead_link_purge_and_return``
     - stage-2 link 0 marked dead under traffic (only packets routed over it are lost),
       then returned with its sender full and carrying traffic again
   * - ``dead_level_m_link_behind_bypass``
     - level-m link 0 marked dead behind bypassed stage-m box 0 while stage m-1 input 0
       holds four flits of port 0, which it flushes without credits. When the mark clears,
       port 0 is in resync from the next cycle until the input is quiet, and then sends to
       every port with its counters full while other traffic runs throughout
   * - ``port_link_events``
     - parity, misroute and overflow on injection link 4 with stage-m box 2 bypassed and
       in the path, each reported once on ``fabric_fault_inject_event_o`` two cycles after
       the flit and nowhere else, then the ejection watchdog of a stopped port 10 with
       stage-0 box 5 in the path and bypassed, every watchdog limit and together with the
       sender's own link event
   * - ``exchange_head_around_healthy_leave``
     - an exchange head (data or acknowledgment) through stage-m box 1, committed one to
       three cycles before the fabric sees the enable fall and held back zero to seven
       cycles after the commit (and by the hold), is delivered with no misroute event.
       The waiting box holds neither a port nor switch done, and a declared fault still
       cuts it at once.
   * - ``healthy_leave_keeps_switch_done``
     - the upper half's stage-m enables fall while its consumer at port 45 has stopped.
       Box 20 waits for the exchange flag of port 40 and box 21 for a straight worm of
       port 42. Switch done stays high, and the lower half's boxes enter under traffic
       with switch done rising for them while both still wait. When port 45 reads again
       the boxes leave, with everything delivered.
   * - ``reenable_during_healthy_leave``
     - the enable of stage-m box 1 rises again 1 to 12 cycles after it fell, which hits
       every step of the leave including the switch cycle, while its ports commit exchange
       worms whenever the box is enabled and active. Switch done never reads high with the
       box out, and every worm is delivered once and in order with no misroute.

The tests that force a link look up its generate scope by name (``g_tap[2]``, then
``g_link[0]``), because Verilator names each scope of a generate loop with its index and
cocotb does not reach it by indexing.

We measured the bench with ``python dv/unit/run_units.py fabric_smoke`` on a shared
machine with two compile jobs. The build time is that of the first run after the RTL
changed. A run with nothing changed skips the C++ compile and takes seconds to build.

.. list-table::
   :header-rows: 1

   * - step
     - wall time
   * - build (Verilator and C++) after a change of ``uk_fabric``, boxes from the compiler
       cache
     - about 4 min 20 s
   * - eighteen tests
     - 2 min 38 s
   * - longest test (``zero_load_latency``)
     - 36 s

Random traffic sets its load per port, so every link carries the same mean load at any
port count. The directed switching cases use one or two boxes of each role. The bench has no reset under traffic, and it forces only ``tap_flit``
(``tap_rsp`` is not forceable in its control file).

An assertion failure stops the simulator, so the tests after it in the same run are
reported as failed without running.

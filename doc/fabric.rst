======
Fabric
======

``uk_fabric`` holds the m + 1 box stages and the links between them, stage m at the
injection side and stage 0 at the ejection side. Link j at each level joins the box output
that carries label j to the next box input that carries label j. Input and output k of a
stage-i box b carry b with bit value k inserted at bit position i, and at stage m the
labels are ``{b, k}``, so stage-m and stage-0 box b both pair ports 2b and 2b+1. The
fabric adds no pipeline stage, so a head crosses it in 2m cycles with stage m bypassed and
2(m + 1) with it in the path.

.. csv-table::
   :header: file, contents

   ``rtl/uk_fabric.sv``, "box stages, stage-m multiplexers, stage-0 demultiplexers, per-label status"
   ``rtl/uk_fabric_switch.sv``, "switch sequencer, one per stage-m box and one per stage-0 box"
   ``rtl/uk_fabric_report.sv``, "switch done, link events gated by the bypass state, output registers of the events and of the box firewall and overflow flags"
   ``rtl/uk_fabric_status.sv``, drain and multicast presence reduction

Bypass
======

Stage m-1 input j takes either stage-m box output j or injection link j, and stage-1
output j feeds either stage-0 box input j or ejection link j. Credits and status follow
the selected source. ``fabric_all_stagem_active_o`` and ``fabric_all_stage0_active_o``
give the selection per box (1 = in the path). Both come straight from a register of the
switch sequencer. A stage-m box that leaves reads 0 from the cycle in which both VCs are
held (step 2 below), at least one cycle before its switch cycle, and a stage-0 box reads 0
from its cut. After reset both take the fault manager's enables and bypasses in the first
cycle, with no sequence. A box out of the path has its links declared dead and its outputs
held in resync, so no state of it can leak into the path later.

The ports read the stage-m flags through the register of their group in ``uk_min``, the
same stage that brings them the published enables. In cycle t a port therefore pairs the
enable that the fabric sees in cycle t with the flag of cycle t-1, and commits a head to
the exchange path only when both are high. The sequence below keeps that pair safe:

* A box that enters is used one cycle after its flag rises. Until then its heads wait at
  the ingress as for any box that is enabled but not in the path.
* A leave can revert until its switch cycle, and the flag is already low in the cycle
  before it. A port that saw the flag high in cycle t-1 and the enable high in cycle t
  therefore meets a box that is still in the path in cycle t+1, because the high enable
  reverts the leave, and its exchange flag from cycle t+1 holds the box as described
  below.
* A faulty box is cut only with its enable low and its fault set. The ports keep its
  enable until the fault manager publishes new labels, but they see its flag low from the
  cycle in which the fabric sees the fault, because the fault manager clears the flags of
  the boxes it has declared faulty on their way to the ports.

``uk_csr`` reads the fabric's registers directly and the stage-0 flags go nowhere else.

Switching
=========

A target change starts the sequencer of that box, and both ports of a box always switch
together. A box that enters the path (a stage-m enable rises, a stage-0 bypass falls) is
switched at a worm boundary:

#. The senders of the affected links are held on the data VC (``fabric_tx_hold_o`` for the
   injection links of a stage-m box, ``out_hold_i`` of the stage-1 outputs for a stage-0
   box). Acknowledgments keep flowing.
#. Once both data VCs are outside a worm with their credits home for two cycles, the
   acknowledgment VC is held too, until its credits are home for two cycles.
#. Both paths are cut for one cycle while every new sender enters resync, then the new
   path is connected.
#. Each new sender leaves resync, loading its counters full, once its new receiver
   reports both FIFOs empty with no flit on the link for two cycles. The holds are
   released at the same time.

An injection link counts as drained when the fabric has seen its last worm close, the
receiver reports the VC empty, and no flit or credit is on the link, because a port's
credit counters are not visible.

A healthy stage-m box that leaves (enable falls with ``fault_fabric_stagem_fault_i`` low)
takes the same four steps, and a VC is drained only when the box output of that VC is also
outside a worm and empty. No worm is cut. Such a box must not strand a head that a port
has committed to the exchange path. A port raises ``tx_fabric_exchange_i[p]`` from the
cycle after it commits a head with the path bit until that worm's tail has left, and it
may have committed one in the cycle before it sees the enable fall. The sequencer's target
therefore stays "in the path" until a cycle in which the enable has been low for that
cycle and the two before, and ``tx_fabric_exchange_i`` of both ports has been low for
that cycle and the one before. A rising flag before the switch reverts the target and
ends the sequence with nothing switched. This wait has no bound, but it holds up no fault
update (see switch done below).

A faulty box (a stage-m enable falls with the fault set, or a stage-0 bypass rises) is cut,
because its links cannot drain. A fault declared while a healthy box drains cuts it as
well.

#. The box is cut off and declared dead. Its former senders are held and put in resync.
#. Once a receiver that the box fed reports its data FIFO empty for two cycles, the
   fabric sends it one aborted tail on the data VC. A receiver with an open worm closes
   it, and one without drops the flit and returns its credit.
#. The former senders are connected directly and leave resync as above. Credits returned
   meanwhile are discarded.

A worm cut this way is delivered again by retransmission. A target that reverts while a
VC is still draining ends the sequence with nothing switched. A faulty box dropped while
it is still entering is cut once it is in.

``fabric_fault_switch_done_o`` is high when every stage-0 box, and every stage-m box whose
enable or fault is set, has an idle sequencer and is in its target state. A healthy stage-m
box with its enable low is left out, because no port commits a new head to it and it
finishes its leave alone, so a leave stuck behind a stopped receiver in one partition does
not hold up the others. The bit is registered, so in cycle t it describes the boxes and the
enables and bypasses at the fabric's inputs in cycle t-1. An enable that rises again
during a leave makes the box count again from the next cycle. Before the switch cycle
nothing is switched, and from it on the leave completes and the box enters again through
the usual sequence.

The fault state and watchdog limit reach the fabric through one register stage in
``uk_min``. The watchdog limit has a register per half stage (16 boxes), because it reaches
every box output. For two cycles after a change, switch done still describes the old
targets, which the fault manager's minimum wait of five cycles covers.

Dead links
==========

``fault_fabric_dead_i[i][j]`` (i = 1 to m) makes the sender of stage-i output link j purge
and its receiver abort and ignore it. Level 0 is unused.

A dead receiver flushes without returning credits and the purging sender may still send it
an aborted tail, so the sender's counters are short when the mark clears. The sender is
held in resync from the cycle after the mark falls until the receiver has reported both
FIFOs empty, with no flit on the link, for two cycles, and then loads both counters full.

Level m is the multiplexer output, so behind a bypassed stage-m box the sender of level-m
link p is port p, which has no purge of its own. The multiplexer purges for it:

* Every flit the port sends while the mark is set is dropped at the multiplexer and never
  reaches the stage m-1 input. Its credit is returned in the next cycle, and the response
  reports both FIFOs empty and nothing blocked. A worm therefore ends at the port's own
  rate and the port's watchdog does not expire.
* The stage m-1 input flushes the flits it held when the mark rises, without credits. The
  port is held in resync (``fabric_tx_resync_o``) from the cycle after the rise until that
  input has held nothing, with no flit on the injection link or the level-m link, for two
  cycles. A box that leaves the path while the mark is set starts the same wait.
* When the mark falls the port is held in resync like any other sender.

A stage-m box enabled together with the mark therefore switches in once the flush and the
rest of the port's open worm are done and the other port of the box is at a worm boundary.
The worms purged meanwhile are delivered again by retransmission.

Limits
======

* A framing error that drops the tail of an injection worm leaves a stage-m box waiting
  to enter until the port's watchdog sends an aborted tail, so the wait is unbounded with
  the watchdog off. The same holds for a stage-1 output whose credit is lost while a
  stage-0 box waits to return.
* A healthy box waits only for exchange heads committed up to the cycle before the fabric
  saw its enable fall. A later one, or one that is not flagged, is dropped as a misroute
  at stage m-1 once the box is out. So is a committed exchange head sent after a faulty
  box is cut, unless the port chooses its path again. Both count against the injection
  link.
* A stage-m box that enters, or a stage-0 box that returns, holds switch done until its
  senders reach a worm boundary, so a worm stalled in one partition delays another
  partition's change published in the same update.

Events
======

``fabric_fault_event_o[i][j]`` is registered once. It carries parity, misroute and overflow
events from the receiver of stage-i output link j and watchdog events from its sender. A
receiver event uses the registered bypass state of the flit's arrival cycle, so it is
attributed to the link the flit came in on, also across a switch.

* Level 0 carries the stage-0 box watchdogs only, because the ejection link's receiver is
  the port.
* Level 1 carries receiver events only while the stage-0 box is in the path, and level m
  only while the stage-m box is, because a bypassed box leaves the port's injection link.
* A sender in resync and a box out of the path report nothing.

The injection and ejection links belong to the port, so their events leave on vectors of
their own, registered the same way.

.. csv-table::
   :header: output, bits, reported by

   ``fabric_fault_inject_event_o[p]``, "parity, misroute, overflow", "receiver of injection link p (stage-m box p/2 input p, or stage m-1 input p while bypassed)"
   ``fabric_fault_eject_event_o[p]``, watchdog, "sender of ejection link p (stage-0 box p/2 output p, or stage-1 output p while bypassed)"

A receiver event appears two cycles after its flit is on the injection link, and a
watchdog event two cycles after the expiry. Nothing is reported while the link is cut or
the port is in resync, or from a dead level-m link behind a bypassed box, and the aborted
tails of a cut are never reported. An ejection watchdog also stays on
``fabric_fault_event_o`` as the sender's own event, because the sender cannot tell a
stopped box from a port that returns no credits, and the fault manager counts it against
both. ``fabric_csr_firewall_o[i][b][k]`` and ``fabric_csr_overflow_o[i][b][k]`` are the
per-input pulses of stage-i box b, registered once.

Drain and multicast presence
============================

Every cycle the fabric samples, for each label, every link and FIFO that carries it, from
the injection link to the port receiver's FIFOs. A label is idle when no flit is on its
links, every box FIFO is empty and every box output has its credits home, with no credit
on the way back on the injection link. Boxes out of the path and dead links' outputs are
left out. The result is reduced over groups of eight labels and once more.

``fabric_part_drained_o`` is high in cycle t only when every label of the region
(``(q & ~mask) == (base & ~mask)``) was idle in cycles t-4 and t-3. The region must be held
for four cycles before the bit is read, and it means drained only once the region's ports
have put nothing on their injection links for four cycles.

``fabric_part_mcast_present_o[j]`` is high in cycle t when, in cycle t-2 or t-1, a box
input of label j held or had open a multicast worm, or one was on injection link j.

Previous-generation presence
============================

``fabric_fault_stale_o[p]`` is high while a head of either VC whose generation field equals
``fault_fabric_gen_i[p] - 1`` (mod 4) is in a box FIFO or on a link of label p. A packet
inside a partition only uses labels of that partition, so the fault manager defers that
partition's next bump while the bit is set. Box and link compares are registered, then
ORed per label and registered again.

* A head on injection link p in cycle t is reported in cycles t+1 and t+2, overlapping the
  port's own bit, which reports its queued heads a cycle late.
* A head in a box FIFO or on any other link in cycle t is reported in cycle t+2.
* After the last head leaves on the ejection link in cycle t, the bit stays high to t+3.
* The bit is high in the cycle the generation changes and the next.

Fault injection
===============

Every link passes through a signal of its own between its driver and the arrays the
fabric reads, and tests force these. The control files make them ``public_flat_rw`` and
``forceable``. Without ``forceable`` a force through VPI is silently ignored, and making
the arrays forceable instead makes Verilator recompute the whole array on every write.

.. csv-table::
   :header: signal, type, meaning

   ``u_fabric.g_tap[i].g_link[j].tap_flit``, ``uk_flit_t``, stage-i output link j as its receiver sees it
   ``u_fabric.g_tap[i].g_link[j].tap_rsp``, ``uk_link_rsp_t``, the response of that link as its sender sees it

Level m is the stage-m multiplexer output, level 0 the ejection link to port j. Force and
release at the falling clock edge, because a force just after a rising edge can be missed
by the checkers' sampled values. cocotb reaches a generate scope by name (``g_tap[2]``,
then ``g_link[0]``), not by indexing.

Checker
=======

``uk_fabric_chk`` reads box counters and occupancies only through the box status outputs,
so the box stays a separate Verilator block. It asserts the following.

* Credit conservation on every box-to-box link and VC with both ends in the path, exempt
  in resync, on dead links, and after a parity, overflow or watchdog event until the link
  is next empty with its credits home.
* On injection links, the same with the port counter taken as the depth less flits sent
  plus credits seen since the last resync, and on ejection links an empty port FIFO when
  the sender has every credit home.
* Behind a bypassed stage-m box with a dead level-m link, each flit of the port gets its
  credit back in the next cycle with both FIFOs reported empty, no flit of the port
  reaches the dead link, and the port is in resync in the cycle after the mark rises.
* A head leaving a forced stage-i box keeps link bit i equal to its source bit i.
* A box enters only with no worm open on its senders, a receiver of a dead box gets an
  aborted tail before the new sender is connected, no other flit reaches a cut link, and
  aborted tails come only from a cut.
* A stage-m box is cut only when faulty, and a healthy one leaves only with no worm open
  on its links and with both exchange flags and its enable low as required above.
* Switch done is high only when every counted box was connected in its target state with
  no sender held in the previous cycle.
* A stage-m flag is high only for a box in the path. A box whose flag was high in the
  previous cycle and whose enable is high now is in the path in the next cycle, and so is
  one whose flag and enable are both high now.
* Port link events follow a flit two cycles before and carry only their own bits, the
  acknowledgment VC is held only with the data VC, and a previous-generation head is seen
  on ``fabric_fault_stale_o`` within the lag above.

A test that forces the flit or response of tap (i, j) sets
``u_fabric.u_fabric_chk.forced_flit[i][j]`` or ``forced_rsp[i][j]`` from the first forced
cycle until the release. The checker skips the credit checks of that link from then until
its credits are home, and those of the injection or ejection link instead where the tap
carries it behind a bypassed stage-m or stage-0 box. ``link_unsettled`` and
``inject_unsettled`` show the links that are no longer forced and still wait.
``credit_check_enable`` turns every credit check off until the next reset, and only the
fabric smoke test clears it, where its own transmitter sends beyond its credits.

Smoke test
==========

``fabric_smoke`` (``python dv/unit/run_units.py fabric_smoke``, part of ``make test``)
builds the fabric at 64 ports with real boxes and both checkers. Every port has a sender
model that obeys credits, hold and resync and drives ``tx_fabric_exchange_i``, and a
receiver model that fails on an overflow or an excess credit. The sender models choose the
exchange path from the stage-m flags of the previous cycle, as the ports of the block do. A packet must reach exactly
the ports its tag names, whole and once, and path links come from the reference model.
Each acknowledgment is made unique through header fields that no box reads.

.. csv-table::
   :header: test, what it checks at 64 ports
   :widths: 30, 70

   ``zero_load_latency``, "277 pairs covering every box straight and exchanged, 12 and 14 cycles with stage m bypassed and enabled"
   ``drained_switching_under_traffic``, "31 stage-m boxes enter and stage-0 box 2 returns under random traffic, nothing lost, duplicated, aborted or misrouted"
   ``dead_box_bypass_under_traffic``, "stage-m box 1 cut and stage-0 box 1 bypassed, loss only to or from ports 2 and 3"
   ``dead_stage0_with_full_receiver``, "stage-0 box 1 bypassed while ports 2 and 3 are full and stopped, and the switch waits"
   ``drain_and_multicast_presence``, "drain of a loaded and an idle half, presence of a multicast to 32 ports"
   ``forced_link_reaches_firewall``, "an exchange head forced into forced stage-1 box 0 is dropped, reported once, delivered nowhere"
   ``switch_in_at_every_worm_phase``, "stage-m box 0 enters and stage-0 box 2 returns at ten phases of a 16-beat worm, with back-pressure and gaps"
   ``dead_stagem_resync_release``, "stage-m box 1 cut at seven phases, resync released only after two empty cycles"
   ``switch_cycle_cuts_both_paths``, an aborted tail swept over twelve delays around a switch never reaches the new receiver
   ``healthy_stagem_leave_under_traffic``, "stage-m boxes 1 and 2 leave under traffic at ten phases, and a fault during the drain cuts the box"
   ``previous_generation_presence``, stale bits checked both ways across a bump against a per-cycle model
   ``overflow_event_on_full_fifo``, a flit forced into a full FIFO is reported once as a link event and in the box status
   ``dead_link_purge_and_return``, "stage-2 link 0 dead under traffic, then returned with its sender full"
   ``dead_level_m_link_behind_bypass``, "level-m link 0 dead behind a bypassed box with four flits queued, cleared while port 0 streams into the purge, port 0 in resync until the input is quiet"
   ``inject_into_dead_level_m_link``, "level-m links 0 and 1 dead under traffic behind a bypassed box with port 0 or 1 inside a worm, its worms ended and its credits full within 120 cycles, box 0 enabled with the first mark and in the path within 64 cycles, no link event"
   ``port_link_events``, "injection parity, misroute and overflow and the ejection watchdog, with the boxes in the path and bypassed, each reported once, the watchdog period from the limit copy of the sender's stage and group"
   ``exchange_head_around_healthy_leave``, "exchange heads committed one to three cycles before the enable fall and held zero to seven cycles, delivered with no misroute"
   ``healthy_leave_keeps_switch_done``, "leaves stuck behind a stopped port 45 keep switch done high while the other half enters"
   ``reenable_during_healthy_leave``, "enable rises again 1 to 12 cycles after falling, ports reading the flag one cycle late, every worm delivered once in order"

The bench has no reset under traffic and forces only ``tap_flit``. An assertion failure
stops the simulator, so the later tests of that run are reported as failed without
running.

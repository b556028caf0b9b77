=============
Fault manager
=============

``uk_fault_mgr`` turns link errors and software entries into the fault state that every
port and the fabric use: up to eight labels, purged links, dead-link marks, stage-m
enables, stage-m box faults, stage-0 bypasses and one 2-bit generation per port. It counts
errors on every link, makes labels once a link passes the threshold, and publishes each
change in two steps so that no port is sent onto a path that the fabric has not switched
in yet. It evaluates the criterion pairwise over the published labels
(``fault_csr_criterion_fail_o``). The state reaches its users through one register stage
(``uk_fault_pipe``).

.. csv-table::
   :header: file, contents

   ``rtl/uk_fault_mgr.sv``, "event capture, snapshot, enables, generations, publication, partition abort"
   ``rtl/uk_fault_mgr_update.sv``, "update sequence: start and restart, switch and stale waits, region of a region update"
   ``rtl/uk_fault_mgr_count.sv``, "leaky error counters with a threshold, one per link"
   ``rtl/uk_fault_mgr_pick.sv``, three-stage pick of one flagged link over all link levels
   ``rtl/uk_fault_mgr_table.sv``, "label table, software commits, box inference, overflow purge"
   ``rtl/uk_fault_mgr_criterion.sv``, pairwise criterion over the published labels

Error counting
==============

Every event input is registered once and reduced to one bit per link and cycle. There is
one 8-bit counter per link: (m + 1) x N = 448 fabric links and 2N = 128 port links.

* An event adds one, up to ``FAULT_THRESHOLD``.
* A leak tick every ``LEAK_PERIOD`` cycles subtracts one from every nonzero counter. A
  period of 0 stops it, and an event in a tick cycle cancels the tick for that link.
* A threshold of 0 turns every flag off, so no automatic label is made.

A fabric link whose count reaches the threshold raises a sticky flag, cleared with the
count when the table takes the link. A port link has no flag. Its bit in
``fault_csr_port_fault_o`` is high while its count is at the threshold.

The 448 flags go through a three-stage pick (groups of eight, links, levels) that hands
the table at most one link per cycle, lowest level and link first. After the table takes
a link, the pick output is blanked for three cycles, because the stages behind it still
hold the old flag. Flags stay set until taken, so none is lost.

Label table
===========

The table has eight slots, each holding a software or an automatic label. A picked link is
handled by the first rule that applies.

.. csv-table::
   :header: picked link, result

   "level 0, link j", stage-0 box j/2 is faulty and bypassed
   already covered by a held label, nothing
   "level i, link j, with an automatic link label on the other output of the same box (j xor 2^i, or j xor 1 at level m)", "at level m, stage-m box j/2 is faulty and bypassed and the slot is freed, and below level m the held label becomes a box label with a don't-care in bit i"
   "level 1, link j, with an automatic link label on link j xor 1", "both inputs of stage-0 box j/2 failed, so it is bypassed and the slot is freed"
   a slot is free, "new link label (i, j) in the lowest free slot"
   no slot is free, "the link is purged (dead without a label) and ``fault_csr_overflow_o`` pulses"

A purged link is published in step two with the labels (``fault_all_purged_o``). Path
selection treats it like a labelled link, it enables the stage-m boxes of its partition
and it bumps that partition's generation, as a label does.

Every ``FAULT_COMMIT`` releases all purged links and raises their flags again, so a link
that now finds a free slot is labelled and one that does not is purged again with a new
overflow pulse. The flag comes back through the pick while the commit's update still
waits in the switch state, so with one purged link the release and the new purge go out
in one step two with no bump. With several, later picks can miss that window, and each is
then published on its own with a bump.

Software commits
----------------

``FAULT_COMMIT`` applies the software labels slot by slot.

* A valid ``SW_LABEL[a]`` replaces slot a. An automatic label it displaces is queued and
  allocated again ahead of any picked link.
* An invalid ``SW_LABEL[a]`` clears a software label in slot a but leaves an automatic
  one, so a commit never removes an automatic label that software has not seen.
* To remove an automatic label, software commits the same label in ``SW_LABEL[a]`` and
  then commits the slot invalid. An automatic slot reads valid in ``LABEL[a]`` and invalid
  in ``SW_LABEL[a]``.
* Automatic box faults follow the same rule through ``STAGEM_BOX_FAULT`` and
  ``STAGE0_BOX_FAULT``.

Update sequence
===============

A table update publishes a change of the table or of the active masks. A region update
follows every partition switch and publishes the region's enables and generations on its
new masks. Both copy what they publish into a snapshot and go through the same states, so
a change that arrives during an update runs another one. A switch pulse
(``part_fault_switch_i``), or one seen since the last region update started, starts a
region update ahead of a pending table update.

.. csv-table:: Snapshot
   :header: item, table update, region update

   "labels, purged links, stage-0 faults, ``STAGEM_FORCE``", the table, the last published values
   stage-m faults, the table, those the fabric cuts now (``fault_fabric_stagem_fault_o``)
   masks, the active masks, the active masks
   "stage-m enables, masks and generations it may change", every box and port, the boxes and ports of the regions switched since the last region update

.. csv-table:: States
   :header: state, work

   enable, "enables, dead links and the cube_0 flag from the snapshot"
   bump, "the ports whose partition sees a label, purge, enable or bypass change"
   prepare, step one goes out
   switch, wait at least five cycles and for ``fabric_fault_switch_done_i``
   stale, wait until no port of a partition to be bumped reports a previous-generation head
   publish, step two goes out
   settle, "wait at least five cycles and for ``fabric_fault_switch_done_i``, then idle"

In the switch and stale states nothing of step two has gone out and an update can
restart.

* A table update restarts as a region update on a switch pulse. Its step one stays in
  place and its change stays pending for a later table update.
* A table update restarts as a new table update on a table or mask change, so a second
  fault that arrives while the first waits goes out in one publication.
* A region update restarts only on another switch pulse, and then covers both regions.

Step one changes what the fabric needs before the ports may rely on it.

* The dead-link marks become the new set, new and released marks alike.
* Rising stage-m enables are raised, for the fabric and the ports.
* ``fault_fabric_stagem_fault_o`` takes the new stage-m faults, and the fabric's enables
  (``fault_fabric_stagem_enable_o``) drop the faulty boxes, which the fabric cuts at once.
* The stage-1 links into a stage-0 box about to be bypassed are marked dead, so a worm
  stuck in front of it is purged and the injection links reach a worm boundary.

Step two publishes labels, purged links, all enables, stage-0 bypasses, the cube_0 flag and
the generations. A table update also sets the dead marks to exactly the new labels and
purged links. The order matters, because a port uses a secondary path only while its
stage-m box is enabled and in the path, and a released link must be back in service
before a port routes onto it.

The ports' enables (``fault_all_stagem_enable_o``) therefore fall only in step two, with
the labels that sent traffic through their boxes. A box declared faulty keeps its enable at
the ports until the step two of a table update, while the fabric has already cut it. This
unit passes the fabric's stage-m flags on to the ports (``fault_all_stagem_active_o``) with
the flag of every box in ``fault_fabric_stagem_fault_o`` cleared, so the ports see such a
box out of the path from the cycle in which the fabric sees its fault. The fabric's own
flag falls only two cycles later. A pair that the published labels send through the box
waits at its ingress, as for a box that is switching in, and is neither refused nor sent
into the cut box. In step two it takes the path that the new labels give it, or is
refused if it has none.

A region update differs from a table update:

* It publishes the published labels, purged links and bypasses again and raises no label
  event. Neither of its steps changes the dead marks or the stage-m faults.
* Boxes outside its region keep their enables, and so does a box that the fabric cuts,
  because only a table update's new labels may drop its enable at the ports. The other
  boxes of the region are computed from the published state. A box that a cut-short
  table update raised in step one can therefore fall in the region update's step two and
  rise again in the next table update, and the held region is not bumped for it.
* It bumps only ports of its region, which were drained and set to generation 0 at the
  switch, so its stale state passes at once.
* Its cube_0 flag follows the stage-m faults the fabric cuts now.

The region update keeps a partition command free of other partitions' traffic. When a
table update for one half waits in the stale state behind a held consumer and the other
half is split, the switch cuts the table update short, the region update for the split
half goes out on its own, and the table update runs again afterwards with its dead marks
still in place (``test_switch_pulse_ignores_other_partition``). The unit may be settling
when the switch comes and the region update waits once more, so the published pulse comes
at most 2 x 16,383 + 16 cycles after the switch pulse. On an idle unit, or one waiting in
the switch or stale state with switch done high, it comes after the 13th edge.
``uk_fault_mgr_chk`` and ``uk_part_ctl_chk`` both assert this bound.

Register stage
--------------

The fault state and the configuration (``csr_all_cfg``, with the watchdog limit) fan out to
64 transmitters, 64 receivers and 224 boxes, so ``uk_min`` registers them once more near
each group of users: one ``uk_fault_pipe`` per group of four ports, one copy of the labels
per port, and one for the fabric with a copy of the watchdog limit per half stage
(Architecture, Signals between units). Every user sees a change exactly one cycle after
this unit's outputs, so step one still reaches the fabric before step two reaches the
ports. The stage-m flags go from the fabric's register through one gate of this unit to
the group registers, with no register of their own. ``uk_csr`` reads this unit directly.
Each stage resets to the reset values of what it carries, named as constants in
``uk_min``, so users see the reset configuration from the first cycle after reset.

* ``fabric_fault_switch_done_i`` is registered in the fabric and falls two cycles after a
  change leaves this unit, and the minimum wait of five cycles covers that.
* A port can still send a head of the old generation in the cycle after a bump leaves
  this unit. The stale bits report it, and the next bump is checked at least ten cycles
  later.
* ``fault_part_published_o`` is high in the first cycle in which the ports see step two.

.. csv-table:: Edges from a sampled ``csr_fault_commit_i``, switch done high, unit idle
   :header: item, outputs of this unit and registers, ports and fabric

   "step one (dead marks, rising enables)", 6th, 7th
   "step two (labels, purged links, generations)", 14th, 15th
   ``fault_csr_criterion_fail_o``, 16th, not used there

For an automatic label, step one appears after the 11th edge from the event that reaches
the threshold (12th at the ports). ``test_update_latency`` measures the counts at this
unit's outputs.

Stage-m and stage-0 boxes
-------------------------

Stage-m box b is enabled when it is not faulty and ``STAGEM_FORCE`` is set, or the
partition of port 2b holds a label, a purged link or a bypassed stage-0 box. A label lies
in a partition when a link it covers is numbered as a port of that partition, and a purged
link lies in the partition of the port with its number. The enables depend only on each
partition's own state, so an unchanged partition keeps its values and its generation.

``fault_fabric_stagem_fault_o[b]`` is high exactly for stage-m boxes declared faulty by
software or by inference, and the fabric cuts only those. A box whose partition lost its
last label is healthy and is switched out at a worm boundary. The fabric's enables are
the ports' enables without the boxes it cuts, so a faulty box is never enabled in the
fabric.

Generations
===========

A port's generation is bumped by one (modulo 4) in step two when a label in its partition
changes, a link of its partition is purged or released, or the enable or bypass of one of
its partition's boxes changes. Other partitions keep theirs.

An enable also counts as changed when a step one has moved it since the last
publication, even if step two returns it to its published value. Transmitters choose the
path of a queued head again only when the generation moves, so a head formed while the box
was in would otherwise be sent on the old path into a bypassed box. One bit per box is set
when a step one moves the enable, and cleared when step two publishes the box or a switch
takes in port 2b. A switched region is drained and held until its region update, so that
update compares with the published value only.

Step two waits while ``fabric_fault_stale_i | tx_fault_stale_i | rx_fault_stale_i`` is set
for any port of a partition to be bumped. A bump therefore happens only when no copy of
the previous generation is left, so a 2-bit generation never wraps onto a live copy. The
wait delays the whole of step two, also for other partitions in the same update. It costs
time only when a partition is bumped twice within the life of its old worms, as for a box
fault found link by link. That case has not been measured in the recovery test.

Partition commands
==================

* While a command waits to drain (``part_fault_region_valid_i``) and a table update that
  bumps ports of its region is between its two steps, ``fault_part_abort_o`` is high and
  the command aborts with nothing switched. The abort is registered, so the controller
  also reads its condition a cycle earlier (``fault_part_abort_next_o``) and takes no
  switch then. Without it, an update opening in the switch cycle raised the abort in the
  cycle after the switch, where it was ignored. The fault manager never waits for a drain.
* At ``part_fault_switch_i`` every port of the region takes generation 0 at the edge after
  the new masks, while the region is drained and held.
* The switch pulse starts a region update, also when the masks do not change. A new
  partition whose enables change is bumped once from 0.
* A port whose mask changes without a switch pulse is set to 0, or 1 if its partition is
  bumped, in the next table update's step two.

The partition controller holds the region until ``fault_part_published_o``, a one-cycle
pulse once step two of the region update is visible at the ports. It comes after every
switch, also when nothing changes and when the switch bound expires, and at most
2 x 16,383 + 16 cycles after the switch. With switch done
high, counting the edge that samples the switch as the first, step two appears after the
12th edge and the pulse after the 13th, so a command whose masks change on the 7th edge
after its write reports done on the 21st.

Watchdog limit of zero
======================

With a watchdog limit of 0, a worm whose tail was lost on an injection link never ends,
and a stage-m box waiting to enter holds both its ports for ever. The switch, stale and
settle states therefore take a switch as done after 2^14 - 1 = 16,383 cycles, so other
partitions keep getting their updates. The two stuck ports stay held, and pairs that need
that box are refused until it is in. The registers refuse a limit of 0 while a label or
bypass is set, but not a label made while the limit is already 0, so software should keep
the watchdog on once faults are possible.

Ports
=====

The ports are specified in the interface note. These outputs belong to this unit.

.. csv-table::
   :header: signal, width, meaning

   ``fault_csr_port_fault_o``, 2 per port, "injection (bit 0) or ejection (bit 1) link at the error threshold, until a leak tick takes the count below it"
   ``fault_all_purged_o``, (m + 1) x N, "links dead without a label, published in step two, level 0 always 0"
   ``fault_fabric_stagem_enable_o``, N/2, "stage-m enables of the fabric: those of the ports without the boxes in ``fault_fabric_stagem_fault_o``"
   ``fault_all_stagem_active_o``, N/2, "the fabric's stage-m flags (``fabric_fault_stagem_active_i``) for the ports, low for every box in ``fault_fabric_stagem_fault_o``"
   ``fault_part_published_o``, 1, pulse once step two of the first update after a switch pulse is visible at the ports
   ``fault_part_abort_next_o``, 1, "unregistered condition of ``fault_part_abort_o``, a cycle ahead of it"

Checker
=======

``uk_fault_mgr_chk`` is bound to the unit and reads the sequence state inside
``uk_fault_mgr_update``. It asserts the following.

* Idle with no change pending, the dead marks are exactly the links of the published
  labels and purged links.
* In step two of a table update every new label link and purged link is already dead and
  every rising enable already high.
* Purged links change only in step two, never at level 0, and bump every partition that
  holds one whose purge changed.
* Step two comes only with switch done or after the bound, and bumps no port whose
  partition has a stale port.
* Labels and bypasses change only in step two, enables in either step, and stage-m faults
  only in step one. A faulty stage-m box is never enabled in the fabric, and the fabric's
  enables are the ports' without the cut boxes.
* The ports' enables fall only in step two, and those of cut boxes only in a table
  update's step two. A cut box's enable never rises, and its flag is low at the ports.
* An enable that moved at the ports since the last step two covering its box changes the
  generation of port 2b in the next one, except for a move before or during a switch that
  takes in port 2b, or a port whose mask moved.
* A generation changes only by one in step two, to 0 or 1 for a moved mask, or to 0 at a
  switch, and all ports of a partition carry one generation.
* An abort comes only while a command waits, and no switch comes in an abort cycle.
* The published pulse comes two cycles after a step two, only while a switch waits, after
  every region update and within the bound, and the unit never idles while a switch waits.
* A region update bumps only its region and leaves labels, purged links, bypasses, dead
  marks and stage-m faults as published.
* No two automatic labels cover one link, and an overflow comes only with a full table.

Unit test
=========

``fault_smoke`` (``python dv/unit/run_units.py fault_smoke``) runs ``uk_fault_mgr`` alone at
64 ports with its checker and without ``uk_fault_pipe``, which only the top-level tests
exercise. A Python stand-in for the fabric lowers switch done for six cycles after every
change of the fabric's enables, stage-m faults or bypasses, one cycle after it leaves the
unit, and raises a stage-m flag once the fabric's enable has been high for six cycles.
Expected enables, bypasses, cube_0 flags and criterion bits come from the reference model,
with the purge rule for stage-m enables added by the testbench, and expected labels and
generations from the rules above. Whether a pair is sent, waits or is refused under the
state at the ports follows the Routing and Ingress rules of the interface note, on the
reference model's path functions.

.. csv-table::
   :header: test, covers
   :widths: 36, 64

   ``test_reset_values``, every output after reset
   ``test_threshold_and_leak``, "upsets leak away, a burst makes one label and one event, threshold 0"
   ``test_box_inference``, "box label, stage-m box from both level-m links, stage-0 box from a level-0 link and from both stage-1 inputs, cube_0 flag"
   ``test_many_links_at_once``, "five links on five levels in one cycle, all labelled"
   ``test_ninth_label``, "overflow, purge, release and new overflow on commit, label after a clear"
   ``test_update_order``, "dead links and enables before labels, labels held until switch done, a cleared link returned first"
   ``test_port_links``, "port counters, status bits, no label, leak"
   ``test_stale_defers_bump``, "a bump waits for a stale port of its partition, another partition does not"
   ``test_stagem_fault_output``, "declared stage-m fault cut, healthy boxes dropped after a clear are not"
   ``test_cut_box_held_at_ports``, "a box cut while a label sends pairs through it keeps its enable at the ports with its flag low until the label goes, and no pair reachable before and after is refused or sent through it in between"
   ``test_cut_box_kept_by_region_update``, "the same across a region update of the cut box's half that is published while the table update waits"
   ``test_partition_commands``, "abort only for a label inside the region, generations realigned, enables recomputed"
   ``test_random_tables``, 25 random software tables over five partitions against the model
   ``test_update_latency``, the edge counts above and of the published pulse
   ``test_commit_keeps_automatic``, "an automatic label survives a commit, and moves when software takes its slot"
   ``test_no_wrap_while_stale``, three changes while stale give one bump
   ``test_masks_move_mid_update``, "a switch while step two waits restarts on the new masks, one published pulse"
   ``test_reset_mid_update``, "reset with step one out clears tables, counters and outputs"
   ``test_switch_timeout``, "a switch that never reports done is passed after the bound, in both steps"
   ``test_automatic_label_fails_criterion``, "an automatic label failing the criterion goes out with one bump, and its criterion bit follows"
   ``test_published_after_switch``, "one pulse per switch, with nothing to publish, with enables falling in step two, and after the bound"
   ``test_purge_published``, "a purge is dead in step one and published in step two with a bump of its own partition only"
   ``test_switch_pulse_ignores_other_partition``, "the region update case above, pulse after the 13th edge while the other half waits"
   ``test_purge_released_on_commit``, "a full table purges again in the same step two with no bump, a freed slot labels the link with one bump per partition"
   ``test_enable_rise_and_fall_bumps``, "a force committed and cleared while switch done is low bumps the upper half once"
   ``test_enable_dip_bumps``, "an enable raised in step one whose box a later step one cuts still bumps its partition"

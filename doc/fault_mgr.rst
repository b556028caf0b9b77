=============
Fault manager
=============

``uk_fault_mgr`` turns link errors and software entries into the fault state that every
port and the fabric use: up to eight labels, purged links, dead-link marks, stage-m
enables, stage-m box faults, stage-0 bypasses and one 2-bit generation per port. It
counts errors on every link, makes labels on its own once a link passes the threshold,
and publishes each change in two steps so that no port is sent onto a path that the
fabric has not switched in yet. The state reaches the ports and the fabric through one
register stage (``uk_fault_pipe``), and the update sequence counts that cycle.

Files
=====

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``rtl/uk_fault_mgr.sv``
     - event capture, snapshot, enables, generations, publication, partition abort
   * - ``rtl/uk_fault_mgr_update.sv``
     - update sequence: start and restart, switch and stale waits, region of a region update
   * - ``rtl/uk_fault_mgr_count.sv``
     - leaky error counters with a threshold, one per link
   * - ``rtl/uk_fault_mgr_pick.sv``
     - three-stage pick of one flagged link over all link levels
   * - ``rtl/uk_fault_mgr_table.sv``
     - label table, software commits, box inference, overflow purge
   * - ``rtl/uk_fault_mgr_criterion.sv``
     - pairwise criterion over the published labels
   * - ``rtl/uk_fault_pipe.sv``
     - register stage between the fault manager and its users, instantiated in ``uk_min``
   * - ``dv/sva/uk_fault_mgr_chk.sv``
     - bound checker

Error counting
==============

Every event input is registered once and reduced to one bit per link and cycle, so a
cycle with parity and watchdog on the same link counts once. There is one 8-bit counter
per link: (m + 1) x N = 448 fabric links (levels m to 0) and 2N = 128 port links.

- An event adds one, up to ``FAULT_THRESHOLD``.
- A leak tick subtracts one from every nonzero counter. The tick comes every
  ``LEAK_PERIOD`` cycles from one shared timer, and a period of 0 stops it. An event in a
  tick cycle cancels the tick for that link.
- A threshold of 0 turns every flag off, so no automatic label is made.

A fabric link whose count reaches the threshold raises a sticky flag. The flag and the
count are cleared when the table takes the link. A port link has no sticky flag. Its bit
in ``fault_csr_port_fault_o`` is high while its count is at the threshold, so it falls at
the next leak tick without further events.

The 448 flags go through a three-stage pick (groups of eight, then links, then levels)
that hands the table one link per cycle at most. After the table takes a link, the pick
output is blanked for three cycles, because the two stages behind it still hold the old
flag. The lowest level and then the lowest link go first. No flag is ever lost, because
the flags stay set until taken.

Label table
===========

The table has eight slots. A slot holds a software label or an automatic label, and each
slot knows which. A picked link is handled by the first rule that applies.

.. list-table::
   :header-rows: 1

   * - picked link
     - result
   * - level 0, link j
     - stage-0 box j/2 is faulty and bypassed
   * - already covered by a held label
     - nothing
   * - level i, link j, and an automatic link label holds the other output of the same
       box (j xor 2^i, or j xor 1 at level m)
     - at level m, stage-m box j/2 is faulty and bypassed and the slot is freed. Below
       level m, the held label becomes a box label with a don't-care in bit i
   * - level 1, link j, and an automatic link label holds link j xor 1
     - both inputs of stage-0 box j/2 have failed, so that box is bypassed and the slot is
       freed
   * - a slot is free
     - new link label (i, j) in the lowest free slot
   * - no slot is free
     - the link is purged (marked dead without a label) and ``fault_csr_overflow_o``
       pulses for one cycle

A purged link carries no label. It is published in step two with the labels
(``fault_all_purged_o``), and path selection treats it like a labelled link, so a pair
takes its other path when that is clear and is refused when it is not. It enables the
stage-m boxes of its partition as a label does (see stage-m and stage-0 boxes). A purge changes
the paths of the pairs across it, so it bumps the generation of the partition that holds
the link, like a label.

Every ``FAULT_COMMIT`` releases all purged links and raises their flags again, so a link
that now finds a free slot is labelled and one that does not is purged again with a new
overflow pulse. The commit's own update starts with the links released, but the flag
comes back through the pick within a few cycles, while that update still waits in the
switch state, and restarts it. With one purged link, the release and the new purge
therefore go out in one step two, and the generations do not move. With several purged
links the picks come one every four cycles, so later ones can miss that window, and
their release and new purge are then published one after the other, with a bump each.

Software commits
----------------

``FAULT_COMMIT`` applies the software labels slot by slot.

- A valid ``SW_LABEL[a]`` replaces slot a. If slot a held a different automatic label,
  that label is not lost. It is queued and allocated again by the rules above, ahead of
  any picked link, so it normally moves to another free slot.
- An invalid ``SW_LABEL[a]`` clears a software label in slot a but leaves an automatic
  label in place. A commit can therefore never remove an automatic label that software
  has not seen.
- To remove an automatic label, software first commits the same label in
  ``SW_LABEL[a]``, which makes it a software label, and then commits with the slot
  invalid. An automatic slot reads back as valid in ``LABEL[a]`` while ``SW_LABEL[a]``
  reads invalid.
- Automatic stage-m and stage-0 box faults follow the same rule. A set bit in
  ``STAGEM_BOX_FAULT`` or ``STAGE0_BOX_FAULT`` takes the automatic fault over, and a
  later commit with the bit clear removes it.

A label cleared by software returns its link through the same two-step update as a new
label, described next.

Update sequence
===============

There are two kinds of update. A table update publishes a change of the table or of the
active masks. A region update follows every partition switch and publishes the region's
enables and generations on its new masks. Both copy what they publish into a snapshot,
compute everything from it, and go through the same states, so a change that arrives
during an update runs another one.

- A switch pulse (``part_fault_switch_i``), or one seen since the last region update
  started, starts a region update. It comes ahead of a pending table update.
- Otherwise a table change that is in no snapshot yet, or active masks that differ from
  the published ones, start a table update.

.. list-table:: Snapshot
   :header-rows: 1

   * - item
     - table update
     - region update
   * - labels, purged links, stage-0 faults, ``STAGEM_FORCE``
     - the table
     - the last published values
   * - stage-m faults
     - the table
     - those the fabric cuts now (``fault_fabric_stagem_fault_o``)
   * - masks
     - the active masks
     - the active masks
   * - stage-m enables, masks and generations it may change
     - every box and port
     - the boxes and ports of the regions switched since the last region update

.. list-table:: States
   :header-rows: 1

   * - state
     - work
   * - enable
     - enables, dead links and the cube_0 flag from the snapshot
   * - bump
     - the ports whose partition sees a label, purge, enable or bypass change
   * - prepare
     - step one goes out (below)
   * - switch
     - wait at least five cycles and for ``fabric_fault_switch_done_i`` (bounded, see
       below)
   * - stale
     - wait until no port of a partition to be bumped reports a previous-generation head
   * - publish
     - step two goes out (below)
   * - settle
     - wait at least five cycles and for ``fabric_fault_switch_done_i``, then idle.
       Switch done leaves out a healthy stage-m box whose enable fell, so a leave that
       waits for a stalled worm does not hold this state.

In the switch and stale states an update can restart, and nothing has been published in
step two yet.

- A table update restarts as a region update on a switch pulse. Its step one stays in
  place (dead marks, raised enables, stage-m cuts) and its change stays pending, so a
  table update runs again once the region update has gone out.
- A table update restarts as a new table update on a table change or a mask change, so a
  second fault that arrives while the first waits is merged into one publication.
- A region update restarts only on another switch pulse, and then covers both regions. A
  table change that arrives meanwhile waits for the next table update.

A region update differs from a table update in these points:

- Its labels, purged links and bypasses are the published ones, so step two leaves them
  as they are and raises no label event.
- Neither of its steps changes the dead marks or ``fault_fabric_stagem_fault_o``. They
  stay as the fabric has them, also when a table update was cut short after its step one.
- The enable of a box outside its region keeps its current value. A box of the region is
  computed by the rules below from the published labels, purged links, bypasses and
  force and from the stage-m faults the fabric cuts now, so a cut box is never enabled.
  A box of the region that a cut table update raised in its step one (for a new
  ``STAGEM_FORCE``, say) therefore falls in the region update's step two and rises again
  in the step one of the table update that follows. The region is held throughout, so
  the region update does not bump it for that fall (see generations).
- It bumps only ports of its region, and only those take new masks and generations. The
  region was drained and set to generation 0 at the switch, so the stale state passes at
  once.
- The cube_0 flag is computed from the stage-m faults the fabric cuts now, which may
  include one whose table update is still pending.

Step one changes what the fabric needs before the ports may rely on it:

- the dead-link marks become the new set, both new and released marks;
- stage-m enables that rise are raised, and faulty stage-m boxes are dropped;
- ``fault_fabric_stagem_fault_o`` takes the new stage-m faults;
- the stage-1 links into a stage-0 box that is about to be bypassed are marked dead, so a
  worm stuck in front of that box is purged and the injection links reach a worm
  boundary.

Step two publishes labels, purged links, all enables, stage-0 bypasses, the cube_0 flag
and the generations. In a table update it also sets the dead marks to exactly the new
labels and purged links.

The order matters for two reasons. A port uses a secondary path only while its stage-m
box is enabled and already in the path, so publishing a label before the box has
switched in would make pairs unreachable for the length of the switch and drop their
outstanding packets. A released link is returned while the labels still steer traffic
away from it, so it is back in service and idle before any port routes onto it.

The following case shows why the region update exists. The network is split into halves
L (ports 0 to 31) and U (32 to 63), and L is split into quarters while U has a change
pending.

#. A label in U is published, and U moves to generation 1.
#. The consumer of port 40 holds ``tready`` low. Generation-0 heads stay in its receive
   FIFO, so ``rx_fault_stale_i[40]`` stays high.
#. A second label in U is committed. Its table update sends step one (the label's dead
   marks) and waits in the stale state for port 40.
#. A command splits L. L drains, and nothing aborts it, because the pending update bumps
   only U.
#. At the switch, L's ports take generation 0 and the table update is cut short. A
   region update for L starts with the published labels, so L holds no label, its
   enables stay low and none of its ports is bumped.
#. The region update goes through the switch state (five cycles, switch done high), the
   stale state (no port to bump) and step two. The pulse is high after the 13th edge
   from the switch, and the controller releases L.
#. The table update runs again with the second label and waits for port 40 as before.
   The dead marks of that label stayed in place throughout.

The pulse therefore never waits for a stale head outside its region. It comes once the
region update has published, which it does within two switch waits. The unit may be in
the settle state when the switch comes and wait for the fabric once there, and the
region update waits once more in its switch state. Both waits end at the switch bound,
so the pulse comes at most 2 x 16,383 + 16 cycles after the switch pulse, whatever the
traffic of other partitions. On an idle unit, and on one that waits in the switch or
stale state with switch done high, it comes after the 13th edge. ``uk_fault_mgr_chk``
and ``uk_part_ctl_chk`` both assert this bound.

Register stage
--------------

Labels, purged links, enables, bypasses, dead marks, stage-m faults, generations and the
configuration (``csr_all_cfg``, with the watchdog limit) go from one flop here to 64
transmitters, 64 receivers and 224 boxes. ``uk_min`` therefore registers them once more
near each group of users, in one ``uk_fault_pipe`` per group of eight ports (labels,
enables, bypasses, purged links, the group's generations and the configuration) and one
for the fabric (enables, bypasses, dead marks, stage-m faults, all generations and the
watchdog limit). Every user sees a change exactly one cycle after this unit's outputs.
Both stages have the same delay, so step one still reaches the fabric before step two
reaches the ports. ``uk_csr`` reads the outputs of this unit directly. Each stage resets to the reset value
of what it carries: the configuration to the register block's reset values (watchdog
limit 512 and so on) and the fault state to this unit's reset values (no label, enable,
bypass, purged or dead link, generation 0). ``uk_min`` names both as constants. The
users therefore see the reset configuration from the first cycle after reset.

The waits count the extra cycle as follows.

- The fabric compares the enables and bypasses that it sees with the boxes in its path,
  so ``fabric_fault_switch_done_i`` falls one cycle later than before. The minimum wait in
  the switch and settle states went from four to five cycles, which leaves the fabric the
  same four cycles after it sees a change.
- The stale bits are computed against the generation the ports and the fabric see.
  A port can still send a head of the old generation in the cycle after a bump leaves
  this unit. That head is of the previous generation once the port sees the bump, and the
  stale bits report it, so the rule that at most two generations exist still holds. The
  next bump is checked at least ten cycles later, long after the ports have seen the
  first. The stale wait itself needs no change.
- ``fault_part_published_o`` is delayed by the output register and the register stage,
  so it is high in the first cycle in which the ports see step two.

With ``fabric_fault_switch_done_i`` high and the unit idle, counting the edge that samples
``csr_fault_commit_i`` as the first, the edges after which each step appears are listed
below. For an automatic label, counting the edge that registers the event that reaches
the threshold as the first, step one appears at the outputs after the 11th edge (12th at
the ports).

.. list-table:: Edges from a sampled commit
   :header-rows: 1

   * - item
     - outputs of this unit and registers
     - ports and fabric
     - before the register stage
   * - step one (dead marks, rising enables)
     - 6th
     - 7th
     - 6th
   * - step two (labels, purged links, generations)
     - 14th
     - 15th
     - 13th
   * - ``fault_csr_criterion_fail_o``
     - 16th
     - not used there
     - 15th

The labels moved by one edge at the registers because of the longer minimum wait, and by
two at the ports. ``test_update_latency`` in the unit test measures the counts at this
unit's outputs.

Stage-m and stage-0 boxes
-------------------------

Stage-m box b is enabled when it is not faulty and ``STAGEM_FORCE`` is set, or the
partition of port 2b holds a label, a purged link or a bypassed stage-0 box. A label
lies in a partition when the number of a link that it covers is a port of that
partition, and a purged link lies in the partition of the port with its number. A pair
across a purged link can therefore take its secondary path through stage m also in a
partition without labels. The enables are a function of each partition's own labels,
purged links, bypasses and masks, so a partition in which none of these changed keeps
its values and its generation.

``fault_fabric_stagem_fault_o[b]`` is high exactly for the stage-m boxes declared faulty
by software or by inference. The fabric cuts only those. A stage-m box whose enable
falls because its partition lost its last label is healthy, and the fabric switches it
out at a worm boundary.

Generations
===========

A port's generation is bumped by one (modulo 4) in step two when a label that lies in its
partition changes, when a link of its partition is purged or released, or when the
enable or bypass of one of its partition's boxes changes. A link lies in the partition
of the port with its number. Other partitions keep their generations.

An enable counts as changed when its new value differs from the one last published for
its box, and also when a step one has moved it since then. The second case arises when
an update restarts in the switch or stale state. Its step one may have raised an enable
(or dropped it for a stage-m fault) that the restarted calculation no longer wants, so
step two returns the enable to its published value while labels and purged links are
unchanged. The transmitters choose the path of a queued head again only when the
generation moves, so a head formed while the box was switched in would otherwise be sent
with the old path into a bypassed box. We keep one bit per box that is set when a step
one moves the enable, and cleared when step two publishes the box or a switch takes in
port 2b. The switched region is drained at the switch and held until its region update
is published, so none of its heads was formed under an enable that moved before or
during the hold, and the region update compares with the published value only.

For example, with ports 0 to 31 and 32 to 63 as two partitions and no fault in the upper
half, a commit of ``STAGEM_FORCE`` while switch done is low raises the upper half's
enables in step one. A second commit that clears the force restarts the update, and its
step two drops them again. The upper half is bumped once in that step two.

Step two waits while ``fabric_fault_stale_i | tx_fault_stale_i | rx_fault_stale_i`` is
set for any port of a partition that would be bumped. A stale bit means that a head of
the previous generation is still held for that port. With the wait, a bump happens only
when no copy of the previous generation is left, so at most the current and the previous
generation exist and a 2-bit generation can never be accepted after wrapping. Partitions
that are not bumped do not wait, but the wait delays the whole of step two, so a change
in another partition that arrives in the same table update waits as well. A region
update bumps only its drained region, so it never waits here.

The wait costs recovery time only when a partition is bumped twice within the time its
previous-generation worms need to leave. After one fault there is one bump and no wait.
A box fault found link by link gives two bumps (the link label, then the box label), and
the second waits until the worms of the first generation have been purged or delivered
and dropped. We expect that to be about one packet time, but it has not been measured
in the recovery test.

Partition commands
==================

Fault-manager updates and partition commands meet only where they overlap.

- While a command waits to drain (``part_fault_region_valid_i``) and a table update whose
  bumped ports lie in its region is between step one and step two,
  ``fault_part_abort_o`` is high. The partition controller aborts the command with
  nothing switched. The fault manager never waits for a drain.
- In the cycle of ``part_fault_switch_i`` every port of the region
  (``part_fault_region_base_i``, ``part_fault_region_mask_i``) takes generation 0 at the
  edge after the new masks, while the region is still held, so every port of a new
  partition agrees. The region is drained at that moment, so no copy of an older
  generation is left.
- The switch pulse starts a region update (see the update sequence), also when the masks
  do not change. It computes the region's enables and bypasses from the published labels
  that now lie in each new partition. A new partition whose enables change is bumped
  once from 0.
- A port whose mask changes without a switch pulse is set to 0 (or 1 if its new
  partition is bumped) in the step two of the table update that follows.
- A label that reaches the table after the switch is published by the table update that
  follows the region update, with a bump of its partition as usual.

The partition controller holds the region from the switch until
``fault_part_published_o``. That one-cycle pulse comes once step two of the region
update is visible at the ports, so no source in the region sends before the new enables
are in place and published. It comes after every switch, also when the update changes
nothing and when the switch bound expires, and within the bound given under the update
sequence. A switch that arrives while an update is in step two or settling is served by
the next update.

With ``fabric_fault_switch_done_i`` high, counting the edge that samples
``part_fault_switch_i`` as the first, step two appears at the outputs after the 12th
edge and the pulse is high after the 13th, when the unit is idle or a table update waits
in the switch or stale state. A partition command whose masks change on the 7th edge
after its write (see the interface note, partition commands) therefore gets its pulse
after the 20th edge and reports done on the 21st. A region update that has to switch
stage-m boxes takes as long as the fabric needs.

Watchdog limit of zero
======================

A stage-m box enters the path only when its injection links are at a worm boundary. With
a watchdog limit of 0, a worm whose tail was lost on an injection link never ends, and
the fabric holds the data VC of both ports of that box for ever.

The fault manager bounds its own part of the wait. In the switch, stale and settle states
a switch that has not reported done 2^14 - 1 = 16,383 cycles after the step went out is
taken as done, and the update goes on. Other partitions therefore keep getting their
updates, and a partition command that waits for ``fault_part_published_o`` gets it. The two ports behind the stuck box stay held, and pairs that need that box's
secondary path are refused by their sources until the box is in the path. A legitimate
switch never takes that long unless a consumer holds its egress for longer than the
bound, and then the same pairs are refused for the rest of the wait.

For the stuck ports themselves the unit relies on the registers refusing a watchdog limit
of 0 while a label or bypass is set. That refusal does not cover a label made while the
limit is already 0, so software should not run with the watchdog off once faults are
possible.

Ports
=====

The ports are fixed in ``doc/interface.rst``. These outputs are specific to this unit or
new in it.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``fault_csr_port_fault_o``
     - 2 per port
     - bit 0 the injection link, bit 1 the ejection link of that port has reached the
       error threshold. High until the next leak tick takes the count below it.
   * - ``fault_all_purged_o``
     - (m + 1) x N
     - links dead without a label, published in step two with the labels. Level 0 is
       always 0.
   * - ``fault_part_published_o``
     - 1
     - one-cycle pulse once step two of the first update after a switch pulse is visible
       at the ports

Checker
=======

``uk_fault_mgr_chk`` is bound to the unit and reads the sequence state inside
``uk_fault_mgr_update``. It checks that:

- when idle with no table change pending, the dead marks are exactly the published
  labels' links and purged links;
- in step two of a table update every link of the new labels and every new purged link is already dead
  and every rising enable is already high;
- purged links change only in step two, take the table's purged links, never lie at
  level 0, and bump every partition that holds a link whose purge changed;
- step two comes only with switch done high or after the bound, and never bumps a port
  whose partition has a stale port;
- labels and bypasses change only in step two, enables only in one of the two steps, and
  stage-m faults only in step one;
- an enable that moved at the ports since the last step two that covered its box, in
  either step and also when it came back to its old value, changes the generation of port
  2b in the next step two that covers the box. A move before a switch that takes in port
  2b or during that region's hold needs no change, nor does a port whose mask moved in
  that step two;
- a generation changes only by one in step two, to 0 or 1 for a moved mask, or to 0 at a
  switch;
- all ports of a partition carry one generation, under the published masks when idle and
  under the active masks whenever the last mask change came with a switch pulse;
- a faulty stage-m box is never enabled;
- an abort comes only while a command waits, and no switch comes in an abort cycle;
- the published pulse comes two cycles after a step two, only while a switch waits for
  it, always after the step two of a region update, and at most 2 x 16,383 + 16 cycles
  after the switch, and the unit never sits idle while a switch waits for it;
- a region update bumps only its region, publishes the labels, purged links and bypasses
  that were published, and leaves the dead marks and stage-m faults as they are;
- no two automatic labels cover one link, and an overflow comes only with a full table.

Unit test
=========

``dv/unit/fault_smoke`` runs ``uk_fault_mgr`` alone at 64 ports with its checker
(``python dv/unit/run_units.py fault_smoke``, build folder ``build/unit/fault_smoke``). A
small Python stand-in for the fabric lowers switch done for six cycles after every enable
or bypass change, one cycle after the change leaves the unit, as the fabric does behind
its register stage. Expected enables, bypasses, cube_0 flags and criterion bits come from
the reference model in ``dv/model``. Expected labels and generations come from the rules
above. The reference model has no purged links, so the testbench adds the purge rule for
stage-m enables to the model's enables.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``test_reset_values``
     - every output after reset
   * - ``test_threshold_and_leak``
     - isolated upsets leak away, a burst at the threshold makes one label and one label
       event, threshold 0
   * - ``test_box_inference``
     - box label from both outputs, stage-m box from both level-m links, stage-0 box from a
       level-0 link and from both stage-1 inputs, cube_0 flag
   * - ``test_many_links_at_once``
     - five links on five levels in one cycle, all labelled
   * - ``test_ninth_label``
     - overflow pulse, purge, release and new overflow on commit, label after a clear,
       purged links published
   * - ``test_update_order``
     - dead links and enables before labels, labels held until switch done, a clear
       returns the link before the label goes
   * - ``test_port_links``
     - injection and ejection counters, status bits, no label, leak
   * - ``test_stale_defers_bump``
     - the bump waits for a stale port of its partition, another partition does not
   * - ``test_stagem_fault_output``
     - declared stage-m fault cut, healthy boxes dropped after a clear are not
   * - ``test_partition_commands``
     - abort only for a label inside the region, generations realigned at the switch,
       enables recomputed for the new partitions
   * - ``test_random_tables``
     - 25 random software tables over five partitions against the model
   * - ``test_update_latency``
     - the edge counts of step one and step two at the outputs above, and of the
       published pulse after a switch with unchanged masks
   * - ``test_commit_keeps_automatic``
     - an automatic label survives a commit, and moves when software takes its slot
   * - ``test_no_wrap_while_stale``
     - three changes while stale give one bump
   * - ``test_masks_move_mid_update``
     - a partition switch while step two waits restarts the calculation on the new masks,
       one published pulse
   * - ``test_reset_mid_update``
     - reset with step one out clears tables, counters and outputs
   * - ``test_switch_timeout``
     - a switch that never reports done is passed after the bound, in both steps
   * - ``test_automatic_label_fails_criterion``
     - an automatic label that fails the criterion with a software label goes out with one
       bump in a single step two, and its criterion bit follows
   * - ``test_published_after_switch``
     - one published pulse per switch, with unchanged masks and nothing to publish, after a
       split whose enables fall in step two (the pulse in the cycle after they leave the
       unit), and after the switch bound
   * - ``test_purge_published``
     - a purged link is dead in step one and published in step two with a bump of its
       own partition only, and no label event. The partition holds no label, and its
       stage-m boxes are enabled in step one for the purge
   * - ``test_switch_pulse_ignores_other_partition``
     - the case under the update sequence. The pulse after L's split comes after the 13th
       edge while port 40 is stale and U's second label is pending, U's dead marks and
       stage-m cut stay as step one left them, and the label goes out with one bump of U
       once port 40 is clear
   * - ``test_purge_released_on_commit``
     - a commit with the table still full purges the link again in the same step two with
       no bump, and a commit that frees a slot labels it, releases the purge and bumps
       each partition once
   * - ``test_enable_rise_and_fall_bumps``
     - lower half full with a ninth link purged, upper half without faults. A force
       committed and cleared while switch done is low raises the upper enables in step
       one and drops them in step two, and the upper half is bumped once
   * - ``test_enable_dip_bumps``
     - box 20 alone in its partition, raised by a force in one step one and dropped for a
       stage-m fault in the next, is back at its published value at step two, and its
       partition is still bumped

The unit test runs the fault manager without ``uk_fault_pipe``. The stage itself is
exercised only by the top-level tests.

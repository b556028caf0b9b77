==================
Partition control
==================

``uk_part_ctl`` owns the active partition map. It holds one free-bit mask per port and
the forced-straight bit of every box, arbitrates the per-partition multicast token, and
carries out the partition commands that software issues through ``PART_CMD``. A command
changes the masks of one region of ports while the rest of the network keeps running, and
software can abort a command that has not yet switched.

The unit is one sequencer (``rtl/uk_part_ctl.sv``) and the token arbiter
(``rtl/uk_part_ctl_token.sv``). The assertions are in ``dv/sva/uk_part_ctl_chk.sv``.

Command sequence
================

A command names a region (base, mask), the set of ports p with
``(p & ~mask) == (base & ~mask)``, and takes the new masks of the region's ports from the
shadow registers. The masks of ports outside the region are ignored.

.. list-table:: States
   :header-rows: 1

   * - state
     - what happens
     - leaves when
   * - ``PART_IDLE``
     - no command; region registers keep the last region
     - ``csr_part_command_valid_i``, region captured
   * - ``PART_CHECK``
     - region rules evaluated on the captured region and the shadow masks
     - always, after one cycle, to ``PART_DRAIN``, or back to idle with code 1 (rejected)
       or code 3 (software abort)
   * - ``PART_DRAIN``
     - region's ports held, ``part_fault_region_valid_o`` high, wait for the drain
     - abort, timeout or switch
   * - ``PART_PUBLISH``
     - new masks active, region still held
     - ``fault_part_published_i`` after the switch cycle, with done

The region rules are evaluated per port and reduced. A port of the region passes when its
current mask and its new mask free no bit that the region fixes, its new mask frees bit 0,
and every neighbour across one of its new free bits has the same new mask. Together these
say that the region is a union of whole current partitions and of whole new partitions.

The switch is taken in a ``PART_DRAIN`` cycle t when all of the following hold:

- in cycles t-4 to t, every port of the region had ``tx_part_idle_i`` and
  ``rx_part_idle_i`` high and neither held the multicast token nor was in its quiet time;
- ``fabric_part_drained_i`` is high in cycle t;
- ``fault_part_abort_i`` and ``csr_part_abort_i`` are low and the timeout has not expired.

The fabric's drain bit in cycle t describes the region in cycles t-4 and t-3. We therefore
also need the ports idle from t-4 on. An idle transmitter injects nothing and an idle
receiver generates no acknowledgment, so a fabric that was empty in t-4 and t-3 is still
empty in t. Without the five-cycle window, a transmitter that had just sent an
acknowledgment could look idle while that flit was still in the fabric. Because the
region is captured one cycle before the hold starts, the fabric has seen the new region
in every sample that the switch relies on.

In the switch cycle the masks of the region's ports and the forced bits of every box with
both links in the region are loaded together. A box with one link inside and one outside
has its stage bit fixed on both sides before and after any valid command, so its bit is
never written. ``part_fault_switch_o`` is high in the first cycle of the new masks.

After the switch the region stays held until the fault manager reports, with a one-cycle
pulse on ``fault_part_published_i``, that the update following the switch has published
its step two and that the ports see it. That update carries the region's stage-m enables
and generation 0 for every port whose mask changed. Until the ports see it, a pair of the
region that needs a newly enabled stage-m box would be refused, and a new packet could
pick its path against the old enables or carry an old generation. The fault manager sends
the pulse after every switch, also when its update changes nothing and when its own switch
bound expires, so the wait always ends. The hold falls and done is signalled on the edge
that samples the pulse. A pulse in the switch cycle itself cannot belong to that update
and is ignored.

We wait for the pulse rather than for a count of cycles because the fault manager's update
can take far longer than any fixed count (it waits for stage-m boxes to switch at worm
boundaries). ``uk_min`` ties ``fault_part_published_i`` to a stand-in until the fault
manager drives it, the switch pulse delayed by seven cycles, which holds the region for 8
cycles after the switch.

Software abort
==============

A ``PART_CMD`` write with bit 30 set while ``PART_STATUS`` shows busy reaches the unit as a
one-cycle pulse on ``csr_part_abort_i``, in the cycle after the write's access phase. In
``PART_CHECK`` or ``PART_DRAIN`` it ends the command with error code 3. Nothing has
switched, so the region's masks and forced bits are unchanged, and the hold falls on the
same edge as the error is registered. The region then runs with its old masks. This is the
way out of a command with timeout 0 that waits behind a stopped tile or a consumer that
holds ``tready`` low.

In ``PART_PUBLISH`` the masks have already switched and the old ones are gone, so the
abort is ignored and the command ends with done once the publication pulse comes. While
idle the pulse is ignored too. Through the register block an abort reaches the unit no
earlier than the first wait cycle, because the write that carries it cannot complete
before the cycle in which the command is checked. The unit still takes it in
``PART_CHECK``.

Priorities
==========

- A label abort or a software abort and a switch in the same cycle: the abort wins
  (code 3), nothing switches.
- A timeout and a switch in the same cycle: the timeout wins (code 2).
- An abort of either kind and a timeout in the same cycle: code 3.
- A label abort and a software abort in the same cycle: one result, code 3.
- A software abort and a rejected region in ``PART_CHECK``: code 3.
- ``fault_part_abort_i`` outside ``PART_DRAIN`` is ignored. After the switch the fault
  manager treats a new label in the region as an ordinary label.
- ``csr_part_abort_i`` outside ``PART_CHECK`` and ``PART_DRAIN`` is ignored.

Multicast token
===============

Every partition has one token, granted round robin among the partition's requesters. A
released token is granted again only after the partition's multicast presence has been
low for 8 cycles. The arbiter reads the active masks, so a partition's arbitration follows
a command from the cycle after the switch.

Two rules keep the token correct across a command:

- a held port whose transmitter is idle takes no new grant, because it has no multicast
  to send;
- the switch waits until no port of the region holds the token or is in its quiet time.

No port of the region therefore holds the token when the masks change. After a merge the
new partition starts with no holder, and after a split neither half inherits a quiet time
that belongs to the other. A transmitter that holds the token is never idle, so in the
block the second rule only delays a command that software issued while a multicast was
still being answered.

Ports
=====

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``csr_part_command_valid_i``
     - in
     - one-cycle go with ``csr_part_region_base_i`` and ``csr_part_region_mask_i``, taken only
       in ``PART_IDLE``
   * - ``csr_part_free_mask_i``
     - in
     - shadow masks, stable while busy (the register block refuses writes)
   * - ``csr_part_timeout_i``
     - in
     - wait limit in cycles, 0 for none
   * - ``csr_part_abort_i``
     - in
     - one-cycle software abort, taken before the switch
   * - ``part_csr_busy_o``
     - out
     - command in progress
   * - ``part_csr_done_o``, ``part_csr_error_o``
     - out
     - one-cycle result, in the first idle cycle
   * - ``part_csr_error_code_o``
     - out
     - 0 none, 1 region rejected, 2 timeout, 3 aborted by a fault label or by software,
       valid with the result
   * - ``part_tx_hold_o``
     - out
     - per port, high for the region's ports from the first wait cycle to the publication
       pulse
   * - ``part_fabric_region_base_o``, ``part_fabric_region_mask_o``
     - out
     - the captured region, also read by the fault manager
   * - ``part_fault_region_valid_o``
     - out
     - high in every wait cycle, when an abort can be taken
   * - ``part_fault_switch_o``
     - out
     - one-cycle pulse in the first cycle of the new masks
   * - ``fault_part_published_i``
     - in
     - one-cycle pulse, the update that follows the switch is visible at the ports
   * - ``part_all_free_mask_o``, ``part_fabric_forced_o``
     - out
     - active masks and forced bits, registered

Checker
=======

``uk_part_ctl_chk`` is bound to the unit. It recomputes the region from the region
outputs and checks, among others:

- no port outside the region is ever held, and a hold always covers the whole region;
- masks and forced bits change only in the cycle of the switch pulse, masks of ports
  outside the region never change, and forced bits of boxes with a link outside the
  region never change;
- a switch follows five held cycles with every region port idle and a high drain bit in
  the last of them, and never an abort of either kind or an expired timeout;
- an abort of either kind gives code 3 and an expiry gives code 2 in the next cycle, a
  software abort leaves masks and forced bits as they were and releases the hold, and
  neither a rejection nor an error follows a switch;
- after the switch the hold stays until a publication pulse, falls on the edge that samples
  it with done, and done never comes without it;
- one token per partition, no token in the region at the switch, no new grant to a held
  idle port;
- every partition is whole, bit 0 is free, and every forced bit follows its mask.

The checker also asserts what the unit assumes of the register block (no go while busy,
and stable shadow masks while busy) and of the fault manager (no publication pulse in the
switch cycle).

Unit testbench
==============

``dv/unit/part_smoke`` builds ``uk_part_ctl`` alone at 64 ports with its checker
(``python dv/unit/part_smoke/run_smoke.py``, build folder ``build/part_smoke``). The
testbench plays the transmitters, receivers, fabric, register block and fault manager.
Its fabric keeps its own occupancy per port and drives the drain bit with the fabric's lag.
Its fault manager sends the publication pulse a set number of cycles after the switch
pulse (7 unless a test sets another), and can send stray pulses. A cycle model of the
rules above predicts, in every cycle, the busy, hold, region-valid, switch, done and error
outputs, the code, the masks and the forced bits. The forced bits are computed
pairwise from the masks, and the region rules pairwise over all ports.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``test_split_and_merge``
     - whole network into halves, the lower half into quarters while the upper half is
       never idle, never held and has other shadow masks, both merged back, and 24 random
       valid commands, all under random port activity
   * - ``test_rejected_regions``
     - a current partition larger than the region, a new partition leaving the region,
       ports of a new partition that disagree, and a new mask fixing bit 0, each ending
       with code 1 two cycles after the go, with nothing held or changed
   * - ``test_timeout``
     - expiry with a port that never idles, the switch on the last allowed wait cycle,
       the timeout winning one cycle later, and a long wait with timeout 0
   * - ``test_abort``
     - label abort during the wait, in the cycle of the switch, and while idle or waiting
       for publication, where it is ignored
   * - ``test_user_abort``
     - software abort behind a stopped tile with timeout 0 and the same command passing
       afterwards, in the switch cycle (abort wins) and one cycle later (ignored, done), in
       the check cycle, in every cycle of a 40-cycle wait for publication (ignored), together
       with a label abort and with the timeout's expiry (code 3), and while idle
   * - ``test_hold_until_publication``
     - publication 1, 2, 7, 33, 400 and 1,500 cycles after the switch, the region held and
       busy until then, done on the next edge, stray pulses while idle and while draining
       ignored
   * - ``test_stale_drain``
     - ports idle while flits are still in the fabric for 1 to 6 cycles, and a drain bit
       that is always high while a port is busy
   * - ``test_reset_during_command``
     - reset while waiting with a token held and while waiting for publication, and a
       command taken in the first cycle after reset
   * - ``test_random_commands``
     - 60 commands on random regions with random new masks, some broken, random shadow
       masks outside the region, random timeouts, label and software aborts at random
       cycles, random publication delays and random port activity, reaching all four
       results
   * - ``test_token``
     - one token in one partition, the command waiting for a holder's release and quiet
       time, two tokens after a split, no grant to a held idle port, a grant to a held busy
       port that delays the command, one token again after a merge

Limits
======

- With timeout 0, a region whose tile stops in the middle of a packet, or whose consumer
  holds ``tready`` low, keeps the command waiting until software aborts it.
- After the switch nothing but the publication pulse or a reset ends the command, and a
  software abort is ignored there. The unit relies on the fault manager's own bound for
  its update.
- The unit reads the shadow masks in the check cycle and again in the switch cycle, and
  relies on the register block keeping them stable in between.

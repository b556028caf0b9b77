==================
Partition control
==================

``uk_part_ctl`` owns the active partition map: one free-bit mask per port and the
forced-straight bit of every box. It arbitrates the multicast token of each partition
and carries out the commands that software issues through ``PART_CMD``. A command changes
the masks of one region of ports while the rest of the network keeps running, and
software can abort it until it has switched. The unit is a sequencer and a token arbiter
(``uk_part_ctl_token``).

Command sequence
================

A command names a region, the ports p with ``(p & ~mask) == (base & ~mask)``, and takes
the region's new masks from the shadow registers.

.. csv-table:: States
   :header: state, what happens, leaves when

   ``PART_IDLE``, "no command, the last region kept", "``csr_part_command_valid_i``, region captured"
   ``PART_CHECK``, region rules on the captured region and the shadow masks, "after one cycle, to ``PART_DRAIN``, or to idle with code 1 (rejected) or 3 (software abort)"
   ``PART_DRAIN``, "region's ports held, ``part_fault_region_valid_o`` high","abort, timeout or switch"
   ``PART_PUBLISH``, "new masks active, region still held", "``fault_part_published_i`` after the switch cycle, with done"

A port of the region passes the rules when its current and new masks free no bit that the
region fixes, its new mask frees bit 0, and every neighbour across one of its new free
bits has the same new mask. The region is then a union of whole current partitions and of
whole new partitions.

The switch is taken in a ``PART_DRAIN`` cycle t when every port of the region had
``tx_part_idle_i`` and ``rx_part_idle_i`` high in cycles t-4 to t and neither held the
token nor was in its quiet time, ``fabric_part_drained_i`` is high in t, no abort or
timeout is pending, and ``fault_part_abort_next_i`` is low (a label abort would arrive on
the next edge). The drain bit describes cycles t-4 and t-3, and idle ports inject
nothing and generate no acknowledgment, so a fabric empty then is still empty in t.
Without the five-cycle window, a transmitter that had just sent an acknowledgment could
look idle with that flit still in the fabric. The region is captured a cycle before the
hold, so every drain sample used already covers it.

In the switch cycle the region's masks and the forced bits of every box with both links in
the region are loaded together. A box with one link outside has its stage bit fixed on both
sides by any valid command, so its bit is never written. ``part_fault_switch_o`` is high in
the first cycle of the new masks.

The region stays held until ``fault_part_published_i`` reports that the fault manager's
region update is visible at the ports. That update carries the region's stage-m enables
and generation 0, and without the wait a new packet could be refused or take a path under
the old enables. The pulse comes after every switch, at most 2 x 16,383 + 16 cycles after
it, and after the 13th edge on an idle fault manager (Fault manager, Update sequence). The
hold falls and done is signalled on the edge that samples it. A pulse in the switch cycle
itself is ignored.

Software abort
==============

A ``PART_CMD`` write with bit 30 set while busy reaches the unit as a one-cycle pulse on
``csr_part_abort_i`` in the cycle after the write's access phase. In ``PART_CHECK`` or ``PART_DRAIN`` it ends the command with code 3,
with nothing switched, and the hold falls on the same edge. This is the way out of a
command with timeout 0 behind a stopped tile or a consumer that holds ``tready`` low. In
``PART_PUBLISH`` the old masks are gone, so the abort is ignored and the command ends with
done at the pulse. It is also ignored while idle.

Priorities
==========

.. csv-table::
   :header: same cycle, result

   label or software abort and switch, "code 3, nothing switches"
   timeout and switch, code 2
   abort of either kind and timeout, code 3
   label abort and software abort, "one result, code 3"
   software abort and rejected region, code 3

``fault_part_abort_i`` outside ``PART_DRAIN`` and ``csr_part_abort_i`` outside
``PART_CHECK`` and ``PART_DRAIN`` are ignored.

Multicast token
===============

Each partition has one token, granted round robin among its requesters. A released token
is granted again only after the partition's multicast presence has been low for 8 cycles.
The arbiter reads the active masks, so it follows a command from the cycle after the
switch. A held port whose transmitter is idle takes no new grant, and the switch waits
until no port of the region holds the token or is in its quiet time. After a merge the
partition therefore starts with no holder, and after a split neither half inherits the
other's quiet time.

Ports
=====

.. csv-table::
   :header: signal, dir, meaning

   ``csr_part_command_valid_i``, in, "one-cycle go with ``csr_part_region_base_i`` and ``csr_part_region_mask_i``, taken only in ``PART_IDLE``"
   ``csr_part_free_mask_i``, in, "shadow masks, stable while busy"
   ``csr_part_timeout_i``, in, "wait limit in cycles, 0 for none"
   ``csr_part_abort_i``, in, "one-cycle software abort, taken before the switch"
   ``part_csr_busy_o``, out, command in progress
   "``part_csr_done_o``, ``part_csr_error_o``", out, "one-cycle result, in the first idle cycle"
   ``part_csr_error_code_o``, out, "0 none, 1 region rejected, 2 timeout, 3 aborted by a label or by software"
   ``part_tx_hold_o``, out, "per port, the region's ports from the first wait cycle to the publication pulse"
   "``part_fabric_region_base_o``, ``part_fabric_region_mask_o``", out, "the captured region, also read by the fault manager"
   ``part_fault_region_valid_o``, out, "high in every wait cycle, when an abort can be taken"
   ``part_fault_switch_o``, out, one-cycle pulse in the first cycle of the new masks
   ``fault_part_abort_next_i``, in, "the fault manager's abort condition, a cycle ahead of ``fault_part_abort_i``, no switch while high"
   ``fault_part_published_i``, in, "one-cycle pulse, the update after the switch is visible at the ports"
   "``part_all_free_mask_o``, ``part_fabric_forced_o``", out, "active masks and forced bits, registered"

Checker
=======

``uk_part_ctl_chk`` recomputes the region from the region outputs and asserts, among
others, the following.

* No port outside the region is ever held, and a hold covers the whole region.
* Masks and forced bits change only with the switch pulse, and never outside the region.
* A switch follows five held cycles with every region port idle and the drain bit high in
  the last, and never an abort or an expired timeout.
* Aborts give code 3 and an expiry code 2 in the next cycle, a software abort changes
  nothing and releases the hold, and no rejection or error follows a switch.
* The hold stays until a publication pulse and falls with done on the edge that samples
  it, within 2 x 16,383 + 16 cycles of the switch.
* One token per partition, none in the region at the switch, no grant to a held idle port.
* Every partition is whole, bit 0 is free, and every forced bit follows its mask.
* The register block gives no go while busy and keeps the shadow masks stable, and the
  fault manager sends no pulse in the switch cycle.

Unit testbench
==============

``part_smoke`` (``python dv/unit/run_units.py part_smoke``) runs ``uk_part_ctl`` alone at 64
ports with its checker. The testbench plays the ports, the fabric (with its own occupancy
per port and the fabric's drain lag), the register block and the fault manager (publication
7 cycles after the switch unless a test sets another, and stray pulses). A cycle model
predicts busy, hold, region-valid, switch, done, error, code, masks and forced bits in
every cycle, with the forced bits and the region rules computed pairwise over all ports.

.. csv-table::
   :header: test, what it checks
   :widths: 30, 70

   ``test_split_and_merge``, "halves, quarters of the lower half while the upper half runs, merges and 24 random valid commands under random port activity"
   ``test_rejected_regions``, "four broken regions, each code 1 two cycles after the go with nothing held or changed"
   ``test_timeout``, "expiry behind a busy port, a switch on the last allowed cycle, timeout winning a cycle later, timeout 0"
   ``test_abort``, "label abort while waiting and in the switch cycle, ignored while idle or publishing"
   ``test_user_abort``, "software abort behind a stopped tile with timeout 0, in the switch and check cycles, through a 40-cycle publication wait, with a label abort and with an expiry"
   ``test_hold_until_publication``, "publication 1 to 1,500 cycles after the switch, stray pulses ignored"
   ``test_stale_drain``, "ports idle with flits still in the fabric for 1 to 6 cycles, a drain bit high while a port is busy"
   ``test_reset_during_command``, "reset while waiting with a token held and while publishing, a command in the first cycle after reset"
   ``test_random_commands``, "60 random commands, some broken, with random timeouts, aborts, publication delays and port activity, all four results"
   ``test_token``, "one token per partition, waiting for a release and quiet time, split, merge, no grant to a held idle port"

Limits
======

* With timeout 0, a region whose tile stops mid-packet or whose consumer holds ``tready``
  low waits until software aborts the command.
* After the switch only the publication pulse or a reset ends the command.
* The shadow masks are read in the check cycle and again in the switch cycle, and the
  register block must keep them stable in between.

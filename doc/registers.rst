=========
Registers
=========

Software sees Uckfield-MIN through an APB4 slave with a 12-bit byte address and 32-bit
registers. Every register is word aligned. Every transfer has one wait state, and
``apb_pready_o`` stays low from the assertion of reset up to the 4th rising edge after
its release (interface note, APB timing and Reset). Byte strobes are honoured on writes.
A bit whose strobe is low keeps its value, and an action bit (a commit or go) whose
strobe is low does nothing.

The configuration that the network uses is held in two copies. Software writes a shadow
register, and the shadow is copied to the active state by a commit. Shadow registers read
back the shadow value, which may differ from the state in use. The state in use is read
from separate read-only registers (table below). Read data and ``PSLVERR`` reflect the
state in the wait-state cycle of the transfer, a clearing read clears on the edge that
ends that cycle, and a write takes effect on the edge that completes it.

Register map
============

Addresses are byte offsets from the block's APB base. The access column uses RW (read and
write), RO (read only), WO (write only, reads as 0), RW1C (a written 1 clears the bit) and
RC (a read returns the value and then clears it). A shadow register belongs to the commit
named beside it.

.. list-table::
   :header-rows: 1
   :widths: 8 22 18 52

   * - address
     - name
     - access
     - fields and reset value
   * - 0x000
     - ``ID``
     - RO
     - 0x554B_4D31 ("UKM1")
   * - 0x004
     - ``PARAM``
     - RO
     - [7:0] number of ports, [11:8] number of labels (8), [15:12] log2 of the number of
       ports
   * - 0x008
     - ``VERSION``
     - RO
     - [15:8] major, [7:0] minor version of the block. Reads 0x0000_0100 (version 1.0).
   * - 0x010
     - ``WATCHDOG_LIMIT``
     - RW, shadow of ``CFG_COMMIT``
     - [15:0] credit watchdog limit in cycles, 0 disables it. Reset 512.
   * - 0x014
     - ``RETRANS_TIMEOUT``
     - RW, shadow of ``CFG_COMMIT``
     - [15:0] retransmission timeout in cycles, 0 disables it. Reset 1024.
   * - 0x018
     - ``RETRY_LIMIT``
     - RW, shadow of ``CFG_COMMIT``
     - [3:0] resends before a packet is dropped, 0 is off. Reset 4 (see Retry limit).
   * - 0x01C
     - ``FAULT_THRESHOLD``
     - RW, shadow of ``CFG_COMMIT``
     - [7:0] events that make a label. Reset 4.
   * - 0x020
     - ``LEAK_PERIOD``
     - RW, shadow of ``CFG_COMMIT``
     - [15:0] cycles per leak of one count, 0 means no leak. Reset 4096.
   * - 0x024
     - ``CFG_COMMIT``
     - WO
     - bit 0 copies the five registers above to the active configuration
   * - 0x030
     - ``PART_CMD``
     - WO
     - [5:0] region base, [13:8] region mask (the free bits of the region), bit 30 abort
       (taken only while busy), bit 31 go
   * - 0x034
     - ``PART_STATUS``
     - RO
     - bit 0 busy, bit 1 done, bit 2 error, [9:8] error code. Reset 0.
   * - 0x038
     - ``PART_TIMEOUT``
     - RW
     - [15:0] command timeout in cycles, 0 means none. Reset 0.
   * - 0x040
     - ``FAULT_COMMIT``
     - WO
     - bit 0 applies ``SW_LABEL``, ``STAGEM_BOX_FAULT``, ``STAGE0_BOX_FAULT`` and
       ``STAGEM_FORCE``
   * - 0x044
     - ``STAGEM_FORCE``
     - RW, shadow of ``FAULT_COMMIT``
     - bit 0 enables every healthy stage-m box. Reset 0.
   * - 0x048
     - ``STAGEM_BOX_FAULT``
     - RW, shadow of ``FAULT_COMMIT``
     - bit b marks stage-m box b faulty, so it is bypassed. Reset 0.
   * - 0x04C
     - ``STAGE0_BOX_FAULT``
     - RW, shadow of ``FAULT_COMMIT``
     - bit b marks stage-0 box b faulty, so it is bypassed. Reset 0.
   * - 0x050
     - ``STAGEM_ENABLE``
     - RO
     - published stage-m enables, one bit per box. Reset 0.
   * - 0x054
     - ``STAGE0_BYPASS``
     - RO
     - published stage-0 bypasses, one bit per box. Reset 0.
   * - 0x058
     - ``STAGEM_ACTIVE``
     - RO
     - stage-m boxes that the fabric has in the path now, without those whose leave is
       in its last steps (fabric note, Bypass). Reset 0.
   * - 0x05C
     - ``STAGE0_ACTIVE``
     - RO
     - stage-0 boxes that the fabric has in the path now (1 means in the path). Reset
       all ones.
   * - 0x060
     - ``CRITERION_FAIL``
     - RO
     - [27:0] one bit per pair of labels that fails the criterion. Reset 0.
   * - 0x064
     - ``FAULT_STATUS``
     - RO
     - bit 0 cube_0 lost, bit 1 label overflow. Reset 0.
   * - 0x06C
     - ``OVERFLOW_EVENT``
     - RC
     - box FIFO overflow record, same layout as ``FIREWALL_EVENT``. Reset 0.
   * - 0x070
     - ``IRQ_STATUS``
     - RW1C
     - one bit per interrupt source (table below). Reset 0.
   * - 0x074
     - ``IRQ_ENABLE``
     - RW
     - [8:0] same bits as ``IRQ_STATUS``. Reset 0.
   * - 0x078
     - ``FIREWALL_EVENT``
     - RC
     - bit 31 valid, [18:16] stage, [12:8] box, bit 4 input, [3:0] count of later events,
       saturating at 15. Reset 0.
   * - 0x080 + 4a
     - ``SW_LABEL[a]``, a = 0 to 7
     - RW, shadow of ``FAULT_COMMIT``
     - bit 31 valid, bit 30 box, [10:8] stage (1 to m), [5:0] link. Reset 0.
   * - 0x0A0 + 4a
     - ``LABEL[a]``
     - RO
     - published label a, same layout as ``SW_LABEL``. Reset 0.
   * - 0x0D0
     - ``LINK_EVENT_PORTS_LO``
     - RO
     - bit p is set while ``LINK_EVENT[p]`` is nonzero, ports 0 to 31. Reset 0.
   * - 0x0D4
     - ``LINK_EVENT_PORTS_HI``
     - RO
     - bit p - 32 is set while ``LINK_EVENT[p]`` is nonzero, ports 32 to 63. Reset 0.
   * - 0x0D8
     - ``PORT_FAULT_LO``
     - RO
     - bit p is set while the injection or ejection link of port p is counted at the
       error threshold, ports 0 to 31. Reset 0.
   * - 0x0DC
     - ``PORT_FAULT_HI``
     - RO
     - the same for ports 32 to 63, in bit p - 32. Reset 0.
   * - 0x0E0
     - ``WATCHDOG_LIMIT_ACTIVE``
     - RO
     - watchdog limit in use, layout of ``WATCHDOG_LIMIT``. Reset 512.
   * - 0x0E4
     - ``RETRANS_TIMEOUT_ACTIVE``
     - RO
     - retransmission timeout in use. Reset 1024.
   * - 0x0E8
     - ``RETRY_LIMIT_ACTIVE``
     - RO
     - retry limit in use. Reset 4.
   * - 0x0EC
     - ``FAULT_THRESHOLD_ACTIVE``
     - RO
     - fault threshold in use. Reset 4.
   * - 0x0F0
     - ``LEAK_PERIOD_ACTIVE``
     - RO
     - leak period in use. Reset 4096.
   * - 0x100 + 4p
     - ``PART_MASK[p]``, p = 0 to 63
     - RW, shadow of ``PART_CMD``
     - [5:0] free-bit mask of port p. Bit 0 always reads 1. Reset 0x3F.
   * - 0x200 + 4p
     - ``PART_MASK_ACTIVE[p]``
     - RO
     - active free-bit mask of port p. Reset 0x3F.
   * - 0x300 + 4p
     - ``STATUS_COUNT[p]``
     - RC
     - [15:0] packets of port p refused at the ingress (status codes 1 and 2), [31:16]
       packets of port p reported with any other code. Each half saturates at 0xFFFF.
       Reset 0.
   * - 0x500 + 4p
     - ``LINK_EVENT[p]``
     - RW1C
     - events on the injection link of port p in [3:0] and on its ejection link in
       [11:8], each as bit 0 parity, bit 1 misroute, bit 2 watchdog, bit 3 overflow.
       Reset 0.

Bits that are not listed read as 0 and ignore writes. The write-only registers read as 0.
At sizes below 64 ports, the per-port registers above the last port are unmapped, and
the box and port bits above the last box or port read as 0.

.. list-table:: Interrupt sources (``IRQ_STATUS`` and ``IRQ_ENABLE``)
   :header-rows: 1

   * - bit
     - set by
   * - 0
     - a firewall drop in any box (the event that ``FIREWALL_EVENT`` records)
   * - 1
     - a commit or a fault-manager update that changes a published label
   * - 2
     - a label that the fault manager cannot hold (label overflow)
   * - 3
     - a partition command that ends without error
   * - 4
     - a partition command that ends with an error
   * - 5
     - an ingress status report on any port
   * - 6
     - an injection or ejection link event on any port (the events of ``LINK_EVENT``)
   * - 7
     - a flit dropped at a full box FIFO (the event that ``OVERFLOW_EVENT`` records)
   * - 8
     - a port link whose error count reaches the threshold (a bit of ``PORT_FAULT_LO`` or
       ``PORT_FAULT_HI`` rising)

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE`` and is a level. A source sets its bit
in the cycle after its event reaches the register block, whether or not the bit is
enabled.

Shadow and active state
=======================

.. list-table::
   :header-rows: 1

   * - shadow
     - taken by
     - state in use read from
   * - ``WATCHDOG_LIMIT`` to ``LEAK_PERIOD``
     - ``CFG_COMMIT``
     - ``WATCHDOG_LIMIT_ACTIVE`` to ``LEAK_PERIOD_ACTIVE``
   * - ``PART_MASK[p]``
     - ``PART_CMD`` with go, for the ports of its region
     - ``PART_MASK_ACTIVE[p]``
   * - ``SW_LABEL[a]``
     - ``FAULT_COMMIT``
     - ``LABEL[a]``
   * - ``STAGEM_FORCE``, ``STAGEM_BOX_FAULT``
     - ``FAULT_COMMIT``
     - ``STAGEM_ENABLE`` (the result, not the copy)
   * - ``STAGE0_BOX_FAULT``
     - ``FAULT_COMMIT``
     - ``STAGE0_BYPASS``

A ``CFG_COMMIT`` copies all five shadows in the edge that completes its write, so the
``_ACTIVE`` registers read the new values from the next access on. A write to a shadow
register is never refused for its value. The watchdog rule below is applied at the
commit.

Errors
======

The slave answers ``PSLVERR`` and changes nothing in these cases:

- an address that is not in the map, including one that is not word aligned;
- a write to a read-only (RO) or clear-on-read (RC) register;
- a write with ``PPROT[0]`` low (an unprivileged access);
- a write to ``PART_MASK`` or ``PART_TIMEOUT`` while ``PART_STATUS`` shows busy, and a
  write to ``PART_CMD`` while busy that does not set bit 30 (abort), busy being taken
  in the wait-state cycle of the write;
- a ``CFG_COMMIT`` or ``FAULT_COMMIT`` refused by the watchdog rule below.

Reads by unprivileged masters are allowed, and a clearing read clears whatever its
privilege. A commit or go whose action bit is written as 0 is not an error and does
nothing.

Watchdog and faults
===================

A stage-m box is switched into or out of the path only at a worm boundary. If the tail of
a worm is lost on an injection link, only the credit watchdog of that link ends the worm,
so with a watchdog limit of 0 the switch would wait for ever. The block therefore never
lets the watchdog be off while faults are in use:

- A ``CFG_COMMIT`` whose ``WATCHDOG_LIMIT`` shadow is 0 is refused while faults are in
  use.
- A ``FAULT_COMMIT`` is refused while ``WATCHDOG_LIMIT_ACTIVE`` is 0 and the fault shadow
  holds a label, a stage-m or stage-0 box fault bit, or ``STAGEM_FORCE``.

A label counts only when the fault manager would hold it, which is when its valid bit is
set and its stage lies between 1 and m. ``STAGEM_FORCE`` counts because it switches
stage-m boxes too. Faults are in use when the last ``FAULT_COMMIT`` that was taken held
any of these, or when a ``LABEL`` register has its valid bit set, or when
``STAGEM_ENABLE`` or ``STAGE0_BYPASS`` is nonzero. The published registers lag a commit
(see below), so after a commit that clears every fault the watchdog can be turned off
once ``LABEL``, ``STAGEM_ENABLE`` and ``STAGE0_BYPASS`` read 0.

Labels that the fault manager makes from error counts are not refused. A parity or
misroute label made while the watchdog is off can therefore still start a stage-m switch
that waits for ever, and software that runs with the watchdog off must accept that.

Retry limit
===========

The retry limit drops the oldest packet outstanding to a destination at the expiry of its
own retransmission timer that follows that many resends by such expiries, and reports it
with ingress status code 4. It resets to 4. Four expiries at the reset timeout of 1,024
cycles take 4,096 cycles. A flow that recovers within the recovery bound of 1,500 cycles
gets its acknowledgment after at most 1,500 cycles plus a resend round trip of about 60
cycles, well inside that time, so no packet of such a flow is reported. A pair that never recovers, for example across a
purged link that the fault manager could not label, is reported instead of resending for
ever. A consumer that holds ``tready`` low for longer than the limit times the timeout can
see a packet reported with code 4 that its receiver still delivers later. Software that
must avoid this raises the limit or the timeout, or writes 0 to turn the limit off.

Partition commands
==================

A partition command changes the free-bit masks of one region of ports. Software writes
the new masks into ``PART_MASK`` for every port of the region and then writes
``PART_CMD`` with the region and bit 31 set. A region is the set of ports p with
``(p & ~mask) == (base & ~mask)``. The command is accepted when the region is a union of
whole current partitions and of whole new partitions, and when every new mask leaves
bit 0 free. Otherwise it ends with error code 1 and nothing changes. An accepted command
holds the ingress of the region, waits until the region is drained, switches the region's
masks, enables and generations, and releases the ingress. Ports outside the region are
never held.

``PART_STATUS`` shows busy from the go until the result is visible, so software can poll
for busy low and then read done and error. Done and error stay set until the next go.
While busy, the shadow masks, the timeout and the command cannot be written (see
Errors), except for an abort. ``CFG_COMMIT`` and ``FAULT_COMMIT`` are taken while a command
is busy.

After the switch the region stays held until the fault manager has published the update
that follows the switch (the region's stage-m enables and generation 0 for its ports) and
the ports see it. Only then is the command done and busy cleared. The fault manager
publishes after every switch, at most 2 x 16,383 + 16 cycles after it, and the wait
depends neither on fault changes of other partitions nor on their traffic (see the fault
manager note).

.. list-table:: Partition command error codes
   :header-rows: 1

   * - code
     - meaning
   * - 0
     - no error
   * - 1
     - region rejected: the region does not hold whole current and new partitions, or a
       new mask fixes bit 0
   * - 2
     - timeout: the region did not drain within ``PART_TIMEOUT`` cycles, nothing switched
   * - 3
     - aborted: a fault label inside the region, or a software abort, arrived before the
       switch, nothing switched

A label that covers a link of the region, from a ``FAULT_COMMIT`` or from the error
counts, aborts a waiting command when the fault manager has put out the label's first step
(its dead marks) but not yet its second (the label in ``LABEL``) in a cycle of the wait.
The wait runs from the 2nd edge after the go up to the switch cycle, the cycle before the
7th edge on an idle region. The first step of a commit appears after the 6th edge from
its write and the label after the 14th, or later when stage-m boxes have to switch in
first (see fault configuration). On an idle region, counting edges from the go:

- a ``FAULT_COMMIT`` that completes on the 2nd edge after the go or later never aborts the
  command, because its first step comes after the switch. One completing on the 1st edge,
  which one APB port cannot do, puts its first step out on the switch edge and aborts it,
  because the controller takes no switch while the fault manager prepares a first step
  for the region. The fault manager cuts its update short at the
  switch and runs it again after the region's update, so the label appears in ``LABEL``
  after the command is done and is published under the new partitions;
- a ``FAULT_COMMIT`` that completes 1 to 11 edges before the go always aborts it;
- an earlier one aborts it when its label appears in ``LABEL`` after the 2nd edge, and
  does not when the label appears before. Such a label is an ordinary label, and the
  update after the switch takes it into the new partitions. For a label that appears on
  the 2nd edge itself, the edge on which the hold begins, either result is allowed.

The label is published in every case. Once the masks have switched, a command is no
longer aborted, neither by a label nor by software.

Abort
-----

A ``PART_CMD`` write with bit 30 set while ``PART_STATUS`` shows busy aborts the command.
Such a write is never refused for being made while busy, and its other bits are ignored
(bit 31 starts no command). A command that has not switched ends with error code 3, its
region keeps its old masks and is released, and interrupt bit 4 is set. This ends a
command that waits for ever with ``PART_TIMEOUT`` at 0, for example behind a stopped tile.
Once the masks have switched an abort has no effect, and the command ends with done when
the fault manager has published. While not busy, bit 30 does nothing and is not an error,
and a write with bits 30 and 31 set starts a command as if bit 30 were clear. A write
whose byte strobe 3 is low sets neither bit, so while busy it is refused like any other
``PART_CMD`` write. An unprivileged write is refused as any write is.

Counting rising edges from the one that completes the ``PART_CMD`` go on an idle region,
the masks change on the 7th. An abort write that completes on the 6th edge or earlier
meets the command before the switch (on the 6th edge it reaches the controller in the
switch cycle, and the abort wins). One that completes on the 7th edge or later comes after
the switch and has no effect. ``PART_STATUS`` returns the error to a read whose setup
phase ends on the 2nd edge after the abort write completes or later (interface note,
Partition commands).

Fault configuration
===================

``FAULT_COMMIT`` copies the software labels, both box fault masks and the force bit into
the fault manager, which publishes in two steps (``doc/fault_mgr.rst``). Dead links and
newly needed stage-m enables go out first. Labels, the other enables, stage-0 bypasses
and generations follow together once the fabric reports every box switched. Counting
rising clock edges from the one that completes the ``FAULT_COMMIT`` write, with no box to
switch, the first step appears after the 6th edge, the labels after the 14th and
``CRITERION_FAIL`` after the 16th. The ports see each step one edge later (interface
note, Ingress). A partition command switches ``PART_MASK_ACTIVE`` after
the 7th edge from its write on an idle region, and the region's generations restart at 0
one edge later. With no stage-m box to switch, the command reports done on the 21st edge,
the edge that samples the fault manager's published pulse. The control unit test
``test_publication_latency`` measures these numbers (``make test``) on the fault
manager's own outputs, before the register stage that delays the published state on its
way to the ports.

- A label is held only when its valid bit is set and its stage lies between 1 and m.
  Any other label reads back from ``LABEL`` as 0.
- A box label covers both output links of its box. At stages 1 to m-1 they differ in bit
  ``stage`` of the link. At stage m they differ in bit 0. Stage-m box faults are
  normally declared in ``STAGEM_BOX_FAULT`` instead.
- Stage-0 box b is bypassed when bit b of ``STAGE0_BOX_FAULT`` is set.
- Stage-m box b is enabled when it is healthy and either ``STAGEM_FORCE`` is set, or the
  partition of port 2b holds a valid label, a purged link or a bypassed stage-0 box. A
  label belongs to a partition when the number of a link that it covers is a port of
  that partition, and a purged link belongs to the partition of the port with its
  number.
- The generation of a port is bumped (modulo 4) when a commit changes the labels,
  enables or bypasses of its partition. A port whose free-bit mask changes restarts at
  generation 0, so all ports of a new partition agree.
- Bit 0 of ``FAULT_STATUS`` is set while some partition holds both a faulty stage-m box
  and a faulty stage-0 box.
- The label event interrupt is raised by a commit that changes a published label.

``CRITERION_FAIL`` holds one bit per pair of valid labels a < b, at index
``a*(15-a)/2 + b-a-1``. The criterion is the one of "Interconnection Networks", section
4.3. For labels A = (i, a) and B = (j, b) with j <= i, the pair fails when
``a[m-1..i] = b[m-1..i]`` and ``a[j-1..1] ~a[0] = b[j-1..1] b[0]``, bits that a box label
leaves free being ignored. Such a pair leaves some source and destination with both the
primary and the secondary path cut.

``FAULT_STATUS`` bit 1 is set when the fault manager has a label to add and all eight
entries are taken. The link is then purged (dead without a label). Path selection treats
a purged link like a labelled one: a pair across it takes its other path when that is
clear and is refused, reported unreachable, when it is not. A purge or its release bumps
the generation of the partitions whose pairs it changes.

Event registers
===============

``FIREWALL_EVENT`` and ``OVERFLOW_EVENT`` each keep the first event after they were last
read and count the later ones. The record takes an event one cycle after the fabric
reports it. When several box inputs report in one cycle, the lowest stage is recorded,
then the lowest box input (box in [12:8], input in bit 4), and the others are counted.

``LINK_EVENT[p]`` collects the events of the two links that belong to port p. The
injection link carries flits from the port's transmitter into the fabric and the
ejection link carries them out to its receiver. Parity and misroute are reported by the
receiving end of the link, watchdog by the sending end, and overflow (a flit dropped at a
full FIFO) by the receiving end. The block ORs the events of both ends of a link before
they reach the register block and the fault manager, so every bit has a source:

.. list-table::
   :header-rows: 1

   * - bit
     - event
     - reported by
   * - 0
     - injection link parity error
     - the stage-m input that receives the link
   * - 1
     - injection link misroute
     - the stage-m input that receives the link
   * - 2
     - injection link watchdog expiry
     - the port's transmitter
   * - 3
     - injection link overflow
     - the stage-m input that receives the link
   * - 8
     - ejection link parity error
     - the port's receiver
   * - 9
     - ejection link misroute
     - the port's receiver
   * - 10
     - ejection link watchdog expiry
     - the ejection link's sender, the stage-0 box, or the stage-1 box behind a bypassed
       stage-0 box
   * - 11
     - ejection link overflow
     - the port's receiver

Two reconfigurations also report misroutes on healthy links. A stage-0 bypass that
changes under traffic drops the heads that were already past stage 1 at a port of that
box as ejection misroutes (bit 9), and a stage-m box that is cut drops the heads already
committed to its exchange as injection misroutes (bit 1). Both set interrupt bit 6 and
count towards ``PORT_FAULT``, and the packets are resent.

``LINK_EVENT_PORTS_LO`` and ``LINK_EVENT_PORTS_HI``, ``PORT_FAULT_LO`` and
``PORT_FAULT_HI`` and interrupt bits 6 and 8 follow these bits, and take the fabric's
events exactly as the ports' own. Labels never cover these links, so these bits,
``PORT_FAULT_LO``, ``PORT_FAULT_HI`` and interrupt bits 6 and 8 are how software learns of
a fault on them. Events on the links inside the fabric go to the fault manager and appear
as labels.

The fault manager counts the events of every injection and ejection link with the same
leaky counter as a fabric link, against ``FAULT_THRESHOLD`` and ``LEAK_PERIOD``:

- a cycle with any event on the link adds one, and the count stops at the threshold;
- a leak tick takes one from every nonzero count, and an event in a tick cycle cancels
  the tick for that link;
- a threshold of 0 keeps every bit at 0.

The ``PORT_FAULT`` bit of a port is set while the count of either of its links is at or
above the threshold. A count at the threshold falls below it at the next leak tick, so
the bit falls then unless a new event comes. Counting rising clock edges from the one
that samples the event that brings a count to the threshold, the bit reads 1 and
``IRQ_STATUS`` bit 8 is set after the 3rd edge. Software finds the link and the kind of
event in ``LINK_EVENT[p]``.

Hardware updates and software writes
====================================

Where hardware and software meet on one field in the same cycle, nothing is lost:

.. list-table::
   :header-rows: 1

   * - register
     - in the same cycle as
     - outcome
   * - ``IRQ_STATUS``
     - a write-one-to-clear (its completing cycle) and a new event of the same bit
     - the bit stays set
   * - ``LINK_EVENT[p]``
     - a write-one-to-clear (its completing cycle) and a new event of the same bit
     - the bit stays set
   * - ``STATUS_COUNT[p]``
     - the clearing read (its wait-state cycle) and a report of port p
     - the read returns the count before the report, and the half of that report starts
       again at 1
   * - ``FIREWALL_EVENT``, ``OVERFLOW_EVENT``
     - the clearing read (its wait-state cycle) and an event reaching the record
       (reported by the fabric in the setup cycle of the read)
     - the read returns the old record and the event starts a new one
   * - ``FAULT_STATUS`` bit 1
     - the write that clears ``IRQ_STATUS`` bit 2 and a new overflow
     - the bit stays set
   * - active configuration
     - ``CFG_COMMIT`` and a running partition command
     - the commit is taken, and the command goes on with the new values
   * - fault manager
     - ``FAULT_COMMIT`` and a running partition command
     - the commit is taken, and a new label inside the command's region aborts it
       (error code 3) when its first step is out before the switch and its second is not
       yet out when the hold begins (see partition commands)
   * - fault manager
     - a ``FAULT_COMMIT`` while the previous one is still being published
     - both are applied in order, and the published state ends at the second
   * - partition command
     - a ``PART_CMD`` abort and the switch (abort write completing on the 6th edge after
       the go on an idle region)
     - the abort wins, code 3, nothing switched
   * - partition command
     - a ``PART_CMD`` abort and the expiry of ``PART_TIMEOUT``
     - code 3
   * - partition command
     - a ``PART_CMD`` abort and a label abort
     - one result, code 3

``FAULT_STATUS`` bit 1 is cleared only by clearing ``IRQ_STATUS`` bit 2. Shadow
registers are written only by software, so a shadow write never races with the
hardware.

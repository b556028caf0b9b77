======================
Uckfield-MIN interface
======================

Uckfield-MIN connects 64 tiles. Each tile owns one ingress port, where it offers packets
on AXI4-Stream, and one egress port, where it receives them. Software configures the
block through an APB4 slave. Everything runs on ``clk_i`` (80 MHz) and is reset by the
active-low asynchronous ``rst_ni``, whose release is synchronized inside the block.

This note is the specification that the reference model and the tests are written
from. The plan behind it is the architecture note (``doc/architecture.rst``).

Ports
=====

Per-port signals are packed arrays indexed by port number (``[NumPorts-1:0]``). The
clock, the reset, the APB signals and ``irq_o`` are single. The port count is the package
constant ``uk_pkg::NumPorts``, 64 for the product. It is set at build time by the define
``UK_NUM_PORTS`` (for example ``+define+UK_NUM_PORTS=8`` in Verilator or
``-DUK_NUM_PORTS=8`` in slang), not by a module parameter.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width per port
     - meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``tile_tx_tvalid_i``
     - in
     - 1
     - ingress beat valid
   * - ``tx_tile_tready_o``
     - out
     - 1
     - ingress beat accepted
   * - ``tile_tx_tdata_i``
     - in
     - 32
     - payload word
   * - ``tile_tx_tlast_i``
     - in
     - 1
     - last payload word of the packet
   * - ``tile_tx_tdest_i``
     - in
     - 6
     - destination port, sampled on the first beat
   * - ``tile_tx_tuser_i``
     - in
     - 6
     - broadcast mask, sampled on the first beat, zero for unicast
   * - ``tx_tile_status_valid_o``
     - out
     - 1
     - one-cycle report of a refused, aborted or undeliverable packet
   * - ``tx_tile_status_code_o``
     - out
     - 3
     - report code (table below)
   * - ``tx_tile_status_dest_o``
     - out
     - 6
     - destination of the reported packet
   * - ``rx_tile_tvalid_o``
     - out
     - 1
     - egress beat valid
   * - ``tile_rx_tready_i``
     - in
     - 1
     - egress beat accepted
   * - ``rx_tile_tdata_o``
     - out
     - 32
     - payload word
   * - ``rx_tile_tlast_o``
     - out
     - 1
     - last payload word
   * - ``rx_tile_tid_o``
     - out
     - 6
     - source port
   * - ``rx_tile_tuser_o``
     - out
     - 2
     - bit 1 multicast copy (on every beat of the packet), bit 0 error (on the last beat
       only, zero on the others)
   * - ``apb_psel_i``
     - in
     - 1
     - APB4 select
   * - ``apb_penable_i``
     - in
     - 1
     - APB4 enable, high in the access phase
   * - ``apb_pwrite_i``
     - in
     - 1
     - write when high
   * - ``apb_paddr_i``
     - in
     - 12
     - byte address (register map in ``doc/registers.rst``)
   * - ``apb_pwdata_i``
     - in
     - 32
     - write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - write byte strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - protection, bit 0 privileged
   * - ``apb_pready_o``
     - out
     - 1
     - transfer complete
   * - ``apb_prdata_o``
     - out
     - 32
     - read data
   * - ``apb_pslverr_o``
     - out
     - 1
     - transfer refused (register note, Errors)
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Reset is described in its own section below.

Ingress
=======

A packet is 1 to 16 beats. The destination and broadcast mask are taken from the first
beat. A packet with a zero broadcast mask is unicast to ``tdest``. A packet with a
nonzero mask is a multicast to the subcube of ports that agree with ``tdest`` in every
bit where the mask, after it is ANDed with the source's free-bit mask, is zero. The
source itself is a member when it lies in that subcube.

The ingress accepts one beat per cycle when the network has room. A packet is refused
whole, with no beat reaching any egress, when its destination lies outside the source's
partition or when the pair is unreachable under the current fault labels. A refused
packet is still consumed at the ingress and reported once on the status port. A multicast
is refused whole when the pair of the source and ``tdest`` is unreachable. Otherwise it
goes to its reachable members, and each member without a path is given up and reported
with code 5. The ports see the first step of a fault update after the 7th edge from the
``FAULT_COMMIT`` write and the second step after the 15th (register note, Fault
configuration). A first beat is refused or sent under the state that its port sees, so a
packet at the ingress during an update may meet either state. A pair whose
only clean path in either direction needs a stage-m box that is enabled but not yet
switched into the path is not refused. Its packet waits at the ingress until the box is in
the path, and later packets of the same ingress wait behind it. A source learns that the
box is in the path from the fabric's flag, one cycle after the fabric has set it, and a
box that leaves drops its flag at least one cycle before it can no longer return, so a
head on the exchange path always finds its box (fabric note, Bypass). A stage-m box that
a fault update declares faulty is cut from the path in the update's first step but stays
enabled at the ports until its second step, so a packet that waits for that box is sent or
refused under the labels of the second step.

.. list-table:: Ingress status codes
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 1
     - outside
     - destination outside the source's partition, packet refused
   * - 2
     - unreachable
     - pair unreachable under the fault labels, packet refused
   * - 3
     - overlength
     - 17th beat seen, packet aborted in flight and the rest discarded up to ``tlast``
   * - 4
     - undeliverable
     - retry limit reached (the limit is 4 after reset, see the end-to-end protocol), one
       report with ``tdest`` for a multicast, whichever members had acknowledged
   * - 5
     - dropped
     - outstanding packet dropped because its pair became unreachable, or multicast member
       given up because it has no path (the member's port is reported); the packet may
       already have been delivered, or still be delivered to a member whose data path is
       clean
   * - 6
     - memory error
     - uncorrectable word in the retransmission buffer, packet not resent

Egress
======

The egress delivers the payload words of each data packet in order, with ``tid`` set to
the source and ``tuser[1]`` set when the source took the packet as a multicast. This
includes a copy that a member receives in the unicast space (see the end-to-end protocol).
Header and CRC trailer are not delivered. Beats of one packet are contiguous: once the
first beat is valid, no beat of another packet appears before ``tlast``. A packet whose
CRC fails, which carries poison, or which was closed by an abort ends with ``tuser[0]``
set on its last beat. A consumer must discard such a packet, and the block delivers a good
copy later by retransmission.

Per source and destination pair, good packets are delivered exactly once and in ingress
order unless the pair is reported unreachable. Packets from different sources reach one
egress in an order that is free.

Every egress output (``tvalid``, ``tdata``, ``tlast``, ``tid`` and ``tuser``) comes
straight from a flop, and all five change together. ``tile_rx_tready_i`` reaches flops
only, so the consumer may drive it late in the cycle. A beat that is valid stays valid
and unchanged until it is taken.

The receiver counts one overflow event (``LINK_EVENT`` bit 11 of its port) for every flit
that reaches its full input FIFO. Such a flit is dropped without a credit, and the
sender's watchdog restores the credit. A packet that lost a flit this way ends with
``tuser[0]`` set and is delivered again by retransmission.

Links and flits
===============

Every link carries one flit per cycle forward and, per VC, one credit, an empty bit and a
blocked bit back. VC 0 carries data packets and VC 1 acknowledgments.

.. list-table:: Flit (``uk_flit_t``, 39 bits, MSB first)
   :header-rows: 1

   * - field
     - width
     - meaning
   * - valid
     - 1
     - flit present
   * - vc
     - 1
     - 0 data, 1 acknowledgment
   * - head
     - 1
     - first flit of a packet
   * - tail
     - 1
     - last flit of a packet
   * - poison
     - 1
     - body parity failed upstream, or the worm was aborted
   * - frame_parity
     - 1
     - odd parity over vc, head, tail and poison
   * - data
     - 32
     - header, payload word or CRC
   * - data_parity
     - 1
     - odd parity over data

A data packet is one head flit carrying the header, 1 to 16 payload flits and a tail flit
carrying the CRC-32. The CRC is zlib's CRC-32 over the header and payload words, each word
taken in little-endian byte order. An acknowledgment is one flit with head and tail set.
An aborted packet ends with a tail flit whose poison bit is set. Boxes never modify a flit
except to set poison, so the CRC covers the header end to end.

.. list-table:: Header (``uk_header_t``)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 31
     - type
     - 0 data, 1 acknowledgment
   * - 30
     - space
     - 0 unicast, 1 multicast sequence space
   * - 29:24
     - dest
     - destination port
   * - 23:18
     - source
     - source port
   * - 17:12
     - bcast
     - broadcast mask of a data packet; CRC-6 of an acknowledgment
   * - 11
     - path
     - 1 takes the stage-m exchange (secondary path)
   * - 10
     - retransmit
     - data: resent copy; acknowledgment: error answer to a multicast copy
   * - 9
     - resync
     - receiver restarts its expected number from this packet
   * - 8:2
     - seq
     - sequence number (unicast uses the low bits, and bit 8 marks a multicast copy sent
       in the unicast space)
   * - 1:0
     - gen
     - sender's generation

The acknowledgment CRC-6 uses the polynomial x^6 + x + 1 with a zero initial value, over
the 26 bits ``{header[31:18], header[11:0]}``, most significant bit first. A receiver
discards an acknowledgment whose CRC-6 fails.

Routing
=======

Stages are numbered from m (6) at the inputs to 0 at the outputs. Link j at the output of
stage i carries label j. A stage-i box (0 <= i < m) pairs labels that differ in bit i and
sends a head to output label with bit i equal to destination bit i, or to both when
broadcast bit i is set. A stage-m box pairs labels that differ in bit 0 and exchanges
when the path bit is set.

The primary path from S to D uses stage-i output link ``d[m-1..i] s[i-1..0]``. The
secondary path uses ``d[m-1..i] s[i-1..1] ~s0`` and exists only when the stage-m box of S
is enabled. When the stage-0 box of D is bypassed a path is usable only if its stage-1
output link already equals D. A path is clean when no label covers any of its links and
none of its links is purged. The primary path is used when it is clean and usable,
otherwise the secondary path, otherwise the pair is unreachable. A pair is unreachable
when either its data path (S to D) or its acknowledgment path (D to S) is unavailable.

A purged link is one that the fault manager declared dead without a label, because all
eight label entries were taken (``FAULT_STATUS`` bit 1). It is treated exactly like a
labelled link. The purged links are published together with the labels, and a purge or
its release bumps the generation of every partition whose pairs it changes, as a label
change does. A purged link enables the stage-m boxes of its partition as a label does
(``doc/registers.rst``, fault configuration), so a pair across it can take its secondary
path also in a partition without labels. Packets outstanding to a pair that becomes unreachable this way are dropped
and reported with code 5, as for labels.

Multicast takes the primary tree. Members whose unicast path is not the primary path
receive unicast copies instead. A receiver checks a data head's ``dest`` against its own
port in every bit that ``bcast`` leaves clear.

Partitions
==========

Each port has a 6-bit free-bit mask, and bit 0 is always free. Port q is in the partition
of port p when ``(q & ~mask[p]) == (p & ~mask[p])``. A box at stage i (1 <= i < m) is
forced straight when bit i is fixed for its upper link's port. A forced box drops every
head that asks for its exchange or broadcast and reports the event.

Partition commands
------------------

A partition command changes the masks of one region, the ports p with
``(p & ~mask) == (base & ~mask)``, while the other ports keep running. The new masks come
from ``PART_MASK`` of the region's ports. The command is rejected with code 1, with no
port held and nothing changed, unless the region is a union of whole current partitions
and of whole new partitions and every new mask leaves bit 0 free.

A valid command runs in three steps:

#. Hold. The region's ingress ports take no new packet (``tready`` stays low for a first
   beat). A packet whose first beat was accepted before the hold is taken to its end.
   Ports outside the region are never held.
#. Drain. The command waits until, for five consecutive cycles, every port of the region
   has nothing outstanding, no packet in its ingress, no acknowledgment to send or to
   deliver and an empty receiver, no port of the region holds the multicast token or is
   in its quiet time, and the fabric reports the region empty in the last of these
   cycles.
#. Switch. The masks of the region's ports and the forced bits of every box with both
   links in the region change in one cycle. No box with a link outside the region
   changes. The region stays held until the fault manager's update that follows the
   switch is visible at the ports, then the command is done.

The switch is taken at the earliest in the 5th cycle of the hold, and the new masks are
active from the next cycle. Counting rising edges from the one that completes the
``PART_CMD`` write, the hold begins on the 2nd edge, and on a region that is already idle
the masks change on the 7th edge.

After the switch the fault manager publishes the region's stage-m enables, from the
published labels and purged links that lie in each new partition, and generation 0 for
every port whose mask changed. It does so after every switch, also when nothing changes.
The region stays held until that update is visible at the ports. The fault manager
reports this with a one-cycle pulse, and the hold ends and the command reports done on
the edge that samples it. No first beat of the region is therefore accepted before its
ports see the new enables and generations, and no pair of the region is refused for want
of a stage-m box that the update enables. A fault change of another partition that is
still waiting is published after this update and never delays it.

On a region that is already idle, with no stage-m box to switch, the command reports done
on the 21st edge from the ``PART_CMD`` write (measured by the control unit test
``test_publication_latency`` and, at the ports, by ``test_partition_command_edges``,
both in ``make test``). An update that switches stage-m boxes waits for the fabric
to do so at worm boundaries, and the fault manager bounds that wait, so a command that
has switched is done at most 2 x 16,383 + 16 cycles after the switch, whatever the
traffic of other partitions (fault manager note, update sequence).

``PART_TIMEOUT`` limits the wait. When it is T (not 0) and the switch has not been taken
in the first T cycles of the hold, the command ends with code 2 and nothing switched. The
command ends with code 2 in cycle T + 1 of the hold, and a switch due in that cycle is not
taken, so on an idle region 5 is the least T that switches.

A fault label in the region ends the command with code 3 and nothing switched when, in a
cycle of the wait, the fault manager has put out the label's dead marks (its first step)
but not yet the label itself (its second step). A label whose first step comes after the
switch does not end the command, and is published after done under the new partitions.
A first step on the edge on which the masks would switch also ends the command, because
the controller takes no switch while the fault manager prepares a first step for the
region. On an idle region a ``FAULT_COMMIT`` that completes on the 2nd edge after the go
or later therefore never aborts the command. The register note (partition commands) gives the edges for earlier commits.

``PART_STATUS`` holds a result from the edge after the command reports it. A read returns
it when the edge that ends the read's setup phase (edge 1 of APB timing) is that edge or a
later one, and a read whose setup phase ends on the reporting edge still reads busy.
Counting edges from the one that completes the ``PART_CMD`` write, a rejection is reported
on the 2nd edge and returned from the 3rd, and a done on an idle region is reported on the
21st edge and returned from the 22nd.

Software aborts a running command by writing ``PART_CMD`` with bit 30 set while
``PART_STATUS`` shows busy. That write is never refused for being made while busy, and
its other bits are ignored. A command that has not switched ends with code 3, its region
keeps its old masks and forced bits, the hold is released, and the region runs on as
before the command. The abort reaches the controller in the cycle after the write's access
phase, so the command reports the error on the 1st edge after the abort write completes,
and ``PART_STATUS`` returns it from the 2nd. An abort that arrives after the switch has no
effect and the command ends with done. While not busy, a write with bit 30 set does
nothing beyond what its bit 31 does, and is not an error.

.. list-table:: Partition command events that meet in one cycle
   :header-rows: 1

   * - events in the same cycle
     - outcome
   * - software abort and switch (abort write completing on the 6th edge after the go on
       an idle region)
     - the abort wins: code 3, nothing switched, hold released
   * - label abort and switch
     - the abort wins: code 3, nothing switched
   * - software abort and expiry of ``PART_TIMEOUT``
     - code 3
   * - label abort and expiry of ``PART_TIMEOUT``
     - code 3
   * - software abort and label abort
     - one result, code 3
   * - expiry of ``PART_TIMEOUT`` and switch
     - code 2, nothing switched
   * - software abort after the switch (abort write completing on the 7th edge after the
       go on an idle region, or later)
     - ignored, the command ends with done

An abort write that completes before the 6th edge reaches the command while it waits, and
ends it with code 3 as well.

.. list-table:: Partition command results
   :header-rows: 1

   * - code
     - result
   * - 0
     - done, masks switched
   * - 1
     - region rejected
   * - 2
     - timeout
   * - 3
     - aborted by a fault label or by software

With ``PART_TIMEOUT`` at 0, a region whose tile stops in the middle of a packet, or whose
consumer holds ``tready`` low, keeps the command waiting until software aborts it or a
reset ends it.

Each partition has one multicast token. After a split each new partition has its own
token, and after a merge the merged partition has one. No port of the region holds a
token when the masks change, so no two multicast worms are ever in one new partition.

Reset
-----

A reset returns every port to mask 0x3F (one partition of 64 ports) and clears every
forced bit. A command in progress ends without a result and without a switch, every hold
is released, and every multicast grant and quiet time is cleared. Software repeats a
command that a reset interrupted.

Latency
=======

Zero-load latency is counted from the cycle in which the first ingress beat is valid to
the cycle in which the first egress beat is valid. It must be at most 18 cycles with the
stage-m boxes bypassed and 20 with them enabled.

End-to-end protocol
===================

Every data packet stays in its source's retransmission buffer until it is acknowledged.
A source keeps at most four data packets outstanding over all destinations.

Unicast is go-back-N per pair, numbered in the low ``UniSeqWidth`` (4) bits of ``seq``.
The receiver keeps one expected number per source.

* A packet whose number equals the expected number is accepted, and the expected
  number advances.
* A packet whose number lies 1 to 4 behind the expected number is a duplicate. It is
  dropped and answered with an acknowledgment of the last accepted number.
* Any other number is dropped silently.
* A packet with the resync flag that is not a duplicate is accepted, and the expected
  number restarts after it.

An acknowledgment carries the number of the last packet accepted from that source
(cumulative) and the receiver's generation. The source frees every outstanding unicast
packet to that destination whose number is 0 to 3 behind the acknowledged number (modulo
16). Acknowledgments of another
generation, or whose CRC-6 fails, are dropped.

A timer per outstanding packet resends, on expiry, every outstanding packet to that
destination in order, with the retransmit flag set. Only the oldest packet to a
destination runs an expiring timer. The retry limit drops the oldest packet outstanding
to a destination after that many resends and reports it with code 4. It never drops a
younger packet while an older one to the same destination is outstanding. Only resends
caused by an expiry of the packet's own timer count. Resends made while the packet is not
the oldest, after an older packet is dropped or at a generation bump do not, so a packet
that becomes the oldest starts with the whole limit.

The retry limit is 4 after reset, and 0 turns it off. A packet is then dropped only at
an expiry of its own timer that follows four resends by such expiries. At the reset
timeout of 1,024 cycles those four take 4,096 cycles, more than the recovery bound of
1,500 cycles plus a resend round trip, so no packet of a flow that recovers within the
bound is reported. A
pair that never recovers is reported instead of resending for ever. A consumer that holds
``tready`` low for longer than the limit times the timeout can see a packet reported with
code 4 that is still delivered later.

The generation (2 bits) is equal for all ports of a partition and is bumped by the fault
manager when a label, enable or bypass change affects that partition. The receiver drops
data of another generation. On a bump the source resends everything outstanding at
once, on the newly selected paths. Labels, bypasses and generations change in the same
cycle. Dead-link marks and newly needed stage-m enables go out first, and the labels
follow once the fabric reports every box switched (see ``doc/fault_mgr.rst``). That report
is registered after the boxes' flags, so the flags of every box that the first step
enables reach the sources no later than the labels that send traffic through them, and a
partition command's hold ends only after the sources see them. A data head
always carries the generation current when it leaves the source, on a path chosen under
that generation. A packet still queued at a bump gets a new path and is sent once.

A packet that ends before its first payload word produces no egress beat and is not
acknowledged.

A pair that becomes unreachable loses every packet outstanding to it. After any drop, the
oldest packet left to that destination carries the resync flag on every send until it is
acknowledged. When none is left, the next new packet to the destination carries the flag
with the source's next sequence number, so no number is reused.

Multicast has its own 7-bit number space. A source has at most one multicast
outstanding, issued only when no unicast to any member is outstanding. The receiver
keeps the last accepted multicast number per source, accepts a multicast whose number
differs from it, and clears it when it accepts a unicast from that source. The source
keeps a mirror of that value per destination and picks each new number unlike the mirror
of every member. Members that miss their copy get unicast copies in the multicast space.
A source takes its partition's multicast token before it sends a multicast head. The
token is returned once the source has sent the tail and no multicast flit of the
partition remains in the fabric or at a receiver. A release clears the grant in the next cycle. The token
of a partition is granted again only after the multicast presence of that partition
(fabric and receivers, over all its ports) has been low for 8 consecutive cycles after the
release.

A partition is bumped only when no head of its previous generation is still held in the
fabric, a source or a receiver for any of its ports. At most the current and the previous
generation of a partition therefore exist, and a copy is never accepted after the 2-bit
field wraps. A partition command sets every port of its region to generation 0 when the
masks switch.

A mirror takes the multicast number when that member acknowledges the multicast, and is
cleared only by a unicast acknowledgment that frees a slot. A member is given up when it
has no path, or when it has not acknowledged by the time the retry limit ends the
multicast, and it then needs resynchronization. The next multicast that includes it sends no tree. That member's
copy goes in the unicast space with the resync flag and its next unicast sequence number,
and is retired by a unicast acknowledgment. The copy also sets header bit 8, which unicast
numbers leave clear, and the receiver delivers it with ``tuser[1]`` set. For order and
duplicates it is a unicast with the resync flag, so accepting it restarts the expected
number and clears the stored multicast number of that source. A member whose path
changes while its multicast is outstanding is either given up with code 5 or served, and
one of the two always happens.

These rules are checked by the protocol models (``make model``); see
``doc/protocol.rst``.

Requests that meet
==================

Where requests meet on one port, link or token, nothing is lost and the outcome is as
follows. Register accesses that meet a hardware update are in the register note
(Hardware updates and software writes), the partition command events in the table
above, and a reset ends everything it meets (Reset).

.. list-table::
   :header-rows: 1

   * - resource
     - requests in the same cycle
     - outcome
   * - one egress port
     - packets of several sources
     - the order between sources is free, the beats of a packet stay contiguous, and
       each pair keeps its ingress order
   * - one box output
     - heads of both inputs on one VC
     - round robin per output, seen at the ports only as the free order between sources
   * - one link
     - a data flit and an acknowledgment
     - each VC has its own credits, so neither blocks the other, and their order is free
   * - multicast token of a partition
     - multicasts of several sources
     - granted round robin, one multicast worm in the partition at a time, and the order
       between sources is free
   * - status port of one ingress
     - several reports
     - one report per cycle, the others wait and none is lost, and their order is free
   * - ingress of a held region
     - a first beat and a partition hold
     - a first beat accepted before the hold (up to the 2nd edge after the go) is taken
       with its whole packet, and no first beat is accepted after it

Registers
=========

The APB4 slave, its register map, its errors and the outcome of every access that meets
a hardware update in the same cycle are given in the register note. Software identifies
the block by ``ID`` and ``VERSION``. One rule there protects the fault handling and is
repeated here. The credit watchdog is the only thing
that ends a worm whose tail was lost on an injection link, and a stage-m switch waits
for that worm. Software therefore cannot turn the watchdog off while faults are in use:

* a ``CFG_COMMIT`` that would make the watchdog limit 0 is refused with ``PSLVERR`` while
  a label, a box fault or ``STAGEM_FORCE`` is committed or a label, stage-m enable or
  stage-0 bypass is published;
* a ``FAULT_COMMIT`` that would commit a label, a box fault or ``STAGEM_FORCE`` is
  refused with ``PSLVERR`` while the watchdog limit in use is 0.

Labels that the fault manager makes from error counts are taken whatever the watchdog
limit.

Labels never cover a port's own injection and ejection links, so their events go to
``LINK_EVENT[p]`` instead, with injection events in bits 3:0 and ejection events in bits
11:8 (parity, misroute, watchdog and overflow from bit 0 up). Parity, misroute and
overflow of the injection link are reported by the fabric input that receives it at
stage m, and its watchdog by the port's transmitter. Parity, misroute and overflow of the
ejection link are reported by the port's receiver, and its watchdog by the box that sends
on it (the stage-0 box, or the stage-1 box behind a bypassed stage-0 box). Both ends'
events set the same bits, count towards ``PORT_FAULT_LO`` and ``PORT_FAULT_HI`` against
``FAULT_THRESHOLD``, and raise interrupt bits 6 and 8.

APB timing
----------

Every APB transfer has exactly one wait state. ``apb_pready_o`` is low in the first
cycle of the access phase and high in the second. ``apb_pready_o``, ``apb_prdata_o``,
``apb_pslverr_o`` and ``irq_o`` are driven from flops, and ``apb_pslverr_o`` is high only
together with ``apb_pready_o``. A transfer whose access phase begins before the ports
open after reset has its wait state in the first open cycle (see Reset), so no transfer
waits more than one cycle once the ports are open.

Counting rising edges from the one that ends the setup phase as edge 1, the wait state is
the cycle between edges 1 and 2, and the transfer completes on edge 3:

.. list-table::
   :header-rows: 1

   * - access
     - on edge 2, which ends the wait state
     - on edge 3, which completes the transfer
   * - read
     - every register is sampled as it stands in the wait-state cycle, and a clearing
       read (``STATUS_COUNT``, ``FIREWALL_EVENT``, ``OVERFLOW_EVENT``) clears
     - the sampled data is returned
   * - write
     - the refusal is decided from the state in the wait-state cycle
     - the write acts, or ``PSLVERR`` is returned and nothing changes

This gives the outcome wherever an access meets other activity:

- A read returns the state that edge 1 left. A count, event record, status bit or
  published value that changes on edge 2 or later is not in the data. A report or event
  that a clearing read's register takes on edge 2 meets the clear as the register note's
  table gives, and is returned by the next read.
- A clearing read clears only on edge 2, and the transfer then completes
  unconditionally in the next cycle, so no clear is made for a transfer that does not
  complete. Only a reset can come between, and it clears the register as well.
- A write acts on the edge that completes it, which is the edge from which the notes
  count the latency of a write. A write-one-to-clear meets the hardware events of its
  completing cycle.
- ``PART_STATUS`` busy and the watchdog rule are taken in the wait-state cycle. A
  ``PART_CMD`` write with bit 30 set that meets a busy command there is an abort, so it
  starts no command even if the command ends before edge 3. It then has no effect.
- One APB port never lets a read meet a write. A transfer takes at least three cycles,
  so a read whose setup phase follows the completion of a write samples on the 2nd edge
  after it and sees the write.

Reset
=====

There is one clock and one reset. ``rst_ni`` is asynchronous and active low. Its
assertion resets all control state of the block at once, without waiting for a clock
edge. The block has no second clock domain and no reset of a part, so a reset always
takes the ports, the fabric and the registers together, and no port stays open while
logic behind it is in reset. FIFO and buffer storage is not reset, and it is never read
before it is written again because every FIFO restarts empty. The release of ``rst_ni``
is synchronized inside the block. Counting rising edges of ``clk_i`` from the release of
``rst_ni``, the block leaves reset on the 2nd edge and opens its ports on the 3rd. From
the assertion of ``rst_ni`` up to that 3rd edge:

* ``tx_tile_tready_o`` and ``apb_pready_o`` are low, so no ingress beat and no APB
  transfer completes. The cycle after the 3rd edge accepts an ingress beat and is the
  wait state of an APB transfer already in its access phase, which has
  ``apb_pready_o`` high in the cycle after the 4th edge. A setup phase that started
  earlier is taken, because the address is decoded again in every selected cycle;
* ``rx_tile_tvalid_o``, ``tx_tile_status_valid_o`` and ``irq_o`` are low, from the
  assertion itself, not from the next edge;
* ``PSLVERR`` and ``PRDATA`` have no meaning while ``apb_pready_o`` is low.

A reset in mid-traffic loses everything in flight. A packet that was leaving an egress
stops without its last beat, and the consumer must discard such a partial packet. A
packet that was entering an ingress is lost as well, and the first beat accepted after
reset starts a new packet. ``rst_ni`` is also the reset of the tiles' stream interfaces. A
tile holds ``tvalid`` low while it is low and starts a new packet after it, and a consumer
discards a packet that a reset cut. After reset the state is:

.. list-table::
   :header-rows: 1

   * - unit
     - state after reset
   * - registers
     - every register at the reset value of the register map, shadow and active copies
       alike; no labels, all partition masks 0x3F (one partition of all ports);
       ``STAGE0_ACTIVE`` all ones; counts, event records, link event bits, interrupt
       status and interrupt enables 0, so ``irq_o`` is low
   * - commands
     - a partition command or fault commit in progress is dropped with nothing switched
       and nothing reported; ``PART_STATUS`` reads 0
   * - fault manager
     - no labels, every generation 0, every stage-m box bypassed and every stage-0 box in
       the path, no unreachable pairs
   * - transmitter, per port
     - no packet queued or partly taken, every retransmission slot free, no acknowledgment
       to send, no status report pending, every credit of both VCs of the injection link
       at the port, next unicast number 0 and no multicast mirror for every destination,
       no multicast active and no token held
   * - fabric
     - every box FIFO empty with its credits at the sender, no worm open and no dead mark
   * - receiver, per port
     - both input FIFOs empty with all credits at their senders, no packet open, egress
       register empty, answer queue empty, expected unicast number 0 and no valid
       multicast number for every source, no event pulses and no previous-generation
       head


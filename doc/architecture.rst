============
Architecture
============

Uckfield-MIN is an Extra Stage Cube network for N = 64 ports, so m = log2 N = 6. Each tile
drives one input port through its ``uk_ni_tx`` and reads one output port through its
``uk_ni_rx``. Between them sit m + 1 = 7 stages of N/2 = 32 interchange boxes
(``uk_box``), numbered from stage m at the inputs down to stage 0 at the outputs. Stage i
pairs the links whose labels differ in bit i, and stage m pairs them in bit 0, so stage m
and stage 0 both implement cube_0. The topology, routing and fault rules follow
"Interconnection Networks" (Siegel, Hsu and Jeng), sections 3 and 4.

There is one clock (``clk_i``, 80 MHz) and one asynchronous reset, released through
``uk_reset_sync``. The APB4 slave runs on the same clock, so the block has no clock
crossing. N is the package constant ``uk_pkg::NumPorts`` (define ``UK_NUM_PORTS``), and
differs from 64 only for proofs (8) and layout (16).

Units
=====

.. csv-table::
   :header: unit, count, job

   ``uk_ni_tx``, 64, "ingress, partition check, path selection, CRC, retransmission buffer, sequence numbers, timers, multicast tracking, acknowledgment injection"
   ``uk_ni_rx``, 64, "link sink, destination, order and CRC checks, acknowledgments, egress"
   ``uk_box``, 224, "2x2 switch with two VCs, broadcast, two-cycle cut-through, parity and misroute checks, firewall, purge, credit watchdog"
   ``uk_fabric``, 1, "the stages, stage-m multiplexers, stage-0 demultiplexers, link switching, drain and multicast presence"
   ``uk_fault_mgr``, 1, "labels, criterion, stage enables and box bypasses, generations"
   ``uk_part_ctl``, 1, "partition map, forced-straight bits, multicast token, reconfiguration"
   ``uk_csr``, 1, APB4 registers and interrupt

Signals between units
=====================

Every signal between two units of ``uk_min`` is launched from a flip-flop, and no such
flip-flop drives more than 64 loads in the units it feeds. The block is about 12 mm on a
side, so a net between units can take most of a cycle on its wire, and a net with hundreds
of loads needs a buffer tree that takes the rest. Where one value has many users,
``uk_min`` keeps a copy of its register near each group of them. Each copy is loaded in
the same cycle from the same source, so every user sees the value of the same cycle.

.. csv-table:: Copies of the registers between units
   :header: value, source, copies, most loads of one copy

   "stage-m enables and stage-0 bypasses, purged links, generations, configuration", "``uk_fault_mgr``, ``uk_csr``", one per group of four ports, "36 (a stage-m enable bit, 9 in each transmitter)"
   stage-m activity flags, "``uk_fabric``, through ``uk_fault_mgr``", one per group of four ports (the same register), "36 (9 in each transmitter)"
   published labels, ``uk_fault_mgr``, one per port, "42 (a label's stage bit)"
   "enables, bypasses, dead links, stage-m faults and generations of the fabric", "``uk_fault_mgr``", one, "about 16 (a generation bit, 9 pins in the fabric of which 7 are box inputs with 2 loads inside)"
   watchdog limit of the fabric, ``uk_csr``, "one per half stage (16 boxes)", "48 (3 in each box)"
   port opening after reset, ``uk_min``, "one per group of four ports, one for ``uk_csr``", "16"

The loads are cell input pins on the unit netlists of ``make synth`` before placement
(``uk_ni_tx``, ``uk_ni_rx``, ``uk_csr``, ``uk_part_ctl``, ``uk_box`` at stage 3 and
``uk_fabric`` without its boxes), summed over the instances that one copy feeds. The fault
manager's inputs were not counted. A copy adds no cycle, so the timing rules of the
interface note are unchanged by this rule.

A few signals leave their unit through logic. They are listed here with the reason. Where
counted, none of them has more than nine loads.

.. list-table:: Signals between units launched through logic
   :header-rows: 1
   :widths: 30 22 48

   * - signal
     - from, to
     - reason
   * - ``fabric_tx_rsp``, ``fabric_rx_flit``, ``rx_fabric_rsp``
     - ``uk_fabric``, ``uk_ni_tx``, ``uk_ni_rx``
     - The links pass the bypass multiplexers of stage m and stage 0, and a receiver's
       credit and empty bits come from its FIFO counters. A register there costs a cycle
       of the zero-load latency, which has no margin, or a cycle of the credit loop, which
       would leave a VC below line rate (Links below).
   * - ``rx_tx_ack_rcv_valid``, ``rx_tx_ack_rcv``, ``rx_tx_ack_req_valid``,
       ``rx_tx_ack_req``, ``tx_rx_ack_req_ready``
     - ``uk_ni_rx`` and ``uk_ni_tx`` of one port
     - The two interfaces of a port sit at its tile. The request queue's valid and ready
       meet in one cycle, and an arriving acknowledgment frees its slots in the cycle it
       is checked.
   * - ``tx_part_idle``, ``rx_part_idle``, ``rx_part_mcast_present``
     - ``uk_ni_tx``, ``uk_ni_rx``, to ``uk_part_ctl``
     - The drain wait and the command edges of the interface note are counted from these
       bits (one or two loads each). Registering them moves the edges.
   * - ``fabric_fault_stale``, ``rx_fault_stale``
     - ``uk_fabric``, ``uk_ni_rx``, to ``uk_fault_mgr``
     - Each compares with the current generation, so the bit is high in the cycle the
       generation changes. The reports of source, fabric and receiver overlap only with
       that timing, and a register would open a one-cycle gap in which a bump could pass
       a held head.
   * - ``part_fault_region_valid``, ``fault_part_abort_next``, ``part_csr_busy``
     - ``uk_part_ctl``, ``uk_fault_mgr``, ``uk_csr``
     - The label abort is decided on the edge on which the masks would switch, so the
       controller needs the fault manager's condition a cycle ahead. ``PART_STATUS`` shows
       busy from the go until the result is visible (register note, Partition commands),
       and a register on busy would leave a cycle between the two.
   * - ``fault_all_stagem_active``
     - ``uk_fabric`` through ``uk_fault_mgr``, to the group registers
     - The flags leave the fabric's register and pass one gate in the fault manager,
       which clears the flag of every stage-m box that it has declared faulty, so the
       ports see that box out of the path in the same cycle as the fabric sees its fault.
       A register after the gate would delay every flag by a cycle, and a healthy box
       that leaves relies on its flag falling at least one cycle before its switch cycle
       (fabric note, Bypass). The gate drives one input of each group register, 16 at 64
       ports (not counted on a netlist).
   * - ``inject_event``, ``eject_event``
     - ``uk_ni_tx``, ``uk_ni_rx`` and ``uk_fabric``, to ``uk_fault_mgr`` and ``uk_csr``
     - One OR gate in ``uk_min`` joins the two registered reports of each end of a port's
       link, which count as one link.

Three flip-flop groups drive more than 64 loads in other units:

* ``fault_all_labels`` in ``uk_fault_mgr`` drives the 64 label copies and up to two
  loads in ``uk_csr``, 66 in all. A second copy would have to be made inside the fault
  manager, which was not changed for this.
* The configuration register of ``uk_csr`` (``csr_all_cfg``) reaches the fault manager
  directly, where the threshold bits feed the compare of every link counter, several
  hundred loads a bit (not counted on a netlist). The stitched timing of ``make synth``
  has 4.29 ns of setup slack at the slow corner on this path before buffering. A copy per
  group of counters would be made inside the fault manager, which was not changed for
  this.
* The synchronized reset reaches every flip-flop of the block. The layout flow buffers
  the reset tree to a fanout of 8.

The inputs of ``uk_csr`` are all launched from registers, except ``part_csr_busy`` and the
two event vectors above, and none has more than five loads in it.

Links
=====

Every link carries one flit per cycle forward and, per VC, a credit, an empty bit and a
blocked bit back. VC 0 carries data and VC 1 acknowledgments. The flit has one odd parity
bit over its 32 data bits and one over its framing bits (vc, head, tail, poison), so a
spurious valid on an all-zero bus fails the check. Each box input has a 4-entry data FIFO
and a 2-entry acknowledgment FIFO. A flit written at cycle t leaves on the next link at
cycle t + 2, and its credit is usable at the sender three cycles after it was sent, so a
single VC runs at line rate.

Acknowledgments are always sunk at their destination, and the data VC may wait on the
acknowledgment VC but never the reverse, so the two VCs cannot form a wait cycle.

Routing
=======

A stage-i box sends a head to the output whose bit i equals destination bit i, or to both
when broadcast bit i is set. The stage-m box exchanges when the header's path bit is set,
and the source picks the path. The primary path uses stage-i output link
``d[m-1..i] s[i-1..0]`` and the secondary path ``d[m-1..i] s[i-1..1] ~s0``, which exists
only when the stage-m box of S is enabled and in the path. When the stage-0 box of D is
bypassed only a path whose stage-1 link already equals D is usable, so stage m takes over
bit 0. A pair is unreachable when neither path is clean and usable in both directions,
because delivery without acknowledgments cannot be exactly-once.

Multicast takes the primary tree under a per-partition token, so only one multicast worm
is in a partition's part of the fabric at a time. Synchronous replication with short
FIFOs would otherwise deadlock when two trees fork and meet in two boxes.

Partitions
==========

A partition of 2^s ports is the set of ports that agree on m - s fixed address bits. Bit 0
is never fixed, so both paths of a pair stay inside the partition. A box whose two links
lie in different partitions is forced straight, and its firewall drops any head that asks
to cross. The two halves of a forced box share no FIFO, arbiter or counter, so a
partition's timing does not depend on any other partition's traffic.

``uk_part_ctl`` changes the partitions of one region under traffic. It holds the region's
ingress at packet boundaries, waits until the region's ports and the fabric are empty,
switches the masks and forced bits inside the region in one cycle, and keeps the hold
until the fault manager has republished the region. Ports outside the region are never
held and no box with a link outside it changes, which keeps the other partitions
cycle-identical.

Faults
======

Parity errors, misroutes, credit-watchdog expiries and FIFO overflows are counted per
link in leaky counters, so isolated upsets never make a label. The fault manager turns a
link that reaches the threshold, or a software entry, into one of up to eight labels, and
infers box faults, which bypass a stage-m or stage-0 box. A fault that finds the table
full is purged. Each change goes out in two steps. The dead-link marks and the stage-m
enables that the partition now needs go first. Once the fabric has switched those boxes
in, the labels, bypasses and the partition's new generation follow, and sources resend
everything outstanding on their new paths. A bump waits while a head of the previous
generation is still held, so the 2-bit generation never wraps onto a live copy.

End-to-end protocol
===================

Every data packet stays in the source's retransmission buffer (a 64x32 two-port SRAM macro
behind ``uk_ram_2p``, four slots of 16 words, with SECDED check bits beside it) until it is
acknowledged. Unicast is go-back-N per pair with cumulative acknowledgments, and multicast
has its own number space. The rules are in the interface specification and their model
checks in Protocol models.

Budgets
=======

.. csv-table:: Zero-load latency, ingress valid to egress valid
   :header: segment, cycles

   first ingress beat to head on the injection link, 2
   "stage-m box, when enabled", 2
   stages m-1 to 0, 12
   head on the ejection link to first egress beat, 4
   total with stage m bypassed / enabled, 18 / 20

The receiver holds back one payload word so that it can flag an error on the last beat,
and its egress register adds a cycle. The targets are 18 and 20 cycles, so the block has
no latency margin.

A 16-beat packet is 18 flits. On a conflict-free permutation each egress link also carries
about one acknowledgment per packet, so the ceiling is 18 data flits in 19 cycles (0.947).
The zero-load round trip is about 50 to 60 cycles, which four outstanding packets of 18
flits (72 cycles) cover.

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

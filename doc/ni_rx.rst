=====================
Network interface, rx
=====================

``uk_ni_rx`` sinks the ejection link of one port, checks every data packet against the
end-to-end protocol and delivers its payload to the tile on AXI4-Stream. It also sinks the
acknowledgment VC, hands good acknowledgments to the tx of the same port and queues the
answers this port owes to other sources. Each instance gets its port number on the tied
input ``port_index_i``.

Datapath
========

Each VC has its own credited FIFO (``uk_fifo``), four entries for data and two for
acknowledgments. A flit whose framing parity fails is not written and returns no credit. A
data parity failure sets the entry's poison bit, and a poisoned head is later dropped with
its worm. Either gives one parity event. A flit that finds its FIFO full is dropped without
a credit and gives one overflow event.

The data FIFO head feeds a state machine: ``RxIdle`` waits for a head and pops stray body
and tail flits, ``RxDeliver`` moves payload to the tile, and ``RxDrop`` pops a refused worm
up to its tail. The last payload word is known only when the CRC tail arrives, so one word
waits in a hold register until the flit behind it is at the FIFO head. If that flit is the
tail, the beat goes on with ``tlast`` and the CRC result in ``tuser[0]``. The tail is popped
with the last beat, so the FIFO is popped in every cycle of a back-to-back stream.

The beat then goes through an egress register that drives every tile output. It loads
whenever it is empty or the tile takes its beat, so it costs one cycle of latency and no
throughput, and it keeps the FIFO read and the CRC compare out of the tile's input budget.
The packet's answer is queued when the last beat enters the egress register.

Header check
============

The header is checked at the FIFO head, before any payload word leaves, by the first rule
that applies.

.. csv-table::
   :header: condition, action

   "poisoned head, head with tail set, or type not data", drop the worm
   destination differs from ``port_index_i`` in a bit that ``bcast`` does not cover, "drop the worm, one misroute event"
   generation differs from ``fault_rx_gen_i``, drop the worm
   duplicate, "drop the worm, queue a re-acknowledgment"
   accepted, deliver
   any other number, drop the worm

A unicast number (the low ``UniSeqWidth`` bits of ``seq``) is accepted when it equals the
expected number of its source, or when the resync flag is set and it is not a duplicate.
It is a duplicate when it lies 1 to 4 behind the expected number. A unicast-space copy of a
multicast carries the copy mark (the top ``seq`` bit) and leaves with ``tuser[1]`` set, but
counts as a unicast for order and duplicates. A multicast number is a duplicate when it
equals the source's last accepted multicast number and that number is valid, and is
accepted otherwise.

The order state is written only when an accepted packet closes with a good CRC and no
poison, so a packet that fails leaves it unchanged and is resent. A good unicast sets the
expected number to ``seq + 1`` and clears the source's multicast valid bit. A good
multicast stores ``seq`` and sets the valid bit. The state is 12 flops per source (768 per
port), reset to expected number 0 with no valid multicast number.

Packet close
============

A packet ends with its tail, with an aborted tail, or with a new head that arrives while it
is open. The last beat carries ``tuser[0]`` when the CRC-32 over header and payload does not
match, when any flit was poisoned, when a new head cut the packet, or when it had more than
16 payload words. A packet that ends before its first payload word produces no beat.

.. csv-table:: Answers queued for the tx of this port
   :header: event, ``space``, ``nack``, ``seq``, ``gen``

   unicast closed good, 0, 0, "packet number, low bits", packet generation
   multicast closed good, 1, 0, packet number, packet generation
   multicast closed with error, 1, 1, packet number, packet generation
   unicast duplicate, 0, 0, expected number minus one, ``fault_rx_gen_i``
   multicast duplicate, 1, 0, last accepted number, ``fault_rx_gen_i``

Every answer goes to the packet's source, and a unicast closed with an error is not
answered. An answer to a closed packet carries the generation of its header, so a bump
during the packet cannot change ``tuser[0]`` of a stalled last beat. The answer queue holds
four entries, and a header check or a packet close waits while it is full, which stalls
the data VC and sets ``blocked[0]`` a cycle later.

Acknowledgment VC
=================

The acknowledgment FIFO is popped in every cycle it holds a flit, so ``blocked[1]`` is never
set and it never overflows. A flit is handed to the tx on ``rx_tx_ack_rcv_valid_o`` as it
leaves when it has head and tail set, no poison, type acknowledgment, a good CRC-6 over
``{header[31:18], header[11:0]}`` and ``dest`` equal to ``port_index_i``. Any other flit is
dropped, and one with a good CRC-6 and a foreign destination counts one misroute. The tx
checks the generation.

Status
======

.. csv-table::
   :header: signal, meaning

   ``rx_fabric_rsp_o.credit``, "one-cycle pulse per freed FIFO entry, registered"
   ``rx_fabric_rsp_o.empty``, FIFO of that VC holds nothing
   ``rx_fabric_rsp_o.blocked[0]``, "data FIFO head not popped in the previous cycle (waiting for ``tready`` or queue space, or one cycle while an open worm is closed)"
   ``rx_part_idle_o``, "both FIFOs and the answer queue empty, no packet open"
   ``rx_part_mcast_present_o``, "a multicast flit in the data FIFO, or a multicast worm being delivered or dropped"
   ``rx_fault_event_o``, "parity, misroute and overflow pulses, registered, watchdog always 0"
   ``rx_fault_stale_o``, "a head of generation ``fault_rx_gen_i - 1`` (modulo 4) waits unchecked in either FIFO"

A data head and an acknowledgment can both be misrouted in one cycle, so misroutes wait in
a two-bit saturating count and are reported one per cycle. Overflow and parity pulses
follow their flit by exactly one cycle. ``rx_fault_stale_o`` is a multiplexer over a count
of waiting heads per generation value and FIFO, with ``fault_rx_gen_i`` as its only input
path. A head leaves its FIFO only through its check, so its count falls in that cycle.

Results
=======

.. csv-table:: ``ni_rx_smoke`` (``python dv/unit/run_units.py ni_rx_smoke``, part of ``make test``)
   :header: figure, target, measured

   "head on ``fabric_rx_flit_i`` to first ``tvalid``, zero load", 4 cycles at most, 4 cycles
   "40 back-to-back 16-word packets, first to last beat", "718 cycles (18 flits per packet)", 718 cycles

The smoke test runs at 64 ports as port 37 with the bound checker. It also compares the
receiver with a model written from the specification under random corruption on both VCs,
random back-pressure on ``tready`` and on the answer queue, a full answer queue, reset in
mid-traffic, multicast answers, two misroutes in one cycle, flits into a full FIFO, and
previous-generation heads on either VC.

Open points
===========

* A multicast head is checked with the ``bcast`` mask applied to ``dest``, following the
  misroute rule, rather than ``dest`` against ``port_index_i`` alone.
* Only the data FIFO's overflow event is exercised, because the acknowledgment FIFO cannot
  overflow.

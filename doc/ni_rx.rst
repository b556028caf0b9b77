=====================
Network interface, rx
=====================

``uk_ni_rx`` sinks the ejection link of one port, checks every data packet against the
end-to-end protocol and delivers its payload to the tile on AXI4-Stream. It also sinks the
acknowledgment VC and hands good acknowledgments to the tx of the same port, and it queues
the answers that this port owes to other sources. There is one instance per port
(``g_port[*].u_ni_rx`` in ``uk_min``), which gets its port number on the tied input
``port_index_i``.

Datapath
========

Each VC has its own credited FIFO (``uk_fifo``), four entries for data and two for
acknowledgments. Framing and data parity are checked as a flit arrives. A flit whose
framing parity fails is not written and returns no credit. A data parity failure sets the
entry's poison bit, and a head stored with poison is later dropped with its worm. Either
failure gives one parity event on ``rx_fault_event_o``. A flit with good framing that
finds its FIFO full is dropped without a credit and gives one overflow event.

The data FIFO head feeds a small state machine with three states:

* ``RxIdle`` waits for a head. It pops stray body and tail flits.
* ``RxDeliver`` moves payload words through a one-word hold register and the egress
  register to the tile.
* ``RxDrop`` pops a refused worm up to its tail.

The last payload word is only known when the CRC tail arrives, so we keep one word in the
hold register and pass it on when the flit behind it is at the FIFO head. If that flit is
the tail, the beat goes on with ``tlast`` and the CRC result for ``tuser[0]``. The tail is
popped in the same cycle as the last beat, and the next head is checked in the cycle
after, so the FIFO is popped in every cycle of a back-to-back stream.

The beat then goes through the egress register, which drives every tile output. The
register loads whenever it is empty or the tile takes its beat, so it costs one cycle of
latency and no throughput. We added it to keep the FIFO read and the 32-bit CRC compare
out of the tile's input budget. The packet's answer is queued when the last beat enters
the egress register, not when the tile takes it.

Header check
============

The header is checked when it reaches the FIFO head, before any payload word leaves. The
outcome decides the rest of the worm.

.. list-table::
   :header-rows: 1

   * - condition, in order of precedence
     - action
   * - poisoned head, head with tail set, or type not data
     - drop the worm
   * - destination differs from ``port_index_i`` in a bit that ``bcast`` does not cover
     - drop the worm, one misroute event
   * - generation differs from ``fault_rx_gen_i``
     - drop the worm
   * - duplicate
     - drop the worm, queue a re-acknowledgment
   * - accepted
     - deliver
   * - any other number
     - drop the worm

A unicast number (the low ``UniSeqWidth`` bits of ``seq``) is accepted when it equals the
expected number of its source, or when the resync flag is set and it is not a duplicate.
It is a duplicate when it lies 1 to 4 behind the expected number. A unicast-space copy of
a multicast carries the copy mark (the top ``seq`` bit) and leaves the egress with
``tuser[1]`` set. For order and duplicates it is a unicast, and multicast presence follows
the space bit only. A multicast number is a
duplicate when it equals the last accepted multicast number of its source and that number
is valid. Every other multicast number is accepted.

The order state is only read at the header. It is written when an accepted packet closes
with a good CRC and no poison, so a packet that fails leaves it as it was and will be
resent. A good unicast sets the expected number to ``seq + 1`` and clears the source's
multicast valid bit. A good multicast stores ``seq`` and sets the valid bit. The state is
held in flops, 12 bits per source, and is reset to expected number 0 with no valid
multicast number.

Packet close
============

A packet ends with its tail, with an aborted tail (poison set), or with a new head that
arrives while it is open. The last beat carries ``tuser[0]`` when the CRC-32 over header
and payload does not match the tail word, when any flit of the packet was poisoned, when
the packet was cut by a new head, or when it had more than 16 payload words. A packet that
ends before its first payload word produces no beat at all.

.. list-table:: Answers queued for the tx of this port
   :header-rows: 1

   * - event
     - ``space``
     - ``nack``
     - ``seq``
     - ``gen``
   * - unicast closed good
     - 0
     - 0
     - packet number, low bits
     - packet generation
   * - multicast closed good
     - 1
     - 0
     - packet number
     - packet generation
   * - multicast closed with error
     - 1
     - 1
     - packet number
     - packet generation
   * - unicast duplicate
     - 0
     - 0
     - expected number minus one
     - ``fault_rx_gen_i``
   * - multicast duplicate
     - 1
     - 0
     - last accepted number
     - ``fault_rx_gen_i``

The destination of every answer is the packet's source. A unicast closed with an error is
not answered. The generation of an answer to a closed packet is the one in its header,
which equalled ``fault_rx_gen_i`` when the header was checked. We use it rather than the
current generation because a bump during the packet would otherwise change ``tuser[0]``
of a stalled last beat, and the tx resends after a bump in any case.

The answer queue holds four entries. A header check and a packet close can each push one
entry, so neither is taken while the queue is full. The data VC then stalls and
``blocked[0]`` is set one cycle later.

Acknowledgment VC
=================

The acknowledgment FIFO is popped in every cycle that it holds a flit, so ``blocked[1]`` is
never set. A flit is handed to the tx on ``rx_tx_ack_rcv_valid_o`` in the cycle it leaves
the FIFO when it has head and tail set, no poison, type acknowledgment, a good CRC-6 over
``{header[31:18], header[11:0]}`` and ``dest`` equal to ``port_index_i``. Any other flit is
dropped. An acknowledgment with a good CRC-6 and a foreign destination also counts one
misroute event. The tx checks the generation.

Status
======

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``rx_fabric_rsp_o.credit``
     - one-cycle pulse per freed FIFO entry, registered
   * - ``rx_fabric_rsp_o.empty``
     - FIFO of that VC holds nothing
   * - ``rx_fabric_rsp_o.blocked[0]``
     - data FIFO head was not popped in the previous cycle (waiting for ``tready`` or
       queue space, or for one cycle while an open worm is closed)
   * - ``rx_part_idle_o``
     - both FIFOs and the answer queue empty, no packet open
   * - ``rx_part_mcast_present_o``
     - a multicast flit is in the data FIFO, or a multicast worm is being delivered or
       dropped
   * - ``rx_fault_event_o``
     - parity, misroute and overflow pulses, registered, watchdog always 0
   * - ``rx_fault_stale_o``
     - a head whose generation field equals ``fault_rx_gen_i - 1`` (modulo 4) waits in
       either FIFO, not yet checked

A data head and an acknowledgment can both be misrouted in one cycle. Misroutes therefore
wait in a two-bit saturating count and are reported one per cycle. Only one flit arrives
per cycle, so overflow and parity pulses each follow their flit by exactly one cycle.

The fault manager holds back a partition's next generation bump while
``rx_fault_stale_o`` of one of its ports is set, so a head is never checked against a
generation two bumps past its own. We keep a count of waiting heads per generation value
for each FIFO. A data head leaves its FIFO only through the header check and an
acknowledgment only through the hand-over to the tx, so the count of a generation falls
in exactly the cycle its head is checked. The output is a multiplexer over these counts,
with ``fault_rx_gen_i`` as its only input path.

Results
=======

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - head on ``fabric_rx_flit_i`` to first ``tvalid``, zero load
     - 4 cycles at most
     - 4 cycles
   * - 40 back-to-back 16-word packets, first to last beat
     - 718 cycles (18 flits per packet)
     - 718 cycles

Both figures were measured by the smoke test (``python dv/unit/run_units.py ni_rx_smoke``), which runs
in Verilator with the bound checker at ``NumPorts = 64`` and ``port_index_i`` = 37. The
receiver budget grew from 3 to 4 cycles with the egress register. At the top level
``test_perf`` (``make test``) measures 18 cycles of zero-load latency with the stage-m
boxes bypassed and 20 with them enabled, exactly the targets, so the block has no
latency margin left. The
smoke test also compares the receiver with a model written from the specification under random
corruption on both VCs, random back-pressure on ``tready`` and on the answer queue, a
full answer queue, reset in mid-traffic, multicast answers, two misroutes in one cycle,
flits sent into a full FIFO, and heads of the previous generation waiting on either VC.

Open points
===========

* A multicast head is checked with the ``bcast`` mask applied to ``dest``, following the
  misroute rule, rather than ``dest`` against ``port_index_i`` alone.
* The order state costs 768 flops per port at 64 ports. It has not been through ``make
  synth`` yet.
* The acknowledgment FIFO is popped in every cycle that it holds a flit and takes at most
  one flit per cycle, so it never overflows. Only the data FIFO's overflow event is
  exercised by the tests.

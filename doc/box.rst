===============
Interchange box
===============

``uk_box`` is the 2x2 switch of every stage. Each of its two inputs and two outputs is a
link with a data VC (0) and an acknowledgment VC (1). A flit crosses the box in two
cycles when nothing blocks it, and the box never changes a flit except to set poison.

Structure
=========

* ``uk_box_in`` (one per input) checks each arriving flit and writes it into the FIFO of
  its VC (``uk_fifo``, 4 data and 2 acknowledgment entries), with the outputs a head asks
  for, a multicast bit and a drop mark. It raises the input's error events.
* ``uk_box_out`` (one per output) keeps the credit counter and watchdog of each VC.
* ``uk_box`` holds the output VC state, the arbiters and the output link flops.

Flits marked for dropping are popped as soon as they reach the FIFO head and return
their credit like any other entry. Each output VC has an owner (the input that feeds it
from head to tail) and a worm-open bit that follows what the downstream receiver has
seen. They differ only after a release, when the output sends an aborted tail (head 0,
tail 1, poison 1, data 0) as soon as it has a credit, and only then can a new head take
the VC.

Pipeline
========

.. csv-table::
   :header: cycle, work

   t, "flit on the input link, parity, misroute and firewall checks, FIFO write"
   t+1, "FIFO head, head arbitration, credit check, VC choice, pop, output flop load"
   t+2, flit on the output link and the credit for its entry on the input link

A credit returned in cycle c can be spent in c+1. With 4 data entries one VC alone runs at
line rate.

Routing
=======

A head at stage i (i < m) asks for the output equal to destination bit i, or for both
when it is a data head with broadcast bit i set. At stage m it exchanges when the path bit
is 1. Body and tail flits go to the outputs their input owns on that VC.

A head whose input still owns a worm on the same VC means the old worm lost its tail. The
head releases the old worm's outputs in one cycle and is routed in the next, so the
aborted tail leaves ahead of any new head.

Arbitration
===========

* Head arbitration: a round-robin arbiter per output VC between the two inputs. It sees a
  request only while the VC is free (no open worm, no pending aborted tail, no hold), and
  its pointer moves only when the granted head is sent.
* VC choice: a round-robin arbiter per output between the VCs, fed only by flits that are
  granted and have credit on every output they go to, so a data head waits at most one
  cycle for an acknowledgment. Aborted tails go ahead of both VCs.

A broadcast head takes both data VCs in the same cycle or neither. While one waits, no
unicast head is granted a data VC on either output. When both inputs hold a broadcast
head, a third round-robin arbiter lets only one ask. A broadcast flit is popped only when
both outputs chose VC 0 in the same cycle. Otherwise the output that did stays idle and
its VC pointer holds, which lines the two up in the next cycle.

Partition firewall
==================

While ``forced_i`` is high, a head that asks for the exchange or for a broadcast is marked
for dropping on arrival with the rest of its worm, and one ``in_firewall_drop_o`` event is
raised. A dropped head never reaches an arbiter, so input k feeds only output k and the
two halves share nothing that carries timing. ``forced_i`` must change only while the box
is drained, because a worm admitted before it rose may still cross.

Error handling
==============

Each event is a one-cycle pulse in the cycle after the flit was on the link.

.. csv-table::
   :header: arriving flit, action, event

   framing parity fails, "dropped, no credit", parity
   FIFO of its VC full, "dropped, no credit", overflow
   "head, data parity fails","worm dropped up to its tail, credits returned", parity
   "body or tail, data parity fails", forwarded with poison set and parity rebuilt, parity
   head that its tag cannot reach, "worm dropped, credits returned", misroute
   head asking for exchange or broadcast while forced, "worm dropped, credits returned", firewall
   body or tail with no open worm, "dropped, credit returned", none
   head while a worm is open on that VC, "open worm closed with an aborted tail, new head taken", none

Data parity is checked ahead of misroute and misroute ahead of the firewall, so a flit
raises at most one event. The broadcast field of an acknowledgment is a CRC and is read
as zero. The fabric assigns each event to a link (see Fabric).

Dead links and resynchronization
================================

* ``out_dead_i[k]`` removes output k from every route. Flits bound only for it are popped
  with their credit, and a broadcast worm carries on to the other output. An open worm on
  output k is released, and its watchdog stops.
* ``in_dead_i[k]`` releases every output VC that input k owns, flushes its FIFOs one entry
  per cycle and ignores the link. The input reports empty and returns no credit, also
  for the entry flushed in its last dead cycle.
* ``out_resync_i[k]`` holds output k's counters at zero, discards returned credits, sends
  nothing and clears the output's worm state. A worm crossing the output is cut there and
  its remaining flits are dropped with their credits, because the fabric raises resync
  only where the old downstream component is dead and the source resends. Later worms
  wait. Both counters load to full at the end of the first cycle after it falls.

Credit watchdog
===============

Each output VC counts cycles with credits outstanding, no credit returning and the
receiver's blocked bit low. After ``watchdog_limit_i`` such cycles it raises
``out_watchdog_o`` and starts again. If the receiver's empty bit is high at that moment,
the counter reloads to full and, outside a worm, an aborted tail is queued. A limit of 0
turns the watchdog off. Credits that would push a counter past the FIFO depth are
ignored.

The reload is skipped when a flit of that VC is in the output flop at expiry, because the
receiver's empty bit cannot yet include it. The event is still raised and the next expiry
reloads.

The blocked bit returned on an input is registered. It is set while the FIFO head waits
for a credit, for an output VC held, reserved or on hold, or for head arbitration. A flit
that only loses the VC choice for a cycle is not blocked, so a frozen box still lets the
upstream watchdog fire.

Presence and status
===================

* ``in_mcast_present_o[k]`` is high while input k's data FIFO holds or its input has open
  a multicast worm (a data header with a nonzero broadcast mask), or while an output data
  VC last fed by input k has one open downstream. Dead inputs and outputs do not count.
* ``in_stale_o[k]`` is high in cycle t+1 when either FIFO of input k held in cycle t a
  head of generation ``in_gen_i[k] - 1`` (mod 4). A shadow queue of the head bit and the
  generation field (header bits [1:0]) beside each FIFO costs 18 flops per input.
* ``in_fifo_count_o`` and ``out_credit_count_o`` give the live FIFO occupancy and credit
  counter per VC, for drain detection and the fabric checker.

Verification
============

The bound checker ``dv/sva/uk_box_chk.sv`` asserts idle links all zero, good parity on
every output flit, no flit without a credit, counters and FIFOs within their depth, credit
conservation on each input link, worm framing and one owner per output VC, hold, resync
and dead-output behaviour, broadcast lockstep and the firewall. A queue model built from
the input links and the pops predicts ``in_stale_o`` every cycle. Output-link conservation
needs the downstream FIFO and is checked by the fabric checker.

The smoke bench ``box_smoke`` (``python3 dv/unit/run_units.py box_smoke``, part of
``make test``) drives a stage-2 and a stage-m box at 64 ports, and random traffic through a
stage-0 box at 8 ports and a stage-3 box at 16 ports. It checks latency, line rate,
back-pressure, broadcast lockstep and reservation, VC fairness, the forced box (output 0
cycle-identical with and without traffic on the other half), every link error, the
watchdog, purge, a dead input, stage-m path routing, and credit conservation on all four
links in every cycle of the error-free runs. The box testbench is described in Unit
testbenches.

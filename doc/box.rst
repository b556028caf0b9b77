===============
Interchange box
===============

``uk_box`` is the 2x2 switch of every stage. It has two inputs and two outputs, each a
link with a data VC (0) and an acknowledgment VC (1). A flit moves from an input link to
an output link in two cycles when nothing blocks it. The box never changes a flit except
to set poison.

Structure
=========

The box is split into three modules:

* ``uk_box_in`` (one per input) checks every arriving flit, classifies it and writes it
  into the FIFO of its VC (``uk_fifo``, 4 entries for data and 2 for acknowledgments).
  It also raises the input's error events.
* ``uk_box_out`` (one per output) keeps the credit counter and the credit watchdog of
  each VC.
* ``uk_box`` itself holds the output VC state, the arbiters and the output link flops.

A FIFO entry carries the flit's head, tail, poison and data bits plus three bits worked
out on arrival: the outputs a head asks for, whether the flit belongs to a multicast
worm, and a drop mark. Flits marked for dropping are popped as soon as they reach the
FIFO head and return their credit like any other entry.

Each output VC has an owner (the input that feeds it, from head to tail) and a worm-open
bit that follows what the downstream receiver has seen. The two usually change together.
They differ only after a release, when the worm is still open downstream but no input
feeds it any more. The output then sends an aborted tail (head 0, tail 1, poison 1, data
0) as soon as it has a credit, and only after that can a new head take the VC.

Pipeline
========

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - t
     - flit on the input link. Framing and data parity, misroute and firewall checks, FIFO
       write with the route and drop mark.
   * - t+1
     - FIFO head: classification, head arbitration, credit check, VC choice, pop. The
       output flop is loaded at the end of the cycle.
   * - t+2
     - flit on the output link. The credit for its input entry is on the input link.

A credit returned on an output link in cycle c is counted at the end of c and can be
spent in c+1. With 4 data entries this closes the credit loop at one flit per cycle, so
one VC alone runs at line rate.

Routing
=======

A head at stage i (i < m) asks for the output equal to destination bit i, or for both
outputs when it is a data packet on VC 0 with broadcast bit i set. At stage m a head goes
straight when the path bit is 0 and exchanges when it is 1. Output k carries the label
with bit i equal to k, so the route is read straight from the header. Body and tail
flits go to the outputs that their input owns on that VC.

A head whose own input still owns a worm on the same VC means the old worm lost its
tail. The head releases the old worm's outputs in one cycle and is routed in the next,
so the aborted tail always leaves ahead of any new head on those outputs.

Arbitration
===========

We arbitrate at two levels on each output.

* Head arbitration. Each output VC has a round-robin arbiter between the two inputs. It
  sees a request only while the VC is free (no open worm, no pending aborted tail and no
  hold), and its pointer moves only when the granted head is sent.
* VC choice. Each output has a second round-robin arbiter between the two VCs, fed only
  by flits that are ready (granted and with credit on every output they go to). A data
  head therefore waits at most one cycle for an acknowledgment. Aborted tails are rare
  and take the output ahead of both VCs.

A broadcast head takes both data VCs in the same cycle or neither. While any broadcast
head waits, no unicast head is granted a data VC on either output, so every data VC that
frees up is kept for the broadcast. If both inputs hold a broadcast head, a separate
round-robin arbiter lets only one of them ask. A flit of a broadcast worm is popped only
when both outputs chose VC 0 in the same cycle. When they did not, the output that did
stays idle for that cycle and its VC pointer does not move, so the next cycle lines the
two outputs up.

Partition firewall
==================

When ``forced_i`` is high, a head that asks for the exchange or for a broadcast is marked
for dropping on arrival, with the rest of its worm, and one ``in_firewall_drop_o`` event
is raised. Because the decision is made before the FIFO, a dropped head never reaches an
arbiter. The two halves of a forced box then share nothing that carries timing: input k
feeds only output k, the head arbiter of output k only ever sees input k, the VC choice
is per output, and the broadcast arbiter and the reservation stay idle because no
broadcast head gets past the firewall. The smoke test checks that output 0's flits and
input 0's responses are identical cycle for cycle whether or not the other half carries
traffic.

The firewall assumes that ``forced_i`` changes only while the box is drained. A worm
admitted before ``forced_i`` rose may still cross.

Error handling
==============

Every check is made on the arriving flit, and each event is a one-cycle pulse in the
cycle after the flit was on the link.

.. list-table::
   :header-rows: 1

   * - arriving flit
     - action
     - event
   * - framing parity fails
     - dropped, no credit
     - parity
   * - FIFO of its VC full
     - dropped, no credit
     - overflow
   * - head, data parity fails
     - worm dropped up to its tail, credits returned
     - parity
   * - body or tail, data parity fails
     - forwarded with poison set and parity rebuilt
     - parity
   * - head that its tag cannot reach
     - worm dropped, credits returned
     - misroute
   * - head asking for exchange or broadcast while forced
     - worm dropped, credits returned
     - firewall
   * - body or tail with no open worm
     - dropped, credit returned
     - none
   * - head while a worm is open on that VC
     - open worm closed with an aborted tail, new head taken
     - none

Data parity is checked ahead of the misroute rule, and the misroute rule ahead of the
firewall, so a flit raises at most one event. For an acknowledgment the broadcast field
is a CRC and is read as zero by the routing and misroute logic.

The box does not know which link feeds an input. The fabric assigns each event to a link,
and the events of a stage-m box input, or of a stage m-1 input behind a bypassed stage-m
box, are those of the port's injection link (see the fabric note).

Dead links and resynchronization
================================

* ``out_dead_i[k]`` removes output k from every route. Heads and bodies bound only for
  it are popped with their credit, and a broadcast worm carries on to the other output.
  An open worm on output k is released, so it gets an aborted tail if a credit arrives.
  The watchdog of a dead output is stopped.
* ``in_dead_i[k]`` releases every output VC that input k owns, which closes those worms
  with aborted tails, flushes its FIFOs one entry per cycle and ignores the link.
  The input reports empty and returns no credit, including the credit of the entry
  flushed in its last dead cycle.
* ``out_resync_i[k]`` holds output k's counters at zero, discards returned credits, sends
  nothing and clears the output's worm state. A worm that was crossing the output is cut
  there: its remaining flits are dropped with their credits returned upstream, because the
  fabric raises resync only on a link whose old downstream component is dead, and the
  source resends that packet. Later worms wait.
  Both counters load to full at the end of the first cycle after it falls.

Credit watchdog
===============

Each output VC counts cycles in which credits are outstanding, no credit comes back and
the receiver's blocked bit is low. After ``watchdog_limit_i`` such cycles in a row it
raises ``out_watchdog_o`` and starts counting again. If the receiver's empty bit is high
at that moment, the counter is reloaded to full and, unless the VC is inside a worm, an
aborted tail is queued for that VC. A limit of 0 turns the watchdog off. Credits that
would push a counter past the FIFO depth are ignored.

The reload is skipped when a flit of that VC is in the output flop at expiry. The
receiver's empty bit cannot include a flit that is still on the link, so a reload in
that cycle would leave the counter one credit above the free entries. The event is
still raised, and the next expiry reloads.

The blocked bit that the box returns on an input is registered. It is set when the FIFO
head waits for a credit, for an output VC that another worm holds, that is reserved for
a broadcast or on hold, or for the arbitration of a head. A flit that is ready but loses
the VC choice for one cycle is not reported as blocked, so a frozen box still lets the
upstream watchdog fire.

Multicast presence
==================

``in_mcast_present_o[k]`` is high while input k's data FIFO holds a flit of a multicast
worm (a data header with a nonzero broadcast mask), while such a worm is open on the
input, or while an output data VC last fed by input k has a multicast worm open
downstream. The FIFOs of a dead input and the worms of a dead output do not count.

Previous-generation heads
=========================

``in_gen_i[k]`` is the generation in force for the label of input k. Next to each FIFO,
``uk_box_in`` keeps a shadow queue with the head bit and the generation field (header
bits [1:0]) of every entry, written and shifted with the FIFO's own push and pop.
``in_stale_o[k]`` is high in cycle t+1 when, in cycle t, either FIFO of input k held a
head whose generation was ``in_gen_i[k] - 1`` (mod 4). The shadow costs three flops per
entry, 18 per input.

Status
======

``in_fifo_count_o[k][v]`` is the occupancy of the VC v FIFO of input k and
``out_credit_count_o[k][v]`` the credit counter of output k on VC v. Both are the live
values of that cycle. The fabric uses them for drain detection and its checker for credit
conservation, so neither needs to look inside a box.

Verification
============

The bound checker (``dv/sva/uk_box_chk.sv``) carries the assertions: idle links all zero,
good parity on every output flit, no flit sent without a credit, credit counters and
FIFOs within their depth, credit conservation on each input link, worm framing and one
owner per output VC, hold, resync and dead-output behaviour, broadcast lockstep and the
firewall. Credit conservation on an output link needs the downstream FIFO, which the
checker cannot see. A queue model built from the input links and the pops predicts
``in_stale_o`` every cycle.

The smoke test in ``dv/unit/box_smoke`` drives a stage-2 box and a stage-m box (64 ports)
from Python link partners. It checks the two-cycle latency, line rate on one VC, delivery
under back-pressure, broadcast lockstep (also against a stream of acknowledgments), the
broadcast reservation, VC fairness, the forced box, every link error, the watchdog,
purge, a dead input and path routing at stage m. Random traffic also runs through a
stage-0 box at 8 ports and a stage-3 box at 16 ports. In every cycle of the error-free runs
it also checks credit conservation on all four links. It is run with
``python3 dv/unit/box_smoke/run_smoke.py`` and is not part of ``make test``.

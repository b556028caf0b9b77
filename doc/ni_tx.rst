==============================
Network interface transmitter
==============================

The transmitter (``uk_ni_tx``, one per port) takes packets from its tile on AXI4-Stream,
builds the header, sends the worm on the injection link in cut-through and keeps every
data packet in its retransmission buffer until it is acknowledged. It also injects the
acknowledgments that the receiver of the same port generates.

Structure
=========

.. csv-table::
   :header: module, job

   ``uk_ni_tx_ingress``, "AXI4-Stream handshake, slot reservation, 17th-beat cut-off, three-entry beat queue"
   ``uk_ni_tx_path``, "primary or secondary path of one pair against labels, purged links, enables and bypasses"
   ``uk_ni_tx_purge``, "purged links folded into two path flags per port and direction"
   ``uk_ni_tx_send``, "data VC sender, new worms, resends and copies, CRC-32"
   ``uk_ni_tx_buffer``, "retransmission buffer, its write pipeline, resend read pointers, two-word decode buffer, SECDED"
   ``uk_ni_tx_slots``, "four slots, age order, timers, retries, unicast sequence numbers, status reports"
   ``uk_ni_tx_mcast``, "multicast number, member scan, pending members, copies, token"
   ``uk_ni_tx_link``, "acknowledgment queue, credit counters, watchdog, link arbitration, output flop"

The retransmission buffer is one ``uk_ram_2p`` of 64 words of 39 bits. Slot k holds its
payload at ``{k, word}``, and every word carries its SECDED check bits.

Unicast send
============

A first beat accepted in cycle t enters the beat queue with the path chosen for its
``tdest`` in that cycle, the partition check, the masked ``tuser`` and the current
generation. In cycle t+1 the sender takes the destination's sequence number and loads the
head into the link flop, so the head is on the link in cycle t+2. Payload follows at one
flit per cycle, each word also written to the buffer, and the tail carries the CRC-32 over
header and payload. The third queue entry absorbs the head cycle, so a packet streams in at
one beat per cycle, and back-to-back packets are paced by the link.

``tx_tile_tready_o`` is low while ``accept_enable_i`` is low, while the beat queue is full
(the link is short of credits or pauses for an acknowledgment), and when a new packet would
start with no slot free or ``part_tx_hold_i`` high. A slot is reserved with the first beat,
so a refused packet holds a slot until its report has gone out. Beats after the 16th are
accepted and dropped. A destination's sequence number advances when the tail of a good
first send leaves, never for a refused or aborted packet.

Every data head leaves with the generation current when it is formed. A unicast whose path
was chosen under an older generation gets a new path at the queue head, so a path chosen
under old labels never carries the new generation. A multicast tree takes the current
generation when it starts.

Waiting for a stage-m box
-------------------------

A pair whose only clean path exchanges in a stage-m box that is enabled
(``fault_tx_stagem_enable_i``) but not yet in the path (``fabric_tx_stagem_active_i``)
waits. Both inputs come through the register of the port's group, so the flag is that of
the cycle before the enable, which the fabric's sequence allows for (fabric note, Bypass). The box is the own one for the data direction and the destination's for the
acknowledgment direction. A waiting unicast stays at the queue head and is launched one
cycle after its pair becomes available, or refused with code 2 if a label cuts it
meanwhile. Resends and copies whose pair waits stay marked. A multicast tree waits while
the stage-m box of any member is enabled and not in the path. An acknowledgment whose path
needs the own box waits in its queue, and the entry behind it may go first. One of an
older generation is dropped instead.

None of these waits can close a cycle with the fabric. The fabric switches a box in at a
worm boundary of its injection links and never waits for a new worm. Acknowledgments are
the only traffic the drain depends on, because a receiver stalls its data VC while its
acknowledgment queue is full. A current acknowledgment that needs the own box answers a
packet launched while the box was already in the path, and within one generation such a
box stays in, because every enable change bumps the generation. This was reasoned, not
model-checked.

Refusals and purged links
-------------------------

At the queue head the sender refuses a packet whose destination is outside the partition
(code 1) or whose data or acknowledgment path is cut by the labels (code 2), pops it
without sending a flit and reports it once. A pair that only waits is not refused.

Purged links arrive on ``fault_tx_purged_i[i][j]`` (i = 1 to m, level 0 ignored) in the
same cycle as the labels, and every path choice treats them exactly like link labels. ``uk_ni_tx_purge``
folds them once per port into two flags for every other port p (primary or secondary path
crosses a purged link), for each direction, and each of the seven path choices takes its
flags with one 64:1 select beside the label match, with no register in between.
Outstanding packets of a pair that becomes unreachable are dropped with code 5 at the
resend that the generation bump of every purge starts.

Link arbitration
----------------

The link flop takes one flit per cycle, in this order:

#. an aborted tail requested by the credit watchdog, on the data VC only between worms,
#. an acknowledgment, unless the previous flit was one and data is waiting,
#. the data VC flit of the sender.

A data worm therefore pauses at most one cycle per acknowledgment, and an acknowledgment
never waits for a whole worm. Every flit needs a credit of its VC. ``fabric_tx_hold_i`` stops new worms only. While
``fabric_tx_resync_i`` is high both counters read zero and nothing is sent, and they load
to full in the cycle after it falls. The watchdog works as in the box, and every expiry
on either VC gives one registered pulse on ``tx_fault_event_o.watchdog``. The other event
bits are zero.

Acknowledgments
===============

An acknowledgment handed over by the rx of the same port frees every outstanding unicast
slot to that source whose number is at most three behind the acknowledged number (modulo
16). Other generations, error answers in the unicast space and acknowledgments that match
no slot are ignored.

Acknowledgments to inject wait in a two-entry queue, so the ready towards the rx is a
register output. Each takes this port's path to its destination, chosen on entry, and
``bcast`` carries the CRC-6. With neither path clean, a current acknowledgment still goes
out with the secondary path bit, and one of another generation is dropped. The older entry
goes first unless it is held, so their order is free only in that case.

``tx_fault_stale_o`` is high, registered, while the queue holds an entry of generation
``fault_tx_gen_i - 1`` (modulo 4). Data heads always leave with the current generation and
are not counted, nor are entries two generations behind, so the fault manager must not bump
a partition again in the cycle right after a bump.

Exchange path flag
------------------

``tx_fabric_exchange_o`` tells the fabric that a head is committed to the stage-m exchange
of the own box. It is registered and high in cycle t+1 when in cycle t the sender presents
a data head with the path bit, a data worm whose head had it is open up to its tail grant,
or the acknowledgment queue holds an entry with it. A head formed after the new enables
arrive cannot take the exchange of a box whose enable fell, because the generation bump
makes the sender choose its path again. This relies on the enable fall and its bump
reaching the port in the same cycle, which was reasoned and is not tested under traffic.

Retransmission
==============

Every slot has a timer that runs while its packet waits for the acknowledgment. On expiry
every outstanding unicast slot to that destination is marked for resend, and marked slots
are served oldest first, so go-back-N order holds per destination. A resend starts two
cycles after its slot is marked, with one idle cycle between the head and the first payload
flit. The header is rebuilt with the retransmit flag, the current generation and a new
path, and the CRC is recomputed.

* A generation change marks every unicast slot in flight at once.
* A single-bit buffer error is corrected. A double-bit error ends the worm with an aborted
  tail, drops the packet and reports code 6.
* A pair unreachable at resend time drops the packet with code 5.
* With a nonzero retry limit, the packet's own timer expiring that many times drops it
  with code 4. Resends while it is not the oldest to its destination, after an older
  packet is dropped, or at a generation bump do not count, so a packet that becomes the
  oldest starts with the whole limit.

After a drop, only the oldest packet left to that destination carries the resync flag, on
all its later sends, because a younger one with the flag could overtake it. With none
left, the next new packet carries it.

Multicast
=========

A packet with a nonzero ``tuser`` is a multicast. Its mask is ANDed with the free-bit mask,
and the members are the ports that agree with ``tdest`` outside it. It is launched only
when no multicast is outstanding and no unicast to a member is in flight, and a unicast to
a member waits while it is outstanding.

The number is the lowest value free in a 128-bit occupancy vector, rebuilt from the
per-destination mirrors one port per cycle, with numbers acknowledged during a pass kept
beside it. A mirror takes the number when that member acknowledges the multicast and is
cleared when a unicast acknowledgment from that port frees a slot.

The token request rises once the multicast is at the queue head and free to start, and
the primary tree goes out with the path bit clear once ``part_tx_token_grant_i`` is high.
``tx_part_token_release_o`` pulses when the tail (or an aborted tail) is on the link, and
the request drops in that cycle. A head that asked and then leaves without a tree (a new
stage-0 bypass leaves it to copies, or it is refused) drops the request with a release
pulse and no flit. The request stays low in the cycle after any release, because the
arbiter sees requests a cycle late and could still grant the dropped one. When
``bcast[0]`` is clear, ``tdest[0]`` differs from source bit 0 and a member's stage-0 box is
bypassed, no tree is sent and every member gets a copy.

After launch each member is checked against its own unicast path, one per cycle. A member
off the primary path gets a unicast copy in the multicast space from the buffer, and one
with no path is given up with code 5 and its port number. Copies need no token, because
they do not fork. Each member has a pending bit, cleared by its acknowledgment. An error
answer queues a new copy to that member, and a timer expiry or a generation change queues
copies to every pending member with the retransmit flag. The multicast completes when the
scan has ended and no member is pending. A retry-limit drop or a buffer error ends it with
one report for ``tdest``.

A given-up member's mirror is no longer trusted, so one flag per port marks it. The next
multicast that includes it sends no tree, and its copy goes in the unicast space with the
resync flag, the next unicast number and the copy mark (header bit 8, the top ``seq`` bit),
so the receiver still flags it as multicast. Its unicast acknowledgment, or any that frees
a slot of that port, clears the flag.

Partition hold
==============

``part_tx_hold_i`` closes the ingress at a packet boundary. Queued packets, resends,
copies, acknowledgments and reports go on. ``tx_part_idle_o`` is high only when every slot
is free, the acknowledgment queue is empty, no beat is queued or partly taken, the sender
is between worms, the multicast logic is idle, every credit of both VCs is home and no
watchdog aborted tail is due. The last two terms keep a late flit from entering the fabric
under new masks, so a link that has lost credits is idle again only once the watchdog has
reloaded its counter and the aborted tail's credit is back. No flit leaves in the cycle
after an idle cycle, and a packet that the hold keeps out does not count.

Status reports
==============

The status port carries one registered report per cycle. Slots go first, lowest first,
then a given-up multicast member. A slot is freed when its report leaves.

Verification
============

The bound checker ``uk_ni_tx_chk`` asserts the AXI4-Stream rules at the ingress and the
acknowledgment request port, credit bounds and conservation, no flit in resync, idle flits
zero, parity, worm framing per VC, single-flit acknowledgments, slot ownership, the token
rules, the stage-m waits, the current generation on every data head, the stale bit, the
watchdog event, the partition hold and idle, the given-up member's copy, and the exchange
flag for every exchange flit on the link.

``ni_tx_smoke`` (``python dv/unit/run_units.py ni_tx_smoke``) runs the unit at 64 ports
with assertions on and random initial values against a link partner written in the test,
with expected headers, paths and CRCs from its own reading of the interface specification.
It covers latency, streaming, sequence numbers, the window, refusals, paths, overlength,
resends, generation changes, the retry limit, holds, the watchdog, resync, buffer errors,
unreachable pairs, stage-m waits, acknowledgments and multicast. One random case sends 120
packets to six destinations with credit stalls, 20% of acknowledgments lost and two
generation changes, and checks exactly-once, in-order delivery through a go-back-N
receiver. The unit testbench is described in Unit testbenches.

Open points
===========

* The interface specification does not say what a multicast does with an unreachable
  member, a retry-limit drop or a buffer error. The behaviour above is our choice.
* There is no random-traffic test against the reference model and no proof of this unit.
* A waiting unicast blocks the tile's later packets to other destinations until the box is
  in the path.
* The purged-link logic has not been through ``make synth``. The unit is synthesized with
  ``port_index_i`` as an input, so the fold is built from selects on the port number.

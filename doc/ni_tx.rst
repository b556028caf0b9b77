==============================
Network interface transmitter
==============================

The transmitter (``uk_ni_tx``) takes packets from its tile on AXI4-Stream, builds the
header, sends the worm on the injection link in cut-through and keeps every data packet in
its retransmission buffer until the destination acknowledges it. It also injects the
acknowledgments that the receiver of the same port generates. One instance serves each
port.

Structure
=========

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``uk_ni_tx_ingress``
     - AXI4-Stream handshake, slot reservation, 17th-beat cut-off, three-entry beat queue
   * - ``uk_ni_tx_path``
     - primary or secondary path for one pair against labels, purged links, enables and
       bypasses
   * - ``uk_ni_tx_purge``
     - purged links folded into two path flags per port, for each direction
   * - ``uk_ni_tx_send``
     - data VC sender: new worms from the queue, resends and multicast copies from the
       buffer, CRC-32
   * - ``uk_ni_tx_buffer``
     - retransmission buffer, its write pipeline, the resend read pointers and two-word
       decode buffer, SECDED write and correction
   * - ``uk_ni_tx_slots``
     - four slots, age order, timers, retries, unicast sequence numbers, status reports
   * - ``uk_ni_tx_mcast``
     - multicast number, member scan, pending members, copies, token
   * - ``uk_ni_tx_link``
     - acknowledgment queue, credit counters, watchdog, link arbitration, output flop

The retransmission buffer is one ``uk_ram_2p`` of 64 words of 39 bits. Slot ``k`` holds
its payload at ``{k, word}``, and every word carries its SECDED check bits.

Unicast send
============

A first beat accepted in cycle t is written into the beat queue together with the path
chosen for its ``tdest`` in that cycle, the partition check, the masked ``tuser`` and the
current generation. In cycle t+1 the sender reads the queue head, takes the sequence
number of the destination and loads the head flit into the link flop, so the head is on
the link in cycle t+2. The first beat stays in the queue and leaves as the first payload
flit in the next cycle. Payload then follows at one flit per cycle, each word also written
to the buffer, and the tail carries the CRC-32 over header and payload. The third queue
entry absorbs the head cycle, so a packet that finds the link free streams in at one beat
per cycle. Packets back to back are paced by the link, which carries two more flits per
packet than the ingress has beats.

``tx_tile_tready_o`` is low when:

* ``accept_enable_i`` is low;
* the beat queue is full, which happens when the link is short of credits or pauses for
  an acknowledgment;
* a new packet would start and no slot is free or ``part_tx_hold_i`` is high.

A slot is reserved with the first beat, so a refused packet also holds a slot until its
report has gone out. Beats after the 16th are accepted and dropped without the queue.

The sequence number of a destination advances when the tail of a good first send leaves.
A refused or aborted packet never advances it.

Every data head leaves with the generation that is current in the cycle it is formed. A
unicast whose path was chosen under an older generation is checked again at the queue head
(see below) and gets a new path before its head is formed, so a path chosen under old
labels never carries the new generation. A multicast tree does not depend on the ingress
path and takes the current generation when it starts.

Waiting for a stage-m box
-------------------------

A pair whose only clean path exchanges in a stage-m box that is enabled
(``fault_tx_stagem_enable_i``) but not yet reported in the path
(``fabric_tx_stagem_active_i``) waits. Each direction of the pair is one of available,
waiting or cut, and the pair waits when neither direction is cut and not both are
available. The box in question is the own one for the data direction and the
destination's for the acknowledgment direction.

A waiting unicast stays at the head of the beat queue. While no resend or copy is due,
the path logic of the buffer worms follows the queue head, and the packet is launched one
cycle after that logic reports the pair available, with that path and the current
generation. The same check refuses the packet with code 2 if a label cuts the pair
meanwhile. Resends and multicast copies whose pair waits stay marked and are not dropped.

What is held and why it cannot close a wait cycle:

* A waiting unicast holds the beat queue, so later packets of the tile wait behind it. The
  fabric switches a stage-m box in once the injection links of the box are at a worm
  boundary with their credits home, and that never depends on this port taking a new
  packet.
* A waiting resend or copy holds the buffer worms behind it. They are new worms too, and
  the fabric does not wait for new worms either.
* A multicast tree waits at the queue head while the stage-m box of any member is enabled
  and not yet in the path, so that no member has to hold its answer for that box.
* An acknowledgment whose own path needs the own box waits in the acknowledgment queue,
  and the entry behind it may go first. One of an older generation is dropped instead of
  held, because its source ignores it anyway.

Acknowledgments are the only traffic the fabric drain depends on, because a receiver stalls
its data VC while its acknowledgment queue is full. An acknowledgment of the current
generation that needs the own box can only answer a packet that its source launched while
the box was already in the path, since every source applies the rule above to both
directions. Within one generation an enabled box that is in the path stays in it, because
the fault manager bumps the generation whenever it changes an enable. Such an
acknowledgment is therefore never held for long. Old-generation acknowledgments are
dropped. So no receiver can stall behind a held acknowledgment while the switch that would
release it waits for that receiver.

Refusals
--------

The sender refuses a packet at the queue head when its destination lies outside the
partition (code 1) or when the labels cut the data path or the acknowledgment path of the
pair (code 2). A pair that only waits for a stage-m box is not refused. The sender pops the
whole packet without sending a flit and reports it once.

Purged links
------------

A link that the fault manager has marked dead without a label (purged, because no label
slot was free) arrives on ``fault_tx_purged_i[i][j]`` for stage-i output link j, i = 1 to
m, in the same cycle as the labels. Level 0 is never purged and is ignored, because a dead
stage-0 output bypasses its box instead. Every path choice treats a purged link exactly
like a link label: the new packet at the ingress, the recheck at the queue head, resends,
multicast copies, the member scan and acknowledgments. The stage-i link of the primary
path is ``d[m-1..i] s[i-1..0]`` and the secondary path flips bit 0, as for labels.

``uk_ni_tx_purge`` folds the purged links once per port into two flags for every other
port p, whether the primary and whether the secondary path crosses a purged link, both
for the direction from this port to p and for the direction from p to this port. Each of
the seven path choices then takes its two flags with one 64:1 select by the other port,
beside the label match. There is no register in between, so purged links and labels
always act in the same cycle.

So a pair whose primary path crosses a purged link takes the secondary path when that is
clean, and is refused with code 2 when neither path is. Outstanding packets of a pair that
becomes unreachable are dropped with code 5 at their next resend, which the generation bump
that comes with every purge or release starts at once. A multicast member behind a purged
link gets a unicast copy on its secondary path, or is given up with code 5.

Link arbitration
----------------

The link flop takes one flit per cycle, in this order:

#. an aborted tail requested by the credit watchdog, on the data VC only between worms;
#. an acknowledgment, unless the previous flit was an acknowledgment and data is waiting;
#. the data VC flit of the sender.

Data and acknowledgments therefore alternate when both are ready. A data worm pauses for
at most one cycle per acknowledgment, and an acknowledgment never waits for a whole worm.
Every flit needs a credit of its VC. ``fabric_tx_hold_i`` stops new worms only (data heads,
and acknowledgments on VC 1). While ``fabric_tx_resync_i`` is high both counters read zero
and nothing is sent. They load to full in the cycle after it falls.

The watchdog counts cycles with credits outstanding, no credit returned and the receiver
not blocked. At ``watchdog_limit`` it restarts, and with the receiver empty it reloads the
counter and queues an aborted tail as described above. Every expiry, on either VC, gives
one registered pulse on ``tx_fault_event_o.watchdog`` in the next cycle, as a box output
reports its own. The other event bits stay zero, because the injection link has no
receiver check in the transmitter.

Acknowledgments
===============

An acknowledgment handed over by the rx of the same port frees every outstanding unicast
slot to that source whose number is at most three behind the acknowledged number (modulo
16). Other generations, error answers in the unicast space and acknowledgments that match
no slot are ignored.

Acknowledgments to inject wait in a two-entry queue, so the ready towards the rx is a
register output. Each one takes the path of this port to its destination, chosen when the
request enters the queue, and ``bcast`` carries the CRC-6. When neither path is clean and
none waits for a box, an acknowledgment of the current generation still goes out with the
secondary path bit, because dropping it would gain nothing. One of another generation is
dropped, because its source ignores it and on the link it could only be lost or counted as
a misroute. An entry whose path waits for the own stage-m box is handled as described
above.
The older entry goes first unless it is held, so the order of acknowledgments is free only
in that case.

Exchange path flag
------------------

``tx_fabric_exchange_o`` tells the fabric that a head is committed to the stage-m exchange
of the own box, so that a box whose enable fell does not leave the path under it. It is a
register output and is high in cycle t+1 when in cycle t:

* the sender presents a data head with the path bit set (granted or not);
* a data worm whose head had the path bit is open, up to and including the cycle its tail
  is granted;
* the acknowledgment queue holds an entry with the path bit, held or not.

So the flag is high in every cycle in which a flit of such a worm, or such an
acknowledgment, is on the injection link, and it falls in the cycle after the tail has
left. A head formed in the cycle before the new enables arrive raises the flag in the
first cycle they are seen. A head formed later uses the new enables and cannot take the
exchange of a box whose enable fell, because the generation bump that comes with the
enable change makes the sender choose the path again. A queued acknowledgment keeps the
path it was given, which is why every such entry counts.

Fault manager outputs
---------------------

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
     - timing
   * - ``tx_fault_event_o.watchdog``
     - injection link credit watchdog expired, on either VC
     - one-cycle pulse per expiry, in the cycle after it
   * - ``tx_fault_event_o`` (other bits)
     - always zero
     -
   * - ``tx_fault_stale_o``
     - an acknowledgment of the previous generation is queued
     - registered, see below

Previous generation
-------------------

``tx_fault_stale_o`` is high while the acknowledgment queue holds an entry whose
generation equals ``fault_tx_gen_i - 1`` (modulo 4). It is registered, so it rises in the
cycle after the bump that makes an entry stale and falls in the cycle after the last such
entry has left. Data heads are not counted, because each one leaves with the current
generation. Entries two or more generations behind are not counted either. The fault
manager must therefore not bump a partition again in the cycle right after a bump.

Retransmission
==============

Every slot has a timer that runs while its packet waits for the acknowledgment. On expiry
every outstanding unicast slot to the same destination is marked for resend. The sender
serves marked slots oldest first, using the age order kept since launch, so go-back-N
order holds per destination.

The choice of slot is registered, and the path of the next resend or copy is chosen and
registered one cycle later, so a resend starts two cycles after its slot is marked. The
registered path is used only while the same worm is still due and the generation is
unchanged, and until then no new packet starts either. Word 0 is read while the head waits
for the link, and the buffer then runs ahead of the link into a two-word queue, so neither
RAM port depends on the grant of the same cycle. One idle cycle separates the head from
the first payload flit. The header is rebuilt with the retransmit flag, the current
generation and a newly chosen path, and the CRC is recomputed.

* A generation change marks every unicast slot in flight at once.
* A single-bit buffer error is corrected. A double-bit error ends the worm with an aborted
  tail, drops the packet and reports code 6.
* When the pair has become unreachable at resend time, the packet is dropped with code 5.
* With a nonzero retry limit, an expiry after that many expiries of the packet's own
  timer drops the packet with code 4. Resends made while the packet is not the oldest to
  its destination, after an older packet is dropped, or at a generation bump do not
  count, so a packet that becomes the oldest starts with the whole limit.

After a drop, only the oldest packet left to that destination gets the resync flag, for
all its later sends. A younger packet with the flag could be accepted ahead of it, and the
older one would then be lost. When no packet is left, the next new packet to the
destination carries the flag with the next sequence number.

Multicast
=========

A packet with a nonzero ``tuser`` is a multicast. Its mask is ANDed with the free-bit mask,
and the members are the ports that agree with ``tdest`` outside the mask. The sender
launches it only when no multicast is outstanding and no unicast to a member is in flight.
A unicast to a member waits in the queue while the multicast is outstanding.

The number is the lowest value free in a 128-bit occupancy vector. The vector is rebuilt
from the per-destination mirrors in a pass of one port per cycle, and numbers acknowledged
during a pass are kept beside it, so it never misses a value that a port may hold. A
mirror takes the number when that member acknowledges the multicast and is cleared when a
unicast acknowledgment from that port frees a slot.

Normally the primary tree is sent with the path bit clear and the current generation. The
token request is raised once the multicast is at the queue head and free to start, and the
head waits for ``part_tx_token_grant_i``. ``tx_part_token_release_o`` pulses in the cycle
that the tail (or an aborted tail) is on the link, and the request drops in that cycle.

When ``bcast[0]`` is clear, ``tdest[0]`` differs from the source bit 0 and a member's
stage-0 box is bypassed, no tree is sent. The payload then only goes into the buffer, and
every member gets a copy.

After launch, each member is checked once against its own unicast path, one member per
cycle. A member whose path is not the primary path gets a unicast copy in the multicast
space from the buffer. A member with no path either way is given up and reported with
code 5 and its port number. Copies need no token, because they do not fork.

Each member has a pending bit, cleared by its acknowledgment of the current number. An
error answer queues a new copy to that member at once. A timer expiry or a generation
change queues copies to every pending member with the retransmit flag set. The multicast
completes, and its slot is freed, when the scan has finished and no member is pending. A
retry-limit drop or a buffer error ends the whole multicast with one report for
``tdest``.

Given-up members
----------------

A member given up (no path, or pending when the whole multicast is dropped) may or may not
hold the number, so its mirror is no longer trusted. We keep one flag per port for this.
The next multicast that includes a flagged member sends no tree. Every member then gets a
copy, and a flagged member's copy goes in the unicast space with the resync flag, the
next unicast number of that port and the copy mark (header bit 8, the top ``seq`` bit,
which unicast numbers never use), so the receiver still flags it as multicast. It is retired by the unicast acknowledgment of that
number, which also advances the number and clears the mirror and the flag. A unicast
acknowledgment that frees a slot of that port clears the flag too. A flagged member
given up again after its unicast copy went out leaves the number used, and the next
unicast to it carries resync.

Partition hold
==============

``part_tx_hold_i`` only closes the ingress at a packet boundary. A packet whose first beat
was taken is taken to its end, and no first beat is taken while the hold is high. Packets
already in the beat queue, resends, copies, acknowledgments and status reports go on.
``tx_part_idle_o`` is high only when every slot is free, the acknowledgment queue is empty,
no beat is queued or partly taken, the sender is between worms, the multicast logic has
no active multicast, no member report and no token request, every credit of both VCs of
the injection link is home and no watchdog aborted tail is due. Without the last two
terms a tail queued by the watchdog, or a flit still in the stage-m input, could enter the
fabric after a partition switch under the new masks. A link that has lost credits is idle
again only after the watchdog has reloaded its counter and the credit of the aborted tail
is back. No flit leaves in the cycle after an idle cycle. A packet that the tile offers but
the hold keeps out does not count.

Status reports
==============

The status port carries one report per cycle, registered. Slots waiting to report go first,
lowest slot first, and a multicast member given up waits behind them. A slot is freed when
its report leaves.

Verification
============

The bound checker ``uk_ni_tx_chk`` asserts the AXI4-Stream rules at the ingress and the
acknowledgment request port, credit bounds and credit conservation against the link, no
flit during a resync, zero idle flits, parity, worm framing per VC, single-flit
acknowledgments, slot ownership on allocate, launch and completion, the token rules, the
stage-m box waits (no launch, refusal or drop of a waiting pair, no tree while a member's
box switches in, held acknowledgments sent only through the box in the path, dropped only
when old), every data head with the current generation, previous-generation
acknowledgments counted, the watchdog event, no new packet under the partition hold, and
no tree and a unicast-space copy for a given-up member, a partition idle only with every
credit home, no aborted tail due and no flit in the next cycle, and the exchange flag high
for every flit of an exchange worm and every exchange acknowledgment on the link.

The unit smoke test (``dv/unit/ni_tx_smoke``, run by ``dv/unit/run_units.py ni_tx_smoke``)
builds the 64-port configuration with assertions on and random initial register values,
and runs it against a link partner written in the test. Expected headers, paths, CRC-32
and CRC-6 come from an implementation of the interface specification in the test, with
``zlib`` for the CRC-32.
It covers the 2-cycle head latency, back-to-back payload, sequence numbers, the four-packet
window, streaming with credit back-pressure, refusals, the secondary path, overlength,
timeout resend, per-slot timers, go-back-N, generation change (also while a packet waits
in the queue, and onto a new path), acknowledgments of another generation, the retry limit
and its zero value, acknowledgment injection during a data worm, the link hold and the
partition hold, the watchdog reload and its events, the link resync, corrected and
uncorrectable buffer words, a pair that becomes unreachable, a pair waiting for the own
and for the destination's stage-m box, held and dropped acknowledgments, the
previous-generation bit, and multicast (tree, copies, the bypass rule, resend to a
missing member, order against unicasts, an unreachable member, a given-up member's
unicast copy). One random case sends 120 packets to six
destinations with credit stalls, 20% of acknowledgments lost and two generation changes,
and checks exactly-once, in-order delivery through a receiver that applies the go-back-N
rules of the interface specification.

The unit testbench (``dv/unit/ni_tx``, run by ``dv/unit/run_units.py ni_tx``) checks the
same unit against ``ni_tx_model.py``. Among its cases, ``idle_waits_for_link`` holds the
injection credits in a stalled receiver and then loses them until the watchdog sends an
aborted tail, and checks that the partition idle stays low until the link is quiet.
``exchange_flag`` checks the exchange flag over exchange and straight worms and
acknowledgments. ``purged_link_primary``, ``purged_link_both_paths`` and
``purged_link_multicast_branch`` cover a purged link on the primary path (also of an
acknowledgment), on both paths of either direction (refusal, drop with code 5 and resync
after the release) and in front of a multicast member.

Open points
===========

* The interface specification does not yet say what a multicast does with an unreachable
  member, a retry-limit drop or a buffer error. The behavior above is our choice.
* A box label at stage m has no don't-care bit, because a stage-m box pairs bit 0.
* The no-deadlock argument for held acknowledgments rests on the fault manager bumping
  the generation with every enable change. It was reasoned, not model-checked.
* A waiting unicast blocks the tile's later packets to other destinations until the box
  is in the path.
* There is no random-traffic test against the reference model yet, and no proof.
* The exchange flag relies on the enable fall and its generation bump reaching the port in
  the same cycle, so that a head formed under the old enables is withdrawn. This was
  reasoned from the sender, and the unit test does not change enables under traffic.
* The purged-link logic has not been through ``make synth`` yet. The unit is synthesized
  with ``port_index_i`` as an input, so the fold in ``uk_ni_tx_purge`` is built from
  selects on the port number rather than from wires.

=================
Protocol models
=================

The end-to-end protocol (interface specification, section End-to-end protocol) was
model-checked in Murphi with rumur before the sequence, acknowledgment, duplicate and resend
logic of ``uk_ni_tx`` and ``uk_ni_rx`` was fixed. There are two models. The message model
(``dv/protocol/uk_protocol.m``) follows packets and acknowledgments between one source and
two destinations over lossy paths. The pipeline model (``dv/protocol/uk_ni_tx_pipe.m``)
follows the slot, sequence and mirror tables of one transmitter cycle by cycle.
``make model`` builds and runs both with ``dv/protocol/run_models.sh``. It runs outside CI.

Rules shown by the models
=========================

The models pass with the rules below, and the RTL must implement every one. A rule that the
models needed and nothing else fixed is marked as a decision.

Unicast numbers
---------------

* Unicast numbers are 4 bits, the low bits of ``seq`` (``UniSeqWidth`` = 4).
* The receiver takes the distance ``(seq - expected) mod 16``. At 0 the packet is
  accepted. At 12 to 15 (one to four behind) it is a duplicate and is answered with the
  last accepted number, ``expected - 1``. Any other distance is dropped silently, unless
  the resync flag is set, in which case the packet is accepted and ``expected`` restarts
  at ``seq + 1``.
* Four bits are the least that work. Duplicates reach four behind the expected number,
  and a resync packet can be four ahead of it when four packets were dropped before the
  receiver saw any. That is nine values. With 3 bits the resync packet is answered as a
  duplicate, the answer reads as covering it, and it is retired without being delivered
  (run ``proto_seq3``).
* An acknowledgment retires every unicast slot to that destination whose number is 0 to 3
  behind the acknowledged number. One that retires nothing is ignored.

Generation
----------

* The generation is 2 bits. Receivers drop data, and sources drop acknowledgments, of
  another generation. Without the check a multicast copy held on the old path is accepted
  a second time after the member has taken a unicast on the new path (run
  ``proto_no_gen_check``).
* The check only holds while no copy stays in the fabric across three bumps of its
  partition. With a 1-bit generation two bumps give the same duplicate (run
  ``proto_gen1``). The fabric does not enforce this limit, because a copy can wait behind a
  worm whose consumer holds ``tready`` low. It is a limit of the specification, and the
  interface specification must say so.

Resynchronization
-----------------

* When a pair becomes unreachable, every packet outstanding to it is dropped and the next
  packet to it carries the resync flag and the source's next number. No number is reused.
* The retry limit may drop only the oldest packet outstanding to a destination. Dropping a
  younger one while an older one is outstanding lets the flagged packet overtake the older
  one, which is then lost without a report (run ``proto_retry_younger``). Timers that
  restart on every send in go-back-N order expire oldest first, and the RTL must keep it
  so.
* After a retry-limit drop the oldest packet left to that destination carries the flag.
  With none left, the next new packet carries it.
* Every resend of a packet that carries the flag keeps it until the packet is
  acknowledged (decision). Otherwise a lost first copy leaves the receiver dropping every
  resend as ahead of its expected number (run ``proto_no_resync_on_resend``).

Multicast numbers
-----------------

* A source has one multicast outstanding. It is launched only when no unicast to a member
  is outstanding, and a unicast to a member waits while that member's copy is pending.
  Waiting until the whole multicast completes, as the transmitter does, allows a subset
  of the behaviours checked.
* The receiver keeps the last accepted multicast number per source. A copy with that
  number is a duplicate and is answered. Any other number is accepted and stored. A good
  unicast clears the stored number.
* The source keeps a mirror per destination. The mirror takes the number when that member
  acknowledges the multicast. It is cleared only by a unicast acknowledgment that retires
  a slot (decision), because a repeated acknowledgment can be older than the last
  multicast.
* A new number must differ from the mirror of every member, so the number space needs at
  least one value more than there are members. The 7-bit number covers 64 members. With
  two members and two values the ingress stalls for ever (run ``proto_mc_values2``).
  The models did not check a cheaper scheme, so none is allowed.
* A member that is given up (unreachable, or the retry limit ending the multicast) may or
  may not hold the number, so its mirror cannot be trusted. Its pair is marked for
  resynchronization. The next multicast that includes it sends no tree, and that member's
  copy goes in the unicast space with the resync flag and its next unicast number, and is
  retired by a unicast acknowledgment (decision). Keeping the old mirror instead loses a
  later multicast whose number the member still holds (run ``proto_no_resync_copy``).
  The transmitter note describes how ``uk_ni_tx`` builds it.

Transmitter state pipeline
--------------------------

The pipeline model reads the tables in stage R, carries the rows to be written through
stage X and writes them in stage W, two cycles after the read. One operation enters per
cycle. An acknowledgment from the receiver always takes the cycle, because it cannot be
held back, and a pending generation bump goes next, ahead of sends, resends and timer
expiries.

Every table needs forwarding from both X and W into R. Each bypass, when left out, gives
the failure below. A stall could stand in for a bypass in front of a send, a resend or an
expiry, but not in front of an acknowledgment, which cannot wait. Two multicast
acknowledgments in consecutive cycles already need the slot bypasses.

.. csv-table::
   :header: table, bypass left out, failure (run)

   slot, X or W, "two sends in a row take the same slot (``pipe_no_slot_x``, ``pipe_no_slot_w``)"
   slot, X or W, "a timer expiry writes the slot back as busy after an acknowledgment freed it (``pipe_timer_ack_no_slot_x``, ``pipe_timer_ack_no_slot_w``)"
   slot, X or W, "the second of two multicast acknowledgments in consecutive cycles writes back the first member's pending bit, so the multicast never completes (``pipe_mc_ack_no_slot_x``, ``pipe_mc_ack_no_slot_w``)"
   slot, X or W, "a bump misses the packet whose head has just left, so it is not resent on the new generation (``pipe_bump_no_slot_x``, ``pipe_bump_no_slot_w``)"
   sequence, X or W, "two sends to one destination take the same number (``pipe_no_uni_x``, ``pipe_no_uni_w``)"
   mirror, X or W, "a multicast right after the acknowledgment that completed the previous one reuses its number (``pipe_no_mirror_x``, ``pipe_no_mirror_w``)"

An acknowledgment that retires slots while a send allocates one needs no bypass beyond
these. The send then only misses a slot that is being freed and takes it a cycle later.

Checks
======

Both models check ownership of slots, data integrity, exactly-once in-order delivery per
pair and progress.

* Message model: every accepted packet is the next one of its pair, or skips only packets
  that were reported on the status port. Every unicast acknowledgment names one of the
  last eight numbers sent on its pair. From every reachable state a state is reachable
  where every packet is delivered or reported and no slot is busy (rumur ``liveness``),
  and no state is stuck.
* Pipeline model: a slot is allocated only when free, a resend reads the buffer slot of
  the packet whose header it sends, an acknowledgment frees only slots it covers, no
  operation writes back a row that changed after its read, sequence numbers are handed out
  without gap or reuse, a multicast number never equals a member's last number, and, once
  the pipeline is empty, every packet sent on an old generation is marked for resend and
  every packet not acknowledged still holds its slot.

Sizes and runs
==============

Both models have one transmitter with a window of four slots and two destinations, which
are also the multicast members, unless a run says otherwise. Numbers have 16 unicast, 3
multicast and 4 generation values. The message model's paths hold two messages each way.
Each run below sets its own bounds. The runs marked with a failure turn one rule off
(a ``RULE_`` or ``BYPASS_`` constant, true in the models as committed) in a copy, and
must end with that failure. The figures were measured by ``make model``.

.. csv-table::
   :header: run, bounds and changes, expected, states, seconds

   ``proto_multicast``, "1 unicast, 2 multicasts, 1 loss, 1 fault", pass, "1,174,232", 74
   ``proto_unicast``, "1 destination, 3 unicasts, 1 loss, 1 early expiry, 2 faults", pass, "605,219", 29
   ``proto_window``, "4 unicasts over 2 destinations, 1 fault, no loss", pass, "256,030", 19
   ``proto_seq3``, "8 unicast values, 1 destination, 5 unicasts, 2 faults, no loss", deadlock, "47,493", 1
   ``proto_gen1``, "2 generation values, 1 unicast, 1 multicast, 1 early expiry, 2 faults, no loss", packet delivered twice, "27,567", 1
   ``proto_no_gen_check``, "no generation check, 1 unicast, 1 multicast, 1 early expiry, 1 fault, no loss", packet delivered twice, "7,838", 0
   ``proto_no_resync_on_resend``, "flag on the first send only, 1 destination, 2 unicasts, 1 loss, 2 faults", liveness, "12,681", 1
   ``proto_no_resync_copy``, "given-up member keeps its mirror, 2 multicasts, 1 loss, 1 fault", deadlock, "2,837", 0
   ``proto_retry_younger``, "retry limit on any packet, 1 destination, 3 unicasts, 1 loss, 1 fault", liveness, "7,535", 0
   ``proto_mc_values2``, "2 multicast values, 3 multicasts, nothing lost", deadlock, 199, 0
   ``pipe_multicast``, "1 unicast per destination, 2 multicasts, 1 expiry, 1 bump", pass, "238,867", 15
   ``pipe_unicast``, "2 unicasts per destination, no multicast, 1 expiry, 1 bump", pass, "123,977", 7
   ``pipe_no_slot_x``, "no slot bypass from X, unicast bounds", slot allocated twice, 51, 0
   ``pipe_no_slot_w``, "no slot bypass from W, unicast bounds", slot allocated twice, 218, 0
   ``pipe_timer_ack_no_slot_x``, "no slot bypass from X, 1 destination, 1 unicast, no bump", row written back, 18, 0
   ``pipe_timer_ack_no_slot_w``, "no slot bypass from W, 1 destination, 1 unicast, no bump", row written back, 28, 0
   ``pipe_bump_no_slot_x``, "no slot bypass from X, 1 destination, 1 unicast, no expiry", stale copy not resent, 20, 0
   ``pipe_bump_no_slot_w``, "no slot bypass from W, 1 destination, 1 unicast, no expiry", stale copy not resent, 36, 0
   ``pipe_mc_ack_no_slot_x``, "no slot bypass from X, multicasts only", row written back, 78, 0
   ``pipe_mc_ack_no_slot_w``, "no slot bypass from W, multicasts only", row written back, 222, 0
   ``pipe_no_uni_x``, "no sequence bypass from X, unicast bounds", number reused, 6, 0
   ``pipe_no_uni_w``, "no sequence bypass from W, unicast bounds", number reused, 22, 0
   ``pipe_no_mirror_x``, no mirror bypass from X, multicast number reused, 460, 0
   ``pipe_no_mirror_w``, no mirror bypass from W, multicast number reused, "2,731", 0

Seconds are the wall-clock time of one run with two threads on a shared machine. A failing
run stops at its first failure, so its state count varies between runs. Every run must end
with its expected verdict within five minutes, and the whole target took about ten.

What the models leave out
=========================

The message model:

* It has one source. Other sources share only the destinations' receivers, whose state is
  kept per source, and the multicast token, which these models do not cover.
* It sends each multicast copy separately, so the tree's synchronous replication and the
  no-tree rule of a bypassed stage-0 box are not modelled.
* It treats CRC errors, poison and aborts as loss, so error answers are not modelled.
* It has no egress back-pressure, credits or link switching, only paths that are bounded
  FIFOs of two entries in each direction.
* It bounds every run (packets, losses, early timer expiries, faults), and checks the
  wrap of the unicast number only once, by starting the numbers at 14.
* It checks the multicast number rule at two members and three values, not at 64 members and
  128 values.

The pipeline model:

* It takes one operation per cycle. An RTL that takes an acknowledgment and a send in the same
  cycle needs a write merge that is not modelled.
* It has no ingress, link, buffer timing or status port. The buffer is a table of owners
  written at W and read by a resend in X.
* It is run in two configurations, two unicasts per destination without multicast, and one
  unicast per destination with two multicasts, each with one timer expiry and one bump.
  Longer sequences of operations are not checked.

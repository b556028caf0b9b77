=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and had only
the requirements and the plan. They worked concrete cases through it and reported only
faults they could show. A second reading of the plan against the requirements found six
more cases (SR rows). Rows added by the protocol models and by the designers follow.

Severity is high where the fault loses or duplicates data, hangs traffic or breaks
isolation, and medium where it costs throughput or reports a wrong status.

Plan review
===========

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Enabling stage-m boxes under traffic while the link hold also stops
       acknowledgments. Port 5's acknowledgment queue fills, its data VC stalls, and
       the worms 0 to 5 and 5 to 0 never reach a boundary, so the partition hangs.
     - high
     - The hold stops new data worms only. The acknowledgment VC pauses only once the
       data VC is at a boundary with credits home, until its own credits are home.
     - ``fabric_smoke.drained_switching_under_traffic``, ``test_review.test_dr1_enable_stagem_under_traffic``
   * - DR-2
     - Stage-0 box {2,3} bypassed while port 2's receiver still holds three flits that
       came through it. The new sender starts with four credits and overflows the FIFO.
     - high
     - After a switch behind a dead component the new sender stays in resync until the
       receiver reports both VC FIFOs empty, then loads its counters full.
     - ``fabric_smoke.dead_stage0_with_full_receiver``, ``test_box.output_resync``, ``test_review.test_dr2_bypass_behind_full_receiver``
   * - DR-3
     - A lost credit is never restored, so the watchdog fires on every idle gap and one
       upset makes a label. A VC bit flip returns a credit on the wrong VC.
     - high
     - Watchdog expiry with an empty receiver reloads the counter and counts one event.
       Framing has its own parity and a framing error drops the flit without credit. A
       flit at a full FIFO is dropped and reported.
     - ``test_box.credit_watchdog``, ``test_box.input_overflow``, ``box_smoke.test_link_errors``; no top-level test yet
   * - DR-4
     - A fault in partition B waits behind a reconfiguration of partition A that is
       stuck on a slow consumer.
     - high
     - Fault handling and partition commands are serialized only where they overlap. A
       label inside a waiting command's region aborts the command.
     - not yet covered (partition commands under traffic are not built)
   * - DR-5
     - Merging a partition that holds a label with one whose stage-m boxes are
       bypassed leaves pairs 4 to 2, 4 to 3, 6 to 2 and 6 to 3 without a secondary
       path.
     - high
     - Enables and bypasses are recomputed from labels and partition map whenever
       either changes.
     - ``ctrl_smoke.test_labels_enables_generations`` (enables from labels and masks); merge under traffic not yet covered
   * - DR-6
     - Two multicasts from sources 1 and 3 to {0,4} at N = 8 fork and meet in two
       boxes that grant them in opposite order. Both hang.
     - high
     - One multicast worm per partition in the fabric, under a per-partition token.
     - ``test_review.test_dr6_multicast_trees_fork_and_meet``
   * - DR-7
     - Two broadcast heads in one box split the grants every cycle (livelock).
     - high
     - Removed by the token. A waiting broadcast head reserves outputs as they free.
     - ``test_review.test_dr7_broadcast_heads_compete``, ``test_box.broadcast_reservation``
   * - DR-8
     - With k members holding k different multicast numbers a small field has no legal
       number left.
     - high
     - A 7-bit multicast number found in one pass over an occupancy vector.
     - ``test_ni_tx.multicast_numbers_differ``; model run ``proto_mc_values2``
   * - DR-9
     - Stage-0 box {4,5} bypassed, source 0 multicasts to {5,7}. The tree delivers
       through the bypass to non-member 4, which counts misroutes against a healthy
       link until it is labelled.
     - high
     - The tree is not launched in that case and every member gets a unicast copy.
     - ``test_review.test_dr9_bypassed_stage0_multicast``, ``test_ni_tx.multicast_bypassed_stage0``
   * - DR-10
     - A consumer that holds tready low longer than retry limit times timeout makes a
       packet reported undeliverable that is later delivered.
     - medium
     - The retry limit is off after reset and the specification states the
       consequence.
     - ``test_ni_tx.retry_limit`` (limit off after reset, report when enabled)
   * - DR-11
     - 60% uniform load is past saturation of the fabric, and "resumed" was undefined.
     - high
     - The recovery test offers 60% and lets back-pressure hold the excess. A flow has
       resumed when every packet outstanding at the fault, and the next one, is
       delivered in order.
     - not yet covered (the recovery test under load is not built)
   * - DR-12
     - A box whose arbiter freezes keeps flits in its FIFO, so an empty-receiver
       watchdog never fires.
     - high
     - The watchdog condition is "credits outstanding, no credit back for the limit,
       receiver not blocked".
     - ``test_box.blocked_status``, ``test_box.credit_watchdog``; a frozen arbiter is not yet injected
   * - DR-13
     - A packet over 16 beats cannot be refused once its head is in the fabric, and a
       resend from a 16-word slot would deliver it truncated and good.
     - high
     - Abort in flight with an aborted tail, free the slot, keep the sequence number,
       discard the rest and report it.
     - ``test_review.test_dr13_overlength_packet``, ``test_ni_tx.overlength_abort``
   * - DR-14
     - One upset on a credit wire costs a quarter of a link's throughput for ever.
     - high
     - As DR-3.
     - ``test_box.credit_watchdog``, ``ni_tx_smoke.watchdog_reload``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - Port 8 holds tready low. A head at stage 3 waits for an output held by another
       worm, so its receiver does not report blocked, and the sender's watchdog
       labels a healthy link after a long stall.
     - high
     - Blocked is also raised while a head waits for an output that another worm holds
       or has reserved, and while the receiver's acknowledgment queue is full.
     - ``test_box.blocked_status``, ``ni_rx_smoke.answer_queue_stall``; a long slow-consumer test at the top level is not built
   * - SR-2
     - A multicast copy is lost in the fabric, so one member never answers that copy
       and the partition's multicast token is never returned.
     - high
     - The token is returned once the source has sent the tail and the fabric and
       receivers report no multicast flit of the partition.
     - ``fabric_smoke.drain_and_multicast_presence``, ``ctrl_smoke.test_token``; a lost copy at the top level is not built
   * - SR-3
     - A framing error drops the tail of a redundant resend. The worm stays open in the
       next box and blocks its output for every later packet.
     - high
     - On watchdog expiry with an empty receiver the sender also sends an aborted tail
       when it is not inside a worm. A receiver with no open worm drops it and returns
       the credit.
     - ``box_smoke.test_link_errors`` (lost tail), ``test_box.credit_watchdog``, ``box_smoke.test_watchdog``
   * - SR-4
     - Two bit flips in an acknowledgment keep its parity good and free slots of
       packets that were never accepted.
     - high
     - Acknowledgments carry a CRC-6 in the broadcast-mask field. A receiver discards
       an acknowledgment whose CRC-6 fails.
     - ``ni_rx_smoke.acknowledgment_two_bit_error``, ``test_ni_tx.acknowledgment_injection``
   * - SR-5
     - After a stage-0 box is bypassed, acknowledgments take the stage-m exchange
       before the stage-m multiplexer has switched and are counted as misroutes on a
       healthy link.
     - high
     - The source selects the secondary path only for stage-m boxes that the fabric
       reports active.
     - not yet covered: no test holds an enable high while the fabric still reports the box out of the path
   * - SR-6
     - An upset in the retransmission buffer is resent with a recomputed CRC and
       delivered as good data.
     - high
     - Buffer words carry SECDED check bits generated from the ingress data. A word is
       corrected on read, and an uncorrectable word is reported instead of sent.
     - ``test_ni_tx.buffer_errors``, ``ni_tx_smoke.buffer_errors``

Protocol models
===============

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PM-1
     - With a 3-bit unicast number, a resync packet four ahead of the receiver is retired
       undelivered.
     - high
     - The unicast number has 4 bits (nine values are needed).
     - ``make model`` runs ``proto_seq3`` (fails as expected) and ``proto_unicast``;
       top-level case PC-1 not yet built
   * - PM-2
     - The resync flag set only on the first send hangs the pair when that copy is lost.
     - high
     - The oldest packet left after a drop carries the flag on every send until it is
       acknowledged.
     - ``proto_no_resync_on_resend``, ``test_ni_tx.retry_limit``
   * - PM-3
     - A member given up in a multicast keeps its old mirror, so a later multicast is
       dropped as a duplicate and still acknowledged.
     - high
     - Its next copy goes in the unicast space with the resync flag and no tree.
     - ``proto_no_resync_copy``, ``ni_tx_smoke.given_up_member_resync``,
       ``given_up_again_after_copy``
   * - PM-4
     - The retry limit drops a younger packet while an older one to the same destination
       is outstanding, and the older one is lost.
     - high
     - Only the oldest packet to a destination runs an expiring timer and can be dropped.
     - ``proto_retry_younger``, ``test_ni_tx.retry_limit``
   * - PM-5
     - A stale multicast copy from before a path switch is accepted after the member took
       a unicast.
     - high
     - The generation check, as planned.
     - ``proto_no_gen_check``, ``test_ni_tx.generation_change``
   * - PM-6
     - A copy that outlives four generation bumps of its partition is taken as current.
     - high
     - Bumps are deferred while a head of the previous generation is held (CR-2).
     - ``proto_gen1``; CR-2 tests
   * - PM-7
     - The transmitter's table pipeline reads a slot, sequence or mirror row that an
       operation two cycles ahead is about to write.
     - high
     - Forwarding from both later stages on every table.
     - ``pipe_unicast``, ``pipe_multicast`` and their twelve variants

Code review of the main path
============================

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CR-1
     - Labels committed and a stage-m enable raised, but the fabric reports the box in the
       path only later. In between, a pair whose only clean path is the secondary path is
       refused with code 2, and an acknowledgment that needs the exchange is lost.
     - high
     - The transmitter holds such packets, trees and acknowledgments until the box is
       active. Code 2 is given only when the labels cut the pair.
     - ``ni_tx_smoke.secondary_waits_for_box``, ``multicast_waits_for_box``,
       ``random_box_switching``; top level ``test_review.test_cr1_stage0_fault_with_slow_consumer``
   * - CR-2
     - A worm held behind a stopped consumer outlives three more generation bumps of its
       partition, so its two-bit generation is current again and the stale copy is
       accepted.
     - high
     - Boxes, receivers and transmitters report a held head of the previous generation
       per port. The fault manager defers a partition's next bump while any of its ports
       reports one, so at most two generations exist.
     - ``fault_smoke.stale_defers_bump``, ``no_wrap_while_stale``, ``ni_tx_smoke.previous_generation_bit``,
       receiver and fabric unit tests; top level ``test_review.test_cr2_stale_copy_after_four_bumps``
   * - CR-3
     - Clearing a partition's last label drops its stage-m enables, and the fabric cut
       those healthy boxes as dead, aborting the worms crossing them.
     - medium
     - The fault manager marks only declared or inferred faulty stage-m boxes. The
       fabric switches a healthy box out at a worm boundary with the hold, drain and
       switch sequence.
     - ``fault_smoke.stagem_fault_output``, ``fabric_smoke`` switch-out test; top level
       ``test_review.test_cr3_clear_labels_under_traffic``. The label change still
       bumps the generation and the sources resend what is outstanding, as the protocol
       requires: an old multicast copy left on the other path could otherwise be
       accepted after a newer one. The test checks that no packet is resent in the
       generation of its first send.
   * - CR-4
     - A flit dropped at a full receiver FIFO and an expiry of the transmitter's
       injection-link watchdog made no event.
     - medium
     - ``uk_link_event_t`` has an overflow field. The transmitter pulses its watchdog
       event and the receiver its overflow event. Both are counted by the fault manager
       against the port's links and shown in the registers.
     - ``ni_tx_smoke.injection_watchdog_event``, ``ni_rx_smoke`` overflow test,
       ``fault_smoke.port_links``; top level ``test_review.test_cr4_injection_watchdog_counted`` and
       ``test_cr4_ejection_overflow_counted``, ``ctrl_smoke.test_link_events``
   * - CR-5
     - The receiver's ``tvalid``, ``tlast`` and ``tuser`` came through the FIFO read and
       the CRC compare.
     - medium
     - The egress stream leaves from flops.
     - ``ni_rx_smoke``, latency in ``test_perf``
   * - CR-6
     - With the watchdog limit at zero, a stage-m switch waits for ever on a worm whose
       tail was lost on an injection link, and every later update stalls.
     - medium
     - The fault manager takes a switch that is not done after 16,383 cycles as done, so
       other partitions keep their updates. The registers refuse a watchdog limit of zero
       while any label or bypass is active, and a fault commit while the limit is zero.
     - ``fault_smoke.switch_timeout``, ``ctrl_smoke``; top level
       ``test_review.test_cr6_watchdog_zero_refused``

Partition commands under traffic
================================

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PR-1
     - The fabric's drain bit shows the region three and four cycles late. A port that
       sent an acknowledgment two cycles before looks idle, so the masks could switch
       with that flit still in flight.
     - high
     - The switch waits for five consecutive idle cycles of every port and a drained
       fabric in the last of them.
     - ``part_smoke.test_stale_drain``, assertion ``a_switch_after_drain``
   * - PR-2
     - The hold fell at the switch, but the fault manager republishes enables and
       generations a few cycles later, so a packet accepted in between chose its path
       under the old state.
     - medium
     - The hold is kept eight cycles after the switch.
     - cycle model in ``part_smoke``
   * - PR-3
     - In the cycle of a merge, ports of both old partitions can win the multicast token
       under the old masks, giving two holders in one new partition (the DR-6 deadlock).
     - medium
     - A held idle port gets no grant, and the switch waits until the region holds no
       token.
     - ``part_smoke.test_token``, assertion ``a_no_token_at_switch``
   * - PR-4
     - An abort, a timeout and the switch can meet in one cycle.
     - medium
     - Abort wins over timeout, and timeout over the switch.
     - ``part_smoke.test_abort``, ``test_timeout``

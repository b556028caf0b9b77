=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and had only
the requirements and the plan. They worked concrete cases through it and reported only
faults they could show. A second reading against the requirements added the SR rows, and
the protocol models and the designers added the rest.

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
     - Stage-m boxes enabled under traffic while the link hold also stops
       acknowledgments. Port 5's acknowledgment queue fills, its data VC stalls, and the
       worms 0 to 5 and 5 to 0 never reach a boundary.
     - high
     - The hold stops new data worms only. The acknowledgment VC pauses once the data VC
       is at a boundary with credits home, until its own credits are home.
     - ``fabric_smoke.drained_switching_under_traffic``,
       ``test_review.test_dr1_enable_stagem_under_traffic``
   * - DR-2
     - Stage-0 box {2,3} bypassed while port 2's receiver holds three flits that came
       through it. The new sender starts with four credits and overflows the FIFO.
     - high
     - After a switch behind a dead component the new sender stays in resync until the
       receiver reports both FIFOs empty, then loads its counters full.
     - ``fabric_smoke.dead_stage0_with_full_receiver``, ``test_box.output_resync``,
       ``test_review.test_dr2_bypass_behind_full_receiver``, ``make formal`` (``uk_box``)
   * - DR-3
     - A lost credit is never restored, so the watchdog fires on every idle gap and one
       upset makes a label. A VC bit flip returns a credit on the wrong VC.
     - high
     - An expiry with an empty receiver reloads the counter and counts one event.
       Framing has its own parity, and a flit with bad framing or at a full FIFO is
       dropped without credit and reported.
     - ``test_box.credit_watchdog``, ``test_box.input_overflow``,
       ``box_smoke.test_link_errors``, ``make formal`` (``uk_box`` task ``credits``)
   * - DR-4
     - A fault in partition B waits behind a reconfiguration of partition A that is stuck
       on a slow consumer.
     - high
     - Fault handling and partition commands meet only where they overlap. A label inside
       a waiting command's region aborts the command.
     - ``test_review.test_dr4_fault_beside_waiting_partition_command``
   * - DR-5
     - Merging a partition that holds a label with one whose stage-m boxes are bypassed
       leaves pairs 4 to 2, 4 to 3, 6 to 2 and 6 to 3 without a secondary path.
     - high
     - Enables and bypasses are recomputed whenever labels or the partition map change.
     - ``ctrl_smoke.test_labels_enables_generations``,
       ``test_review.test_dr5_merge_recomputes_enables`` (traffic after the merge only)
   * - DR-6
     - Multicasts from sources 1 and 3 to {0,4} at N = 8 fork and meet in two boxes that
       grant them in opposite order. Both hang.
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
     - ``test_ni_tx.multicast_numbers_differ``, ``proto_mc_values2``
   * - DR-9
     - Stage-0 box {4,5} bypassed, source 0 multicasts to {5,7}. The tree reaches
       non-member 4, which counts misroutes against a healthy link.
     - high
     - The tree is not launched in that case and every member gets a unicast copy.
     - ``test_review.test_dr9_bypassed_stage0_multicast``,
       ``test_ni_tx.multicast_bypassed_stage0``
   * - DR-10
     - A consumer that holds ``tready`` low longer than retry limit times timeout gets a
       packet reported undeliverable that is later delivered.
     - medium
     - The specification states the consequence. The retry limit resets to 4 (CR-9), so
       a stall of more than about 4,096 cycles can show it, and software that needs
       longer stalls raises the limit or turns it off.
     - ``test_ni_tx.retry_limit``, ``ctrl_smoke.test_retry_limit_reset``
   * - DR-11
     - 60% uniform load is past saturation of the fabric, and "resumed" was undefined.
     - high
     - The recovery test offers 60% and lets back-pressure hold the excess. A flow has
       resumed when every packet outstanding at the fault, and the next one, is delivered
       in order.
     - ``test_recovery``
   * - DR-12
     - A box whose arbiter freezes keeps flits in its FIFO, so an empty-receiver watchdog
       never fires.
     - high
     - The watchdog counts while credits are outstanding, none comes back and the
       receiver is not blocked.
     - ``test_box.blocked_status``, ``test_box.credit_watchdog``,
       ``test_review.test_dr12_frozen_receiver_labelled``; a frozen arbiter is not injected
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
     - Port 8 holds ``tready`` low. A head at stage 3 waits for an output held by another
       worm, its receiver does not report blocked, and the sender's watchdog labels a
       healthy link.
     - high
     - Blocked is also raised while a head waits for an output held or reserved by
       another worm, and while the receiver's answer queue is full.
     - ``test_box.blocked_status``, ``ni_rx_smoke.answer_queue_stall``; no long
       slow-consumer test at the top level
   * - SR-2
     - A multicast copy is lost, one member never answers, and the token is never
       returned.
     - high
     - The token is returned once the tail is sent and the fabric and receivers report no
       multicast flit of the partition.
     - ``fabric_smoke.drain_and_multicast_presence``, ``ctrl_smoke.test_token``; no lost
       copy at the top level
   * - SR-3
     - A framing error drops the tail of a resend. The worm stays open in the next box and
       blocks its output.
     - high
     - On an expiry with an empty receiver the sender also sends an aborted tail outside a
       worm. A receiver with no open worm drops it and returns the credit.
     - ``box_smoke.test_link_errors``, ``test_box.credit_watchdog``,
       ``box_smoke.test_watchdog``
   * - SR-4
     - Two bit flips in an acknowledgment keep its parity good and free slots of packets
       never accepted.
     - high
     - Acknowledgments carry a CRC-6 in the broadcast-mask field, checked by the receiver.
     - ``ni_rx_smoke.acknowledgment_two_bit_error``, ``test_ni_tx.acknowledgment_injection``
   * - SR-5
     - After a stage-0 bypass, acknowledgments take the stage-m exchange before the
       multiplexer has switched and count as misroutes on a healthy link.
     - high
     - The source takes the secondary path only through stage-m boxes reported active.
     - not covered: no test holds an enable high while the box is still out of the path
   * - SR-6
     - An upset in the retransmission buffer is resent with a recomputed CRC and
       delivered as good data.
     - high
     - Buffer words carry SECDED bits from the ingress data. A word is corrected on read,
       and an uncorrectable word is reported instead of sent.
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
     - With a 3-bit unicast number a resync packet four ahead is retired undelivered.
     - high
     - The unicast number has 4 bits (nine values are needed).
     - ``proto_seq3`` (fails as expected), ``proto_unicast``, PC-1 in ``test_protocol``
   * - PM-2
     - The resync flag set only on the first send hangs the pair when that copy is lost.
     - high
     - The oldest packet left after a drop carries the flag on every send.
     - ``proto_no_resync_on_resend``, ``test_ni_tx.retry_limit``
   * - PM-3
     - A given-up member keeps its old mirror, so a later multicast is dropped as a
       duplicate and still acknowledged.
     - high
     - Its next copy goes in the unicast space with the resync flag and no tree.
     - ``proto_no_resync_copy``, ``ni_tx_smoke.given_up_member_resync``,
       ``given_up_again_after_copy``
   * - PM-4
     - The retry limit drops a younger packet while an older one is outstanding, and the
       older one is lost.
     - high
     - Only the oldest packet to a destination can be dropped.
     - ``proto_retry_younger``, ``test_ni_tx.retry_limit``
   * - PM-5
     - A multicast copy from before a path switch is accepted after the member took a
       unicast.
     - high
     - The generation check, as planned.
     - ``proto_no_gen_check``, ``test_ni_tx.generation_change``
   * - PM-6
     - A copy that outlives four generation bumps is taken as current.
     - high
     - Bumps wait while a head of the previous generation is held (CR-2).
     - ``proto_gen1``, CR-2 tests
   * - PM-7
     - The transmitter's table pipeline reads a row that an operation two cycles ahead is
       about to write.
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
     - A stage-m enable is raised but the box is reported in the path only later. In
       between, a pair whose only clean path is the secondary one is refused with code 2,
       and an acknowledgment that needs the exchange is lost.
     - high
     - The transmitter holds such packets, trees and acknowledgments until the box is
       active, and gives code 2 only when the labels cut the pair.
     - ``ni_tx_smoke.secondary_waits_for_box``, ``multicast_waits_for_box``,
       ``random_box_switching``, ``test_review.test_cr1_stage0_fault_with_slow_consumer``
   * - CR-2
     - A worm held behind a stopped consumer outlives three more bumps, so its 2-bit
       generation is current again and the stale copy is accepted.
     - high
     - Boxes, receivers and transmitters report held previous-generation heads per port,
       and the fault manager defers the partition's next bump while any are held.
     - ``fault_smoke.stale_defers_bump``, ``no_wrap_while_stale``,
       ``ni_tx_smoke.previous_generation_bit``, receiver and fabric unit tests,
       ``test_review.test_cr2_stale_copy_after_four_bumps``
   * - CR-3
     - Clearing a partition's last label drops its stage-m enables, and the fabric cut
       those healthy boxes as dead, aborting the worms crossing them.
     - medium
     - Only declared or inferred faulty boxes are cut. A healthy box leaves at a worm
       boundary through the hold, drain and switch sequence.
     - ``fault_smoke.stagem_fault_output``, ``fabric_smoke`` switch-out test,
       ``test_review.test_cr3_clear_labels_under_traffic`` (the label change still bumps
       the generation, and the test checks that no packet is resent in the generation of
       its first send)
   * - CR-4
     - A flit dropped at a full receiver FIFO and an injection-link watchdog expiry made
       no event.
     - medium
     - ``uk_link_event_t`` has an overflow field. Both events are counted against the
       port's links and shown in the registers.
     - ``ni_tx_smoke.injection_watchdog_event``, ``ni_rx_smoke`` overflow test,
       ``fault_smoke.port_links``, ``ctrl_smoke.test_link_events``,
       ``test_review.test_cr4_injection_watchdog_counted``,
       ``test_cr4_ejection_overflow_counted``
   * - CR-5
     - The receiver's ``tvalid``, ``tlast`` and ``tuser`` came through the FIFO read and
       the CRC compare.
     - medium
     - The egress stream leaves from flops.
     - ``ni_rx_smoke``, latency in ``test_perf``
   * - CR-6
     - With watchdog limit zero, a stage-m switch waits for ever on a worm whose tail was
       lost on an injection link, and every later update stalls.
     - medium
     - A switch not done after 16,383 cycles is taken as done. The registers refuse a
       limit of zero while a label or bypass is active, and a commit while it is zero.
     - ``fault_smoke.switch_timeout``, ``ctrl_smoke``,
       ``test_review.test_cr6_watchdog_zero_refused``
   * - CR-7
     - The injection watchdog aborts a worm, the region switches, and the aborted tail
       still waiting in the transmitter enters under the new masks, because the
       transmitter reported idle with credits out.
     - high
     - The transmitter is idle only with every credit home, nothing on its link and no
       aborted tail due.
     - ``ni_tx.idle_waits_for_link``, assertion ``a_idle_link_quiet``,
       ``test_review_fixes.test_cr7_switch_after_injection_watchdog_abort``
   * - CR-8
     - The region was released a fixed 8 cycles after the switch while the fault manager's
       update took longer, so a pair that needs a newly enabled stage-m box was refused.
     - high
     - The region stays held until the fault manager's published pulse.
     - ``part_smoke.test_hold_until_publication``, ``ctrl_smoke.test_hold_until_publication``,
       ``fault_smoke.test_published_after_switch``,
       ``test_review_fixes.test_cr8_merge_needs_new_stagem_box``
   * - CR-9
     - A ninth fault purged its link without a label. The ports kept routing across it
       and, with the retry limit off after reset, resent for ever.
     - high
     - Purged links are published with the labels and treated like labelled links. A
       purge bumps its partition and enables its stage-m boxes. The retry limit resets
       to 4.
     - ``ni_tx.purged_link_*``, ``fault_smoke.test_purge_published``,
       ``test_purge_released_on_commit``, ``ctrl_smoke.test_retry_limit_reset``,
       ``test_review_fixes.test_cr9_ninth_fault_purged``
   * - CR-10
     - The ejection link's watchdog and the injection link's receiver events reached
       neither ``LINK_EVENT`` nor the port-link counters.
     - medium
     - The fabric reports both per port, joined with the ports' own events.
     - ``fabric_smoke.port_link_events``,
       ``test_review_fixes.test_cr10_injection_parity_counted``,
       ``test_cr10_ejection_watchdog_counted``
   * - CR-11
     - A healthy stage-m box left the path under a head committed to its exchange, and
       stage m-1 dropped it as a misroute.
     - medium
     - The transmitter flags a committed exchange head until its tail has left, and the box
       leaves only after its enable is low for three cycles and both flags for two.
     - ``fabric_smoke.exchange_head_around_healthy_leave``, ``ni_tx.exchange_flag``,
       assertion ``a_stagem_leave_exchange``, ``test_review_fixes.test_cr11_labels_toggled_under_traffic``
       (also passed before the fix, so it does not reproduce the fault)
   * - CR-12
     - A command with timeout 0 waited for ever behind a stopped tile, and ``PART_CMD`` was
       refused while busy.
     - medium
     - ``PART_CMD`` bit 30 aborts a command that has not switched, with code 3 and the old
       masks.
     - ``part_smoke.test_user_abort``, ``ctrl_smoke.test_part_abort``,
       ``test_review_fixes.test_cr12_abort_waiting_command``
   * - CR-13
     - The published fault state ran from one flop to 64 interfaces and 224 boxes, and
       the transmitter kept only 2.44 ns behind it.
     - medium
     - One register stage per group of eight ports and one for the fabric, counted in the
       fault manager's waits.
     - ``fault_smoke.test_update_latency``, ``ctrl_smoke.test_publication_latency``,
       latency in ``test_perf``
   * - CR-14
     - The fabric proof at 8 ports stopped at 7 cycles (8 for order), so no flit crossed a
       stage-m or stage-0 box in the path and no switch sequence completed.
     - high
     - Credit conservation and the partition boundary are proved unbounded with every box
       replaced by its proved contract and every dead mark and enable free. The watched
       pair's delivery and order across the fabric stay bounded (known issue).
     - ``make formal`` tasks ``contract``, ``links`` and ``switch``
   * - CR-15
     - Four RTL files had over 600 lines of logic.
     - low
     - ``uk_csr_decode`` and ``uk_csr_pkg``, ``uk_ni_tx_buffer``, ``uk_fault_mgr_update``
       and ``uk_fabric_report`` split off. Each split unit was shown equal to the old one
       with yosys-abc ``dsec`` on flattened netlists (8 ports, and 64 for the register
       block and the send unit).
     - ``make lint``, ``make elab``, ``make test``, ``make coverage``
   * - CR-16
     - The documents had 6,508 lines against 9,387 of RTL, with run histories and
       repeated figures.
     - low
     - Run histories and repeats cut. Figures live in the README, and each rule that
       verification needs appears once.
     - none (documents)
   * - CR-17
     - The stage-m activity flags left the fabric through logic on the switch state and
       one gate drove all 64 transmitters and ``uk_csr`` (577 pins, -10.65 ns at the slow
       corner in the stitched timing). Registering the flags alone lets a port pair a
       flag of cycle t-1 with an enable of cycle t. An enable that rises again in the
       switch cycle of a healthy leave then meets a flag that still reads high, and the
       port commits an exchange head to a box that is leaving.
     - high
     - The flags and switch done leave the fabric from registers, and the stage-m flags
       reach the ports through the group registers of the fault state. A leaving box
       drops its flag from the cycle in which both VCs are held, at least one cycle
       before its switch cycle, while a returning enable can still revert the leave.
     - ``fabric_smoke.reenable_during_healthy_leave`` with port models that read the flag
       one cycle late (on a copy with the flag registered alone, built at 16 ports, it
       fails at ``a_stagem_flag_pair_stays``), assertions ``a_stagem_flag_pair_stays``,
       ``a_stagem_flag_in_path``
       and ``a_switch_done_targets``, ``test_recovery``, ``test_faults``,
       ``test_partitions``, ``test_partition_events``, ``test_review_fixes``, ``test_perf``
   * - CR-18
     - The block stitched from the unit netlists missed setup at the slow corner by
       6.82 ns into ``apb_prdata_o``. The read multiplexer ran from other units' outputs
       and from the 64-way port indexing to the output's 2.5 ns budget.
     - medium
     - ``apb_prdata_o``, ``apb_pslverr_o``, ``apb_pready_o`` and ``irq_o`` leave from
       flops. Every transfer has one wait state, in which a read samples and clears and
       the refusal of a write is decided. A write acts on its completing edge, so the
       latencies counted from it are unchanged.
     - ``ctrl_smoke.test_wait_state_and_sample_cycle``, ``test_event_records_random``,
       ``test_same_cycle_collisions``, ``test_registers.test_apb_wait_states``,
       assertions ``a_one_wait_state`` and ``a_read_clear_completes``, unit run of
       ``uk_csr`` in ``make synth``
   * - CR-19
     - One bit of the fabric's fault-state register (the watchdog limit) drove 512 pins in
       all 224 boxes from one flip-flop (-0.91 ns).
     - medium
     - The limit has a register per half stage (16 boxes, at most 48 loads), and every
       register between units keeps to at most 64 loads, with copies per group of four
       ports and per port for the labels (Architecture, Signals between units).
     - ``fabric_smoke.port_link_events`` and ``dead_link_purge_and_return`` (watchdogs
       with the copied limit), assertion ``a_inject_resync_register``, ``make synth``
       (stitched timing, not yet run on this RTL)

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
     - The drain bit is three and four cycles late, so a port that sent an acknowledgment
       two cycles before looks idle with that flit in flight.
     - high
     - The switch waits for five idle cycles of every port and a drained fabric in the last.
     - ``part_smoke.test_stale_drain``, assertion ``a_switch_after_drain``
   * - PR-2
     - The hold fell at the switch, before the fault manager republished enables and
       generations, so a packet chose its path under the old state.
     - medium
     - The hold lasts until the update after the switch is published (CR-8).
     - ``part_smoke.test_hold_until_publication``, ``ctrl_smoke.test_hold_until_publication``
   * - PR-3
     - In the cycle of a merge, ports of both old partitions can win the token, giving two
       holders in one partition (the DR-6 deadlock).
     - medium
     - A held idle port gets no grant, and the switch waits until the region holds no
       token.
     - ``part_smoke.test_token``, assertion ``a_no_token_at_switch``
   * - PR-4
     - An abort, a timeout and the switch can meet in one cycle.
     - medium
     - Abort wins over timeout, and timeout over the switch.
     - ``part_smoke.test_abort``, ``test_timeout``

Review of the code review fixes
===============================

The fixes CR-8, CR-11, CR-12 and CR-13 were each worked through, with the failing case
and its neighbours, by a reviewer who had not seen them, before they landed. The reviewers
read the notes and the RTL of the units named and ran unit-level probes on copies. They
did not simulate the whole block.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RV-1
     - Halves L and U. A second label of U waits for a stale head at port 40. A split of
       L switches, the update owed to L merged U's pending change, and L stayed held.
     - high
     - Every switch starts a region update from the published table on the new masks,
       which never waits for a stale head. The pending change runs afterwards.
     - ``fault_smoke.test_switch_pulse_ignores_other_partition``,
       ``ctrl_smoke.test_hold_until_publication``, assertions
       ``a_publish_wait_bounded`` and ``a_published_bounded``
   * - RV-2
     - The region hold was specified while the block still released the region with a
       stand-in count.
     - medium
     - The stand-in was removed when the published pulse was wired.
     - ``test_review_fixes.test_cr8_merge_needs_new_stagem_box``
   * - RV-3
     - A step one raises a stage-m enable and the restarted step two drops it, with no
       bump, so a queued exchange head was sent after the box had left.
     - medium
     - A partition is bumped whenever a step one moved one of its enables.
     - ``fault_smoke.test_enable_rise_and_fall_bumps``, ``test_enable_dip_bumps``,
       assertion ``a_enable_move_bumps``
   * - RV-4
     - A healthy stage-m box waits to leave behind an exchange worm stuck at a stalled
       consumer, and switch done holds every other partition's update for up to 16,383
       cycles.
     - high
     - Switch done leaves out healthy boxes whose enable fell, and the fabric finishes
       their leave alone. A box entering the path still holds switch done (README, known
       issues).
     - ``fabric_smoke.healthy_leave_keeps_switch_done``,
       ``reenable_during_healthy_leave``, assertions
       ``a_switch_done_targets`` and ``a_stagem_active_stays``
   * - RV-5
     - Six stage-m labels set and cleared before publication under saturated traffic. The
       injection conservation check fired as a level-m dead mark fell, before the port's
       resync.
     - none (checker)
     - The checker was wrong. It now skips the cycle in which the mark falls.
     - ``fabric_smoke.dead_level_m_link_behind_bypass``,
       ``test_review_fixes.test_level_m_labels_toggled_saturated``
   * - RV-6
     - Halves 0-31 and 32-63, no traffic. A command splits 32-63 while a
       ``FAULT_COMMIT`` of a label on stage 2, link 40 is placed from 80 edges before the
       go to 10 after it. Commits completing 3 to 6 edges after the go did not abort the
       command, which the interface and register notes promised for any label reaching
       the fault manager during the wait. The label was published after done, under the
       new partitions.
     - low (notes wider than the design, nothing lost or held)
     - The interface and register notes were narrowed to the fault manager's rule: a
       label aborts only while its update is between its two steps in a wait cycle, so a
       commit after the go on an idle region never aborts. The test failed against the
       wider text and now takes its expected results from that rule in the model.
     - ``test_release.test_label_commit_against_partition_switch``,
       ``test_review_model.test_label_commit_against_the_switch``
   * - RV-7
     - Halves 0-31 and 32-63. A split of 32-63 waits for a stalled consumer until edge 26
       after the go, and a ``FAULT_COMMIT`` of a label on stage 2, link 60 completes on
       edge 20. The label's step one and the switch fall in one cycle. The registered
       abort arrived in the cycle after the switch, where the controller ignores it, the
       command ended with done and ``a_no_switch_on_abort`` failed.
     - medium (a switch during an open update of its region, which the update sequence
       does not expect; no loss was seen)
     - The fault manager also gives the abort's condition a cycle ahead
       (``fault_part_abort_next_o``), and the controller takes no switch while it is high,
       so the abort wins as the interface note's table says.
     - ``test_partition_events.test_label_abort_against_switch``,
       ``part_smoke.test_abort``, assertion ``a_switch_not_before_abort``

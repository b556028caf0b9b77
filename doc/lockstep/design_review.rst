=================================
Lockstep controller design review
=================================

The plan of the lockstep controller was reviewed before any design work by a reviewer who
had no part in it and read only the requirements and the plan. Each finding was worked
through as a concrete case, and the plan was changed as stated. The fixes are carried into
the interface note, in the section named in the table. The protocol model then found
LS-1 to LS-4 in the plan's rules, and LS-5 to LS-11 are the review's and the pipeline's
rules, each of which fails in a model variant that leaves it out (lockstep protocol note,
Counterexamples).

The tests are top-level tests of ``dv/lockstep/tests``, run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LR-1
     - A beat of 45 bits with 7 check bits did not fit the two macros first named, so a
       field or double-error detection would be lost.
     - high
     - Three 1,024-word macros (32 + 16 + 16 bits), the marker bit not stored
       (architecture note, Epoch, egress and RAM).
     - ``test_ls_review.test_ls_lr1_every_stored_field_kept``. The macro build of the RAM
       wrapper is not synthesized yet.
   * - LR-2
     - A restored replica whose first beat came after the skew limit timed out at every
       epoch and was retired although healthy.
     - medium
     - The first beat after a restore is timed by the restart timeout (Timers).
     - ``test_ls_lr2_slow_restart_within_restart_timeout``,
       ``test_ls_lr2_slow_restart_past_restart_timeout``
   * - LR-3
     - A replica that lowered acknowledge and presented its first beat in the same cycle
       lost that beat to the discarding ingress.
     - high
     - Discard until acknowledge rises, then hold ``tready`` low until acknowledge is
       seen low (Replica handshake).
     - ``test_ls_lr3_first_beat_with_falling_acknowledge``
   * - LR-4
     - With one live replica left and the others readmitted, every restart rolled back
       again until the rollback limit.
     - high
     - A restart resynchronizes every readmitted replica after it has rolled the live
       ones back (Restart, LS-3).
     - ``test_ls_lr4_restart_brings_back_three``
   * - LR-5
     - A reset of the block alone in mid-epoch released from the middle of a packet and
       rolled back to a checkpoint that did not exist.
     - medium
     - Alignment on the first agreeing markers, nothing released before the first
       commit, a marker only after a last beat (Alignment, Beats, packets and markers).
     - ``test_ls_lr5_reset_mid_epoch``, ``test_ls_random.test_ls_random_reset_mid_traffic``
   * - LR-6
     - A replica inserting lone beats while its two peers were idle drove the block to
       the rollback limit.
     - medium
     - With three in sync, a lone head whose peers timed out is discarded as a dissent
       (Voting).
     - ``test_ls_lr6_spurious_beat_outvoted``,
       ``test_ls_voting.test_ls_vote_lone_head_of_three_discarded``
   * - LR-7
     - A resync whose source stalled retired the healthy target.
     - low
     - A timed-out resync is tried once from the other in-sync source (Acknowledge
       timeout).
     - ``test_ls_lr7_resync_retried_from_other_source``
   * - LS-1
     - A stop dropped a rollback request while the replica's acknowledge was rising, and
       the controller then saw an acknowledge with no request.
     - high
     - A dropped request waits until the replica has seen it low and acknowledge is low,
       and accepts a late acknowledge.
     - ``test_ls_protocol.test_ls_stop_during_ack``
   * - LS-2
     - Two replicas one marker apart before the first commit never agreed again, and
       every vote split until the rollback limit.
     - high
     - Markers carry their checkpoint number, and before the first commit a vote of two
       epochs drops the older heads.
     - ``test_ls_protocol.test_ls_start_marker_skew``
   * - LS-3
     - A restart resynchronized a readmitted replica from a source that was still being
       rolled back.
     - medium
     - Readmitted replicas are resynchronized after the rollback, from a restored source.
     - ``test_ls_protocol.test_ls_restart_readmit``
   * - LS-4
     - The live count stopped the controller between the rollback and the resync of a
       restart.
     - medium
     - The live count is checked on return to run and at a retire.
     - ``test_ls_protocol.test_ls_restart_one_live``
   * - LS-5
     - Without the flush at the rising request, a beat sent before the restore was voted.
     - high
     - Flush at the rising request (plan).
     - no test yet
   * - LS-6 to LS-9
     - The fixes of LR-3, LR-7, LR-6 and LR-4, each left out in a model variant.
     - as LR
     - as LR
     - the LR tests above
   * - LS-10
     - Without the hold of the release, the first new beat of a replay was released in
       the cycle in which the replay mismatched.
     - high
     - The release of a beat written in the cycle of a mismatch is held (architecture
       note, Pipeline).
     - no test yet, a replay mismatch needs a replica whose re-execution differs
   * - LS-11
     - A marker committed in the cycle of a replay mismatch.
     - high
     - No commit in the cycle of a mismatch (architecture note, Epoch to recovery).
     - no test yet, as LS-10

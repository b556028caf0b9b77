===================================
Lockstep controller: protocol model
===================================

The rollback, resync and replay rules of ``uk_lockstep`` were model-checked in Murphi with
rumur before the RTL of ``uk_ls_recovery`` and ``uk_ls_epoch`` was written. The message
model (``dv/protocol/uk_ls_protocol.m``) follows three replicas with a deterministic beat
stream, the beat each replica offers at its ingress, the ingress FIFOs, the voter, the
epoch buffer pointers and the four-phase handshake of each replica. The pipeline model
(``dv/protocol/uk_ls_epoch_pipe.m``) follows the epoch unit cycle by cycle, with the
replay read in c2, the compare in c3 and the mismatch event in c4. ``make model`` runs both
with ``dv/protocol/run_models.sh``, beside the models of the fabric, outside CI.

The rules below are the ones the model passes with. The RTL must implement every one.
A rule that the plan did not give and that a counterexample forced is marked as a fix, and
one that we had to choose without a counterexample is marked as a decision. States and
modes carry the names of the package (``uk_ls_pkg``). The model calls ``ALIGN`` of the
controller ``START``, the ``ALIGN`` mode of an ingress ``SEEK``, ``WAIT`` ``CANCEL`` and
``STOP`` ``STOPPED``.

Recovery controller
===================

The controller is in one of five states.

.. csv-table::
   :header: state, voting, ingress of a live in-sync replica, left when

   ``ALIGN``, first markers only, seeks its first marker, "two markers agree (first commit)"
   ``RUN``, yes, accepts into the FIFO, "a split, a stop condition"
   ``ROLLBACK``, no, see the handshake, "every handshake is idle again"
   ``RESYNC``, no (the in-sync replicas are held by back-pressure), accepts, "every handshake is idle again"
   ``STOP``, no, holds ``tready`` low, "a restart once every handshake is idle"

Each ingress works in one of four modes, chosen in this order of priority:

#. ``HOLD`` in ``STOP``.
#. ``DISCARD`` while the replica's handshake is ``REQUEST`` or ``WAIT``.
#. ``HOLD`` while its handshake is ``RELEASE``.
#. ``DISCARD`` while the replica is retired or out of sync.
#. ``ALIGN`` in the controller's ``ALIGN`` state, after reset, a restart before the first
   commit, or a split before the first commit.
#. ``RUN`` otherwise.

``ALIGN`` drops beats and keeps the first marker, which becomes the head of the FIFO,
and then acts as ``RUN``. A beat that enters a FIFO stops the skew timer of that replica.

Handshake per replica
=====================

The request of a replica is high exactly in ``REQUEST``. The controller keeps the
command, the epoch and, for a resync, the source stable from the rise of the request to
the end of ``WAIT`` or ``RELEASE``.

.. csv-table::
   :header: handshake, request, left on, to
   :widths: 12, 10, 50, 12

   ``IDLE``, low, "rollback, resync or restart of this replica (the FIFO is flushed in the same cycle)", ``REQUEST``
   ``REQUEST``, high, acknowledge seen high, ``RELEASE``
   ``REQUEST``, high, "acknowledge timeout, stop (acknowledge still low in that cycle)", ``WAIT``
   ``RELEASE``, low, acknowledge seen low (the handshake is complete), ``IDLE``
   ``WAIT``, low, "acknowledge low for the guard time, then either raised again for a resync retry or dropped", ``REQUEST`` or ``IDLE``

* An acknowledge seen in the same cycle as a timeout or a stop wins: the handshake goes to
  ``RELEASE`` and completes as usual (decision).
* ``WAIT`` after a dropped request is a fix. A replica may raise acknowledge in the cycle
  after the controller has dropped the request, because it saw the request high in the
  cycle before. Without
  ``WAIT`` the controller sees an acknowledge with no request (counterexample LS-1). In
  ``WAIT`` an acknowledge that rises is accepted, its fall is awaited, and the controller
  raises no new request to that replica until the acknowledge has been low for the guard
  time. The guard time covers the replica's response latency to a falling request. We
  require that a replica raises acknowledge only from a request it saw high in the cycle
  before, and the controller waits two cycles with acknowledge low.
* A completed handshake puts the replica in sync. A completed resync also makes it live
  and clears its readmit mark. Its ingress accepts again from the next cycle, so beats of
  the restored replica wait in its FIFO until voting resumes.
* A resync retry drops the request and raises it again with the other source after
  ``WAIT`` (decision). The source is never changed under a high request.

Commit, rollback and replay
===========================

The epoch unit keeps the write count (write pointer minus commit pointer) and the release
count of the current epoch.

* An agreed beat at a write count below the release count is compared with the buffered
  beat at that offset. Equal, the write count rises and nothing is released. Different,
  the controller stops (replay mismatch).
* An agreed beat at a write count equal to the release count is written and released, and
  both counts rise.
* An agreed marker commits: the commit pointer moves to the write pointer, both counts
  return to zero, the rollback count returns to zero, and every live in-sync replica's
  dissent count falls by one. The model checks that at each commit every beat of the epoch
  has been released once.
* A rollback returns the write count to zero and keeps the release count and the buffer.
  It requests every live replica, out-of-sync ones included, with the last committed
  epoch, and every live replica is in sync when its handshake completes (decision).
* When every rollback handshake is idle, the controller resyncs every readmitted replica
  from a restored in-sync source before voting resumes (fix, LS-3). Only then is the
  count of live replicas checked (fix, LS-4).
* At a commit, every live out-of-sync replica and every readmitted replica is resynced
  from the lowest-numbered in-sync replica (decision), with the epoch just committed. A
  timeout retries once from the other in-sync replica, if there is one, and a second
  timeout retires the target.
* Consecutive rollbacks are counted from the last commit or restart. A split with the
  count at the rollback limit stops the controller instead of rolling back (decision). A
  restart clears the count.

Epoch pipeline
==============

The vote hands an agreed beat or marker to the epoch unit in c2. A beat below the release
count reads its reference on port A in c2 and is compared in c3, and a mismatch is
reported in c4. The pipeline model has one epoch unit, a vote that sends one item per cycle
or waits, up to two splits, one replayed beat that differs from the released one, and a
recovery that raises rollback in the cycle after the split event or one cycle later, and
resumes the vote one or two cycles after the rollback. Two rules of the epoch unit are needed, and each was turned off in a
variant run:

* A beat written in the cycle in which an earlier beat's compare mismatches is not
  released, and the release count does not count it. Otherwise the first beat past the
  release count leaves after a replay that has already diverged (LS-10).
* A marker in the cycle of a mismatching compare does not commit. Otherwise an epoch
  whose replay diverged commits (LS-11).

The model also checks that a commit and a mismatch never fall in one cycle, that nothing
is released after the stop, that rollback is raised only while the vote waits with no
beat in flight, and that every epoch commits or the controller stops.

Voting
======

The voter follows the voting table of the lockstep architecture note (Voting), with the
in-sync set of live replicas and the skew-timeout flags:

* With three in sync and a lone head whose two peers timed out, the lone replica leaves
  sync, its head is discarded, and the timeout flags of the other two are cleared.
* A replica that leaves sync has its FIFO flushed, its dissent count raised, and is
  retired when the count reaches the retire threshold, in the same vote.
* After a retire, fewer than two live replicas stop the controller.

First commit
============

After reset every ingress aligns on its first marker. A restart before any commit, or with
no live replica, does the same, which the model leaves out.

* Markers carry the replica's epoch number, and the voter compares it as part of the
  marker (fix, LS-2). Before the first commit a vote that does not agree, where two head
  markers carry different epochs, drops the heads of the older epoch and those ingresses
  seek their next marker. Without it, two live replicas that are one marker apart after a
  lost, inserted or corrupted first marker never agree again, and every later vote splits.
* A split between markers of one epoch flushes every live FIFO, and every live ingress
  seeks its next marker. It counts as a rollback toward the rollback limit. Popping only
  the voted heads instead of the flush was tried once outside ``make model``, with the
  ``ls_two`` bounds, and passed with the same state count, so the flush of the plan stays.
* The first agreed marker sets the epoch number of the controller, which is the epoch
  sent in every later command.

Stop and restart
================

* A stop drops every request in ``REQUEST`` to ``WAIT`` and lets ``RELEASE`` complete.
* A restart waits until every handshake is idle, then rolls back every live replica. The
  readmitted replicas follow as in a rollback.

Checks
======

The model checks these properties. A message that a state does not expect (an
acknowledge rising without a request, falling outside a handshake, a request seen by a
replica after its handshake has ended, a FIFO overflow) is an error.

.. csv-table::
   :header: property, how

   "every beat of the fault-free stream leaves exactly once and in order, until a stop", "each release is checked against the next beat of the stream, from the first commit; each commit checks that the whole epoch was released"
   "nothing is released without agreement of two in-sync replicas", assertion at each release
   "no beat sent before a replica's restore is voted", "beats in flight at a restore are marked, and a marked head at a vote is an error"
   "one fault in three live replicas is masked", "with three live at start and one fault: no rollback, no stop, and only the faulty replica leaves sync or is retired"
   "a split follows a fault", "every split follows a fault since the last rollback, or the timeout of a stalled replica"
   "the controller stops only for two faults", "or after a stalled replica timed out since the last rollback"
   "a restart with two usable replicas does not stop again", "unless a new fault occurs"
   "a resync target is not retired for a stalled source", "unless both sources were tried"
   "no deadlock", rumur deadlock detection (a state with no successor is an error)
   "every epoch commits or the controller stops", "rumur liveness: from every state a state is reachable in which every epoch has committed or the controller has stopped"

The bound on an epoch is given in events: at most rollback-limit rollbacks between two
commits, each ending when every handshake has completed or timed out, at most two tries
of each resync, and one stop. The model is untimed, so the bound in cycles that follows
from the registers (skew limit, restart timeout, acknowledge timeout, epoch limit) is not
checked by it.

Faults
======

Each run allows one fault at any point and one second fault, only while the controller is
in ``ROLLBACK`` or ``RESYNC``. A fault is one of:

* a corrupted beat or marker, which compares unequal to every other beat;
* a lost beat or marker;
* an inserted beat;
* a stall, in which the replica sends nothing until it resumes by itself or is restored;
* a replica that never raises acknowledge.

A restore ends a stall. Software may readmit one retired replica and restart once.

Counterexamples
===============

Each counterexample became a fix of the rules above and a directed test of the block's
top-level testbench, except LS-5, LS-10 and LS-11, which have no test yet. LS-1 to LS-4 were found by the model with the plan's rules. The rules
that the design review had already added were each turned off in a variant run, and the
model found the failure that the review describes, so each of those needs a test too.

.. csv-table::
   :header: id, case, fix, test

   LS-1, "A split rolls back replicas A and B with C retired. A restores and raises acknowledge, and B never acknowledges. B's timeout retires it, one live replica is left, and the stop drops A's request while A's acknowledge is rising. The controller then sees an acknowledge with no request.", "``WAIT`` state: a dropped request waits for the replica to have seen it low and for acknowledge low, and accepts a late acknowledge", ``test_ls_protocol.test_ls_stop_during_ack``
   LS-2, "Two live replicas after reset. B offers an inserted beat before its first marker. The first vote splits, the FIFOs are flushed, and B's next marker is one epoch behind A's, so every later vote splits until the rollback limit (run ``ls_no_start_align``).", "markers carry their epoch, and before the first commit a vote of two epochs drops the older heads instead of splitting", ``test_ls_protocol.test_ls_start_marker_skew``
   LS-3, "C retired at start and readmitted. A split rolls back A and B while B is stalled, A never acknowledges and is retired, and the controller stops. At the restart C is resynced from B while B is still being rolled back, B's stall times the resync out with no other source, C is retired and the controller stops again.", "the readmitted replicas are resynced after the rollback completes, from a restored source", ``test_ls_protocol.test_ls_restart_readmit``
   LS-4, "Restart with A alone live and C readmitted. The rollback of A completes and the live-count check stops the controller before C's resync starts.", "the count of live replicas is checked when the controller returns to ``RUN`` and at a retire, never between the rollback and the resync of a restart", ``test_ls_protocol.test_ls_restart_one_live``
   LS-5, "Variant without the FIFO flush at the rising request: a beat that B sent before its restore is still in its FIFO and is voted after the rollback.", "flush at the rising request (plan)", no test yet
   LS-6, "Variant that discards until acknowledge is seen low (LR-3): a replica drops acknowledge and offers its first beat at once, the beat is discarded, and the next vote splits without a fault.", "discard until acknowledge rises, then hold (LR-3)", ``test_ls_review.test_ls_lr3_first_beat_with_falling_acknowledge``
   LS-7, "Variant without the resync retry (LR-7): the source of a resync stalls, and the healthy target is retired.", "retry from the other in-sync source (LR-7)", ``test_ls_review.test_ls_lr7_resync_retried_from_other_source``
   LS-8, "Variant that rolls back on a lone head (LR-6): with three in sync, A inserts a beat at the end of an epoch while B and C have nothing to send, and one fault causes a rollback.", "a lone head whose two peers timed out is the dissent (LR-6)", ``test_ls_review.test_ls_lr6_spurious_beat_outvoted``
   LS-10, "Pipeline variant without the hold of the release: beat 0 of a replay with a release count of 1 differs, and beat 1, the first new one, is written and released in the cycle of beat 0's compare.", "hold the release of a beat written in the cycle of a mismatch (architecture, Pipeline)", no test yet
   LS-11, "Pipeline variant that commits a marker in the cycle of a mismatch: the last beat of a fully released epoch differs in its replay, and the marker behind it commits.", "no commit in the cycle of a mismatch (architecture, Epoch to recovery)", no test yet
   LS-9, "Variant whose restart does not resync readmitted replicas (LR-4): with one live replica left and two readmitted, the restart stops again although two replicas are usable.", "readmitted replicas are resynced at the end of the restart's rollback (LR-4, LS-3)", ``test_ls_review.test_ls_lr4_restart_brings_back_three``

Sizes and runs
==============

Three replicas, epochs of two beats and two epochs after the first marker, ingress FIFOs
of two beats, a rollback limit of one, a retire threshold of two, one fault anywhere, one
second fault, one readmit and one restart, unless a run says otherwise (the constants at
the top of the model). These are the smallest sizes at which the requests collide: two beats per epoch let a rollback meet a
release count between zero and the whole epoch, two FIFO entries keep a beat in flight
behind a head at a restore, and a rollback limit of one lets two faults reach the stop.
``ls_release3`` takes the release count to three. The runs marked with a failure turn one
rule off (a ``RULE_`` constant, true in the model as committed) in a copy and must end
with that failure. ``MODEL_ONLY=ls_ make model`` runs these alone.

.. csv-table::
   :header: run, bounds and changes, expected, states, seconds

   ``ls_three``, "three live, one epoch after the first marker, every fault kind, no readmit or restart", pass, "283,035", 22
   ``ls_three_data``, "three live, two epochs, corrupted, lost and inserted beats only, no readmit or restart", pass, "419,604", 30
   ``ls_two``, "two live (replica 2 retired at start), two epochs, every fault kind, no readmit or restart", pass, "259,698", 16
   ``ls_readmit``, "two live, one epoch of one beat, corrupted beats and missing acknowledges, readmit and restart", pass, "173,970", 12
   ``ls_readmit_stall``, "as ``ls_readmit`` with stalls and missing acknowledges", pass, "381,127", 29
   ``ls_release3``, "two live, one epoch of three beats, every fault kind, no readmit or restart", pass, "114,874", 7
   ``ls_no_cancel``, "no ``WAIT`` after a dropped request, ``ls_readmit`` bounds", request seen after the handshake ended (LS-1), "10,828", 0
   ``ls_no_start_align``, "no marker alignment before the first commit, ``ls_two`` bounds", split without a new fault (LS-2), "6,386", 0
   ``ls_no_restart_resync``, "readmitted replicas wait for a commit, ``ls_readmit`` bounds", restart stopped with two usable replicas (LS-9), "54,355", 2
   ``ls_no_flush``, "no FIFO flush at the rising request, ``ls_two`` bounds", beat sent before a restore was voted (LS-5), "65,892", 1
   ``ls_no_hold``, "discard until acknowledge is seen low, ``ls_two`` bounds", split without a new fault (LS-6), "128,129", 3
   ``ls_no_resync_retry``, "no resync retry, ``ls_readmit_stall`` bounds", replica retired for a stalled resync source (LS-7), 636, 0
   ``ls_no_lone_dissent``, "a lone head splits, ``ls_three`` bounds", one fault in three replicas is masked (LS-8), "148,507", 4
   ``ls_pipe``, "pipeline model, two epochs of three beats, two splits, one diverged replay beat", pass, 708, 0
   ``ls_pipe_no_hold_release``, "pipeline, release not held at a mismatch", beat released after a diverged replay (LS-10), 91, 0
   ``ls_pipe_no_marker_hold``, "pipeline, marker commits at a mismatch", commit of an epoch whose replay diverged (LS-11), 229, 0

Seconds are the wall-clock time of one run with two threads on a shared machine. A failing
run stops at its first failure, so its state count varies between runs. The same runs
took up to four times as long while the machine was loaded with other work, and the
first form of ``ls_three`` and ``ls_readmit`` (two epochs, every fault kind, readmit and
restart together, 1.4 and 1.2 million states) ran past five minutes there, so they were
cut down to the runs above. No run checks three live replicas with readmit and restart.

Corrections of the model
========================

Four counterexamples were faults of the model or its checks, not of the rules, and were
fixed there:

* The model first cleared the epoch buffer at a rollback, so the replay compare read an
  empty slot.
* A stall lasts until it ends or the replica is restored. Before the first commit nothing
  restores a replica, so a split caused by a stall that lasts is not a new fault. The
  checks count a skew timeout of a stalled replica as one.
* Two replicas that lose the same beat agree on a wrong stream. That pair of faults is
  left out.
* Before the first commit a replica can run to the end of the finite stream while its
  beats are discarded. Its timeout is counted like a stall, and a restart before the
  first commit is left out.

What the model leaves out
=========================

* The egress, its prefetch queue and back-pressure. A release is taken as sent.
* The epoch limit and overflow, which need two replicas to agree on more beats than the
  epoch has, packets, ``tlast`` and the framing errors, which are taken as a corrupted beat
  or marker, and single-replica operation.
* Time. A timeout is allowed only for a replica that cannot make progress (stalled, never
  acknowledging, or at the end of the stream). A healthy replica is taken to stay within
  the skew limit, the restart timeout and the acknowledge timeout, so LR-2 is not checked.
* A replica that raises acknowledge and never drops it.
* Two replicas that lose the same beat, or whose corrupted beats are equal. No voter can
  see such a pair of faults.
* A reset of the block while the replicas are in mid-stream. The model starts every
  replica at its first marker.
* In the message model two agreeing replicas always carry the beat of the fault-free
  stream, so a replay mismatch never occurs there, and the stop on a mismatch is only
  reached in the pipeline model.
* In the message model the replay compare is atomic with the vote. The pipeline model
  covers the epoch unit alone, with the vote and the recovery reduced to the timing the
  architecture note states. It has no egress, RAM errors, epoch limit or room, and no
  handshake, and its diverged beat is one that two replicas agreed on.
* The epoch register width. Epochs are positions in a stream of two epochs.
* A readmit between the vote of a marker and its commit. In the model the two are one
  step, and the block resynchronizes such a replica at the next commit.

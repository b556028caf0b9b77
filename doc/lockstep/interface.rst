=============================
Lockstep controller interface
=============================

``uk_lockstep`` takes the output streams of three replicas of one partition on three
AXI4-Stream slaves, votes on them beat by beat and sends the agreed stream on one
AXI4-Stream master. Each replica also has a four-phase control handshake, over which the
block rolls it back to a checkpoint or resynchronizes it from another replica. Software
configures and observes the block through an APB4 slave and ``irq_o``. Everything runs on
``clk_i`` (80 MHz) and is reset by the active-low asynchronous ``rst_ni``, whose release is
synchronized inside the block.

This note is the specification from which the reference model and the tests are written.
The register map is in the lockstep register note, and the units behind the ports are in
the lockstep architecture note.

Ports
=====

Replica signals are packed arrays indexed by replica number 0 to 2.

============================ === ================= =====================================================================================
signal                       dir width per replica meaning
============================ === ================= =====================================================================================
``clk_i``                    in  1                 clock
``rst_ni``                   in  1                 asynchronous reset, active low
``replica_ls_tvalid_i``      in  1                 ingress beat valid
``ls_replica_tready_o``      out 1                 ingress beat accepted
``replica_ls_tdata_i``       in  32                data
``replica_ls_tlast_i``       in  1                 last beat of a packet
``replica_ls_tdest_i``       in  6                 destination, passed through
``replica_ls_tuser_i``       in  7                 bit 6 marker, bits 5:0 passed through
``ls_replica_request_o``     out 1                 control request
``ls_replica_command_o``     out 1                 0 rollback, 1 resync, valid while request is high
``ls_replica_epoch_o``       out 16                checkpoint to restore, valid while request is high
``ls_replica_source_o``      out 2                 replica to copy from on a resync, valid while request is high
``replica_ls_acknowledge_i`` in  1                 control acknowledge
``ls_sink_tvalid_o``         out 1                 egress beat valid (single)
``sink_ls_tready_i``         in  1                 egress beat accepted (single)
``ls_sink_tdata_o``          out 32                data (single)
``ls_sink_tlast_o``          out 1                 last beat of a packet (single)
``ls_sink_tdest_o``          out 6                 destination (single)
``ls_sink_tuser_o``          out 7                 bit 6 error flag, on the last beat of a packet only, bits 5:0 passed through (single)
``apb_psel_i``               in  1                 APB4 select
``apb_penable_i``            in  1                 APB4 enable
``apb_pwrite_i``             in  1                 write when high
``apb_paddr_i``              in  12                byte address
``apb_pwdata_i``             in  32                write data
``apb_pstrb_i``              in  4                 write byte strobes
``apb_pprot_i``              in  3                 protection, bit 0 privileged
``apb_pready_o``             out 1                 transfer complete
``apb_prdata_o``             out 32                read data
``apb_pslverr_o``            out 1                 transfer refused
``irq_o``                    out 1                 level interrupt
============================ === ================= =====================================================================================

The replicas, the sink and the APB master are on ``clk_i``. No output depends
combinationally on an input. While ``ls_sink_tvalid_o`` is low, ``ls_sink_tlast_o`` and
the error flag ``ls_sink_tuser_o[6]`` are low, and the other egress data bits are
undefined.

Beats, packets and markers
==========================

A beat is the tuple of ``tdata``, ``tlast``, ``tdest``, ``tuser[5:0]`` and the marker bit
``tuser[6]``, 46 bits, and two beats are equal when all 46 bits are equal. A packet is a run
of beats that ends with ``tlast`` high, at most 256 beats long. A marker is a one-beat
packet with ``tuser[6]`` and ``tlast`` high. It ends an epoch and makes a checkpoint. Its
``tdata[15:0]`` is the replica's number of that checkpoint, and ``tdata[31:16]`` is a state
signature that is compared but has no other meaning to the block. Replicas number their
checkpoints consecutively modulo 2^16, so that a command naming a checkpoint means the
same state to every replica, also after a reset of the block alone.

The beats between two markers form an epoch, so an epoch holds whole packets. Markers are
voted like other beats but never sent on the egress.

A replica commits a framing error when it sends:

- a marker with ``tlast`` low;
- a marker inside a packet, which is after a beat with ``tlast`` low;
- the 257th beat of a packet.

The beat with the framing error is voted as a head that equals no other head, so the
error is a dissent of that replica. The framing state restarts after the error, after a
replica's restore, and at alignment, because a replica always restarts at a packet
boundary.

Normal operation
================

A replica is live unless it has been retired. A live replica is in sync unless it left
sync in the current epoch. After reset all three replicas are live.

Each ingress accepts beats into a FIFO of 32 beats and holds ``tready`` low while it is
full. The beat at the front of a FIFO is its head, from the cycle after the beat is
accepted. The controller classifies the heads of the in-sync replicas (Voting), sends an
agreed beat to the egress, and takes the heads that were voted out of their FIFOs. With
three replicas in step and the sink ready it takes one beat per cycle. A leading replica
is held back by ``tready``, so the replicas can run up to 32 beats apart at full rate.

An agreed beat is released at once, so it may appear on the egress before its epoch
commits.
The beats of the epoch stay in the block's epoch buffer of 1,024 beats until the epoch
commits, because a rollback compares the re-execution against them. The buffer stalls the
vote while it is full, which happens only when the sink holds ``tready`` low.

An agreed marker commits the epoch. The checkpoint number in the marker becomes the last
committed checkpoint (the ``EPOCH`` register), the consecutive rollback count and the
release count return to zero, and every member that is not in sync is resynchronized from an in-sync replica
before the first beat of the next epoch is voted.

Egress
------

The egress sends the agreed beats in order, each with the fields it had at the ingress,
except that ``tuser[6]`` is the error flag. Markers are not sent. No beat is sent twice
and none is skipped. As AXI4-Stream requires, a valid beat stays on the port unchanged
until it is taken.

Targets, measured by the tests:

- at most 8 cycles from the cycle in which the last of the three replicas' copies of a beat
  is accepted at its ingress to the first cycle in which that beat is valid on the egress,
  with the other two copies already at their heads and the buffer empty;
- one beat per cycle sustained, with three replicas in step and a ready sink. A marker
  costs at most one cycle of ingress bandwidth.

Voting
======

The controller is voting while it is in the run or align state. In each cycle of voting in which the buffer has room, it classifies the heads when at
least one in-sync replica has a head and every in-sync replica that has none has timed out
(Timers). It classifies only the heads of in-sync replicas. Heads of replicas out of sync
are discarded.

========================================== ================ ===================================== ===============================================================================
in-sync heads present                      heads            outcome                               action
========================================== ================ ===================================== ===============================================================================
3 of 3                                     all equal        agreed                                release the beat
3 of 3                                     two equal        agreed, one dissent                   release the pair's beat, the odd replica leaves sync
3 of 3                                     all different    split                                 rollback
2 of 2, or 2 of 3 with the third timed out equal            agreed (a timed-out replica dissents) release the beat, a timed-out replica leaves sync
2 of 2, or 2 of 3 with the third timed out different        split                                 rollback
1 of 3, the other two timed out            any              discard                               drop the beat, its replica leaves sync, the two timed-out replicas stay in sync
1 of 2, the other timed out                any              split                                 rollback
1 of 1, single-replica operation           no framing error single                                release the beat
========================================== ================ ===================================== ===============================================================================

A head with a framing error equals no other head. Every voted head is taken from its FIFO.
A dissent is recorded with its reason (differs, timed out, framing error, lone head) in
``DISSENT_RECORD`` and counted in ``DISSENT_COUNT``. A replica that leaves sync has its
FIFO emptied and its ingress discarded (``tready`` high) until it is resynchronized.

When the agreed beat is a marker, the epoch commits (above). When it is not a marker and
the epoch already holds ``EPOCH_LIMIT`` beats, the beat is an overflow, which is a split
in which no replica leaves sync. A split is recorded in ``SPLIT_RECORD`` with its reason
(heads differ, too few heads, overflow).

Timers
------

Each in-sync replica has a timer that counts the cycles of voting in which it has no head
while another in-sync replica has one and the buffer has room. It returns to zero in every
cycle in which the replica has a head, and when voting resumes. The replica times out in
the cycle in which the count reaches the limit, counting that cycle, and is then treated
as missing in that cycle's vote. A limit of 0 acts as 1.

The limit is ``SKEW_LIMIT``, except for a replica's first head after reset, after an
alignment, and after its rollback or resync, when it is ``RESTART_TIMEOUT``. A restored
replica therefore may take the restart timeout to send its first beat while the others
wait. Cycles in which the sink back-pressures the buffer, or in which no in-sync replica
has a head, never count.

Rollback and replay
===================

A split rolls every live replica back to the last committed checkpoint. The block
discards the uncommitted part of the epoch from its buffer, but keeps the count of that
epoch's beats that were already released (the release count). The egress goes on sending
the beats that were released before the split. When every live replica has
completed its handshake (Replica handshake), voting resumes with all of them in sync.

The re-execution is voted as usual. Each agreed beat at an offset below the release count
is compared with the buffered beat at that offset, and is dropped when they are equal. From
the release count on, agreed beats are released as usual, so the egress stream continues
exactly after the last beat it already carried. A difference is a replay mismatch. The
re-execution then disagrees with output that has left the block, which the block cannot
repair, so the controller stops and records the epoch and offset in ``MISMATCH_RECORD``. An agreed marker at an
offset below the release count is also a mismatch. A beat whose buffered copy has an
uncorrectable memory error is dropped without a compare and the error is recorded.

Consecutive rollbacks without a commit are counted. A split that finds the count equal to
``ROLLBACK_LIMIT`` stops the controller instead of rolling back, so a limit of L allows L
rollbacks per epoch. A commit and a restart clear the count.

Replica handshake
=================

Rollback and resync use one four-phase handshake per replica:

#. The controller raises ``request`` with ``command``, ``epoch`` and, for a resync,
   ``source``. These stay stable while request is high.
#. The replica stops sending, restores the checkpoint (for a resync, the source's state at
   that checkpoint) and raises ``acknowledge``. It sends nothing while request is high.
#. The controller lowers request in the edge after the first cycle in which it sees
   acknowledge high.
#. The replica lowers acknowledge and sends from the first beat after the checkpoint. It
   may present that beat in the cycle in which acknowledge falls.

From the cycle after request rises until the cycle in which the controller sees
acknowledge high, the replica's FIFO is empty and its ingress has ``tready`` high and
drops every beat, so a beat sent before the restore is never voted. From the next cycle
until the cycle in which it sees acknowledge low, ``tready`` is low. From the cycle after
that, beats are accepted as usual, so the first restored beat waits on ``tready`` and is
never dropped.

The controller raises a request only in a cycle after one in which it saw that replica's
acknowledge low. When a request is due while the acknowledge is still high, for example
after a reset of the block alone, the controller waits for it to fall, and a wait of more
than ``ACK_TIMEOUT`` cycles is a timeout of the request phase.

Acknowledge timeout
-------------------

Each phase has its own timeout of ``ACK_TIMEOUT`` cycles (0 acts as 1). The first cycle of
the request phase is the first cycle with request high at the port, and the acknowledge
counts when it is high in one of the first ``ACK_TIMEOUT`` such cycles. The release phase
counts the same way from the first cycle with request low, waiting for acknowledge low. An
acknowledge seen in the last cycle of the timeout is taken. A phase without it times out
at the end of that cycle. Request falls in that edge, and the ingress discards.

A replica that times out in either phase of a rollback is retired. A resync that times out
is tried once more from the other in-sync replica, when there is one, because the source
may be the one at fault. A second timeout, or a first one with no other source, retires
the target. Between the two attempts request is low for at least one cycle.

Resync
======

After a commit, every member that was out of sync when its marker was voted is
resynchronized before any beat of the next epoch is voted. Members are the live replicas
and the readmitted ones (Readmit). A member retired since that vote is left out, and
when none is left, voting resumes without a handshake. A resync
requests only its target, with the checkpoint just committed and the lowest-numbered
in-sync replica as the source. Several targets are resynchronized together. The in-sync
replicas are held at the epoch boundary by back-pressure meanwhile, so their timers do not
run. When every target has completed its handshake or been retired, voting resumes with
the completed targets in sync and live.

Retire
------

Each replica has a dissent score (``SCORE``). It rises by one each time the replica leaves
sync in a vote, and falls by one, not below zero, at each commit at which the replica is in
sync. A replica whose score reaches ``RETIRE_THRESHOLD`` is retired (0 never retires on the
score). A retired replica is not live. Its request stays low, its acknowledge is ignored,
and its ingress discards. Acknowledge timeouts retire by their own rules above and do not
change the score. A retire that leaves fewer than two live replicas stops the controller,
unless single-replica operation is allowed and one replica is live.

Readmit
-------

Writing a replica's bit in ``COMMAND`` readmits it when it is retired in the cycle the
command arrives, and is ignored otherwise. A readmitted replica is pending. It is not live,
not voted and not rolled back, and its ingress discards. At the next commit it is resynchronized with the other out
of sync members, and it becomes live and in sync with a score of zero when its resync
completes. A resync that fails retires it again.

Restart
-------

A restart is a ``COMMAND`` write with bit 8 set, taken only in the stopped state. A
handshake can still be ending after a stop (Stop). A restart written then is held, with
``STATUS`` still showing the stopped state, and is carried out as soon as every handshake
has ended. It clears the rollback count, rolls every live replica back to the last
committed checkpoint and, once that rollback has completed, resynchronizes every pending replica from that checkpoint
with a restored live replica as its source (the retry uses another live replica). A
source that is still being rolled back could not yet give the checkpoint's state
(lockstep protocol note, LS-3). The
buffer is rolled back as for a split, with the release count kept, and a halt after a
mismatch is cleared. When every handshake has ended, voting resumes, or the controller
stops again if fewer than two replicas are live and single-replica operation is not
allowed. The number of live replicas is checked only then and at a retire, never between
the rollback and the resync of a restart (LS-4). A restart before the first commit, or with no live replica, aligns again instead
(Alignment) with every live and pending replica live. Without a live replica the released
part of the interrupted epoch has no reference left, so its release count is cleared and
the egress stream goes on from the first commit of the new alignment. An alignment that
leaves fewer than two live replicas, and single-replica operation not allowed, stops
the controller again at once.

A write that sets bit 8 outside the stopped state is refused with ``PSLVERR`` and has no
effect, its readmit bits included. A write that readmits and restarts readmits first, so
the readmitted replicas are resynchronized by that restart.

Single-replica operation
========================

While ``SINGLE_ENABLE`` is set and exactly one replica is live, its heads are released
without comparison and its markers commit alone. Its timers do not run. A framing error
is then a split. Pending replicas are resynchronized from it at its next commit, after
which normal voting resumes. Clearing ``SINGLE_ENABLE`` while a single replica runs stops
the controller.

Stop
====

The controller stops on a replay mismatch, on a split at the rollback limit, and when
fewer than two replicas are live and single-replica operation is not allowed, and it
records the reason in ``STATUS``. A stop that arises while handshakes are under way drops
their requests at once. A replica whose request was dropped may still raise a late
acknowledge, which is accepted, and its handshake ends only when the replica has seen
the request low and its acknowledge has been low for two cycles (LS-1). In the stopped state every ingress holds ``tready`` low
and keeps its FIFO, no request is raised, beats already released still drain to the
egress, and the stop interrupt is raised (enabled after reset). Software leaves the
stopped state with a restart, or with a reset.

Alignment
=========

After reset no replica is in sync with the buffer. Each ingress drops beats up to its
first marker, with ``tready`` high, and keeps that marker as its first head. The
controller votes the first markers of the live replicas as above. An agreement is the
first commit, and from it voting and release start. A replica whose marker dissented, or
which timed out, is resynchronized from that commit. Where two first markers carry different checkpoint numbers, the heads of the older
epoch are dropped and those ingresses seek their next marker, with no split, so that two
replicas one epoch apart meet at the same checkpoint (LS-2). A split of markers of one
checkpoint aligns again. Every live replica's FIFO is emptied and each ingress drops
beats up to its next marker. Alignments
after a split count as rollbacks against ``ROLLBACK_LIMIT``. Nothing is released before
the first commit, so a reset of the block alone never joins part of a packet to the
egress stream, and the first beat sent after the reset is the first beat of a packet.

Memory errors
=============

The buffer holds every beat with a SECDED code. A single-bit error is corrected, counted
in ``CORRECTED_COUNT`` and recorded in ``CORRECTED_RECORD``. A double-bit error is never
passed as good data. The beat is sent as read, and its packet ends with the error flag
``tuser[6]`` set on its last beat, so the sink must discard that packet. The error is
counted in ``UNCORRECTED_COUNT`` and recorded in ``UNCORRECTED_RECORD`` with the buffer
slot. The block finds the end of the packet even when the error hits ``tlast``, because
``tlast`` is stored three times. An error found by a replay read is handled as described
under Rollback and replay and recorded the same way.

Reset
=====

``rst_ni`` is asynchronous and active low, and resets all control state of the block at
once. The release is synchronized. Counting rising edges of ``clk_i`` from the release of
``rst_ni``, the block leaves reset on the 2nd edge and opens its ports on the 3rd. From the
assertion of ``rst_ni`` up to that 3rd edge:

- ``ls_replica_tready_o`` and ``apb_pready_o`` are low, so no ingress beat and no APB
  transfer completes. The cycle after the 3rd edge accepts both, and an APB transfer whose
  setup phase started earlier completes normally in that cycle;
- ``ls_sink_tvalid_o``, ``ls_replica_request_o`` and ``irq_o`` are low from the assertion
  itself;
- the acknowledge inputs are ignored.

After reset every register holds its reset value, all three replicas are live and
aligning, the score, counters and records are zero, and no checkpoint is committed
(``EPOCH`` reads 0 and ``STATUS`` shows no commit).

A reset of the block alone with the replicas running loses everything in flight. A packet
that was leaving the egress stops without its last beat, and the sink must discard such a
partial packet. A request that was high falls with the reset, and a replica in the middle
of a handshake finishes it by lowering acknowledge. The block raises no request to it
until it has seen acknowledge low. The block then aligns on the replicas' next markers.
The beats of the interrupted epoch that were not released before the reset are never
released, and the egress stream goes on from the first commit after the reset.

Where requests meet
===================

===================================================================================================== ===================================================================================================================================================================================
case                                                                                                  outcome
===================================================================================================== ===================================================================================================================================================================================
a split at the first beat after a marker, while that commit is being taken                            the commit is taken first, so the rollback restores the checkpoint just committed and the rollback count starts from zero
an agreed marker and a replay mismatch of the beat before it                                          the mismatch wins, so the epoch does not commit and the controller stops
a split during a replay                                                                               another rollback, counted, the release count kept
a replay mismatch while a rollback or resync handshake is under way                                   the controller stops at once, and the handshakes under way end as in Stop
a marker and a skew expiry in one cycle                                                               the marker is voted without the timed-out replica, which leaves sync and is resynchronized at this commit
a marker agreed with a dissent that brings the dissenter's score to the threshold                     the replica is retired, not resynchronized
an acknowledge timeout in the cycle of the acknowledge                                                the acknowledge is taken
a replica lowers acknowledge and presents its first beat in the same cycle                            the beat waits on ``tready``, which rises in the next cycle
a beat accepted in the cycle before a request rises                                                   dropped with the FIFO
a second fault during a rollback (an acknowledge timeout)                                             that replica is retired, the others complete, then voting resumes or the controller stops for too few live replicas
a second fault during a resync (the source stalls)                                                    the target times out and is tried once from the other in-sync replica
a readmit written during a handshake                                                                  the replica becomes pending and is resynchronized at the next commit, not in the handshake under way
a readmit arriving in the cycle in which that replica is retired                                      ignored, because the replica was live when it arrived
a restart written during a handshake                                                                  held until every handshake has ended, then carried out (Restart)
a readmit and a restart in one write                                                                  readmit first, then the restart resynchronizes it
a readmit that completes within 4 cycles of the vote of a marker                                      order free, the replica is resynchronized at that commit or at the next one
a reset in mid-epoch                                                                                  see Reset
a configuration commit while voting                                                                   the new limits apply from the next cycle, a timer already past a lowered limit times out at once, and an epoch already longer than a lowered epoch limit overflows at its next beat
a configuration commit of ``SINGLE_ENABLE`` within one cycle of a retire that leaves one live replica order free, the controller stops or goes on alone
a vote with a framing error, a timed-out replica and one good head                                    a split, because the two heads present differ
a dissent and an overflow at the same beat                                                            the overflow split, and no replica leaves sync
a clearing read or a write-one-to-clear in the cycle of an event                                      the event is kept (register note)
memory errors found by the egress and by a replay read in one cycle                                   both counted, the record holds the replay read's
===================================================================================================== ===================================================================================================================================================================================

Progress bound
==============

Every epoch commits, or the controller stops, within a bound. We count only active
cycles, which are cycles in which the buffer has room and some in-sync replica holds a
head, because a silent set of replicas or a stalled sink is not a fault of the block.
With E the epoch limit, T the larger of ``SKEW_LIMIT`` and ``RESTART_TIMEOUT``, A the
acknowledge timeout and R the rollback limit:

- an attempt at an epoch classifies a head set at least once in every T active cycles,
  and it takes at most E + 2 classifications (E beats, one lone head discarded, and the
  marker or the overflow), so it commits or splits within (E + 2) x T active cycles;
- a rollback's handshakes end within 3 x A + 2 cycles, and a resync's, with its retry,
  within 6 x A + 4;
- at most R rollbacks follow one another without a commit.

An epoch therefore commits, or the controller stops, within (R + 1) x ((E + 2) x T +
3 x A + 2) active and handshake cycles, and the resync after its commit ends within
6 x A + 4 more. With the reset values this is 5 x (1,022 x 65,536 + 196,610) active and
handshake cycles.

Decisions
=========

Where the plan left a choice, we chose what a user of such a block would expect:

- A marker carries its checkpoint number in ``tdata[15:0]``, so commands name the same
  checkpoint as the replicas after a reset of the block alone.
- A restored replica's first beat is timed by the restart timeout in the same cycles that
  the skew timer would count, so a silent set of replicas never times out.
- Before the first commit a split aligns again rather than rolling back, and counts
  against the rollback limit.
- A restart that meets a handshake still ending after the stop is held, not refused,
  because software restarts on the stop interrupt and cannot see the handshake.
- A readmitted replica is pending and takes no part in rollbacks until its resync.
- A buffered beat with an uncorrectable error is dropped during replay without a compare,
  because the same stored error would stop every later restart.
- The dissent score counts votes only. Acknowledge timeouts retire by their own rules.
- Counters and records keep every event that falls in the cycle of a clearing access.

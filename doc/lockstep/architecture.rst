================================
Lockstep controller architecture
================================

``uk_lockstep`` sits behind the three replicas of a triplicated partition. It compares
their output streams beat by beat, forwards each beat that at least two in-sync replicas
agree on, and restores a replica that diverged. When no two replicas agree it rolls every
live replica back to the last checkpoint and drops the beats that the re-execution sends
again, so the egress stream is sent once and in order. It has its own top, package
(``uk_ls_pkg``), file list (``rtl/lockstep/uk_lockstep.f``) and register header, and uses
nothing of Uckfield-MIN but the generic reset synchronizer.

The block runs on ``clk_i`` (80 MHz on IHP SG13G2). The APB4 slave, the replicas and the
sink are on the same clock. What is seen at the ports and registers is specified in the
lockstep interface note and the lockstep register note. This note is the plan of the
units and the contract between them.

Block diagram
=============

::

                    +-------------+   head   +-----------+  beat   +------------+  release  +-------------+
  replica 0 ------->| uk_ls_ingress|-------->|           |-------->|            |---------->|             |
  replica 1 ------->| uk_ls_ingress|-------->| uk_ls_vote|         | uk_ls_epoch|           | uk_ls_egress|--> sink
  replica 2 ------->| uk_ls_ingress|-------->|           |<--------|            |<----------|             |
                    +-------------+   pop    +-----------+  room   +------------+   sent    +-------------+
                          ^ mode                 ^   | event           | A   ^ event          | B
                          |                      |   v                 v     |                v
  replica control <--> +-----------------------------------+        +-------------------------------+
  (request, command,   |          uk_ls_recovery           |        |   uk_ls_ram: 1,024 x 64 bits   |
   epoch, source, ack) +-----------------------------------+        |   (1024x32 + 2 x 1024x16)      |
                                 ^ command   | status, events       +-------------------------------+
                                 |           v
                       +-----------------------------------+
  APB4, irq_o <------> |             uk_ls_csr             |<-- events of vote, epoch and egress
                       +-----------------------------------+

Units
=====

================== ===== =============================================================================================================================
unit               count job
================== ===== =============================================================================================================================
``uk_ls_ingress``  3     AXI4-Stream slave of one replica, framing check, skew FIFO of 32 beats in flops, run, align, discard and hold modes
``uk_ls_vote``     1     compare of the in-sync heads, majority, skew and restart timers, epoch offset and overflow, in-sync set
``uk_ls_epoch``    1     write, commit and release pointers of the epoch buffer, SECDED encode, rollback, replay compare, room
``uk_ls_egress``   1     AXI4-Stream master fed from the buffer through a prefetch queue of 4 beats, SECDED decode, error flag
``uk_ls_recovery`` 1     live and readmitted sets, commit, rollback, resync, retire, readmit, restart, stop, the replica handshakes and their timeouts
``uk_ls_csr``      1     APB4 registers, shadowed configuration, commands, event records, counters, interrupt
``uk_ls_ram``      1     wrapper of the three two-port macros, behavioral model in simulation
================== ===== =============================================================================================================================

Ownership of state is single. The vote owns the in-sync set and the epoch offset, because
it must drop a dissenter before the next beat is voted. The recovery unit owns the live
and readmitted sets, the checkpoint number and the controller state. The epoch unit owns
the buffer pointers and the release count.

Pipeline
========

Every signal between two units is launched from a flip-flop, with these exceptions:

- ``vote_ingress_pop`` is decoded in the cycle of the vote from the heads, which are
  flops, so a FIFO can pop every cycle. The path is a 46-bit compare, the majority and
  the FIFO read enable, well inside 12.5 ns.
- The RAM requests (``epoch_ram_request``, ``egress_ram_request``) are combinational,
  because the macro registers its inputs. The read data of the RAM comes from the macro
  output.
- ``ls_replica_tready_o`` is a decode of the recovery unit's mode flop and the FIFO's
  count flop, with no path from an input, so a mode change acts in its first cycle.
- ``epoch_csr_status`` is decoded from the epoch unit's pointer and halt flops. It holds
  the values that flops loaded from the pointers' next state would hold, and it keeps the
  replay compare, which starts at the late macro output, off the status path.

The cycle budget from the last replica's beat to the egress, with the other two beats
already at their FIFO heads and the sink ready:

===== ================= =========================================================================================================================================
cycle unit              step
===== ================= =========================================================================================================================================
c0    ``uk_ls_ingress`` ``replica_ls_tvalid_i`` and ``ls_replica_tready_o`` high, the beat is written into the empty FIFO's head register at the end of the cycle
c1    ``uk_ls_vote``    the three heads are compared and popped, the beat is registered into ``vote_epoch_beat`` and ``vote_all_event``
c2    ``uk_ls_epoch``   SECDED encode and RAM write on port A (or the replay read), write pointer and release pointer registered
c3    ``uk_ls_egress``  the new release pointer is seen and the slot is read on port B
c4    ``uk_ls_egress``  RAM data out, SECDED decode, the beat is registered into the output stage of the prefetch queue
c5    ``uk_ls_egress``  ``ls_sink_tvalid_o`` high
===== ================= =========================================================================================================================================

The latency is 5 cycles against the target of at most 8. Each stage takes one beat per
cycle, so the block sustains one beat per cycle with three in-step replicas and a ready
sink. A marker takes one vote cycle (c1) and is not written, so it costs one cycle of
ingress bandwidth. A commit that needs no resync costs nothing more.

During a replay the beat reads its reference on port A in c2 and is compared in c3, so a
replay mismatch is known in c3. The epoch unit must then hold back the release of a beat
that it writes in the same cycle, which is the first beat after the release count.

Interfaces between units
========================

Cycles are counted from the edge that launches the signal. "Pulse" means high for one
cycle. Every struct is defined in ``uk_ls_pkg``.

Ingress to vote
---------------

``ingress_vote_head`` (``uk_ls_head_t``, one per replica) is the FIFO head from flops. A
valid head stays until it is popped. ``vote_ingress_pop`` is high in the cycle the vote
takes the head, only with a valid head. After a pop the next beat, if the FIFO has one,
is at the head in the next cycle. A head with ``framing`` set equals no other head.

``vote_ingress_seek`` comes with the pop of a first marker that the vote drops because
another replica's first marker names a later checkpoint (First markers below). An
ingress in align mode is then unaligned again. It drops the queued beats from its head,
one per cycle, until a marker is at the head, and shows no head meanwhile. Beats that
arrive while it does so are pushed behind the queue, and with the queue empty it drops
arriving beats up to the next marker as at the start of the alignment.

Recovery to ingress
-------------------

``recovery_ingress_mode`` (``uk_ls_ingress_mode_e``, one per replica) is a flop and acts
in the cycle it is seen, tready included.

=================== =============================== ===================================================================== =========================================
mode                tready                          accepted beat                                                         FIFO
=================== =============================== ===================================================================== =========================================
``INGRESS_RUN``     high unless the FIFO is full    framing checked and pushed                                            popped by the vote
``INGRESS_ALIGN``   high until aligned, then as run before the first marker dropped, the first marker pushed, then as run kept
``INGRESS_DISCARD`` high                            dropped                                                               emptied, head invalid from the next cycle
``INGRESS_HOLD``    low                             none                                                                  kept, pops still taken
=================== =============================== ===================================================================== =========================================

The ingress is aligned after the marker it pushes in align mode and is unaligned again in
any other mode. The recovery unit passes through discard for at least one cycle before it
sets align, so align always starts on an empty FIFO. The framing state (inside a packet,
beat count) restarts in discard and while unaligned, because a restored replica starts at
a packet boundary. A framing error is a marker with ``tlast`` low, a marker inside a
packet, or the 257th beat of a packet (``MaxPacketBeats``). The beat is pushed with
``framing`` set, and the framing state restarts after it.

Vote to epoch
-------------

``vote_epoch_beat`` (``uk_ls_vote_beat_t``) carries each agreed beat without its marker
bit, valid for one cycle in c2. With ``marker`` set it is an agreed marker, which commits
the epoch, and ``beat.data[15:0]`` is the checkpoint number. Beats discarded, split or
left out by a dissent are never sent here. ``epoch_vote_room`` is a flop. The vote
classifies only in a cycle with room high, and the epoch unit holds room low early enough
that every beat classified with room high finds a free slot, counting the beats of the two
cycles in flight. Room must be high whenever the buffer can take the beats in flight and
one more, so an epoch at the epoch limit (1,020 beats) can still vote its marker once the
sink has taken every committed beat. The epoch limit is applied in the vote, so the epoch
unit never sees more than ``MaxEpochBeats`` beats between two commits.

Vote events and in-sync set
---------------------------

``vote_all_event`` (``uk_ls_vote_event_t``, to recovery and registers) is valid for one
cycle in c2 for every classified set of heads, with the outcome, the replicas voted
(``present``), the replicas that left sync with their reason, the offset of the beat in
its epoch and, for an agreed marker, the checkpoint number. ``targets`` holds, on a
commit, the members (``recovery_vote_control.member`` as the vote saw it) that are out of
sync after it. The recovery unit resynchronizes these, less any retired since, and no
other replica, because the vote waits for exactly these.
``vote_all_sync`` is the in-sync set from flops, updated in the same edge as the event.

The vote classifies in a cycle where ``recovery_vote_control.enable`` and room are high
and at least one in-sync replica has a head and every one without a head has timed out. The outcome
table is in the interface note (Voting). After a split or a commit with ``targets`` set
the vote waits. It leaves the wait in the cycle ``resume`` is high, loading ``sync`` into
the in-sync set and starting the restart timer of every replica in ``restart``, and
classifies again from the next cycle. The timers run only while enable is high and the
vote is not waiting. The offset returns to zero only at an agreed marker and at a
``rollback`` or ``realign`` pulse, where the write pointer of the buffer returns to the
commit pointer, so it never restarts within an epoch.

First markers
-------------

From reset, and from a ``realign`` pulse, until it votes an agreed marker, the vote
applies the protocol note's rule for first markers that are whole epochs apart. When a
set of heads would split, every head present is a marker without a framing error, and
their checkpoint numbers differ, the vote pops only the heads whose number is older than
another one (modulo 2^16, within half the range) and raises ``vote_ingress_seek`` with
them. The newest marker stays at its head. This is no classification, so it has no
event, no split and no rollback. The dropped replicas stay in sync, and their next head
is timed by the restart timeout, because it is an epoch away.

Recovery to vote
----------------

``recovery_vote_control`` (``uk_ls_vote_control_t``) is a flop. ``member`` holds the live
and readmitted replicas and ``single`` is high while single-replica operation is allowed
and exactly one replica is live. ``resume`` is a pulse with ``sync`` and ``restart``
valid in its cycle. Enable falls in the stopped state and during the handshakes of a
rollback or resync.

Recovery to epoch
-----------------

``recovery_epoch_command`` (``uk_ls_epoch_command_t``) holds pulses. ``rollback`` returns
the write pointer to the commit pointer, keeps the release count and clears a halt.
``realign`` clears the release count and moves both the commit and the write pointer to
the release pointer, so the released beats of the abandoned epoch still drain and the
new alignment writes after them. It also returns the vote to its first-marker rule. Both
pulses clear the vote's offset. A
replay compare in flight in the cycle of either pulse is discarded, because the read was
issued before the pointer moved. The recovery unit raises either
only while the vote waits or is disabled and after the last beat the vote sent has
reached the epoch unit.

Epoch to recovery and registers
-------------------------------

``epoch_all_event`` (``uk_ls_epoch_event_t``) holds pulses. ``commit`` follows an agreed
marker (c3) with its checkpoint number. ``mismatch`` is set in the cycle after the compare
(c4 of a beat, c3 of a marker) with the offset, and from the compare the epoch unit halts, drops every beat from
the vote and releases nothing until a rollback or realign. A marker whose c2 is the c3 of a
mismatching beat therefore does not commit, so commit and mismatch never come in one
cycle. The recovery unit takes commits from this event, not from the vote event. An agreed
marker at an offset below the release count is a replay mismatch, found in its c2 without a
read, because the released stream had more beats in that epoch. It does not commit either. ``memory`` reports the SECDED result of a replay read
with its slot. ``epoch_csr_status`` (``uk_ls_epoch_status_t``) shows replay, halt and the
release count.

Epoch, egress and RAM
---------------------

``epoch_egress_release`` and ``egress_epoch_sent`` are buffer pointers with a wrap bit
(``BufferPtrWidth``), from flops. Slots before the release pointer may be sent. The
release pointer never moves back, and a rollback leaves it where it is. The sent pointer
advances in the cycle after each egress handshake. A slot is free when it lies before both
the sent pointer and the commit pointer.

The RAM word (``RamWidth``, 64 bits) holds the stored beat in bits 44:0 and its check bits
in 51:45, with two more copies of ``last`` in bits 56 and 60, in the third macro, and the
other bits written as zero. Port A belongs to the epoch unit, port B to the egress. Both
read with one cycle of latency. Port A writes during normal operation and reads the
replay reference while the offset is below the release count, when nothing is written.

Egress to registers
-------------------

``egress_csr_memory`` (``uk_ls_memory_event_t``) is a pulse in the cycle after the decode of
a beat with a corrected or uncorrected error, with its slot. A beat with an uncorrected
error is still sent, and the error flag (``ls_sink_tuser_o[6]``) is set on the last beat of
its packet. The egress finds that beat by the majority of the three copies of ``last``.

Registers and recovery
----------------------

``csr_all_cfg`` (``uk_ls_cfg_t``, to vote and recovery) is the active configuration from
flops, changed only by a configuration commit. ``csr_recovery_command``
(``uk_ls_command_t``) holds one-cycle pulses of readmit, one bit per replica, and of
restart, raised in the cycle after the write. ``recovery_csr_status``
(``uk_ls_recovery_status_t``) and ``recovery_csr_event`` (``uk_ls_recovery_event_t``,
pulses) feed the status, counters, records and interrupts.

Recovery sequences
==================

The recovery unit reacts to a vote event or an epoch event in the cycle it arrives (c2 or
c3 of the beat) and drives its outputs from the next edge.

- Rollback. On a split below the rollback limit it raises the epoch unit's ``rollback``,
  raises the request of every live replica with the last committed checkpoint, and sets
  their ingress to discard. A replica whose acknowledge is seen high gets request low and
  hold, and one whose acknowledge is then seen low gets run. When every live replica is in
  run or retired, it pulses ``resume`` with ``sync`` and ``restart`` set to the live set.
  Before the first commit a split instead sets discard for one cycle, then align, and
  resumes with ``sync`` and ``restart`` set to the live set.
- Resync. On a commit whose vote event has ``targets``, it raises the targets' requests
  with the committed checkpoint and a source, runs the same ingress sequence on them and
  leaves the in-sync replicas in run, where back-pressure holds them. When every target
  has completed or been retired, it pulses ``resume`` with the in-sync set and the
  completed targets, and ``restart`` set to those targets. A target retired before the
  commit has no request, and when none is left the resume follows one cycle later.
- Leaving sync. On a vote event with ``leave`` set it sets those replicas' ingress to
  discard. The vote has already dropped them from its in-sync set.
- Stop. Enable falls, every ingress goes to hold, and no request is raised. A restart
  that arrives while a handshake is still ending is held in a flop until every handshake
  is idle. A restart leaves through the rollback sequence, or, before the first commit of
  an alignment or with no live replica, through a ``realign`` pulse with the readmitted
  replicas made live, and ``sync`` and ``restart`` set to the live set. When that leaves
  too few live replicas, the controller stops again at once.

The rollback and resync sequences are the ones checked in the protocol model of the
protocol note. Where the two notes differ, the interface note decides.

Unit ports
==========

Every unit has ``clk_i`` and ``rst_ni`` (the synchronized reset) besides the ports below.
The cycle column names the cycle in which the value is valid. "Flop" means held from a
flip-flop in every cycle.

uk_ls_ingress
-------------

=========================== === ======================== =================================================== ======================
port                        dir type                     meaning                                             valid
=========================== === ======================== =================================================== ======================
``accept_enable_i``         in  logic                    low in the first cycle after reset, tready held low flop
``replica_ls_tvalid_i``     in  logic                    beat valid                                          every cycle
``ls_replica_tready_o``     out logic                    beat accepted, decode of flops                      every cycle
``replica_ls_tdata_i``      in  ``[DataWidth-1:0]``      data                                                with tvalid
``replica_ls_tlast_i``      in  logic                    last beat of a packet                               with tvalid
``replica_ls_tdest_i``      in  ``[DestWidth-1:0]``      destination                                         with tvalid
``replica_ls_tuser_i``      in  ``[UserWidth-1:0]``      bit 6 marker, bits 5:0 user                         with tvalid
``recovery_ingress_mode_i`` in  ``uk_ls_ingress_mode_e`` mode                                                flop
``vote_ingress_pop_i``      in  logic                    head taken                                          same cycle as the head
``vote_ingress_seek_i``     in  logic                    the popped marker was older, seek the next one      with the pop
``ingress_vote_head_o``     out ``uk_ls_head_t``         FIFO head                                           flop
=========================== === ======================== =================================================== ======================

uk_ls_vote
----------

============================ === ================================== ============================================ =====
port                         dir type                               meaning                                      valid
============================ === ================================== ============================================ =====
``csr_all_cfg_i``            in  ``uk_ls_cfg_t``                    skew limit, restart timeout, epoch limit     flop
``ingress_vote_head_i``      in  ``uk_ls_head_t [NumReplicas-1:0]`` FIFO heads                                   flop
``vote_ingress_pop_o``       out ``[NumReplicas-1:0]``              heads taken, combinational                   c1
``vote_ingress_seek_o``      out ``[NumReplicas-1:0]``              marker heads dropped as older, seek again    c1
``epoch_vote_room_i``        in  logic                              the buffer can take a beat                   flop
``recovery_vote_control_i``  in  ``uk_ls_vote_control_t``           enable, single, members, resume              flop
``recovery_epoch_command_i`` in  ``uk_ls_epoch_command_t``          rollback and realign, offset to zero         pulse
``vote_epoch_beat_o``        out ``uk_ls_vote_beat_t``              agreed beat or marker                        c2
``vote_all_event_o``         out ``uk_ls_vote_event_t``             outcome of each vote                         c2
``vote_all_sync_o``          out ``[NumReplicas-1:0]``              in-sync set                                  flop
============================ === ================================== ============================================ =====

uk_ls_epoch
-----------

============================ === ========================= ============================== =============
port                         dir type                      meaning                        valid
============================ === ========================= ============================== =============
``vote_epoch_beat_i``        in  ``uk_ls_vote_beat_t``     agreed beat or marker          c2
``recovery_epoch_command_i`` in  ``uk_ls_epoch_command_t`` rollback, realign              pulse
``egress_epoch_sent_i``      in  ``[BufferPtrWidth-1:0]``  slots sent                     flop
``epoch_vote_room_o``        out logic                     the buffer can take a beat     flop
``epoch_egress_release_o``   out ``[BufferPtrWidth-1:0]``  slots released                 flop, from c3
``epoch_all_event_o``        out ``uk_ls_epoch_event_t``   commit, mismatch, memory error pulse
``epoch_csr_status_o``       out ``uk_ls_epoch_status_t``  replay, halt, release count    decode of flops
``epoch_ram_request_o``      out ``uk_ls_ram_request_t``   port A request, combinational  c2
``ram_epoch_data_i``         in  ``[RamWidth-1:0]``        port A read data               c3
============================ === ========================= ============================== =============

uk_ls_egress
------------

========================== === ======================== =========================================== ===========
port                       dir type                     meaning                                     valid
========================== === ======================== =========================================== ===========
``epoch_egress_release_i`` in  ``[BufferPtrWidth-1:0]`` slots released                              flop
``egress_epoch_sent_o``    out ``[BufferPtrWidth-1:0]`` slots sent                                  flop
``egress_ram_request_o``   out ``uk_ls_ram_read_t``     port B read, combinational                  c3
``ram_egress_data_i``      in  ``[RamWidth-1:0]``       port B read data                            c4
``egress_csr_memory_o``    out ``uk_ls_memory_event_t`` SECDED result of a sent beat                pulse
``ls_sink_tvalid_o``       out logic                    beat valid                                  flop
``sink_ls_tready_i``       in  logic                    beat accepted                               every cycle
``ls_sink_tdata_o``        out ``[DataWidth-1:0]``      data                                        flop
``ls_sink_tlast_o``        out logic                    last beat of a packet                       flop
``ls_sink_tdest_o``        out ``[DestWidth-1:0]``      destination                                 flop
``ls_sink_tuser_o``        out ``[UserWidth-1:0]``      bit 6 error on the last beat, bits 5:0 user flop
========================== === ======================== =========================================== ===========

uk_ls_recovery
--------------

============================ === ========================================== =========================================== ==================
port                         dir type                                       meaning                                     valid
============================ === ========================================== =========================================== ==================
``csr_all_cfg_i``            in  ``uk_ls_cfg_t``                            timeouts, thresholds, single-replica enable flop
``csr_recovery_command_i``   in  ``uk_ls_command_t``                        readmit, restart                            pulse
``vote_all_event_i``         in  ``uk_ls_vote_event_t``                     outcome of each vote                        c2
``vote_all_sync_i``          in  ``[NumReplicas-1:0]``                      in-sync set                                 flop
``epoch_all_event_i``        in  ``uk_ls_epoch_event_t``                    commit, mismatch                            pulse
``recovery_ingress_mode_o``  out ``uk_ls_ingress_mode_e [NumReplicas-1:0]`` ingress modes                               flop
``recovery_vote_control_o``  out ``uk_ls_vote_control_t``                   enable, single, members, resume             flop
``recovery_epoch_command_o`` out ``uk_ls_epoch_command_t``                  rollback, realign                           pulse
``recovery_csr_status_o``    out ``uk_ls_recovery_status_t``                state, sets, checkpoint, scores             flop
``recovery_csr_event_o``     out ``uk_ls_recovery_event_t``                 rollback, resync, retire, stop              pulse
``ls_replica_request_o``     out ``[NumReplicas-1:0]``                      four-phase request                          flop
``ls_replica_command_o``     out ``[NumReplicas-1:0]``                      0 rollback, 1 resync                        flop, with request
``ls_replica_epoch_o``       out ``[NumReplicas-1:0][EpochWidth-1:0]``      checkpoint to restore                       flop, with request
``ls_replica_source_o``      out ``[NumReplicas-1:0][ReplicaWidth-1:0]``    source of a resync                          flop, with request
``replica_ls_acknowledge_i`` in  ``[NumReplicas-1:0]``                      four-phase acknowledge                      every cycle
============================ === ========================================== =========================================== ==================

uk_ls_csr
---------

========================== === =========================== =================================================== ===========
port                       dir type                        meaning                                             valid
========================== === =========================== =================================================== ===========
``accept_enable_i``        in  logic                       low in the first cycle after reset, pready held low flop
``apb_*``                                                  APB4 slave, as at the top                           APB4 phases
``irq_o``                  out logic                       level interrupt                                     flop
``csr_all_cfg_o``          out ``uk_ls_cfg_t``             active configuration                                flop
``csr_recovery_command_o`` out ``uk_ls_command_t``         readmit, restart                                    pulse
``vote_all_event_i``       in  ``uk_ls_vote_event_t``      dissents, splits, offsets                           c2
``vote_all_sync_i``        in  ``[NumReplicas-1:0]``       in-sync set                                         flop
``epoch_all_event_i``      in  ``uk_ls_epoch_event_t``     mismatch, replay memory errors                      pulse
``epoch_csr_status_i``     in  ``uk_ls_epoch_status_t``    replay, halt, release count                         decode of flops
``egress_csr_memory_i``    in  ``uk_ls_memory_event_t``    egress memory errors                                pulse
``recovery_csr_status_i``  in  ``uk_ls_recovery_status_t`` state, sets, checkpoint, scores                     flop
``recovery_csr_event_i``   in  ``uk_ls_recovery_event_t``  rollback, resync, retire, stop                      pulse
========================== === =========================== =================================================== ===========

Reset
=====

``rst_ni`` goes through ``uk_reset_sync``, and every unit is reset by its output. The top
holds ``ports_open_q`` low in the first cycle after the synchronized release, and the
ingress and register block keep tready and pready low until it rises. Control state is
reset, the RAM and the FIFO storage are not, and neither is read before it is written.

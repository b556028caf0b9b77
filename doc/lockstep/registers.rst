=============================
Lockstep controller registers
=============================

Software sees the lockstep controller through an APB4 slave with a 12-bit byte address
and 32-bit registers, all word aligned. The configuration is held in two copies. Software
writes the shadow registers and copies them to the active configuration with
``CFG_COMMIT``. Shadow registers read back the shadow, and the configuration in use is
read from the ``_ACTIVE`` registers.

APB timing
==========

The slave answers with zero wait states, so ``apb_pready_o`` is high in every access
phase, except from the assertion of reset up to the 3rd rising edge after its release
(interface note, Reset). ``PRDATA`` and ``PSLVERR`` are launched from flip-flops. They are
registered in every cycle in which ``PSEL`` is high, so an access phase returns the state
sampled at the edge that begins it, which is the edge that ends the setup phase. A write
takes effect in the edge that ends its access phase, and a command or commit reaches the
controller in the cycle after that edge. Write data is masked by ``PSTRB``. A bit whose
strobe is low keeps its value, and an action bit (commit, readmit, restart, a one that
clears) whose strobe is low does nothing. Write-only registers read as 0, and bits that
are not listed read as 0 and ignore writes.

Register map
============

Access types are RW (read and write), RO (read only), WO (write only), RW1C (a written one
clears the bit) and RC (a read returns the value and then clears it). Shadow registers
belong to ``CFG_COMMIT``.

======= =========================== ========== ================================================================================================================================================================= ===========
address name                        access     fields                                                                                                                                                            reset
======= =========================== ========== ================================================================================================================================================================= ===========
0x000   ``ID``                      RO         0x554B_4C31 ("UKL1")                                                                                                                                              0x554B_4C31
0x004   ``PARAM``                   RO         [7:0] FIFO depth (32), [15:8] prefetch depth (4), [19:16] replicas (3), [23:20] log2 of the buffer depth (10)                                                     0x00A3_0420
0x008   ``VERSION``                 RO         [15:8] major, [7:0] minor                                                                                                                                         0x0000_0100
0x010   ``SKEW_LIMIT``              RW, shadow [15:0] skew limit in cycles, 0 acts as 1                                                                                                                          1,024
0x014   ``RESTART_TIMEOUT``         RW, shadow [19:0] limit for a restored replica's first beat, 0 acts as 1                                                                                                     65,536
0x018   ``ACK_TIMEOUT``             RW, shadow [19:0] cycles per handshake phase, 0 acts as 1                                                                                                                    65,536
0x01C   ``RETIRE_THRESHOLD``        RW, shadow [7:0] dissent score that retires, 0 never retires                                                                                                                 4
0x020   ``ROLLBACK_LIMIT``          RW, shadow [7:0] rollbacks allowed without a commit                                                                                                                          4
0x024   ``EPOCH_LIMIT``             RW, shadow [9:0] beats per epoch, 1 to 1,020                                                                                                                                 1,020
0x028   ``SINGLE_ENABLE``           RW, shadow bit 0 allows single-replica operation                                                                                                                             0
0x02C   ``CFG_COMMIT``              WO         bit 0 copies the seven shadows to the active configuration                                                                                                        0
0x030   ``SKEW_LIMIT_ACTIVE``       RO         skew limit in use                                                                                                                                                 1,024
0x034   ``RESTART_TIMEOUT_ACTIVE``  RO         restart timeout in use                                                                                                                                            65,536
0x038   ``ACK_TIMEOUT_ACTIVE``      RO         acknowledge timeout in use                                                                                                                                        65,536
0x03C   ``RETIRE_THRESHOLD_ACTIVE`` RO         retire threshold in use                                                                                                                                           4
0x040   ``ROLLBACK_LIMIT_ACTIVE``   RO         rollback limit in use                                                                                                                                             4
0x044   ``EPOCH_LIMIT_ACTIVE``      RO         epoch limit in use                                                                                                                                                1,020
0x048   ``SINGLE_ENABLE_ACTIVE``    RO         single-replica enable in use                                                                                                                                      0
0x050   ``COMMAND``                 WO         [2:0] readmit replica r (bit r), bit 8 restart                                                                                                                    0
0x054   ``STATUS``                  RO         [2:0] live, [6:4] in sync, [10:8] pending, [14:12] state, [17:16] stop reason, bit 20 committed since alignment, bit 21 replaying, bit 22 halted after a mismatch 0x0000_0077
0x058   ``EPOCH``                   RO         [15:0] last committed checkpoint, [25:16] release count of the current epoch                                                                                      0
0x05C   ``SCORE``                   RO         [7:0], [15:8], [23:16] dissent score of replicas 0, 1, 2                                                                                                          0
0x060   ``DISSENT_RECORD``          RO         last dissent, record layout                                                                                                                                       0
0x064   ``SPLIT_RECORD``            RO         last split, record layout                                                                                                                                         0
0x068   ``MISMATCH_RECORD``         RO         last replay mismatch, record layout                                                                                                                               0
0x06C   ``CORRECTED_RECORD``        RO         last corrected memory error, record layout                                                                                                                        0
0x070   ``UNCORRECTED_RECORD``      RO         last uncorrectable memory error, record layout                                                                                                                    0
0x080   ``DISSENT_COUNT0``          RC         [15:0] dissents of replica 0                                                                                                                                      0
0x084   ``DISSENT_COUNT1``          RC         [15:0] dissents of replica 1                                                                                                                                      0
0x088   ``DISSENT_COUNT2``          RC         [15:0] dissents of replica 2                                                                                                                                      0
0x08C   ``ROLLBACK_COUNT``          RC         [15:0] rollbacks started, with alignments after a split and restarts                                                                                              0
0x090   ``RESYNC_COUNT``            RC         [15:0] resync requests raised, retries included                                                                                                                   0
0x094   ``RETIRE_COUNT``            RC         [15:0] replicas retired                                                                                                                                           0
0x098   ``CORRECTED_COUNT``         RC         [15:0] corrected memory errors                                                                                                                                    0
0x09C   ``UNCORRECTED_COUNT``       RC         [15:0] uncorrectable memory errors                                                                                                                                0
0x0A0   ``IRQ_STATUS``              RW1C       one bit per interrupt source                                                                                                                                      0
0x0A4   ``IRQ_ENABLE``              RW         [8:0] same bits as ``IRQ_STATUS``                                                                                                                                 0x001
======= =========================== ========== ================================================================================================================================================================= ===========

Status
======

``STATUS`` shows the sets and the controller state as the controller holds them, and
``EPOCH`` the last committed checkpoint number. During an alignment the in-sync set holds
the replicas whose first markers are voted, which after reset is all three.

=================== ===============================================================================================
field               values
=================== ===============================================================================================
state [14:12]       0 align, 1 run, 2 rollback (with the resyncs of a restart), 3 resync, 4 stopped
stop reason [17:16] 0 none, 1 replay mismatch, 2 rollback limit, 3 too few live replicas. Kept until the next stop.
committed, bit 20   a commit has happened since the last alignment
replaying, bit 21   beats of the current epoch are compared, not released
halted, bit 22      a mismatch halted the buffer, until the restart
=================== ===============================================================================================

Event records
=============

Each record register holds the last event of its kind, overwritten by the next one, in
one layout:

===== =====================================================================
bits  field
===== =====================================================================
31    valid, set by the first event after reset
30:28 code, by record (below)
27:26 replica, for a dissent
25:16 offset of the beat in its epoch, or the buffer slot of a memory error
15:0  epoch
===== =====================================================================

====================== ========================================================= ==================================================================
record                 code                                                      epoch field
====================== ========================================================= ==================================================================
``DISSENT_RECORD``     0 head differs, 1 timed out, 2 framing error, 3 lone head checkpoint number of the last agreed marker voted before the event
``SPLIT_RECORD``       0 heads differ, 1 too few heads, 2 overflow               as for a dissent
``MISMATCH_RECORD``    0                                                         last committed checkpoint (``EPOCH``)
``CORRECTED_RECORD``   0 found by the egress, 1 found by a replay read           last committed checkpoint
``UNCORRECTED_RECORD`` 0 found by the egress, 1 found by a replay read           last committed checkpoint
====================== ========================================================= ==================================================================

A dissent at a marker belongs to the epoch that the marker closes, so its epoch field is
the previous checkpoint and its offset is the number of beats in the epoch. Before the
first agreed marker the epoch field is 0. When the egress and a replay read report one
kind of memory error in the same cycle, the record holds the replay read's and the count
rises by two.

Counters
========

The counters are 16 bits wide and saturate at 0xFFFF. A read returns the count and
subtracts the value it returned, so an event that falls in the cycle of the read, or
after the sample that the read returns, is kept. Reads by unprivileged masters are
allowed and clear like any other read.

Interrupts
==========

=== =================================================
bit set by
=== =================================================
0   the controller enters the stopped state
1   a replica leaves sync (a dissent)
2   a rollback, or an alignment after a split, starts
3   a resync request is raised
4   a replica is retired
5   a replay mismatch
6   a corrected memory error
7   an uncorrectable memory error
8   the first commit after an alignment
=== =================================================

A source sets its bit in the cycle after its event reaches the register block, whether or
not the bit is enabled. ``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, launched from a
flip-flop, and is a level. An event in the cycle of a write that clears its bit keeps the
bit set. The stop interrupt is enabled after reset.

Configuration
=============

A ``CFG_COMMIT`` copies the seven shadows in the edge that completes its write, so the
``_ACTIVE`` registers read the new values from the next access on and the controller uses
them from the next cycle. A write to a shadow is never refused for its value. The commit
is refused when the ``EPOCH_LIMIT`` shadow is 0 or above 1,020.

Commands
========

A ``COMMAND`` write with bit r set readmits replica r when it is retired, and bit 8
restarts the controller when it is stopped (interface note, Readmit and Restart). The
command reaches the controller in the cycle after the write. A write with bit 8 set while
``STATUS`` does not show the stopped state is refused with its readmit bits. Whether the
controller is stopped is sampled with the read data, at the edge that begins the access
phase, and the controller leaves the stopped state only by a restart or a reset, so the
sample still holds when the write takes effect.

Errors
======

The slave answers ``PSLVERR`` and changes nothing in these cases:

- an address that is not in the map, including one that is not word aligned;
- a write to a read-only register;
- a write with ``PPROT[0]`` low (an unprivileged write);
- a ``CFG_COMMIT`` refused for its epoch limit;
- a ``COMMAND`` restart outside the stopped state.

A commit, readmit or restart whose action bit is written as 0 is not an error and does
nothing.

=================================
Lockstep controller design review
=================================

The plan of the lockstep controller was reviewed before any design work by a reviewer who
had no part in it and read only the requirements and the plan. Each finding below was
worked through as a concrete case, and the plan was changed as stated. The fixes are
carried into the interface note, in the section named in the table.

==== =============================================================================================================================== ======== ========================================================================================================================================================== =========================================
id   failing case                                                                                                                    severity fix                                                                                                                                                        covered by
==== =============================================================================================================================== ======== ========================================================================================================================================================== =========================================
LR-1 a beat of 45 bits with 7 check bits did not fit the two macros first named, so a field or double-error detection would be lost  high     three 1,024-word macros (32 + 16 + 16 bits), the marker bit not stored (architecture note, Epoch, egress and RAM)                                          synthesis of the RAM wrapper, not run yet
LR-2 a restored replica whose first beat came after the skew limit timed out at every epoch and was retired although healthy         medium   the first beat after a restore is timed by the restart timeout (Timers)                                                                                    no test yet
LR-3 a replica that lowered acknowledge and presented its first beat in the same cycle lost that beat to the discarding ingress      high     discard until acknowledge rises, then hold ``tready`` low until acknowledge is seen low (Replica handshake)                                                no test yet
LR-4 with one live replica left and the others readmitted, every restart rolled back again until the rollback limit                  high     a restart resynchronizes every readmitted replica while it rolls the live ones back (Restart)                                                              no test yet
LR-5 a reset of the block alone in mid-epoch released from the middle of a packet and rolled back to a checkpoint that did not exist medium   alignment on the first agreeing markers, nothing released before the first commit, a marker only after a last beat (Alignment, Beats, packets and markers) no test yet
LR-6 a replica inserting lone beats while its two peers were idle drove the block to the rollback limit                              medium   with three in sync a lone head whose peers timed out is discarded as a dissent (Voting)                                                                    no test yet
LR-7 a resync whose source stalled retired the healthy target                                                                        low      a timed-out resync is tried once from the other in-sync source (Acknowledge timeout)                                                                       no test yet
==== =============================================================================================================================== ======== ========================================================================================================================================================== =========================================

#ifndef UK_LOCKSTEP_REGS_H
#define UK_LOCKSTEP_REGS_H

/* Offsets are in bytes from the block's APB base. Every register is 32 bits wide. */

/* IDENTIFICATION */
#define UK_LS_ID                          0x000u
#define UK_LS_ID_VALUE                    0x554B4C31u /* "UKL1" */

#define UK_LS_PARAM                       0x004u
#define UK_LS_PARAM_FIFO_DEPTH_SHIFT      0u
#define UK_LS_PARAM_FIFO_DEPTH_MASK       0x000000FFu
#define UK_LS_PARAM_PREFETCH_SHIFT        8u
#define UK_LS_PARAM_PREFETCH_MASK         0x0000FF00u
#define UK_LS_PARAM_REPLICAS_SHIFT        16u
#define UK_LS_PARAM_REPLICAS_MASK         0x000F0000u
#define UK_LS_PARAM_LOG_DEPTH_SHIFT       20u
#define UK_LS_PARAM_LOG_DEPTH_MASK        0x00F00000u
#define UK_LS_PARAM_VALUE                 0x00A30420u

#define UK_LS_VERSION                     0x008u
#define UK_LS_VERSION_MAJOR_SHIFT         8u
#define UK_LS_VERSION_MAJOR_MASK          0x0000FF00u
#define UK_LS_VERSION_MINOR_SHIFT         0u
#define UK_LS_VERSION_MINOR_MASK          0x000000FFu
#define UK_LS_VERSION_VALUE               0x00000100u /* 1.0 */

/* CONFIGURATION, SHADOWED UNTIL CFG_COMMIT */
#define UK_LS_SKEW_LIMIT                  0x010u
#define UK_LS_SKEW_LIMIT_MASK             0x0000FFFFu
#define UK_LS_SKEW_LIMIT_RESET            1024u

#define UK_LS_RESTART_TIMEOUT             0x014u
#define UK_LS_RESTART_TIMEOUT_MASK        0x000FFFFFu
#define UK_LS_RESTART_TIMEOUT_RESET       65536u

#define UK_LS_ACK_TIMEOUT                 0x018u
#define UK_LS_ACK_TIMEOUT_MASK            0x000FFFFFu
#define UK_LS_ACK_TIMEOUT_RESET           65536u

#define UK_LS_RETIRE_THRESHOLD            0x01Cu
#define UK_LS_RETIRE_THRESHOLD_MASK       0x000000FFu
#define UK_LS_RETIRE_THRESHOLD_RESET      4u

#define UK_LS_ROLLBACK_LIMIT              0x020u
#define UK_LS_ROLLBACK_LIMIT_MASK         0x000000FFu
#define UK_LS_ROLLBACK_LIMIT_RESET        4u

#define UK_LS_EPOCH_LIMIT                 0x024u
#define UK_LS_EPOCH_LIMIT_MASK            0x000003FFu
#define UK_LS_EPOCH_LIMIT_MAX             1020u /* a commit with 0 or more is refused */
#define UK_LS_EPOCH_LIMIT_RESET           1020u

#define UK_LS_SINGLE_ENABLE               0x028u
#define UK_LS_SINGLE_ENABLE_ON            0x00000001u

#define UK_LS_CFG_COMMIT                  0x02Cu
#define UK_LS_CFG_COMMIT_GO               0x00000001u

/* CONFIGURATION IN USE */
#define UK_LS_SKEW_LIMIT_ACTIVE           0x030u
#define UK_LS_RESTART_TIMEOUT_ACTIVE      0x034u
#define UK_LS_ACK_TIMEOUT_ACTIVE          0x038u
#define UK_LS_RETIRE_THRESHOLD_ACTIVE     0x03Cu
#define UK_LS_ROLLBACK_LIMIT_ACTIVE       0x040u
#define UK_LS_EPOCH_LIMIT_ACTIVE          0x044u
#define UK_LS_SINGLE_ENABLE_ACTIVE        0x048u

/* COMMANDS */
#define UK_LS_COMMAND                     0x050u
#define UK_LS_COMMAND_READMIT(r)          (1u << (unsigned)(r))
#define UK_LS_COMMAND_RESTART             0x00000100u /* refused unless stopped */

/* STATUS */
#define UK_LS_STATUS                      0x054u
#define UK_LS_STATUS_LIVE_SHIFT           0u
#define UK_LS_STATUS_LIVE_MASK            0x00000007u
#define UK_LS_STATUS_SYNC_SHIFT           4u
#define UK_LS_STATUS_SYNC_MASK            0x00000070u
#define UK_LS_STATUS_PENDING_SHIFT        8u
#define UK_LS_STATUS_PENDING_MASK         0x00000700u
#define UK_LS_STATUS_STATE_SHIFT          12u
#define UK_LS_STATUS_STATE_MASK           0x00007000u
#define UK_LS_STATUS_STOP_SHIFT           16u
#define UK_LS_STATUS_STOP_MASK            0x00030000u
#define UK_LS_STATUS_COMMITTED            0x00100000u
#define UK_LS_STATUS_REPLAYING            0x00200000u
#define UK_LS_STATUS_HALTED               0x00400000u
#define UK_LS_STATUS_RESET                0x00000077u

#define UK_LS_STATE_ALIGN                 0u
#define UK_LS_STATE_RUN                   1u
#define UK_LS_STATE_ROLLBACK              2u
#define UK_LS_STATE_RESYNC                3u
#define UK_LS_STATE_STOP                  4u

#define UK_LS_STOP_NONE                   0u
#define UK_LS_STOP_MISMATCH               1u
#define UK_LS_STOP_ROLLBACK_LIMIT         2u
#define UK_LS_STOP_TOO_FEW                3u

#define UK_LS_EPOCH                       0x058u
#define UK_LS_EPOCH_NUMBER_SHIFT          0u
#define UK_LS_EPOCH_NUMBER_MASK           0x0000FFFFu
#define UK_LS_EPOCH_RELEASED_SHIFT        16u
#define UK_LS_EPOCH_RELEASED_MASK         0x03FF0000u

#define UK_LS_SCORE                       0x05Cu
#define UK_LS_SCORE_SHIFT(r)              (8u * (unsigned)(r))
#define UK_LS_SCORE_MASK                  0x000000FFu /* after the shift */

/* EVENT RECORDS, LAST EVENT OF EACH KIND */
#define UK_LS_DISSENT_RECORD              0x060u
#define UK_LS_SPLIT_RECORD                0x064u
#define UK_LS_MISMATCH_RECORD             0x068u
#define UK_LS_CORRECTED_RECORD            0x06Cu
#define UK_LS_UNCORRECTED_RECORD          0x070u
#define UK_LS_RECORD_VALID                0x80000000u
#define UK_LS_RECORD_CODE_SHIFT           28u
#define UK_LS_RECORD_CODE_MASK            0x70000000u
#define UK_LS_RECORD_REPLICA_SHIFT        26u
#define UK_LS_RECORD_REPLICA_MASK         0x0C000000u
#define UK_LS_RECORD_OFFSET_SHIFT         16u /* the buffer slot in memory records */
#define UK_LS_RECORD_OFFSET_MASK          0x03FF0000u
#define UK_LS_RECORD_EPOCH_SHIFT          0u
#define UK_LS_RECORD_EPOCH_MASK           0x0000FFFFu

#define UK_LS_DISSENT_DIFFERS             0u
#define UK_LS_DISSENT_TIMEOUT             1u
#define UK_LS_DISSENT_FRAMING             2u
#define UK_LS_DISSENT_LONE                3u

#define UK_LS_SPLIT_DIFFER                0u
#define UK_LS_SPLIT_TOO_FEW               1u
#define UK_LS_SPLIT_OVERFLOW              2u

#define UK_LS_MEMORY_BY_EGRESS            0u
#define UK_LS_MEMORY_BY_REPLAY            1u

/* COUNTERS, 16 BITS, SATURATING, CLEARED ON READ */
#define UK_LS_DISSENT_COUNT(r)            (0x080u + 4u * (unsigned)(r))
#define UK_LS_ROLLBACK_COUNT              0x08Cu
#define UK_LS_RESYNC_COUNT                0x090u
#define UK_LS_RETIRE_COUNT                0x094u
#define UK_LS_CORRECTED_COUNT             0x098u
#define UK_LS_UNCORRECTED_COUNT           0x09Cu
#define UK_LS_COUNT_MASK                  0x0000FFFFu

/* INTERRUPTS */
#define UK_LS_IRQ_STATUS                  0x0A0u
#define UK_LS_IRQ_ENABLE                  0x0A4u
#define UK_LS_IRQ_STOP                    0x00000001u
#define UK_LS_IRQ_DISSENT                 0x00000002u
#define UK_LS_IRQ_ROLLBACK                0x00000004u
#define UK_LS_IRQ_RESYNC                  0x00000008u
#define UK_LS_IRQ_RETIRE                  0x00000010u
#define UK_LS_IRQ_MISMATCH                0x00000020u
#define UK_LS_IRQ_CORRECTED               0x00000040u
#define UK_LS_IRQ_UNCORRECTED             0x00000080u
#define UK_LS_IRQ_COMMIT                  0x00000100u
#define UK_LS_IRQ_ALL                     0x000001FFu
#define UK_LS_IRQ_ENABLE_RESET            UK_LS_IRQ_STOP

#define UK_LS_NUM_REPLICAS                3u

#endif

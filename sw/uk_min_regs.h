#ifndef UK_MIN_REGS_H
#define UK_MIN_REGS_H

/* Offsets are in bytes from the block's APB base. Every register is 32 bits wide. */

/* IDENTIFICATION */
#define UK_ID                        0x000u
#define UK_ID_VALUE                  0x554B4D31u /* "UKM1" */

#define UK_PARAM                     0x004u
#define UK_PARAM_NUM_PORTS_SHIFT     0u
#define UK_PARAM_NUM_PORTS_MASK      0x000000FFu
#define UK_PARAM_NUM_LABELS_SHIFT    8u
#define UK_PARAM_NUM_LABELS_MASK     0x00000F00u
#define UK_PARAM_LOG_PORTS_SHIFT     12u
#define UK_PARAM_LOG_PORTS_MASK      0x0000F000u

#define UK_VERSION                   0x008u
#define UK_VERSION_MAJOR_SHIFT       8u
#define UK_VERSION_MAJOR_MASK        0x0000FF00u
#define UK_VERSION_MINOR_SHIFT       0u
#define UK_VERSION_MINOR_MASK        0x000000FFu
#define UK_VERSION_VALUE             0x00000100u /* 1.0 */

/* CONFIGURATION, SHADOWED UNTIL CFG_COMMIT */
#define UK_WATCHDOG_LIMIT            0x010u
#define UK_WATCHDOG_LIMIT_MASK       0x0000FFFFu
#define UK_WATCHDOG_LIMIT_RESET      512u

#define UK_RETRANS_TIMEOUT           0x014u
#define UK_RETRANS_TIMEOUT_MASK      0x0000FFFFu
#define UK_RETRANS_TIMEOUT_RESET     1024u

#define UK_RETRY_LIMIT               0x018u
#define UK_RETRY_LIMIT_MASK          0x0000000Fu
#define UK_RETRY_LIMIT_RESET         4u

#define UK_FAULT_THRESHOLD           0x01Cu
#define UK_FAULT_THRESHOLD_MASK      0x000000FFu
#define UK_FAULT_THRESHOLD_RESET     4u

#define UK_LEAK_PERIOD               0x020u
#define UK_LEAK_PERIOD_MASK          0x0000FFFFu
#define UK_LEAK_PERIOD_RESET         4096u

#define UK_CFG_COMMIT                0x024u
#define UK_CFG_COMMIT_GO             0x00000001u

/* CONFIGURATION IN USE */
#define UK_WATCHDOG_LIMIT_ACTIVE     0x0E0u
#define UK_RETRANS_TIMEOUT_ACTIVE    0x0E4u
#define UK_RETRY_LIMIT_ACTIVE        0x0E8u
#define UK_FAULT_THRESHOLD_ACTIVE    0x0ECu
#define UK_LEAK_PERIOD_ACTIVE        0x0F0u

/* PARTITIONS */
#define UK_PART_CMD                  0x030u
#define UK_PART_CMD_BASE_SHIFT       0u
#define UK_PART_CMD_BASE_MASK        0x0000003Fu
#define UK_PART_CMD_REGION_SHIFT     8u
#define UK_PART_CMD_REGION_MASK      0x00003F00u
#define UK_PART_CMD_ABORT            0x40000000u /* taken only while busy */
#define UK_PART_CMD_GO               0x80000000u

#define UK_PART_STATUS               0x034u
#define UK_PART_STATUS_BUSY          0x00000001u
#define UK_PART_STATUS_DONE          0x00000002u
#define UK_PART_STATUS_ERROR         0x00000004u
#define UK_PART_STATUS_CODE_SHIFT    8u
#define UK_PART_STATUS_CODE_MASK     0x00000300u
#define UK_PART_ERROR_NONE           0u
#define UK_PART_ERROR_REJECTED       1u
#define UK_PART_ERROR_TIMEOUT        2u
#define UK_PART_ERROR_ABORTED        3u

#define UK_PART_TIMEOUT              0x038u
#define UK_PART_TIMEOUT_MASK         0x0000FFFFu

#define UK_PART_MASK(p)              (0x100u + 4u * (unsigned)(p))
#define UK_PART_MASK_ACTIVE(p)       (0x200u + 4u * (unsigned)(p))
#define UK_PART_MASK_FREE_MASK       0x0000003Fu
#define UK_PART_MASK_RESET           0x3Fu

/* FAULTS, SHADOWED UNTIL FAULT_COMMIT */
#define UK_FAULT_COMMIT              0x040u
#define UK_FAULT_COMMIT_GO           0x00000001u

#define UK_STAGEM_FORCE              0x044u
#define UK_STAGEM_FORCE_ON           0x00000001u

#define UK_STAGEM_BOX_FAULT          0x048u
#define UK_STAGE0_BOX_FAULT          0x04Cu

#define UK_SW_LABEL(a)               (0x080u + 4u * (unsigned)(a))
#define UK_LABEL(a)                  (0x0A0u + 4u * (unsigned)(a))
#define UK_LABEL_VALID               0x80000000u
#define UK_LABEL_BOX                 0x40000000u
#define UK_LABEL_STAGE_SHIFT         8u
#define UK_LABEL_STAGE_MASK          0x00000700u
#define UK_LABEL_LINK_SHIFT          0u
#define UK_LABEL_LINK_MASK           0x0000003Fu
#define UK_NUM_LABELS                8u

/* FAULT STATUS */
#define UK_STAGEM_ENABLE             0x050u
#define UK_STAGE0_BYPASS             0x054u
#define UK_STAGEM_ACTIVE             0x058u
#define UK_STAGE0_ACTIVE             0x05Cu

#define UK_CRITERION_FAIL            0x060u
#define UK_CRITERION_FAIL_MASK       0x0FFFFFFFu
/* Bit of the label pair a < b */
#define UK_CRITERION_BIT(a, b)       ((unsigned)(a) * (15u - (unsigned)(a)) / 2u + \
                                      (unsigned)(b) - (unsigned)(a) - 1u)

#define UK_FAULT_STATUS              0x064u
#define UK_FAULT_STATUS_CUBE0_LOST   0x00000001u
#define UK_FAULT_STATUS_OVERFLOW     0x00000002u

/* INTERRUPTS */
#define UK_IRQ_STATUS                0x070u
#define UK_IRQ_ENABLE                0x074u
#define UK_IRQ_FIREWALL              0x00000001u
#define UK_IRQ_LABEL                 0x00000002u
#define UK_IRQ_OVERFLOW              0x00000004u
#define UK_IRQ_PART_DONE             0x00000008u
#define UK_IRQ_PART_ERROR            0x00000010u
#define UK_IRQ_STATUS_EVENT          0x00000020u
#define UK_IRQ_LINK_EVENT            0x00000040u
#define UK_IRQ_FIFO_OVERFLOW         0x00000080u
#define UK_IRQ_PORT_FAULT            0x00000100u
#define UK_IRQ_ALL                   0x000001FFu

/* EVENTS, CLEARED ON READ */
#define UK_FIREWALL_EVENT            0x078u
#define UK_FIREWALL_EVENT_VALID      0x80000000u
#define UK_FIREWALL_EVENT_STAGE_SHIFT 16u
#define UK_FIREWALL_EVENT_STAGE_MASK 0x00070000u
#define UK_FIREWALL_EVENT_BOX_SHIFT  8u
#define UK_FIREWALL_EVENT_BOX_MASK   0x00001F00u
#define UK_FIREWALL_EVENT_INPUT      0x00000010u
#define UK_FIREWALL_EVENT_MORE_SHIFT 0u
#define UK_FIREWALL_EVENT_MORE_MASK  0x0000000Fu

/* Box FIFO overflow record, layout of UK_FIREWALL_EVENT */
#define UK_OVERFLOW_EVENT            0x06Cu

#define UK_STATUS_COUNT(p)           (0x300u + 4u * (unsigned)(p))
#define UK_STATUS_COUNT_REFUSED_SHIFT 0u
#define UK_STATUS_COUNT_REFUSED_MASK 0x0000FFFFu
#define UK_STATUS_COUNT_ABORTED_SHIFT 16u
#define UK_STATUS_COUNT_ABORTED_MASK 0xFFFF0000u

/* LINK EVENTS, WRITE ONE TO CLEAR */
#define UK_LINK_EVENT(p)             (0x500u + 4u * (unsigned)(p))
#define UK_LINK_EVENT_INJECTION_SHIFT 0u
#define UK_LINK_EVENT_EJECTION_SHIFT 8u
#define UK_LINK_EVENT_PARITY         0x1u
#define UK_LINK_EVENT_MISROUTE       0x2u
#define UK_LINK_EVENT_WATCHDOG       0x4u
#define UK_LINK_EVENT_OVERFLOW       0x8u
#define UK_LINK_EVENT_ALL            0x00000F0Fu

/* Bit p: LINK_EVENT(p) is nonzero */
#define UK_LINK_EVENT_PORTS_LO       0x0D0u
#define UK_LINK_EVENT_PORTS_HI       0x0D4u

/* Bit p: an injection or ejection link of port p is counted at the error threshold */
#define UK_PORT_FAULT_LO             0x0D8u
#define UK_PORT_FAULT_HI             0x0DCu

#endif

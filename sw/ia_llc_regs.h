#ifndef IA_LLC_REGS_H
#define IA_LLC_REGS_H

/* Byte offsets from the base of the APB window. Every register is 32 bits. */

/* IDENTIFICATION */
#define IA_LLC_ID_OFFSET                    0x0000u
#define IA_LLC_ID_VALUE                     0x49414C43u
#define IA_LLC_VERSION_OFFSET               0x0004u
#define IA_LLC_VERSION_MINOR_SHIFT          0u
#define IA_LLC_VERSION_MINOR_MASK           0x000000FFu
#define IA_LLC_VERSION_MAJOR_SHIFT          8u
#define IA_LLC_VERSION_MAJOR_MASK           0x0000FF00u
#define IA_LLC_VERSION_VALUE                0x00000102u

/* STATUS */
#define IA_LLC_STATUS_OFFSET                0x0008u
#define IA_LLC_STATUS_INIT_DONE_SHIFT       0u
#define IA_LLC_STATUS_INIT_DONE_MASK        0x0000000Fu
#define IA_LLC_STATUS_OCC_APPROX_SHIFT      8u
#define IA_LLC_STATUS_OCC_APPROX_MASK       0x00000100u

/* CONTROL */
#define IA_LLC_CTRL_OFFSET                  0x0010u
#define IA_LLC_CTRL_SCRUB_EN_SHIFT          0u
#define IA_LLC_CTRL_SCRUB_EN_MASK           0x00000001u
#define IA_LLC_CTRL_SCRUB_INTERVAL_SHIFT    16u
#define IA_LLC_CTRL_SCRUB_INTERVAL_MASK     0xFFFF0000u
#define IA_LLC_CTRL_RESET                   0x04000001u

#define IA_LLC_ERRSET_CLEAR_OFFSET          0x0014u
#define IA_LLC_ERRSET_CLEAR_SHIFT           0u
#define IA_LLC_ERRSET_CLEAR_MASK            0x00000001u

/* ERROR KINDS, bit positions in ERR_STATUS and ERR_IRQ_EN */
#define IA_LLC_ERR_TAG_CORR                 1u
#define IA_LLC_ERR_TAG_UNCORR               2u
#define IA_LLC_ERR_DATA_CORR                3u
#define IA_LLC_ERR_DATA_UNCORR              4u
#define IA_LLC_ERR_MEM_READ                 5u
#define IA_LLC_ERR_MEM_WRITE                6u
#define IA_LLC_ERR_ORPHAN_WB                7u
#define IA_LLC_ERR_HOST_PROTO               8u
#define IA_LLC_ERR_ERRSET_FULL              9u
#define IA_LLC_ERR_BUF_CORR                 10u
#define IA_LLC_ERR_BUF_UNCORR               11u
#define IA_LLC_ERR_KINDS                    12u
#define IA_LLC_ERR_KIND_MASK                0x00000FFEu

/* ERROR LOG */
#define IA_LLC_ERR_STATUS_OFFSET            0x0100u
#define IA_LLC_ERR_STATUS_SHIFT             1u
#define IA_LLC_ERR_STATUS_MASK              0x00000FFEu
#define IA_LLC_ERR_IRQ_EN_OFFSET            0x0104u
#define IA_LLC_ERR_IRQ_EN_ENABLE_SHIFT      1u
#define IA_LLC_ERR_IRQ_EN_ENABLE_MASK       0x00000FFEu
#define IA_LLC_ERR_IRQ_EN_RESET             0x000009D4u

#define IA_LLC_ERR_CAPTURE_OFFSET           0x0108u
#define IA_LLC_ERR_CAPTURE_KIND_SHIFT       0u
#define IA_LLC_ERR_CAPTURE_KIND_MASK        0x0000000Fu
#define IA_LLC_ERR_CAPTURE_SLICE_SHIFT      4u
#define IA_LLC_ERR_CAPTURE_SLICE_MASK       0x00000030u
#define IA_LLC_ERR_CAPTURE_SOURCE_SHIFT     6u
#define IA_LLC_ERR_CAPTURE_SOURCE_MASK      0x000000C0u
#define IA_LLC_ERR_CAPTURE_SET_SHIFT        8u
#define IA_LLC_ERR_CAPTURE_SET_MASK         0x0007FF00u
#define IA_LLC_ERR_CAPTURE_WAY_SHIFT        20u
#define IA_LLC_ERR_CAPTURE_WAY_MASK         0x00F00000u
#define IA_LLC_ERR_CAPTURE_UNIT_SHIFT       24u
#define IA_LLC_ERR_CAPTURE_UNIT_MASK        0x03000000u
#define IA_LLC_ERR_CAPTURE_VALID_SHIFT      31u
#define IA_LLC_ERR_CAPTURE_VALID_MASK       0x80000000u

#define IA_LLC_ERR_ADDR_LO_OFFSET           0x010Cu
#define IA_LLC_ERR_ADDR_LO_SHIFT            6u
#define IA_LLC_ERR_ADDR_LO_MASK             0xFFFFFFC0u
#define IA_LLC_ERR_ADDR_HI_OFFSET           0x0110u
#define IA_LLC_ERR_ADDR_HI_SHIFT            0u
#define IA_LLC_ERR_ADDR_HI_MASK             0x000000FFu

#define IA_LLC_ERR_COUNT_BASE               0x0140u
#define IA_LLC_ERR_COUNT_OFFSET(kind)       (IA_LLC_ERR_COUNT_BASE + 4u * (unsigned)(kind))
#define IA_LLC_ERR_COUNT_SHIFT              0u
#define IA_LLC_ERR_COUNT_MASK               0x0000FFFFu

/* ERROR SOURCES within a slice, as reported in ERR_CAPTURE */
#define IA_LLC_ERR_SOURCE_TAG               0u
#define IA_LLC_ERR_SOURCE_DATA              1u
#define IA_LLC_ERR_SOURCE_MEMORY            2u
#define IA_LLC_ERR_SOURCE_HOST              3u

/* REPORTING UNITS, as reported in ERR_CAPTURE */
#define IA_LLC_ERR_UNIT_SLICE               0u
#define IA_LLC_ERR_UNIT_HOST                1u
#define IA_LLC_ERR_UNIT_FE                  2u

/* HOST-AGENT PARTITION MAP */
#define IA_LLC_AGENTS                       8u
#define IA_LLC_AGENT_PART_BASE              0x0200u
#define IA_LLC_AGENT_PART_OFFSET(agent)     (IA_LLC_AGENT_PART_BASE + 4u * (unsigned)(agent))
#define IA_LLC_AGENT_PART_SHIFT             0u
#define IA_LLC_AGENT_PART_MASK              0x0000001Fu

/* OCCUPANCY, lines of each partition summed over the slices */
#define IA_LLC_PARTS                        32u
#define IA_LLC_OCC_BASE                     0x0300u
#define IA_LLC_OCC_OFFSET(part)             (IA_LLC_OCC_BASE + 4u * (unsigned)(part))
#define IA_LLC_OCC_SHIFT                    0u
#define IA_LLC_OCC_MASK                     0x0003FFFFu

/* QUOTAS, in lines of the whole cache */
#define IA_LLC_QUOTA_MIN_BASE               0x0400u
#define IA_LLC_QUOTA_MIN_OFFSET(part)       (IA_LLC_QUOTA_MIN_BASE + 4u * (unsigned)(part))
#define IA_LLC_QUOTA_MAX_BASE               0x0480u
#define IA_LLC_QUOTA_MAX_OFFSET(part)       (IA_LLC_QUOTA_MAX_BASE + 4u * (unsigned)(part))
#define IA_LLC_QUOTA_SHIFT                  0u
#define IA_LLC_QUOTA_MASK                   0x0003FFFFu
#define IA_LLC_QUOTA_MIN_RESET              0x00000000u
#define IA_LLC_QUOTA_MAX_RESET              0x00020000u
#define IA_LLC_QUOTA_GUARD_LINES            7u

/* MAINTENANCE. A write that sets START starts with the fields as they stand
   after that write. Only one operation runs at a time. */
#define IA_LLC_MAINT_CTRL_OFFSET            0x0600u
#define IA_LLC_MAINT_CTRL_OP_SHIFT          0u
#define IA_LLC_MAINT_CTRL_OP_MASK           0x00000003u
#define IA_LLC_MAINT_CTRL_BY_PART_SHIFT     4u
#define IA_LLC_MAINT_CTRL_BY_PART_MASK      0x00000010u
#define IA_LLC_MAINT_CTRL_PART_SHIFT        8u
#define IA_LLC_MAINT_CTRL_PART_MASK         0x0000FF00u
#define IA_LLC_MAINT_CTRL_START_SHIFT       31u
#define IA_LLC_MAINT_CTRL_START_MASK        0x80000000u

/* MAINT_CTRL.OP values */
#define IA_LLC_MAINT_OP_CLEAN               1u
#define IA_LLC_MAINT_OP_INVAL               2u
#define IA_LLC_MAINT_OP_CLEAN_INV           3u

/* First and last line of a range, address bits 31:6 in LO and 39:32 in HI */
#define IA_LLC_MAINT_FIRST_LO_OFFSET        0x0604u
#define IA_LLC_MAINT_FIRST_LO_ADDR_SHIFT    6u
#define IA_LLC_MAINT_FIRST_LO_ADDR_MASK     0xFFFFFFC0u
#define IA_LLC_MAINT_FIRST_HI_OFFSET        0x0608u
#define IA_LLC_MAINT_FIRST_HI_ADDR_SHIFT    0u
#define IA_LLC_MAINT_FIRST_HI_ADDR_MASK     0x000000FFu
#define IA_LLC_MAINT_LAST_LO_OFFSET         0x060Cu
#define IA_LLC_MAINT_LAST_LO_ADDR_SHIFT     6u
#define IA_LLC_MAINT_LAST_LO_ADDR_MASK      0xFFFFFFC0u
#define IA_LLC_MAINT_LAST_HI_OFFSET         0x0610u
#define IA_LLC_MAINT_LAST_HI_ADDR_SHIFT     0u
#define IA_LLC_MAINT_LAST_HI_ADDR_MASK      0x000000FFu

/* DONE and REFUSED are write-1-to-clear; REASON holds the last refusal. */
#define IA_LLC_MAINT_STATUS_OFFSET          0x0614u
#define IA_LLC_MAINT_STATUS_BUSY_SHIFT      0u
#define IA_LLC_MAINT_STATUS_BUSY_MASK       0x00000001u
#define IA_LLC_MAINT_STATUS_DONE_SHIFT      1u
#define IA_LLC_MAINT_STATUS_DONE_MASK       0x00000002u
#define IA_LLC_MAINT_STATUS_REFUSED_SHIFT   2u
#define IA_LLC_MAINT_STATUS_REFUSED_MASK    0x00000004u
#define IA_LLC_MAINT_STATUS_REASON_SHIFT    4u
#define IA_LLC_MAINT_STATUS_REASON_MASK     0x00000070u

/* MAINT_STATUS.REASON values, in the order the checks are made */
#define IA_LLC_MAINT_REASON_BUSY            1u
#define IA_LLC_MAINT_REASON_BAD_OP          2u
#define IA_LLC_MAINT_REASON_BAD_RANGE       3u
#define IA_LLC_MAINT_REASON_BAD_PART        4u

#define IA_LLC_MAINT_IRQ_EN_OFFSET          0x0618u
#define IA_LLC_MAINT_IRQ_EN_DONE_SHIFT      1u
#define IA_LLC_MAINT_IRQ_EN_DONE_MASK       0x00000002u
#define IA_LLC_MAINT_IRQ_EN_REFUSED_SHIFT   2u
#define IA_LLC_MAINT_IRQ_EN_REFUSED_MASK    0x00000004u

/* EVENT COUNTERS, 48 bits per partition and kind. Read LO first: the read
   takes the whole count, and HI returns bits 47:32 of that same count. */
#define IA_LLC_CNT_HIT                      0u
#define IA_LLC_CNT_MISS                     1u
#define IA_LLC_CNT_STASH_WT_AT_MAX          2u
#define IA_LLC_CNT_STASH_WT_NO_WAY          3u
#define IA_LLC_CNT_QUOTA_OVERRIDE           4u
#define IA_LLC_CNT_KINDS                    5u
#define IA_LLC_CNT_BASE                     0x0800u
#define IA_LLC_CNT_LO_OFFSET(kind, part)    (IA_LLC_CNT_BASE + 0x100u * (unsigned)(kind) + 8u * (unsigned)(part))
#define IA_LLC_CNT_HI_OFFSET(kind, part)    (IA_LLC_CNT_LO_OFFSET(kind, part) + 4u)
#define IA_LLC_CNT_LO_SHIFT                 0u
#define IA_LLC_CNT_LO_MASK                  0xFFFFFFFFu
#define IA_LLC_CNT_HI_SHIFT                 0u
#define IA_LLC_CNT_HI_MASK                  0x0000FFFFu
#define IA_LLC_CNT_BITS                     48u
#define IA_LLC_CNT_CLEAR_OFFSET             0x0D00u
#define IA_LLC_CNT_CLEAR_SHIFT              0u
#define IA_LLC_CNT_CLEAR_MASK               0x00000001u

/* QUEUE-TO-PARTITION TABLE */
#define IA_LLC_QUEUES                       256u
#define IA_LLC_QUEUE_PART_BASE              0x1000u
#define IA_LLC_QUEUE_PART_OFFSET(queue)     (IA_LLC_QUEUE_PART_BASE + 4u * (unsigned)(queue))
#define IA_LLC_QUEUE_PART_SHIFT             0u
#define IA_LLC_QUEUE_PART_MASK              0x0000001Fu

#endif

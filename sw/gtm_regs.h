/* Gunma-TM register map, byte addresses on the 16-bit APB address */
#ifndef GTM_REGS_H
#define GTM_REGS_H

#include <stdint.h>

/* Identification */
#define GTM_ID                       0x0000u
#define GTM_ID_VALUE                 0x47544D31u
#define GTM_VERSION                  0x0004u
#define GTM_VERSION_VALUE            0x00010000u
#define GTM_VERSION_MINOR_SHIFT      0u
#define GTM_VERSION_MINOR_MASK       0x0000FFFFu
#define GTM_VERSION_MAJOR_SHIFT      16u
#define GTM_VERSION_MAJOR_MASK       0xFFFF0000u

#define GTM_BUILD_SIZES              0x0008u
#define GTM_BUILD_QUEUES_SHIFT       0u
#define GTM_BUILD_QUEUES_MASK        0x0000FFFFu
#define GTM_BUILD_CELLS_SHIFT        16u
#define GTM_BUILD_CELLS_MASK         0xFFFF0000u

#define GTM_BUILD_FEATURES           0x000Cu
#define GTM_BUILD_PFC                0x00000001u
#define GTM_BUILD_WRED               0x00000002u
#define GTM_BUILD_MCAST              0x00000004u
#define GTM_BUILD_PORTS_SHIFT        8u
#define GTM_BUILD_PORTS_MASK         0x0000FF00u
#define GTM_BUILD_CLASSES_SHIFT      16u
#define GTM_BUILD_CLASSES_MASK       0x00FF0000u

/* Status and global control */
#define GTM_STATUS                   0x0010u
#define GTM_STATUS_INIT_DONE         0x00000001u
#define GTM_STATUS_FREE_CELLS_SHIFT  16u
#define GTM_STATUS_FREE_CELLS_MASK   0x7FFF0000u

#define GTM_CTRL                     0x0014u
#define GTM_CTRL_ENABLE              0x00000001u

/* Interrupts */
#define GTM_IRQ_STATUS               0x0020u
#define GTM_IRQ_ENABLE               0x0024u
#define GTM_IRQ_CMD_DONE             0x00000001u
#define GTM_IRQ_CMD_ERROR            0x00000002u
#define GTM_IRQ_LEN_ERROR            0x00000004u
#define GTM_IRQ_HEADROOM_FAULT       0x00000008u
#define GTM_IRQ_ALL                  0x0000000Fu

/* Error counters, saturating, cleared by any write */
#define GTM_LEN_ERROR_COUNT          0x0040u
#define GTM_HEADROOM_FAULT_COUNT     0x0044u
#define GTM_DROP_COUNT               0x0048u

/* Command queue */
#define GTM_CMD_ARG0                 0x0080u
#define GTM_CMD_ARG0_QID_SHIFT       0u
#define GTM_CMD_ARG0_QID_MASK        0x0000FFFFu
#define GTM_CMD_ARG0_PORT_SHIFT      16u
#define GTM_CMD_ARG0_PORT_MASK       0x00FF0000u
#define GTM_CMD_ARG0_CLASS_SHIFT     24u
#define GTM_CMD_ARG0_CLASS_MASK      0xFF000000u

#define GTM_CMD_ARG1                 0x0084u
#define GTM_CMD_ARG1_QUANTUM_SHIFT   0u
#define GTM_CMD_ARG1_QUANTUM_MASK    0x0000FFFFu
#define GTM_CMD_ARG1_PROFILE_SHIFT   16u
#define GTM_CMD_ARG1_PROFILE_MASK    0x00FF0000u
#define GTM_CMD_ARG1_TARGET_SHIFT    24u
#define GTM_CMD_ARG1_TARGET_MASK     0x03000000u
#define GTM_SHAPE_QUEUE              0u
#define GTM_SHAPE_CIR                1u
#define GTM_SHAPE_EIR                2u
#define GTM_SHAPE_PORT               3u

#define GTM_CMD_ARG2                 0x0088u
#define GTM_CMD_ARG2_RATE_MASK       0x3FFFFFFFu

#define GTM_CMD_ARG3                 0x008Cu
#define GTM_CMD_ARG3_BURST_MASK      0x00FFFFFFu
#define GTM_CMD_ARG3_SHAPED          0x01000000u

#define GTM_CMD                      0x0090u
#define GTM_CMD_OPCODE_SHIFT         0u
#define GTM_CMD_OPCODE_MASK          0x0000000Fu
#define GTM_CMD_TAG_SHIFT            8u
#define GTM_CMD_TAG_MASK             0x0000FF00u

#define GTM_CMD_STATUS               0x0094u
#define GTM_CMD_STATUS_PENDING_SHIFT 0u
#define GTM_CMD_STATUS_PENDING_MASK  0x0000001Fu
#define GTM_CMD_STATUS_CPL_SHIFT     8u
#define GTM_CMD_STATUS_CPL_MASK      0x00001F00u
#define GTM_CMD_STATUS_FULL          0x00010000u

#define GTM_CMD_CPL                  0x0098u
#define GTM_CMD_CPL_STATUS_SHIFT     0u
#define GTM_CMD_CPL_STATUS_MASK      0x0000000Fu
#define GTM_CMD_CPL_OPCODE_SHIFT     8u
#define GTM_CMD_CPL_OPCODE_MASK      0x00000F00u
#define GTM_CMD_CPL_TAG_SHIFT        16u
#define GTM_CMD_CPL_TAG_MASK         0x00FF0000u
#define GTM_CMD_CPL_VALID            0x80000000u

#define GTM_CMD_DEPTH                16u
#define GTM_CPL_DEPTH                16u

/* Command codes */
#define GTM_OP_NOP                   0x0u
#define GTM_OP_CREATE                0x1u
#define GTM_OP_MODIFY                0x2u
#define GTM_OP_DELETE                0x3u
#define GTM_OP_FLUSH                 0x4u
#define GTM_OP_MOVE                  0x5u
#define GTM_OP_SET_SHAPER            0x6u

/* Completion status codes */
#define GTM_CPL_OK                   0x0u
#define GTM_CPL_BAD_OPCODE           0x1u
#define GTM_CPL_UNSUPPORTED          0x2u
#define GTM_CPL_BAD_QUEUE            0x3u
#define GTM_CPL_BAD_PORT             0x4u
#define GTM_CPL_BAD_CLASS            0x5u
#define GTM_CPL_BAD_QUANTUM          0x6u
#define GTM_CPL_BAD_PROFILE          0x7u
#define GTM_CPL_QUEUE_LIVE           0x8u
#define GTM_CPL_QUEUE_NOT_LIVE       0x9u
#define GTM_CPL_BAD_RATE             0xAu
#define GTM_CPL_BAD_BURST            0xBu
#define GTM_CPL_PORT_DISABLED        0xCu

/* Ports, p = 0..15 */
#define GTM_PORT_CFG(p)              (0x0100u + 4u * (uint32_t)(p))
#define GTM_PORT_CFG_ENABLE          0x00000001u
#define GTM_PORT_CFG_OVERHEAD_SHIFT  8u
#define GTM_PORT_CFG_OVERHEAD_MASK   0x0000FF00u
#define GTM_PORT_CFG_RESET           0x00001400u

/* Flow control per port, p = 0..15; speed in Mb/s at a 425 MHz clock */
#define GTM_PORT_PFC(p)              (0x0140u + 4u * (uint32_t)(p))
#define GTM_PORT_PFC_SPEED_SHIFT     0u
#define GTM_PORT_PFC_SPEED_MASK      0x0003FFFFu
#define GTM_PORT_PFC_SPEED_MAX       217599u
#define GTM_PORT_PFC_PAUSE_EN_SHIFT  24u
#define GTM_PORT_PFC_PAUSE_EN_MASK   0xFF000000u
#define GTM_PORT_PFC_RESET           0xFF0186A0u
#define GTM_PFC_QUANTUM_UNITS        217600u

/* Class nodes, p = 0..15, c = 0..7 */
#define GTM_NODE_CFG(p, c)           (0x0200u + 32u * (uint32_t)(p) + 4u * (uint32_t)(c))
#define GTM_NODE_CFG_QUANTUM_SHIFT   0u
#define GTM_NODE_CFG_QUANTUM_MASK    0x0000FFFFu
#define GTM_NODE_CFG_STRICT          0x00010000u
#define GTM_NODE_CFG_RESET           0x00002400u

/* Priorities, p = 0..7 */
#define GTM_PRIO_MAP(p)              (0x0400u + 32u * (uint32_t)(p))
#define GTM_PRIO_MAP_POOL_SHIFT      0u
#define GTM_PRIO_MAP_POOL_MASK       0x00000003u
#define GTM_PRIO_MAP_LOSSLESS        0x00000100u
#define GTM_PRIO_PG_LIMIT(p)         (0x0404u + 32u * (uint32_t)(p))
#define GTM_PRIO_XOFF(p)             (0x0408u + 32u * (uint32_t)(p))
#define GTM_PRIO_XON(p)              (0x040Cu + 32u * (uint32_t)(p))
#define GTM_PRIO_HEADROOM(p)         (0x0410u + 32u * (uint32_t)(p))
#define GTM_CELLS_MASK               0x00007FFFu

/* Pools, k = 0..3 */
#define GTM_POOL_SIZE(k)             (0x0500u + 4u * (uint32_t)(k))

/* Threshold profiles, r = 0..7, alpha = 2^(code - 6) */
#define GTM_PROFILE_ALPHA(r)         (0x0580u + 4u * (uint32_t)(r))
#define GTM_PROFILE_ALPHA_MASK       0x0000000Fu
#define GTM_ALPHA_CODE_MAX           9u

/* Unit register windows; each unit's registers are listed with the unit.
 * Where the unit is not built the window reads as zero and ignores writes. */
#define GTM_WIN_PORT_SPEED_BASE      0x0140u
#define GTM_WIN_PORT_SPEED_END       0x017Fu
#define GTM_WIN_WRED_BASE            0x0600u
#define GTM_WIN_WRED_END             0x06FFu
#define GTM_WIN_MCAST_QUEUE_BASE     0x0800u
#define GTM_WIN_MCAST_QUEUE_END      0x09FFu
#define GTM_WIN_GROUP_BASE           0x0A00u
#define GTM_WIN_GROUP_END            0x0A3Fu
#define GTM_WIN_STATS_BASE           0x0C00u
#define GTM_WIN_STATS_END            0x0C3Fu
#define GTM_WIN_SHAPER_BASE          0x1000u
#define GTM_WIN_SHAPER_END           0x1FFFu

/* Shaper window, node n = 8 * port + class, all read only */
#define GTM_SHAPER_CIR_RATE(n)       (0x1000u + 4u * (uint32_t)(n))
#define GTM_SHAPER_CIR_BURST(n)      (0x1200u + 4u * (uint32_t)(n))
#define GTM_SHAPER_CIR_LEVEL(n)      (0x1400u + 4u * (uint32_t)(n))
#define GTM_SHAPER_EIR_RATE(n)       (0x1600u + 4u * (uint32_t)(n))
#define GTM_SHAPER_EIR_BURST(n)      (0x1800u + 4u * (uint32_t)(n))
#define GTM_SHAPER_EIR_LEVEL(n)      (0x1A00u + 4u * (uint32_t)(n))
#define GTM_SHAPER_PORT_RATE(p)      (0x1C00u + 4u * (uint32_t)(p))
#define GTM_SHAPER_PORT_BURST(p)     (0x1C40u + 4u * (uint32_t)(p))
#define GTM_SHAPER_PORT_LEVEL(p)     (0x1C80u + 4u * (uint32_t)(p))
#define GTM_SHAPER_RATE_MASK         0x3FFFFFFFu
#define GTM_SHAPER_RATE_SHAPED       0x80000000u
#define GTM_SHAPER_BURST_MASK        0x00FFFFFFu
#define GTM_SHAPER_RATE_MIN          4096u
#define GTM_SHAPER_RATE_FRAC_BITS    24u

/* Multicast queue of port p (0..15) at priority c (0..7) */
#define GTM_MCAST_QUEUE(p, c)        (0x0800u + 32u * (uint32_t)(p) + 4u * (uint32_t)(c))
#define GTM_MCAST_QUEUE_QID_MASK     0x00000FFFu
/* Entry in use; a copy for an entry that is not is dropped */
#define GTM_MCAST_QUEUE_EN           0x00008000u

/* Group table: write the group to GROUP_INDEX, then read or write its ports */
#define GTM_GROUP_INDEX              0x0A00u
#define GTM_GROUP_INDEX_MASK         0x000003FFu
#define GTM_GROUP_MEMBERS            0x0A04u
#define GTM_GROUP_MEMBERS_MASK       0x0000FFFFu
#define GTM_NUM_GROUPS               1024u

/* WRED ramps, r = 0..7, probability per cell in units of 2^-20 */
#define GTM_WRED_MIN(r)              (0x0600u + 16u * (uint32_t)(r))
#define GTM_WRED_MAX(r)              (0x0604u + 16u * (uint32_t)(r))
#define GTM_WRED_SLOPE(r)            (0x0608u + 16u * (uint32_t)(r))
#define GTM_WRED_SLOPE_MASK          0x0000FFFFu
#define GTM_WRED_CTRL(r)             (0x060Cu + 16u * (uint32_t)(r))
#define GTM_WRED_CTRL_ENABLE         0x00000001u
#define GTM_WRED_CTRL_MARK_MAX       0x00000002u
#define GTM_WRED_LFSR                0x0680u
#define GTM_WRED_LFSR_RESET          0x00000001u
#define GTM_WRED_LFSR_TAPS           0x80200003u
#define GTM_WRED_LFSR_STEPS          32u
#define GTM_WRED_RANDOM_MASK         0x000FFFFFu
#define GTM_WRED_SLOPE_FRAC_BITS     20u

/* Per-queue counters */
#define GTM_STATS_SELECT             0x0C00u
#define GTM_STATS_SELECT_QID_SHIFT   0u
#define GTM_STATS_SELECT_QID_MASK    0x0000FFFFu
#define GTM_STATS_SELECT_CNT_SHIFT   16u
#define GTM_STATS_SELECT_CNT_MASK    0x00030000u
#define GTM_STATS_SELECT_CLEAR       0x01000000u
#define GTM_STATS_LOW                0x0C04u
#define GTM_STATS_HIGH               0x0C08u
#define GTM_STATS_TX_PACKETS         0u
#define GTM_STATS_TX_BYTES           1u
#define GTM_STATS_DROPS              2u
#define GTM_STATS_MARKS              3u

/* Shaper window, node n = 8 * port + class, all read only */
#define GTM_SHAPER_CIR_RATE(n)       (0x1000u + 4u * (uint32_t)(n))
#define GTM_SHAPER_CIR_BURST(n)      (0x1200u + 4u * (uint32_t)(n))
#define GTM_SHAPER_CIR_LEVEL(n)      (0x1400u + 4u * (uint32_t)(n))
#define GTM_SHAPER_EIR_RATE(n)       (0x1600u + 4u * (uint32_t)(n))
#define GTM_SHAPER_EIR_BURST(n)      (0x1800u + 4u * (uint32_t)(n))
#define GTM_SHAPER_EIR_LEVEL(n)      (0x1A00u + 4u * (uint32_t)(n))
#define GTM_SHAPER_PORT_RATE(p)      (0x1C00u + 4u * (uint32_t)(p))
#define GTM_SHAPER_PORT_BURST(p)     (0x1C40u + 4u * (uint32_t)(p))
#define GTM_SHAPER_PORT_LEVEL(p)     (0x1C80u + 4u * (uint32_t)(p))
#define GTM_SHAPER_RATE_MASK         0x3FFFFFFFu
#define GTM_SHAPER_RATE_SHAPED       0x80000000u
#define GTM_SHAPER_BURST_MASK        0x00FFFFFFu
#define GTM_SHAPER_RATE_MIN          4096u
#define GTM_SHAPER_RATE_FRAC_BITS    24u

#endif

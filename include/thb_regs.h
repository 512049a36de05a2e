/* ========================================================================== */
/* thb_regs.h : Thornbury-L2 APB register map                                 */
/* ========================================================================== */

#ifndef THB_REGS_H
#define THB_REGS_H

#include <stdint.h>

/* ========================================================================== */
/* Identification and control                                                 */
/* ========================================================================== */

#define THB_ID                      0x0000u
#define THB_VERSION                 0x0004u
#define THB_STATUS                  0x0008u
#define THB_WCB_IDLE                0x0100u
#define THB_MEM_RETRY               0x0104u
#define THB_MEM_TIMEOUT             0x0108u
#define THB_SCRUB_CTRL              0x010Cu

#define THB_ID_VALUE                0x54484232u
#define THB_VERSION_VALUE           0x00000100u

#define THB_STATUS_INIT_DONE        (1u << 0)
#define THB_STATUS_MAINT_BUSY       (1u << 1)
#define THB_STATUS_SLICE_QUAR_SHIFT 4
#define THB_STATUS_SLICE_QUAR_MASK  (0xFu << THB_STATUS_SLICE_QUAR_SHIFT)

#define THB_WCB_IDLE_MASK           0xFFFFu
#define THB_MEM_RETRY_MASK          0xFu
#define THB_MEM_TIMEOUT_MASK        0xFFFFu
#define THB_MEM_TIMEOUT_UNIT        64u

#define THB_SCRUB_ENABLE            (1u << 0)
#define THB_SCRUB_INTERVAL_SHIFT    8
#define THB_SCRUB_INTERVAL_MASK     (0xFFFFFFu << THB_SCRUB_INTERVAL_SHIFT)

/* ========================================================================== */
/* Maintenance                                                                */
/* ========================================================================== */

#define THB_MAINT_CMD               0x0200u
#define THB_MAINT_START_LO          0x0204u
#define THB_MAINT_START_HI          0x0208u
#define THB_MAINT_END_LO            0x020Cu
#define THB_MAINT_END_HI            0x0210u
#define THB_MAINT_STATUS            0x0214u

#define THB_MAINT_OP_MASK           0x7u
#define THB_MAINT_OP_FLUSH_RANGE    1u
#define THB_MAINT_OP_INVAL_RANGE    2u
#define THB_MAINT_OP_FLUSH_ALL      3u
#define THB_MAINT_OP_INVAL_ALL      4u
#define THB_MAINT_OP_FAST_CLEAR     5u
#define THB_MAINT_OP_DECOMPRESS     6u
#define THB_MAINT_SURFACE_SHIFT     8
#define THB_MAINT_SURFACE_MASK      (0xFu << THB_MAINT_SURFACE_SHIFT)
#define THB_MAINT_START             (1u << 31)

#define THB_MAINT_STATUS_BUSY       (1u << 0)
#define THB_MAINT_STATUS_DONE       (1u << 1)
#define THB_MAINT_STATUS_WRITE_ERR  (1u << 2)

/* ========================================================================== */
/* Errors and interrupts                                                      */
/* ========================================================================== */

#define THB_IRQ_STATUS              0x0300u
#define THB_IRQ_ENABLE              0x0304u
#define THB_FIRST_ERR_ADDR_LO       0x0308u
#define THB_FIRST_ERR_ADDR_HI       0x030Cu
#define THB_FIRST_ERR_INFO          0x0310u
#define THB_CE_COUNT                0x0314u
#define THB_UE_COUNT                0x0318u
#define THB_ERRQ_STATUS             0x0320u
#define THB_ERRQ_ADDR_LO            0x0324u
#define THB_ERRQ_ADDR_HI            0x0328u
#define THB_ERRQ_INFO               0x032Cu
#define THB_ERRQ_POP                0x0330u

#define THB_ERR_GROUPS              8u
#define THB_GROUP_CE_COUNT(group)   (0x0340u + (uint32_t)(group) * 8u)
#define THB_GROUP_UE_COUNT(group)   (0x0344u + (uint32_t)(group) * 8u)

#define THB_IRQ_CORRECTED           (1u << 0)
#define THB_IRQ_UNCORRECTED         (1u << 1)
#define THB_IRQ_ERRQ_OVERFLOW       (1u << 2)
#define THB_IRQ_MAINT_DONE          (1u << 3)
#define THB_IRQ_QUAR_OVERFLOW       (1u << 4)
#define THB_IRQ_FATAL               (1u << 5)

#define THB_ERR_INFO_VALID          (1u << 31)
#define THB_ERR_INFO_UNCORRECTED    (1u << 30)
#define THB_ERR_INFO_SOURCE_SHIFT   24
#define THB_ERR_INFO_SOURCE_MASK    (0xFu << THB_ERR_INFO_SOURCE_SHIFT)
#define THB_ERR_INFO_UNIT_SHIFT     16
#define THB_ERR_INFO_UNIT_MASK      (0xFu << THB_ERR_INFO_UNIT_SHIFT)
#define THB_ERR_INFO_SYNDROME_MASK  0xFFu

#define THB_ERRQ_COUNT_MASK         0x3Fu
#define THB_ERRQ_DROPPED_SHIFT      16
#define THB_ERRQ_DROPPED_MASK       (0xFFFFu << THB_ERRQ_DROPPED_SHIFT)

/* Error sources */
#define THB_ERR_SRC_L1_TAG          0u
#define THB_ERR_SRC_L1_DATA         1u
#define THB_ERR_SRC_L2_TAG          2u
#define THB_ERR_SRC_L2_DATA         3u
#define THB_ERR_SRC_META_TAG        4u
#define THB_ERR_SRC_META_DATA       5u
#define THB_ERR_SRC_WBB             6u
#define THB_ERR_SRC_AXI_READ        7u
#define THB_ERR_SRC_AXI_WRITE       8u
#define THB_ERR_SRC_TIMEOUT         9u
#define THB_ERR_SRC_DECOMP          10u
#define THB_ERR_SRC_QUARANTINE      11u
#define THB_ERR_SRC_POISON_READ     12u
#define THB_ERR_SRC_SCRUB           13u
#define THB_ERR_SRC_TRANSIT         14u
#define THB_ERR_SRC_FATAL           15u

/* Transit RAM identifiers, in the syndrome field of sources 14 and 15 */
#define THB_TRAM_L1_MSHR            0x01u
#define THB_TRAM_L1_WCB_DATA        0x02u
#define THB_TRAM_L1_WCB_CTRL        0x03u
#define THB_TRAM_L1_FILL            0x04u
#define THB_TRAM_SCOPE              0x05u
#define THB_TRAM_XBAR_REQ           0x10u
#define THB_TRAM_XBAR_WDATA         0x11u
#define THB_TRAM_XBAR_RSP           0x12u
#define THB_TRAM_XBAR_ACK           0x13u
#define THB_TRAM_L2_WAIT_DATA       0x20u
#define THB_TRAM_L2_WAIT_CTRL       0x21u
#define THB_TRAM_L2_RSP_HOLD        0x22u
#define THB_TRAM_L2_RSP_QUEUE       0x23u
#define THB_TRAM_L2_FILL_PAYLOAD    0x24u
#define THB_TRAM_L2_EVICT_QUEUE     0x25u
#define THB_TRAM_L2_OTHER           0x26u

/* Unit field of a crossbar record */
#define THB_ERR_UNIT_XBAR           4u

/* Source groups of the counters */
#define THB_ERR_GROUP_L1            0u
#define THB_ERR_GROUP_L2_TAG        1u
#define THB_ERR_GROUP_L2_DATA       2u
#define THB_ERR_GROUP_META          3u
#define THB_ERR_GROUP_WBB           4u
#define THB_ERR_GROUP_MEMORY        5u
#define THB_ERR_GROUP_SCRUB         6u
#define THB_ERR_GROUP_TRANSIT       7u

/* ========================================================================== */
/* Quarantine, per slice                                                      */
/* ========================================================================== */

#define THB_QUAR_BASE(slice)        (0x0400u + (uint32_t)(slice) * 0x100u)
#define THB_QUAR_VALID(slice)       (THB_QUAR_BASE(slice) + 0x00u)
#define THB_QUAR_CLEAR(slice)       (THB_QUAR_BASE(slice) + 0x04u)
#define THB_QUAR_ENTRY_LO(slice, i) (THB_QUAR_BASE(slice) + 0x80u + (uint32_t)(i) * 8u)
#define THB_QUAR_ENTRY_HI(slice, i) (THB_QUAR_BASE(slice) + 0x84u + (uint32_t)(i) * 8u)

#define THB_QUAR_ENTRIES            16u
#define THB_QUAR_SLICE_WHOLE        (1u << 31)
#define THB_QUAR_ENTRY_BLOCK        (1u << 1)
#define THB_QUAR_ENTRY_SET          (1u << 0)
#define THB_QUAR_ENTRY_ADDR_MASK    0xFFFFFF80u

/* ========================================================================== */
/* Surface table                                                              */
/* ========================================================================== */

#define THB_SURFACES                16u
#define THB_SURF_BASE(n)            (0x1000u + (uint32_t)(n) * 0x20u)
#define THB_SURF_CTRL(n)            (THB_SURF_BASE(n) + 0x00u)
#define THB_SURF_BASE_LO(n)         (THB_SURF_BASE(n) + 0x04u)
#define THB_SURF_BASE_HI(n)         (THB_SURF_BASE(n) + 0x08u)
#define THB_SURF_SIZE(n)            (THB_SURF_BASE(n) + 0x0Cu)
#define THB_SURF_CLEAR(n)           (THB_SURF_BASE(n) + 0x10u)
#define THB_SURF_META_LO(n)         (THB_SURF_BASE(n) + 0x14u)
#define THB_SURF_META_HI(n)         (THB_SURF_BASE(n) + 0x18u)

#define THB_SURF_CTRL_ENABLE        (1u << 0)
#define THB_SURF_CTRL_COMPRESS      (1u << 1)
#define THB_SURF_CTRL_FMT_SHIFT     4
#define THB_SURF_CTRL_FMT_MASK      (0x3u << THB_SURF_CTRL_FMT_SHIFT)
#define THB_SURF_FMT_D16            0u
#define THB_SURF_FMT_D24            1u
#define THB_SURF_FMT_D32F           2u

#define THB_SURF_SIZE_PITCH_MASK    0xFFFu
#define THB_SURF_SIZE_HEIGHT_SHIFT  16
#define THB_SURF_SIZE_HEIGHT_MASK   (0xFFFu << THB_SURF_SIZE_HEIGHT_SHIFT)

#define THB_SURF_BASE_ALIGN         0x10000u
#define THB_SURF_META_ALIGN         0x100u

/* ========================================================================== */
/* Depth block codes in the metadata                                          */
/* ========================================================================== */

#define THB_ZCODE_RAW               0x0u
#define THB_ZCODE_CLEAR             0x1u
#define THB_ZCODE_P1_8X8            0x2u
#define THB_ZCODE_P2_8X8            0x3u
#define THB_ZCODE_P1_4X4            0x4u
#define THB_ZCODE_PX_4X4            0x5u
#define THB_ZCODE_OFS12             0x6u
#define THB_ZCODE_OFS16             0x7u
#define THB_ZCODE_POISON            0xFu

#endif

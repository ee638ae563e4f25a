// ============================================================================
// ncv_ras_regs.h
// Register map of the RAS block
// ============================================================================

#ifndef NCV_RAS_REGS_H
#define NCV_RAS_REGS_H

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
#define NCV_RAS_ID_OFFSET           0x000u
#define NCV_RAS_IRQ_ENABLE_OFFSET   0x004u
#define NCV_RAS_IRQ_STATUS_OFFSET   0x008u
#define NCV_RAS_WDOG_LIMIT_OFFSET   0x00cu
#define NCV_RAS_QUARANTINED_OFFSET  0x010u
#define NCV_RAS_LOG_STATUS_OFFSET   0x020u
#define NCV_RAS_LOG_LOC_OFFSET      0x024u
#define NCV_RAS_LOG_ADDR_LO_OFFSET  0x028u
#define NCV_RAS_LOG_ADDR_HI_OFFSET  0x02cu
#define NCV_RAS_COUNT_OFFSET(cls)   (0x040u + 4u * (unsigned)(cls))

// ----------------------------------------------------------------------------
// Error classes
// ----------------------------------------------------------------------------
// Bit positions in IRQ_ENABLE and IRQ_STATUS, COUNT indices and the
// LOG_STATUS class field
#define NCV_RAS_CLASS_VRF_CE        0u
#define NCV_RAS_CLASS_VRF_UE        1u
#define NCV_RAS_CLASS_LDB_CE        2u
#define NCV_RAS_CLASS_LDB_UE        3u
#define NCV_RAS_CLASS_STB_CE        4u
#define NCV_RAS_CLASS_STB_UE        5u
#define NCV_RAS_CLASS_RD_TIMEOUT    6u
#define NCV_RAS_CLASS_WR_TIMEOUT    7u
#define NCV_RAS_CLASS_WR_ERR        8u
#define NCV_RAS_CLASS_LATE_RSP      9u
#define NCV_RAS_CLASS_UNEXP_RSP     10u
#define NCV_RAS_NUM_CLASSES         11u
#define NCV_RAS_CLASS_MASK          0x000007ffu

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------
#define NCV_RAS_ID_VALUE            0x4e430100u
#define NCV_RAS_ID_PART_SHIFT       16u
#define NCV_RAS_ID_PART_MASK        0xffff0000u
#define NCV_RAS_ID_MAJOR_SHIFT      8u
#define NCV_RAS_ID_MAJOR_MASK       0x0000ff00u
#define NCV_RAS_ID_MINOR_SHIFT      0u
#define NCV_RAS_ID_MINOR_MASK       0x000000ffu

#define NCV_RAS_WDOG_LIMIT_MASK     0x0000ffffu
#define NCV_RAS_WDOG_LIMIT_RESET    0x00000100u

#define NCV_RAS_QUARANTINED_MASK    0x0000007fu

#define NCV_RAS_LOG_VALID           0x00000001u
#define NCV_RAS_LOG_OVERFLOW        0x00000002u
#define NCV_RAS_LOG_CLASS_SHIFT     8u
#define NCV_RAS_LOG_CLASS_MASK      0x00000f00u

#define NCV_RAS_LOG_LOC_MASK        0x0000ffffu
#define NCV_RAS_LOG_ADDR_HI_MASK    0x00ffffffu

#define NCV_RAS_COUNT_MASK          0x0000ffffu

// Register file location in LOG_LOC: {preg, beat, lane}
#define NCV_RAS_LOC_VRF_LANE_SHIFT  0u
#define NCV_RAS_LOC_VRF_LANE_MASK   0x00000003u
#define NCV_RAS_LOC_VRF_BEAT_SHIFT  2u
#define NCV_RAS_LOC_VRF_BEAT_MASK   0x00000004u
#define NCV_RAS_LOC_VRF_PREG_SHIFT  3u
#define NCV_RAS_LOC_VRF_PREG_MASK   0x000001f8u

// Load and store buffer location in LOG_LOC: {row, lane}
#define NCV_RAS_LOC_BUF_LANE_SHIFT  0u
#define NCV_RAS_LOC_BUF_LANE_MASK   0x00000003u
#define NCV_RAS_LOC_BUF_ROW_SHIFT   2u
#define NCV_RAS_LOC_BUF_ROW_MASK    0x000000fcu

// Bus event location in LOG_LOC: AXI ID
#define NCV_RAS_LOC_AXI_ID_MASK     0x0000003fu

#endif  // NCV_RAS_REGS_H

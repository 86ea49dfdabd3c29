/* =============================================================================
 * dzg_polar_regs.h : polar decoder register offsets and fields
 * ============================================================================= */

#ifndef DZG_POLAR_REGS_H
#define DZG_POLAR_REGS_H

/* =============================================================================
 * Offsets
 * ============================================================================= */

#define DZG_POLAR_ID_OFFSET                 0x000u
#define DZG_POLAR_VERSION_OFFSET            0x004u
#define DZG_POLAR_CONFIG_OFFSET             0x008u
#define DZG_POLAR_CTRL_OFFSET               0x00Cu
#define DZG_POLAR_STATUS_OFFSET             0x010u
#define DZG_POLAR_ERR_STATUS_OFFSET         0x014u
#define DZG_POLAR_JOBS_IN_OFFSET            0x018u
#define DZG_POLAR_JOBS_OUT_OFFSET           0x01Cu
#define DZG_POLAR_JOBS_ERR_OFFSET           0x020u
#define DZG_POLAR_JOBS_ABORTED_OFFSET       0x024u
#define DZG_POLAR_CRC_FAILS_OFFSET          0x028u

/* =============================================================================
 * Reset values
 * ============================================================================= */

#define DZG_POLAR_ID_RESET                  0x445A504Cu
#define DZG_POLAR_VERSION_RESET             0x00000001u
#define DZG_POLAR_CTRL_RESET                0x00000000u
#define DZG_POLAR_STATUS_RESET              0x00000000u
#define DZG_POLAR_ERR_STATUS_RESET          0x00000000u
#define DZG_POLAR_COUNTER_RESET             0x00000000u

/* =============================================================================
 * Fields
 * ============================================================================= */

/* CONFIG */
#define DZG_POLAR_CONFIG_L_MAX_MASK         0x0000000Fu
#define DZG_POLAR_CONFIG_L_MAX_SHIFT        0u
#define DZG_POLAR_CONFIG_P_MASK             0x00000FF0u
#define DZG_POLAR_CONFIG_P_SHIFT            4u
#define DZG_POLAR_CONFIG_NMAX_LOG_MASK      0x0000F000u
#define DZG_POLAR_CONFIG_NMAX_LOG_SHIFT     12u

/* CTRL */
#define DZG_POLAR_CTRL_SOFT_RESET           (1u << 0)
#define DZG_POLAR_CTRL_CLEAR_COUNTERS       (1u << 1)

/* STATUS */
#define DZG_POLAR_STATUS_BUSY               (1u << 0)
#define DZG_POLAR_STATUS_SOFT_RESET         (1u << 1)
#define DZG_POLAR_STATUS_IN_PACKET          (1u << 2)
#define DZG_POLAR_STATUS_OUT_PACKET         (1u << 3)

/* ERR_STATUS, one bit per error code */
#define DZG_POLAR_ERR_STATUS_BIT(code)      (1u << (code))
#define DZG_POLAR_ERR_STATUS_MASK           0x000000FEu

/* =============================================================================
 * Error codes
 * ============================================================================= */

#define DZG_POLAR_ERR_NONE                  0u
#define DZG_POLAR_ERR_A                     1u
#define DZG_POLAR_ERR_E                     2u
#define DZG_POLAR_ERR_LIST                  3u
#define DZG_POLAR_ERR_RESERVED              4u
#define DZG_POLAR_ERR_SHORT                 5u
#define DZG_POLAR_ERR_LONG                  6u
#define DZG_POLAR_ERR_ABORTED               7u

/* =============================================================================
 * Header beat, low 64 bits (bits 127:56 are reserved and must be zero)
 * ============================================================================= */

#define DZG_POLAR_HDR_TAG_MASK              0x000000000000FFFFull
#define DZG_POLAR_HDR_TAG_SHIFT             0u
#define DZG_POLAR_HDR_A_MASK                0x00000000FFFF0000ull
#define DZG_POLAR_HDR_A_SHIFT               16u
#define DZG_POLAR_HDR_E_MASK                0x0000FFFF00000000ull
#define DZG_POLAR_HDR_E_SHIFT               32u
#define DZG_POLAR_HDR_LIST_MASK             0x00FF000000000000ull
#define DZG_POLAR_HDR_LIST_SHIFT            48u

/* =============================================================================
 * Status beat
 * ============================================================================= */

#define DZG_POLAR_STS_TAG_MASK              0x000000000000FFFFull
#define DZG_POLAR_STS_TAG_SHIFT             0u
#define DZG_POLAR_STS_CRC_PASS              (1ull << 16)
#define DZG_POLAR_STS_ABORTED               (1ull << 17)
#define DZG_POLAR_STS_ERR_MASK              0x00000000003C0000ull
#define DZG_POLAR_STS_ERR_SHIFT             18u
#define DZG_POLAR_STS_RANK_MASK             0x0000000007000000ull
#define DZG_POLAR_STS_RANK_SHIFT            24u
#define DZG_POLAR_STS_LIST_MASK             0x00000000F0000000ull
#define DZG_POLAR_STS_LIST_SHIFT            28u
#define DZG_POLAR_STS_METRIC_MASK           0x00FFFFFF00000000ull
#define DZG_POLAR_STS_METRIC_SHIFT          32u

#endif /* DZG_POLAR_REGS_H */

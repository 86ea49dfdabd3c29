/* =============================================================================
 * dzg_tdec_regs.h : Dziggetai-TDEC register offsets and fields
 * ============================================================================= */

#ifndef DZG_TDEC_REGS_H
#define DZG_TDEC_REGS_H

/* =============================================================================
 * Offsets
 * ============================================================================= */

#define DZG_TDEC_ID_OFFSET            0x000u
#define DZG_TDEC_VERSION_OFFSET       0x004u
#define DZG_TDEC_CONFIG_OFFSET        0x008u
#define DZG_TDEC_CTRL_OFFSET          0x00Cu
#define DZG_TDEC_STATUS_OFFSET        0x010u
#define DZG_TDEC_CRC_POLY_A_OFFSET    0x014u
#define DZG_TDEC_CRC_POLY_B_OFFSET    0x018u
#define DZG_TDEC_ERR_STATUS_OFFSET    0x01Cu
#define DZG_TDEC_JOBS_IN_OFFSET       0x020u
#define DZG_TDEC_JOBS_OUT_OFFSET      0x024u
#define DZG_TDEC_JOBS_ERR_OFFSET      0x028u
#define DZG_TDEC_JOBS_ABORTED_OFFSET  0x02Cu
#define DZG_TDEC_CRC_FAILS_OFFSET     0x030u

/* =============================================================================
 * Reset values
 * ============================================================================= */

#define DZG_TDEC_ID_RESET             0x445A4754u
#define DZG_TDEC_VERSION_RESET        0x00010000u
#define DZG_TDEC_CTRL_RESET           0x00000000u
#define DZG_TDEC_STATUS_RESET         0x00000000u
#define DZG_TDEC_CRC_POLY_A_RESET     0x00864CFBu
#define DZG_TDEC_CRC_POLY_B_RESET     0x00800063u
#define DZG_TDEC_ERR_STATUS_RESET     0x00000000u
#define DZG_TDEC_COUNTER_RESET        0x00000000u

/* =============================================================================
 * Fields
 * ============================================================================= */

/* CONFIG */
#define DZG_TDEC_CONFIG_WORKERS_MASK       0x0000003Fu
#define DZG_TDEC_CONFIG_WORKERS_SHIFT      0u

/* CTRL */
#define DZG_TDEC_CTRL_SOFT_RESET           (1u << 0)
#define DZG_TDEC_CTRL_CLEAR_COUNTERS       (1u << 1)

/* STATUS */
#define DZG_TDEC_STATUS_BUSY               (1u << 0)
#define DZG_TDEC_STATUS_SOFT_RESET         (1u << 1)
#define DZG_TDEC_STATUS_IN_PACKET          (1u << 2)
#define DZG_TDEC_STATUS_OUT_PACKET         (1u << 3)

/* CRC_POLY_A, CRC_POLY_B */
#define DZG_TDEC_CRC_POLY_MASK             0x00FFFFFFu

/* ERR_STATUS, one bit per error code */
#define DZG_TDEC_ERR_STATUS_BIT(code)      (1u << (code))
#define DZG_TDEC_ERR_STATUS_MASK           0x00000FFEu

/* =============================================================================
 * Error codes
 * ============================================================================= */

#define DZG_TDEC_ERR_NONE                  0u
#define DZG_TDEC_ERR_K                     1u
#define DZG_TDEC_ERR_FILLER                2u
#define DZG_TDEC_ERR_F1                    3u
#define DZG_TDEC_ERR_F2                    4u
#define DZG_TDEC_ERR_ITER                  5u
#define DZG_TDEC_ERR_CRC_SEL               6u
#define DZG_TDEC_ERR_STOP                  7u
#define DZG_TDEC_ERR_RESERVED              8u
#define DZG_TDEC_ERR_SHORT                 9u
#define DZG_TDEC_ERR_LONG                  10u
#define DZG_TDEC_ERR_ABORTED               11u

/* =============================================================================
 * Status beat
 * ============================================================================= */

#define DZG_TDEC_STS_TAG_MASK              0x000000000000FFFFull
#define DZG_TDEC_STS_TAG_SHIFT             0u
#define DZG_TDEC_STS_HALVES_MASK           0x00000000001F0000ull
#define DZG_TDEC_STS_HALVES_SHIFT          16u
#define DZG_TDEC_STS_CRC_CHECKED           (1ull << 21)
#define DZG_TDEC_STS_CRC_PASS              (1ull << 22)
#define DZG_TDEC_STS_ABORTED               (1ull << 23)
#define DZG_TDEC_STS_ERR_MASK              0x000000000F000000ull
#define DZG_TDEC_STS_ERR_SHIFT             24u
#define DZG_TDEC_STS_K_MASK                0x0000FFFF00000000ull
#define DZG_TDEC_STS_K_SHIFT               32u

#endif /* DZG_TDEC_REGS_H */

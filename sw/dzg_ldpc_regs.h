/* =============================================================================
 * dzg_ldpc_regs.h : LDPC decoder register offsets and fields
 * ============================================================================= */

#ifndef DZG_LDPC_REGS_H
#define DZG_LDPC_REGS_H

/* =============================================================================
 * Offsets
 * ============================================================================= */

#define DZG_LDPC_ID_OFFSET             0x000u
#define DZG_LDPC_VERSION_OFFSET        0x004u
#define DZG_LDPC_CONFIG_OFFSET         0x008u
#define DZG_LDPC_CTRL_OFFSET           0x00Cu
#define DZG_LDPC_STATUS_OFFSET         0x010u
#define DZG_LDPC_ERR_STATUS_OFFSET     0x014u
#define DZG_LDPC_JOBS_IN_OFFSET        0x018u
#define DZG_LDPC_JOBS_OUT_OFFSET       0x01Cu
#define DZG_LDPC_JOBS_ERR_OFFSET       0x020u
#define DZG_LDPC_JOBS_ABORTED_OFFSET   0x024u
#define DZG_LDPC_ITERATIONS_OFFSET     0x028u
#define DZG_LDPC_NOT_CONVERGED_OFFSET  0x02Cu
#define DZG_LDPC_CRC_FAILS_OFFSET      0x030u

/* =============================================================================
 * Reset values
 * ============================================================================= */

#define DZG_LDPC_ID_RESET              0x445A4C44u
#define DZG_LDPC_VERSION_RESET         0x00000001u
#define DZG_LDPC_CTRL_RESET            0x00000000u
#define DZG_LDPC_STATUS_RESET          0x00000000u
#define DZG_LDPC_ERR_STATUS_RESET      0x00000000u
#define DZG_LDPC_COUNTER_RESET         0x00000000u

/* =============================================================================
 * Fields
 * ============================================================================= */

/* CONFIG */
#define DZG_LDPC_CONFIG_Z_MAX_MASK          0x000001FFu
#define DZG_LDPC_CONFIG_Z_MAX_SHIFT         0u

/* CTRL */
#define DZG_LDPC_CTRL_SOFT_RESET            (1u << 0)
#define DZG_LDPC_CTRL_CLEAR_COUNTERS        (1u << 1)

/* STATUS */
#define DZG_LDPC_STATUS_BUSY                (1u << 0)
#define DZG_LDPC_STATUS_SOFT_RESET          (1u << 1)
#define DZG_LDPC_STATUS_IN_PACKET           (1u << 2)
#define DZG_LDPC_STATUS_OUT_PACKET          (1u << 3)

/* ERR_STATUS, one bit per error code */
#define DZG_LDPC_ERR_STATUS_BIT(code)       (1u << (code))
#define DZG_LDPC_ERR_STATUS_MASK            0x00000FFEu

/* =============================================================================
 * Error codes
 * ============================================================================= */

#define DZG_LDPC_ERR_NONE                   0u
#define DZG_LDPC_ERR_Z                      1u
#define DZG_LDPC_ERR_M                      2u
#define DZG_LDPC_ERR_FILLER                 3u
#define DZG_LDPC_ERR_ITER                   4u
#define DZG_LDPC_ERR_ALPHA                  5u
#define DZG_LDPC_ERR_BETA                   6u
#define DZG_LDPC_ERR_CRC                    7u
#define DZG_LDPC_ERR_RESERVED               8u
#define DZG_LDPC_ERR_SHORT                  9u
#define DZG_LDPC_ERR_LONG                   10u
#define DZG_LDPC_ERR_ABORTED                11u

/* =============================================================================
 * Header beat, low 64 bits
 * ============================================================================= */

#define DZG_LDPC_HDR_TAG_MASK               0x000000000000FFFFull
#define DZG_LDPC_HDR_TAG_SHIFT              0u
#define DZG_LDPC_HDR_Z_MASK                 0x00000000FFFF0000ull
#define DZG_LDPC_HDR_Z_SHIFT                16u
#define DZG_LDPC_HDR_F_MASK                 0x0000FFFF00000000ull
#define DZG_LDPC_HDR_F_SHIFT                32u
#define DZG_LDPC_HDR_M_MASK                 0x00FF000000000000ull
#define DZG_LDPC_HDR_M_SHIFT                48u
#define DZG_LDPC_HDR_MAX_ITER_MASK          0xFF00000000000000ull
#define DZG_LDPC_HDR_MAX_ITER_SHIFT         56u

/* Header beat, high 64 bits (bits 127:64 of the beat) */
#define DZG_LDPC_HDR_ALPHA_MASK             0x00000000000000FFull
#define DZG_LDPC_HDR_ALPHA_SHIFT            0u
#define DZG_LDPC_HDR_BETA_MASK              0x000000000000FF00ull
#define DZG_LDPC_HDR_BETA_SHIFT             8u
#define DZG_LDPC_HDR_BG2                    (1ull << 16)
#define DZG_LDPC_HDR_STOP                   (1ull << 17)
#define DZG_LDPC_HDR_CRC_SEL_MASK           0x00000000000C0000ull
#define DZG_LDPC_HDR_CRC_SEL_SHIFT          18u

/* crc_sel values */
#define DZG_LDPC_CRC_NONE                   0u
#define DZG_LDPC_CRC_24A                    1u
#define DZG_LDPC_CRC_24B                    2u
#define DZG_LDPC_CRC_16                     3u

/* =============================================================================
 * Status beat
 * ============================================================================= */

#define DZG_LDPC_STS_TAG_MASK               0x000000000000FFFFull
#define DZG_LDPC_STS_TAG_SHIFT              0u
#define DZG_LDPC_STS_ITERATIONS_MASK        0x00000000001F0000ull
#define DZG_LDPC_STS_ITERATIONS_SHIFT       16u
#define DZG_LDPC_STS_CRC_CHECKED            (1ull << 21)
#define DZG_LDPC_STS_CRC_PASS               (1ull << 22)
#define DZG_LDPC_STS_ABORTED                (1ull << 23)
#define DZG_LDPC_STS_ERR_MASK               0x000000000F000000ull
#define DZG_LDPC_STS_ERR_SHIFT              24u
#define DZG_LDPC_STS_CONVERGED              (1ull << 28)
#define DZG_LDPC_STS_Z_MASK                 0x0000FFFF00000000ull
#define DZG_LDPC_STS_Z_SHIFT                32u
#define DZG_LDPC_STS_F_MASK                 0xFFFF000000000000ull
#define DZG_LDPC_STS_F_SHIFT                48u

#endif /* DZG_LDPC_REGS_H */

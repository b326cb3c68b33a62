/* Isotherm LLC registers */

#ifndef ISL_LLC_REGS_H
#define ISL_LLC_REGS_H

#include <stdint.h>

/* Register offsets */
#define ISL_LLC_ID                  0x000u
#define ISL_LLC_COMMIT              0x004u
#define ISL_LLC_SLICE_GEN           0x008u
#define ISL_LLC_WIN_STATE           0x00Cu
#define ISL_LLC_SHADOW_MASK(p)      (0x020u + 4u * (uint32_t)(p))
#define ISL_LLC_SHADOW_PINNED       0x040u
#define ISL_LLC_SHADOW_WIN_BASE(w)  (0x050u + 8u * (uint32_t)(w))
#define ISL_LLC_SHADOW_WIN_LIMIT(w) (0x054u + 8u * (uint32_t)(w))
#define ISL_LLC_SHADOW_WIN_EN       0x060u
#define ISL_LLC_MASK(p)             (0x080u + 4u * (uint32_t)(p))
#define ISL_LLC_PINNED              0x0A0u
#define ISL_LLC_WIN_BASE(w)         (0x0B0u + 8u * (uint32_t)(w))
#define ISL_LLC_WIN_LIMIT(w)        (0x0B4u + 8u * (uint32_t)(w))
#define ISL_LLC_WIN_EN              0x0C0u
#define ISL_LLC_MNT_CTRL            0x100u
#define ISL_LLC_MNT_SET             0x104u
#define ISL_LLC_MNT_BASE            0x108u
#define ISL_LLC_MNT_LIMIT           0x10Cu
#define ISL_LLC_MNT_STATUS          0x110u
#define ISL_LLC_ERR_STATUS          0x200u
#define ISL_LLC_ERR_ENABLE          0x204u
#define ISL_LLC_ERR_CORR_COUNT      0x210u
#define ISL_LLC_ERR_CORR_ADDR       0x214u
#define ISL_LLC_ERR_UNCORR_ADDR     0x218u
#define ISL_LLC_ERR_UNCORR_INFO     0x21Cu
#define ISL_LLC_ERR_MEM_ADDR        0x220u
#define ISL_LLC_ERR_MEM_INFO        0x224u
#define ISL_LLC_ERR_PARITY_ADDR     0x228u
#define ISL_LLC_ERR_PARITY_INFO     0x22Cu
#define ISL_LLC_ERR_PROTO_INFO      0x230u
#define ISL_LLC_ERR_SCRUB_COUNT     0x234u
#define ISL_LLC_ERR_SCRUB_ADDR      0x238u
#define ISL_LLC_OCC(p)              (0x300u + 4u * (uint32_t)(p))
#define ISL_LLC_L2S_OFFERED         0x340u
#define ISL_LLC_L2S_ACCEPTED        0x344u
#define ISL_LLC_L2S_SKIPPED         0x348u
#define ISL_LLC_SHADOW_BW(p)        (0x400u + 4u * (uint32_t)(p))
#define ISL_LLC_BW(p)               (0x420u + 4u * (uint32_t)(p))
#define ISL_LLC_BW_BEATS(p)         (0x440u + 4u * (uint32_t)(p))
#define ISL_LLC_BW_BEATS_NONE       0x460u
#define ISL_LLC_BW_HELD             0x464u
#define ISL_LLC_SHADOW_PF_BASE(r)   (0x480u + 8u * (uint32_t)(r))
#define ISL_LLC_SHADOW_PF_LIMIT(r)  (0x484u + 8u * (uint32_t)(r))
#define ISL_LLC_SHADOW_PF_CTRL      0x490u
#define ISL_LLC_PF_BASE(r)          (0x4A0u + 8u * (uint32_t)(r))
#define ISL_LLC_PF_LIMIT(r)         (0x4A4u + 8u * (uint32_t)(r))
#define ISL_LLC_PF_CTRL             0x4B0u
#define ISL_LLC_PF_ISSUED           0x4C0u
#define ISL_LLC_PF_DROPPED          0x4C4u
#define ISL_LLC_PF_READS            0x4C8u
#define ISL_LLC_PF_LATE             0x4CCu

/* Counts */
#define ISL_LLC_PARTITIONS 8u
#define ISL_LLC_WINDOWS    2u
#define ISL_LLC_PF_REGIONS 2u

/* Identification */
#define ISL_LLC_ID_VALUE 0x49534C04u

/* COMMIT */
#define ISL_LLC_COMMIT_GO          (1u << 0)
#define ISL_LLC_COMMIT_GEN_SHIFT   0u
#define ISL_LLC_COMMIT_GEN_MASK    0x000000FFu
#define ISL_LLC_COMMIT_PENDING     (1u << 8)

/* SLICE_GEN: generation in use by slice s */
#define ISL_LLC_SLICE_GEN_SHIFT(s) (8u * (uint32_t)(s))
#define ISL_LLC_SLICE_GEN_MASK     0xFFu

/* WIN_STATE: state of window w in slice s */
#define ISL_LLC_WIN_STATE_SHIFT(s, w) (4u * (uint32_t)(s) + 2u * (uint32_t)(w))
#define ISL_LLC_WIN_STATE_MASK        0x3u
#define ISL_LLC_WIN_CLOSED            0u
#define ISL_LLC_WIN_OPENING           1u
#define ISL_LLC_WIN_OPEN              2u
#define ISL_LLC_WIN_CLOSING           3u

/* Masks, pinned ways and window pages */
#define ISL_LLC_WAY_MASK      0x0000FFFFu
#define ISL_LLC_MASK_RESET    0x0000FFFFu
#define ISL_LLC_PAGE_MASK     0x0FFFFFFFu
#define ISL_LLC_PAGE_SHIFT    12u
#define ISL_LLC_WIN_EN_BIT(w) (1u << (uint32_t)(w))

/* MNT_CTRL */
#define ISL_LLC_MNT_START          (1u << 0)
#define ISL_LLC_MNT_OP_SHIFT       1u
#define ISL_LLC_MNT_OP_MASK        (0x7u << 1)
#define ISL_LLC_MNT_OP_CLEAN       1u
#define ISL_LLC_MNT_OP_RECALL      2u
#define ISL_LLC_MNT_OP_INVALIDATE  3u
#define ISL_LLC_MNT_RANGE          (1u << 4)
#define ISL_LLC_MNT_SLICE_SHIFT    8u
#define ISL_LLC_MNT_SLICE_MASK     (0x3u << 8)

/* MNT_SET */
#define ISL_LLC_MNT_SET_SHIFT      0u
#define ISL_LLC_MNT_SET_MASK       0x000007FFu
#define ISL_LLC_MNT_WAY_SHIFT      16u
#define ISL_LLC_MNT_WAY_MASK       (0xFu << 16)

/* MNT_STATUS: DONE and ERROR are cleared by writing 1 */
#define ISL_LLC_MNT_BUSY           (1u << 0)
#define ISL_LLC_MNT_DONE           (1u << 1)
#define ISL_LLC_MNT_ERROR          (1u << 2)

/* ERR_STATUS and ERR_ENABLE bits */
#define ISL_LLC_ERR_CORR           (1u << 0)
#define ISL_LLC_ERR_UNCORR         (1u << 1)
#define ISL_LLC_ERR_MEM_READ       (1u << 2)
#define ISL_LLC_ERR_MEM_WRITE      (1u << 3)
#define ISL_LLC_ERR_PARITY         (1u << 4)
#define ISL_LLC_ERR_PROTO          (1u << 5)
#define ISL_LLC_ERR_ALL            0x3Fu

/* ERR_ENABLE: interrupt on MNT_STATUS.DONE, clear after reset */
#define ISL_LLC_ERR_EN_MNT_DONE    (1u << 8)

/* Log INFO registers, ERR_CORR_COUNT and ERR_SCRUB_COUNT (which has no KIND) */
#define ISL_LLC_LOG_INFO_MASK      0x0000FFFFu
#define ISL_LLC_LOG_COUNT_MASK     0x0000FFFFu
#define ISL_LLC_LOG_LINE_HI_SHIFT  16u
#define ISL_LLC_LOG_LINE_HI_MASK   (0xFu << 16)
#define ISL_LLC_LOG_SLICE_SHIFT    20u
#define ISL_LLC_LOG_SLICE_MASK     (0x3u << 20)
#define ISL_LLC_LOG_KIND_SHIFT     24u
#define ISL_LLC_LOG_KIND_MASK      (0x7u << 24)
#define ISL_LLC_LOG_OVERFLOW       (1u << 30)
#define ISL_LLC_LOG_VALID          (1u << 31)

/* Log KIND values */
#define ISL_LLC_KIND_CORR          0u
#define ISL_LLC_KIND_UNCORR        1u
#define ISL_LLC_KIND_MEM_READ      2u
#define ISL_LLC_KIND_MEM_WRITE     3u
#define ISL_LLC_KIND_PARITY        4u
#define ISL_LLC_KIND_PROTO         5u
#define ISL_LLC_KIND_NO_CREDIT     6u
#define ISL_LLC_KIND_NO_SLICE      7u

/* ERR_PROTO_INFO INFO field for KIND_NO_CREDIT */
#define ISL_LLC_PROTO_CORE_SHIFT   12u
#define ISL_LLC_PROTO_CORE_MASK    (0xFu << 12)
#define ISL_LLC_PROTO_OP_SHIFT     8u
#define ISL_LLC_PROTO_REQ_OP_MASK  (0x7u << 8)
#define ISL_LLC_PROTO_TXID_MASK    0x0000000Fu

/* ERR_PROTO_INFO INFO field for KIND_PROTO and KIND_NO_SLICE (SRSP or WDAT message) */
#define ISL_LLC_PROTO_MSG_CORE_SHIFT 13u
#define ISL_LLC_PROTO_MSG_CORE_MASK  (0x7u << 13)
#define ISL_LLC_PROTO_SRSP_OP_SHIFT  10u
#define ISL_LLC_PROTO_SRSP_OP_MASK   (0x7u << 10)
#define ISL_LLC_PROTO_WDAT           (1u << 9)
#define ISL_LLC_PROTO_SRSP           (1u << 8)
#define ISL_LLC_PROTO_HOME_MASK      0x000000FFu

/* Log INFO of data, memory and parity errors */
#define ISL_LLC_INFO_SCRUB_DROP         (1u << 15)
#define ISL_LLC_INFO_DATA_ACCESS_SHIFT  12u
#define ISL_LLC_INFO_DATA_ACCESS_MASK   (0x7u << 12)
#define ISL_LLC_INFO_DATA_WAY_SHIFT     8u
#define ISL_LLC_INFO_DATA_WAY_MASK      (0xFu << 8)
#define ISL_LLC_INFO_DATA_WORDS_MASK    0x000000FFu
#define ISL_LLC_INFO_RESP_SHIFT         8u
#define ISL_LLC_INFO_RESP_MASK          (0x3u << 8)
#define ISL_LLC_INFO_READ_BEAT          (1u << 7)
#define ISL_LLC_INFO_READ_RUSER         (1u << 6)
#define ISL_LLC_INFO_READ_ID_MASK       0x0000003Fu
#define ISL_LLC_INFO_WRITE_ID_MASK      0x000000FFu
#define ISL_LLC_INFO_PARITY_REPL        (1u << 8)
#define ISL_LLC_INFO_PARITY_TAG         (1u << 7)
#define ISL_LLC_INFO_PARITY_WAY_MASK    0x0000000Fu

/* OCC */
#define ISL_LLC_OCC_MASK           0x0003FFFFu

/* L2S_OFFERED, L2S_ACCEPTED and L2S_SKIPPED: saturate at the top, and any write clears */
#define ISL_LLC_L2S_MAX            0xFFFFFFFFu

/* SHADOW_BW and BW: bandwidth limit of one partition */
#define ISL_LLC_BW_RATE_SHIFT      0u
#define ISL_LLC_BW_RATE_MASK       0x00000FFFu
#define ISL_LLC_BW_BURST_SHIFT     16u
#define ISL_LLC_BW_BURST_MASK      0x00FF0000u
#define ISL_LLC_BW_EN              (1u << 31)
#define ISL_LLC_BW_RATE_MIN        1u
#define ISL_LLC_BW_RATE_MAX        2048u
#define ISL_LLC_BW_BURST_MIN       4u
#define ISL_LLC_BW_BURST_MAX       255u

/* BW_BEATS and BW_BEATS_NONE: saturate at the top, and any write clears */
#define ISL_LLC_BW_BEATS_MAX       0xFFFFFFFFu

/* BW_HELD: partition p held by slice s */
#define ISL_LLC_BW_HELD_BIT(s, p)  (1u << (8u * (uint32_t)(s) + (uint32_t)(p)))

/* SHADOW_PF_BASE, SHADOW_PF_LIMIT, PF_BASE and PF_LIMIT hold pages, as the windows do */

/* SHADOW_PF_CTRL and PF_CTRL: region enables and DISTANCE in lines */
#define ISL_LLC_PF_EN_BIT(r)       (1u << (uint32_t)(r))
#define ISL_LLC_PF_DIST_SHIFT      8u
#define ISL_LLC_PF_DIST_MASK       (0x3Fu << 8)
#define ISL_LLC_PF_DIST_MIN        1u
#define ISL_LLC_PF_DIST_MAX        32u
#define ISL_LLC_PF_DIST_RESET      16u

/* PF_ISSUED, PF_DROPPED, PF_READS and PF_LATE: saturate at the top, and any write clears */
#define ISL_LLC_PF_COUNT_MAX       0xFFFFFFFFu

#endif

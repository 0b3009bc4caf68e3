#ifndef IPR_REGS_H
#define IPR_REGS_H

#include <stdint.h>

#define IPR_FIELD_MASK(width)              ((uint32_t)((1ull << (width)) - 1ull))
#define IPR_FIELD_GET(value, shift, width) (((uint32_t)(value) >> (shift)) & IPR_FIELD_MASK(width))
#define IPR_FIELD_PUT(field, shift, width) (((uint32_t)(field) & IPR_FIELD_MASK(width)) << (shift))

/* register offsets */
#define IPR_ID                  0x000u
#define IPR_CTRL                0x004u
#define IPR_STATUS              0x008u
#define IPR_INT_STATUS          0x00Cu
#define IPR_INT_ENABLE          0x010u
#define IPR_DESC_BASE_LO        0x020u
#define IPR_DESC_BASE_HI        0x024u
#define IPR_DESC_SIZE           0x028u
#define IPR_DESC_PROD           0x02Cu
#define IPR_DESC_CONS           0x030u
#define IPR_RPT_BASE_LO         0x040u
#define IPR_RPT_BASE_HI         0x044u
#define IPR_RPT_SIZE            0x048u
#define IPR_RPT_PROD            0x04Cu
#define IPR_RPT_CONS            0x050u
#define IPR_ALPHA               0x060u
#define IPR_BETA                0x064u
#define IPR_LIMIT_SHORT         0x068u
#define IPR_LIMIT_LONG          0x06Cu
#define IPR_TIMING_OFFSET       0x070u
#define IPR_FABRIC_ALLOW        0x074u
#define IPR_GAMMA               0x078u
#define IPR_ACT_ALPHA           0x080u
#define IPR_ACT_BETA            0x084u
#define IPR_ACT_LIMIT_SHORT     0x088u
#define IPR_ACT_LIMIT_LONG      0x08Cu
#define IPR_ACT_TIMING_OFFSET   0x090u
#define IPR_ACT_FABRIC_ALLOW    0x094u
#define IPR_ACT_GAMMA           0x098u
#define IPR_CNT_ACCEPT          0x0A0u
#define IPR_CNT_REJECT          0x0A4u
#define IPR_CNT_RECORD          0x0A8u
#define IPR_CNT_DROP            0x0ACu
#define IPR_CNT_WRITE_ERR       0x0B0u
#define IPR_CNT_SLIP            0x0B4u
#define IPR_CNT_TIMEJUMP        0x0B8u
#define IPR_CNT_STROBE_ERR      0x0BCu
#define IPR_CNT_STREAM_ERR(s)   (0x0C0u + 4u * (uint32_t)(s))
#define IPR_NSTREAM             8u

/* reset values */
#define IPR_ID_VALUE            0x49505211u
#define IPR_ID_MAJOR(v)         (((v) >> 4) & 0xFu)
#define IPR_ID_MINOR(v)         ((v) & 0xFu)
#define IPR_ALPHA_RESET         0x0300u
#define IPR_BETA_RESET          0x0A00u
#define IPR_LIMIT_SHORT_RESET   24576u
#define IPR_LIMIT_LONG_RESET    73728u
#define IPR_TIMING_OFFSET_RESET 0u
#define IPR_FABRIC_ALLOW_RESET  4096u
#define IPR_GAMMA_RESET         0x006400u

/* CTRL */
#define IPR_CTRL_ENABLE         (1u << 0)
#define IPR_CTRL_SOFT_RESET     (1u << 1)
#define IPR_CTRL_COMMIT         (1u << 2)
#define IPR_CTRL_QRESET         (1u << 3)

/* STATUS */
#define IPR_STATUS_IDLE           (1u << 0)
#define IPR_STATUS_DESC_HALT      (1u << 1)
#define IPR_STATUS_LOCKED         (1u << 2)
#define IPR_STATUS_COMMIT_PENDING (1u << 3)
#define IPR_STATUS_RPT_WAIT       (1u << 4)
#define IPR_STATUS_COMMIT_HELD    (1u << 5)

/* INT_STATUS and INT_ENABLE */
#define IPR_INT_RECORD          (1u << 0)
#define IPR_INT_DESC_ERR        (1u << 1)
#define IPR_INT_WRITE_ERR       (1u << 2)
#define IPR_INT_STREAM_ERR      (1u << 3)
#define IPR_INT_SLIP            (1u << 4)
#define IPR_INT_DROP            (1u << 5)
#define IPR_INT_REJECT          (1u << 6)
#define IPR_INT_TIMEJUMP        (1u << 7)
#define IPR_INT_ALL             0xFFu

/* ring registers */
#define IPR_BASE_LO_MASK        0xFFFFFC00u
#define IPR_BASE_HI_MASK        0x000000FFu
#define IPR_SIZE_MASK           0x0000000Fu
#define IPR_SIZE_LOG2_MAX       12u
#define IPR_INDEX_MASK          0x0000FFFFu

/* staged and active registers */
#define IPR_ALPHA_MASK          0xFFFFu
#define IPR_BETA_MASK           0xFFFFu
#define IPR_LIMIT_MASK          0xFFFFFu
#define IPR_TIMING_OFFSET_MASK  0x3FFFFu
#define IPR_FABRIC_ALLOW_MASK   0xFFFFu
#define IPR_GAMMA_MASK          0xFFFFFFu
#define IPR_Q8_ONE              0x0100u

/* descriptor ring entry */
#define IPR_DESC_BYTES          1024u
#define IPR_DESC_HDR_OFFSET     0u
#define IPR_DESC_ROOT_OFFSET    64u
#define IPR_DESC_PRE_OFFSET     192u
#define IPR_DESC_READ_BYTES     704u
#define IPR_DESC_HDR_WORDS      16u
#define IPR_DESC_ENTRIES        64u

/* descriptor word 0 */
#define IPR_D0_SCS_SHIFT        0
#define IPR_D0_SCS_WIDTH        2
#define IPR_D0_LCODE_SHIFT      2
#define IPR_D0_LCODE_WIDTH      2
#define IPR_D0_WIDE_SHIFT       4
#define IPR_D0_WIDE_WIDTH       1
#define IPR_D0_FDM_LOG2_SHIFT   5
#define IPR_D0_FDM_LOG2_WIDTH   2
#define IPR_D0_NREP_SHIFT       8
#define IPR_D0_NREP_WIDTH       4
#define IPR_D0_K_SHIFT          12
#define IPR_D0_K_WIDTH          3
#define IPR_D0_K_MAX            4u
#define IPR_D0_SMASK_SHIFT      16
#define IPR_D0_SMASK_WIDTH      8

/* descriptor word 1 */
#define IPR_D1_NROOT_SHIFT      0
#define IPR_D1_NROOT_WIDTH      7
#define IPR_D1_NPRE_SHIFT       8
#define IPR_D1_NPRE_WIDTH       7
#define IPR_D1_COOKIE_SHIFT     16
#define IPR_D1_COOKIE_WIDTH     16

/* descriptor word 2 */
#define IPR_D2_SFN_SHIFT        0
#define IPR_D2_SFN_WIDTH        10
#define IPR_D2_SUBFRAME_SHIFT   10
#define IPR_D2_SUBFRAME_WIDTH   4
#define IPR_D2_NSLOT_SHIFT      14
#define IPR_D2_NSLOT_WIDTH      1
#define IPR_D2_L0_SHIFT         16
#define IPR_D2_L0_WIDTH         4
#define IPR_D2_NT_SHIFT         20
#define IPR_D2_NT_WIDTH         3
#define IPR_D2_NDUR_SHIFT       24
#define IPR_D2_NDUR_WIDTH       4

/* descriptor words 3 to 10 */
#define IPR_D3_CP_WIDTH         17
#define IPR_D4_NU_WIDTH         17
#define IPR_D5_GUARD_WIDTH      17
#define IPR_D6_NCO_WORD         6u
#define IPR_D_BIN_WORD(f)       (7u + (uint32_t)(f) / 2u)
#define IPR_D_BIN_SHIFT(f)      (16u * ((uint32_t)(f) % 2u))

/* subcarrier spacing and sequence length codes */
#define IPR_SCS_1K25            0u
#define IPR_SCS_5K              1u
#define IPR_SCS_15K             2u
#define IPR_SCS_30K             3u
#define IPR_L_139               0u
#define IPR_L_571               1u
#define IPR_L_839               2u
#define IPR_L_1151              3u

/* root table entry, 16 bits */
#define IPR_RT_U_MASK           0x07FFu

/* preamble table entry, 64 bits */
#define IPR_PT_ROOT_SHIFT       0
#define IPR_PT_ROOT_WIDTH       6
#define IPR_PT_CV_SHIFT         8
#define IPR_PT_CV_WIDTH         11
#define IPR_PT_NCS_SHIFT        20
#define IPR_PT_NCS_WIDTH        11
#define IPR_PT_NALIAS_SHIFT     32
#define IPR_PT_NALIAS_WIDTH     2
#define IPR_PT_ALIAS0_SHIFT     34
#define IPR_PT_ALIAS0_WIDTH     11
#define IPR_PT_ALIAS1_SHIFT     45
#define IPR_PT_ALIAS1_WIDTH     11
#define IPR_PT_FIELD(entry, shift, width) \
    ((uint32_t)(((uint64_t)(entry) >> (shift)) & ((1ull << (width)) - 1ull)))

/* report ring slot */
#define IPR_REC_BYTES           1024u
#define IPR_REC_WRITE_BYTES     544u
#define IPR_REC_HDR_WORDS       8u
#define IPR_REC_ENTRY_OFFSET    32u
#define IPR_REC_ENTRY_BYTES     8u

/* record word 0 */
#define IPR_R0_STATUS_SHIFT     0
#define IPR_R0_STATUS_WIDTH     4
#define IPR_R0_REASON_SHIFT     4
#define IPR_R0_REASON_WIDTH     4
#define IPR_R0_FO_SHIFT         8
#define IPR_R0_FO_WIDTH         3
#define IPR_R0_FDM_LOG2_SHIFT   12
#define IPR_R0_FDM_LOG2_WIDTH   2
#define IPR_R0_NDET_SHIFT       16
#define IPR_R0_NDET_WIDTH       7

/* record word 1 */
#define IPR_R1_COOKIE_SHIFT     0
#define IPR_R1_COOKIE_WIDTH     16
#define IPR_R1_DINDEX_SHIFT     16
#define IPR_R1_DINDEX_WIDTH     16

/* record word 2 */
#define IPR_R2_SFN_SHIFT        0
#define IPR_R2_SFN_WIDTH        10
#define IPR_R2_SUBFRAME_SHIFT   10
#define IPR_R2_SUBFRAME_WIDTH   4
#define IPR_R2_NSLOT_SHIFT      14
#define IPR_R2_NSLOT_WIDTH      1
#define IPR_R2_LSYM_SHIFT       16
#define IPR_R2_LSYM_WIDTH       5
#define IPR_R2_NT_SHIFT         24
#define IPR_R2_NT_WIDTH         3

/* record words 3 to 7 */
#define IPR_R3_SMASK_WIDTH      8
#define IPR_R4_NOISE_WORD       4u
#define IPR_R5_EXP_WIDTH        8
#define IPR_R6_NOISE1_WORD      6u
#define IPR_R7_EXP1_WIDTH       8

/* record status and reasons */
#define IPR_REC_VALID           0u
#define IPR_REC_ERROR           1u
#define IPR_REASON_NONE         0u
#define IPR_REASON_INVALID      1u
#define IPR_REASON_REGION       2u
#define IPR_REASON_LATE         3u
#define IPR_REASON_ORDER        4u
#define IPR_REASON_BUDGET       5u
#define IPR_REASON_DROPPED      6u
#define IPR_REASON_STREAM       7u
#define IPR_REASON_TIMEJUMP     8u

/* record preamble entry, 64 bits */
#define IPR_RE_DET_SHIFT        0
#define IPR_RE_DET_WIDTH        1
#define IPR_RE_CANCELLED_SHIFT  1
#define IPR_RE_CANCELLED_WIDTH  1
#define IPR_RE_DELAY_SHIFT      8
#define IPR_RE_DELAY_WIDTH      24
#define IPR_RE_POWER_SHIFT      32
#define IPR_RE_POWER_WIDTH      32

#endif

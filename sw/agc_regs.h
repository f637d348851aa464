#ifndef AGC_REGS_H
#define AGC_REGS_H

/* REGISTER ADDRESSES (byte offsets) */
#define AGC_REG_ID          0x000u
#define AGC_REG_CTRL        0x004u
#define AGC_REG_STATUS      0x008u
#define AGC_REG_IRQ_STATUS  0x00Cu
#define AGC_REG_IRQ_ENABLE  0x010u
#define AGC_REG_CFG_BASE    0x040u
#define AGC_REG_CNT_BASE    0x100u
#define AGC_REG_ACT_BASE    0x200u
#define AGC_REG_FOLD_BASE   0x300u
#define AGC_REG_FOLD_ACT    0x380u

#define AGC_CFG_WORDS       24u
#define AGC_CNT_NUM         24u
#define AGC_REG_CFG(k)      (AGC_REG_CFG_BASE + 4u * (k))
#define AGC_REG_ACT(k)      (AGC_REG_ACT_BASE + 4u * (k))
#define AGC_REG_CNT(k)      (AGC_REG_CNT_BASE + 4u * (k))

#define AGC_FOLD_ENTRIES    52u
#define AGC_FOLD_WORDS      26u
#define AGC_REG_FOLD(j)     (AGC_REG_FOLD_BASE + 4u * (j))
#define AGC_REG_FOLD_ACTIVE(j) (AGC_REG_FOLD_ACT + 4u * (j))

/* ID */
#define AGC_ID_VERSION_SHIFT  0
#define AGC_ID_VERSION_MASK   0x000000FFu
#define AGC_ID_CHAINS_SHIFT   8
#define AGC_ID_CHAINS_MASK    0x00000F00u
#define AGC_ID_STREAMS_SHIFT  12
#define AGC_ID_STREAMS_MASK   0x0000F000u
#define AGC_ID_MAGIC_SHIFT    16
#define AGC_ID_MAGIC_MASK     0xFFFF0000u
#define AGC_ID_MAGIC          0xA6C0u
#define AGC_ID_VERSION        0x01u
#define AGC_ID_SMALL          0xA6C02201u
#define AGC_ID_LARGE          0xA6C04401u

/* CTRL */
#define AGC_CTRL_RUN          0x00000001u
#define AGC_CTRL_APPLY        0x00000002u  /* write one, reads 0 */
#define AGC_CTRL_CLEAR_COUNTERS 0x00000004u  /* write one, reads 0 */
#define AGC_CTRL_RESET        0x00000000u

/* STATUS */
#define AGC_STATUS_RUN            0x00000001u
#define AGC_STATUS_FRAME_ACTIVE   0x00000002u
#define AGC_STATUS_CFG_PENDING    0x00000004u  /* pending set differs from active set */
#define AGC_STATUS_REC_LEVEL_SHIFT    8
#define AGC_STATUS_REC_LEVEL_MASK     0x00000F00u
#define AGC_STATUS_REC_RESERVED_SHIFT 12
#define AGC_STATUS_REC_RESERVED_MASK  0x0000F000u
#define AGC_STATUS_RESET          0x00000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define AGC_IRQ_RECORD        0x00000001u
#define AGC_IRQ_ERROR         0x00000002u
#define AGC_IRQ_WARNING       0x00000004u
#define AGC_IRQ_ALL           0x00000007u

/* CONFIGURATION WORD INDICES */
#define AGC_CW_FRAME0         0u
#define AGC_CW_FRAME1         1u
#define AGC_CW_FRAME2         2u
#define AGC_CW_DET0           3u
#define AGC_CW_DET1           4u
#define AGC_CW_SYNC0          5u
#define AGC_CW_CFO_LIMIT      6u
#define AGC_CW_SCO_K          7u
#define AGC_CW_CE0            8u
#define AGC_CW_IN0            9u
#define AGC_CW_IN1            10u
#define AGC_CW_EQ0            11u
#define AGC_CW_TIMING0        12u
#define AGC_CW_GOLAY_L        16u
#define AGC_CW_GOLAY_S1       17u
#define AGC_CW_GOLAY_S2       18u
#define AGC_CW_GOLAY_S3       19u
#define AGC_CW_GOLAY_S4       20u
#define AGC_CW_GOLAY_CEF      21u
#define AGC_CW_GOLAY_MATE     22u
#define AGC_CW_GOLAY_GI       23u

/* CONFIGURATION FIELDS */
#define AGC_FRAME0_LSTF_LOG2_SHIFT  0
#define AGC_FRAME0_LSTF_LOG2_MASK   0x0000000Fu
#define AGC_FRAME0_STF_LOG2_SHIFT   4
#define AGC_FRAME0_STF_LOG2_MASK    0x000000F0u
#define AGC_FRAME0_CEF_LOG2_SHIFT   8
#define AGC_FRAME0_CEF_LOG2_MASK    0x00000F00u
#define AGC_FRAME0_MOD_SHIFT        12
#define AGC_FRAME0_MOD_MASK         0x00003000u
#define AGC_MOD_QPSK                0u
#define AGC_MOD_QAM16               1u
#define AGC_MOD_QAM64               2u

#define AGC_FRAME1_R_L_SHIFT        0
#define AGC_FRAME1_R_L_MASK         0x000000FFu
#define AGC_FRAME1_R_S_SHIFT        8
#define AGC_FRAME1_R_S_MASK         0x0000FF00u
#define AGC_FRAME1_R_X_SHIFT        16
#define AGC_FRAME1_R_X_MASK         0x00FF0000u

#define AGC_FRAME2_N_B_SHIFT        0
#define AGC_FRAME2_N_B_MASK         0x00001FFFu
#define AGC_FRAME2_L_CIR_SHIFT      16
#define AGC_FRAME2_L_CIR_MASK       0x007F0000u
#define AGC_FRAME2_W_P_SHIFT        24
#define AGC_FRAME2_W_P_MASK         0x3F000000u

#define AGC_DET0_LOW_SHIFT          0
#define AGC_DET0_LOW_MASK           0x0000FFFFu
#define AGC_DET0_VERIFY_SHIFT       16
#define AGC_DET0_VERIFY_MASK        0xFFFF0000u

#define AGC_DET1_K_V_SHIFT          0
#define AGC_DET1_K_V_MASK           0x0000000Fu
#define AGC_DET1_K_P_SHIFT          4
#define AGC_DET1_K_P_MASK           0x000003F0u
#define AGC_DET1_PEAK_MEAN_SHIFT    16
#define AGC_DET1_PEAK_MEAN_MASK     0xFFFF0000u

#define AGC_SYNC0_STF_PEAK_SHIFT    0
#define AGC_SYNC0_STF_PEAK_MASK     0x0000FFFFu
#define AGC_SYNC0_CEF_RATIO_SHIFT   16
#define AGC_SYNC0_CEF_RATIO_MASK    0xFFFF0000u

#define AGC_CFO_LIMIT_SHIFT         0
#define AGC_CFO_LIMIT_MASK          0x00FFFFFFu
#define AGC_SCO_K_SHIFT             0
#define AGC_SCO_K_MASK              0x00FFFFFFu

#define AGC_CE0_PRECURSOR_SHIFT     0
#define AGC_CE0_PRECURSOR_MASK      0x0000FFFFu
#define AGC_CE0_SPREAD_SHIFT        16
#define AGC_CE0_SPREAD_MASK         0xFFFF0000u

#define AGC_IN0_DC_SHIFT_SHIFT      0
#define AGC_IN0_DC_SHIFT_MASK       0x0000000Fu
#define AGC_IN0_CLIP_LEVEL_SHIFT    4
#define AGC_IN0_CLIP_LEVEL_MASK     0x00003FF0u
#define AGC_IN0_CLIP_COUNT_SHIFT    16
#define AGC_IN0_CLIP_COUNT_MASK     0x00FF0000u
#define AGC_IN0_DROPOUT_LEVEL_SHIFT 24
#define AGC_IN0_DROPOUT_LEVEL_MASK  0xFF000000u

#define AGC_IN1_WINDOW_LOG2_SHIFT   0
#define AGC_IN1_WINDOW_LOG2_MASK    0x0000000Fu
#define AGC_IN1_TARGET_SHIFT        4
#define AGC_IN1_TARGET_MASK         0x0000FFF0u
#define AGC_IN1_DROPOUT_COUNT_SHIFT 16
#define AGC_IN1_DROPOUT_COUNT_MASK  0x00FF0000u
#define AGC_IN1_GAIN_HOLD_SHIFT     24
#define AGC_IN1_GAIN_HOLD_MASK      0x1F000000u

#define AGC_EQ0_LLR_SCALE_SHIFT     0
#define AGC_EQ0_LLR_SCALE_MASK      0x000000FFu
#define AGC_EQ0_K_G_SHIFT           8
#define AGC_EQ0_K_G_MASK            0x00000F00u
#define AGC_EQ0_PHASE_GAIN_SHIFT    12
#define AGC_EQ0_PHASE_GAIN_MASK     0x0000F000u
#define AGC_EQ0_GI_RATIO_SHIFT      16
#define AGC_EQ0_GI_RATIO_MASK       0xFFFF0000u

#define AGC_TIMING0_W1_SHIFT        0
#define AGC_TIMING0_W1_MASK         0x000000FFu
#define AGC_TIMING0_W2_SHIFT        8
#define AGC_TIMING0_W2_MASK         0x0000FF00u

/* Golay vector word: delay exponent of stage k at [3k+2:3k], weight bit at [24+k] */
#define AGC_GOLAY_DELAY_SHIFT(k)    (3u * (k))
#define AGC_GOLAY_DELAY_MASK(k)     (0x7u << (3u * (k)))
#define AGC_GOLAY_WEIGHT_BIT(k)     (1u << (24u + (k)))

/* Fold-ratio word j: R(k) at |k_s| = 205 + 2j in [15:0], at 206 + 2j in [31:16], UQ1.15 */
#define AGC_FOLD_LOW_SHIFT          0
#define AGC_FOLD_LOW_MASK           0x0000FFFFu
#define AGC_FOLD_HIGH_SHIFT         16
#define AGC_FOLD_HIGH_MASK          0xFFFF0000u
#define AGC_FOLD_ONE                0x8000u

/* Reset fold-ratio words 0 to 25, the raised cosine of excess bandwidth 0.2 */
#define AGC_FOLD_RESET_WORDS { \
    0x000B0000u, 0x004F0025u, 0x00D10088u, 0x0193012Au, \
    0x0295020Cu, 0x03DB032Fu, 0x05650497u, 0x07380645u, \
    0x0957083Eu, 0x0BC70A85u, 0x0E8D0D1Fu, 0x11B01012u, \
    0x15351365u, 0x19271720u, 0x1D8D1B4Bu, 0x22751FF0u, \
    0x27EA251Du, 0x2DFC2ADEu, 0x34BC3145u, 0x3C403864u, \
    0x449F4052u, 0x4DF54929u, 0x58645307u, 0x64155E12u, \
    0x71356A74u, 0x80007862u \
}

/* CONFIGURATION RESET VALUES (pending and active sets) */
#define AGC_DEF_FRAME0      0x00001776u
#define AGC_DEF_FRAME1      0x00040E20u
#define AGC_DEF_FRAME2      0x10400010u
#define AGC_DEF_DET0        0x20001000u
#define AGC_DEF_DET1        0x00400104u
#define AGC_DEF_SYNC0       0x00400100u
#define AGC_DEF_CFO_LIMIT   0x00014F21u
#define AGC_DEF_SCO_K       0x000300F5u
#define AGC_DEF_CE0         0x00101000u
#define AGC_DEF_IN0         0x10C81FFAu
#define AGC_DEF_IN1         0x08404008u
#define AGC_DEF_EQ0         0x04004410u
#define AGC_DEF_TIMING0     0x0000C0C0u
#define AGC_DEF_GOLAY_L     0x12015303u
#define AGC_DEF_GOLAY_S1    0x340E9CA0u
#define AGC_DEF_GOLAY_S2    0x491160CDu
#define AGC_DEF_GOLAY_S3    0x26159832u
#define AGC_DEF_GOLAY_S4    0x130A0A5Eu
#define AGC_DEF_GOLAY_CEF   0x32132A19u
#define AGC_DEF_GOLAY_MATE  0x33132A19u
#define AGC_DEF_GOLAY_GI    0x0D00B154u

/* EVENT COUNTER INDICES */
#define AGC_CNT_STARTED       0u
#define AGC_CNT_COMPLETED     1u
#define AGC_CNT_ABORT(code)   (2u + (code) - 1u)  /* codes 1 to 8 */
#define AGC_CNT_FALSE_START   10u
#define AGC_CNT_PREEMPT       11u
#define AGC_CNT_SLIP          12u
#define AGC_CNT_MISSED_DET    13u
#define AGC_CNT_DROPPED_CYCLE 14u
#define AGC_CNT_WARN          15u
#define AGC_CNT_CLIP(chain)   (16u + (chain))
#define AGC_CNT_DROPOUT(chain) (20u + (chain))

/* ERROR CODES (record byte) */
#define AGC_ERR_NONE          0u
#define AGC_ERR_NO_BOUNDARY   1u
#define AGC_ERR_STREAM_COUNT  2u
#define AGC_ERR_INPUT         3u
#define AGC_ERR_TRUNCATED     4u
#define AGC_ERR_NO_CEF        5u
#define AGC_ERR_PREEMPTED     6u
#define AGC_ERR_OVERFLOW      7u
#define AGC_ERR_STOPPED       8u

/* WARNING BITS (record byte) */
#define AGC_WARN_DELAY_SPREAD   0x01u
#define AGC_WARN_CFO_RANGE      0x02u
#define AGC_WARN_TRUNCATED      0x04u
#define AGC_WARN_CHAIN_MISSING  0x08u
#define AGC_WARN_GI_ERROR       0x10u
#define AGC_WARN_LONG_LSTF      0x20u

/* STATUS RECORD: 7 beats of 64 bits, beat 0 first. Offsets are bit positions in the record. */
#define AGC_REC_BEATS             7u
#define AGC_REC_BITS              448u
#define AGC_REC_FRAME_NUM_POS     0u    /* 32 bits */
#define AGC_REC_START_IDX_POS     32u   /* 32 bits */
#define AGC_REC_BOUNDARY_IDX_POS  64u   /* 32 bits */
#define AGC_REC_ERROR_POS         96u   /* 8 bits */
#define AGC_REC_WARN_POS          104u  /* 8 bits */
#define AGC_REC_DET_MASK_POS      112u  /* 4 bits, one per chain */
#define AGC_REC_STF_MASK_POS      116u  /* 4 bits, one per stream */
#define AGC_REC_NT_POS            120u  /* 8 bits, signed */
#define AGC_REC_CFO_COARSE_POS    128u  /* 24 bits, signed, 2^-24 cycle per chip */
#define AGC_REC_CFO_FINE_POS      152u  /* 24 bits, signed, 2^-24 cycle per chip */
#define AGC_REC_SCO_POS           176u  /* 16 bits, signed, 2^-28 sample per sample */
#define AGC_REC_MAIN_TONE_POS(c)  (192u + 16u * (c))  /* 16 bits, signed */
#define AGC_REC_FRAC_TIMING_POS(c) (256u + 16u * (c)) /* 16 bits, signed, 2^-12 sample */
#define AGC_REC_SNR_POS(s)        (320u + 16u * (s))  /* 16 bits, signed dB Q8.8 */
#define AGC_REC_BLOCKS_POS        384u  /* 13 bits */
#define AGC_REC_MISSED_GI_POS     400u  /* 8 bits */
#define AGC_REC_SLIP_INS_POS      408u  /* 8 bits */
#define AGC_REC_SLIP_DEL_POS      416u  /* 8 bits */

#define AGC_REC_FRAME_NUM_W       32u
#define AGC_REC_START_IDX_W       32u
#define AGC_REC_BOUNDARY_IDX_W    32u
#define AGC_REC_ERROR_W           8u
#define AGC_REC_WARN_W            8u
#define AGC_REC_DET_MASK_W        4u
#define AGC_REC_STF_MASK_W        4u
#define AGC_REC_NT_W              8u
#define AGC_REC_CFO_W             24u
#define AGC_REC_SCO_W             16u
#define AGC_REC_MAIN_TONE_W       16u
#define AGC_REC_FRAC_TIMING_W     16u
#define AGC_REC_SNR_W             16u
#define AGC_REC_BLOCKS_W          13u
#define AGC_REC_MISSED_GI_W       8u
#define AGC_REC_SLIP_W            8u

#endif

// Shared widths, field codes and record layout of the receiver.
`ifndef AGC_DEFS_VH
`define AGC_DEFS_VH

// LANES AND SAMPLES
`define AGC_LANES          8
`define AGC_LANES_LOG2     3
`define AGC_ADC_W          10                // ADC I or Q
`define AGC_ADC_BEAT_W     160               // 8 x (I, Q)
`define AGC_SW             12                // conditioned and derotated I or Q
`define AGC_SAMPLE_W       24                // {Q, I}
`define AGC_BEAT_W         192               // 8 samples, lane 0 lowest
`define AGC_IDX_W          32                // sample index, modulo 2^32
`define AGC_RESAMP_GW      14                // prefiltered I or Q in the elastic buffer
`define AGC_RESAMP_BEAT_W  224               // 8 prefiltered samples, lane 0 lowest

// CORRELATOR OUTPUT
`define AGC_XW             20                // XA or XB, I or Q, exact
`define AGC_XC_W           40                // {Q, I} of one correlation
`define AGC_XAB_W          80                // {XB, XA} per lane
`define AGC_XBEAT_W        640               // 8 lanes of {XB, XA}
`define AGC_CORR_LAT       9                 // correlator input to output, cycles

// GOLAY VECTOR WORD: delay exponent of stage k at [3k+2:3k], weight bit of stage k at [24+k]
`define AGC_GOLAY_W        32
`define AGC_GOLAY_STAGES   8

// TIMING REGRESSION
`define AGC_TR_XC_W        18                // I or Q of one report sample
`define AGC_TR_XC3_W       108               // {XA[n+1], XA[n], XA[n-1]}, each {Q, I}
`define AGC_TR_FRAC_BITS   12                // fractional timing in 2^-12 sample
`define AGC_TR_STAGE_W     13                // one stage's value, +-2048
`define AGC_TR_FRAC_W      16                // total of both stages, +-4096

// CHANNEL AND BACK END
`define AGC_CIR_W          16                // CIR tap I or Q, 3 fractional bits
`define AGC_CIR_TAP_W      32                // {Q, I}
`define AGC_CIR_FINE_W     6                 // tap bits below the LSB, for the noise sums
`define AGC_CIR_MAX        64
`define AGC_CIR_MARGIN     6'd6              // M_P, cut and FFT window lead on n_t
`define AGC_NVAR_W         24                // noise variance, UQ18.6 in ADC LSB squared
`define AGC_BIN_W          18                // equalized bin I or Q
`define AGC_TRACK_Q_W      18                // band-edge factor I or Q, Q5.12
`define AGC_BIN_C_W        36                // {Q, I}
`define AGC_FFT_N          512
`define AGC_BEATS_PER_BLK  64
`define AGC_GI_LEN         64
`define AGC_BLK_DATA       448
`define AGC_BETA_W         16                // UQ2.14

// LLR OUTPUT
`define AGC_LLR_W          6
`define AGC_LLR_PER_BEAT   64
`define AGC_LLR_BEAT_W     384

// MODULATION
`define AGC_MOD_QPSK       2'd0
`define AGC_MOD_QAM16      2'd1
`define AGC_MOD_QAM64      2'd2

// ERROR CODES (record byte); on a tie in one cycle the lower list position wins
`define AGC_ERR_W          8
`define AGC_ERR_NONE       8'd0
`define AGC_ERR_NO_BOUNDARY 8'd1
`define AGC_ERR_STREAM_COUNT 8'd2
`define AGC_ERR_INPUT      8'd3
`define AGC_ERR_TRUNCATED  8'd4
`define AGC_ERR_NO_CEF     8'd5
`define AGC_ERR_PREEMPTED  8'd6
`define AGC_ERR_OVERFLOW   8'd7
`define AGC_ERR_STOPPED    8'd8

// WARNING FLAGS (record byte)
`define AGC_WARN_DELAY_SPREAD 0
`define AGC_WARN_CFO_RANGE    1
`define AGC_WARN_TRUNCATED    2
`define AGC_WARN_CHAIN_MISSING 3
`define AGC_WARN_GI_ERROR     4
`define AGC_WARN_LONG_LSTF    5

// STATUS RECORD, 7 beats of 64 bits, flattened as beat k at [64k+63:64k]
`define AGC_REC_BEATS      7
`define AGC_REC_W          448
`define AGC_REC_FRAME_NUM      31:0          // beat 0
`define AGC_REC_START_IDX      63:32
`define AGC_REC_BOUNDARY_IDX   95:64         // beat 1
`define AGC_REC_ERROR          103:96
`define AGC_REC_WARN           111:104
`define AGC_REC_DET_MASK       115:112
`define AGC_REC_STF_MASK       119:116
`define AGC_REC_NT             127:120       // signed lag of n_t from the main tone
`define AGC_REC_CFO_COARSE     151:128       // beat 2, signed, 2^-24 cycle per chip
`define AGC_REC_CFO_FINE       175:152       // total after the fine step, same unit
`define AGC_REC_SCO            191:176       // signed, 2^-28 sample per sample
`define AGC_REC_MAIN_TONE      255:192       // beat 3, 16 bits per chain, signed
`define AGC_REC_FRAC_TIMING    319:256       // beat 4, 16 bits per chain, signed, 2^-12 sample
`define AGC_REC_SNR            383:320       // beat 5, 16 bits per stream, signed dB Q8.8
`define AGC_REC_BLOCKS         396:384       // beat 6
`define AGC_REC_MISSED_GI      407:400
`define AGC_REC_SLIP_INS       415:408
`define AGC_REC_SLIP_DEL       423:416
`define AGC_SLIP_TABLE_W       128           // {SLIP_DEL, SLIP_INS} of the last 8 frames, by frame number

// FRAME CONTEXT: record fields, then the back end's configuration snapshot
`define AGC_CTX_W          592
`define AGC_CTX_REC        447:0
`define AGC_CTX_DATA_IDX   479:448           // sample index of the first data chip
`define AGC_CTX_CEF_IDX    511:480           // sample index of the first CEF chip
`define AGC_CTX_MOD        513:512
`define AGC_CTX_NB         526:514           // N_B, 1 to 4096
`define AGC_CTX_LLR_SCALE  534:527
`define AGC_CTX_KG         538:535
`define AGC_CTX_PHASE_GAIN 542:539
`define AGC_CTX_GI_WORD    574:543           // S_G Golay vector word
`define AGC_CTX_LARGE_CEF  575
`define AGC_CTX_GI_RATIO   591:576           // GI error ratio, UQ8.8


// REGISTER MAP (byte addresses, 12-bit)
`define AGC_AXIL_AW        12
`define AGC_REG_ID         12'h000
`define AGC_REG_CTRL       12'h004           // RUN [0], APPLY [1] write-one, CLEAR_COUNTERS [2] write-one
`define AGC_REG_STATUS     12'h008
`define AGC_REG_IRQ_STATUS 12'h00C           // write one to clear
`define AGC_REG_IRQ_ENABLE 12'h010
`define AGC_REG_CFG_BASE   12'h040           // configuration word k at CFG_BASE + 4k
`define AGC_REG_CNT_BASE   12'h100           // event counter k at CNT_BASE + 4k
`define AGC_REG_ACT_BASE   12'h200           // active configuration word k, read only
`define AGC_REG_FOLD_BASE  12'h300           // pending fold-ratio word j at FOLD_BASE + 4j
`define AGC_REG_FOLD_ACT   12'h380           // active fold-ratio word j, read only

// FOLD-RATIO TABLE (entry i at |k_s| = 205 + i, UQ1.15, two entries a word)
`define AGC_FOLD_ENTRIES   52
`define AGC_FOLD_WORDS     26
`define AGC_FOLD_W         832

// CONFIGURATION WORDS (pending and active sets share this layout)
`define AGC_CFG_WORDS      24
`define AGC_CFG_W          768
`define AGC_CFG(bus, word, hi, lo) bus[32*(word)+(hi):32*(word)+(lo)]
`define AGC_CW_FRAME0      0                 // [3:0] L-STF log2, [7:4] STF log2, [11:8] CEF log2, [13:12] modulation
`define AGC_CW_FRAME1      1                 // [7:0] R_L, [15:8] R_S, [23:16] R_X
`define AGC_CW_FRAME2      2                 // [12:0] N_B, [22:16] L_CIR, [29:24] W_P
`define AGC_CW_DET0        3                 // [15:0] low threshold, [31:16] verify threshold, UQ12.4
`define AGC_CW_DET1        4                 // [3:0] K_V, [9:4] K_P, [31:16] peak-to-mean floor UQ12.4
`define AGC_CW_SYNC0       5                 // [15:0] STF peak threshold, [31:16] CEF power ratio UQ8.8
`define AGC_CW_CFO_LIMIT   6                 // [23:0] CFO magnitude limit, 2^-24 cycle per chip
`define AGC_CW_SCO_K       7                 // [23:0] SCO = CFO x SCO_K / 2^20, result 2^-28 sample per sample
`define AGC_CW_CE0         8                 // [15:0] precursor ratio 10^(P_t/10) UQ8.8, [31:16] delay-spread ratio UQ8.8
`define AGC_CW_IN0         9                 // [3:0] DC shift, [13:4] clip level, [23:16] clip count, [31:24] dropout level
`define AGC_CW_IN1         10                // [3:0] power window log2, [15:4] power target, [23:16] dropout count, [28:24] gain hold
`define AGC_CW_EQ0         11                // [7:0] LLR scale, [11:8] K_G, [15:12] phase gain, [31:16] GI error ratio UQ8.8
`define AGC_CW_TIMING0     12                // [7:0] W1, [15:8] W2, loop-filter weights UQ0.8
`define AGC_CW_GOLAY_L     16                // Golay vector words
`define AGC_CW_GOLAY_S1    17
`define AGC_CW_GOLAY_S2    18
`define AGC_CW_GOLAY_S3    19
`define AGC_CW_GOLAY_S4    20
`define AGC_CW_GOLAY_CEF   21
`define AGC_CW_GOLAY_MATE  22
`define AGC_CW_GOLAY_GI    23

// FRAME FIELD RANGES, clamped on the copy to the active set
`define AGC_KL_MIN         4'd5              // N_L 32 to 64
`define AGC_KL_MAX         4'd6
`define AGC_KS_MIN         4'd7              // N_S and N_C 128 to 256
`define AGC_KS_MAX         4'd8
`define AGC_RL_MIN         8'd8
`define AGC_RS_MIN         8'd14
`define AGC_NB_MAX         13'd4096
`define AGC_LCIR_MAX       7'd64
`define AGC_WP_MAX         6'd32
`define AGC_MOD_MAX        2'd2

// EVENT COUNTERS
`define AGC_CNT_NUM        24
`define AGC_CNT_STARTED    0
`define AGC_CNT_COMPLETED  1
`define AGC_CNT_ABORT_BASE 2                 // 2 + error code - 1, codes 1 to 8
`define AGC_CNT_FALSE_START 10
`define AGC_CNT_PREEMPT    11
`define AGC_CNT_SLIP       12
`define AGC_CNT_MISSED_DET 13
`define AGC_CNT_DROPPED_CYCLE 14
`define AGC_CNT_WARN       15
`define AGC_CNT_CLIP_BASE  16                // 16 + chain
`define AGC_CNT_DROPOUT_BASE 20              // 20 + chain

`endif

// Reset values of the configuration words.
`ifndef AGC_CFG_DEFAULTS_VH
`define AGC_CFG_DEFAULTS_VH

`define AGC_DEF_FRAME0     32'h0000_1776     // L-STF 64, STF 128, CEF 128, 16-QAM
`define AGC_DEF_FRAME1     32'h0004_0E20     // R_L 32, R_S 14, R_X 4
`define AGC_DEF_FRAME2     32'h1040_0010     // N_B 16, L_CIR 64, W_P 16
`define AGC_DEF_DET0       32'h2000_1000     // low 256, verify 512
`define AGC_DEF_DET1       32'h0040_0104     // K_V 4, K_P 16, peak-to-mean 4
`define AGC_DEF_SYNC0      32'h0040_0100     // STF peak 256, CEF ratio 0.25
`define AGC_DEF_CFO_LIMIT  32'h0001_4F21     // 9 MHz at 1.76 GS/s
`define AGC_DEF_SCO_K      32'h0003_00F5     // 150 GHz carrier
`define AGC_DEF_CE0        32'h0010_1000     // precursor 16.0 (12 dB), delay spread 0.0625
`define AGC_DEF_IN0        32'h10C8_1FFA     // DC shift 10, clip 511, 200 clips, dropout 16
`define AGC_DEF_IN1        32'h0840_4008     // window 2^8 beats, target 1024, 64 dropout beats, hold 8
`define AGC_DEF_EQ0        32'h0400_4410     // LLR scale 16, K_G 4, phase gain 4, GI ratio 4.0
`define AGC_DEF_TIMING0    32'h0000_C0C0     // W1 0.75, W2 0.75
`define AGC_DEF_GOLAY_L    32'h1201_5303
`define AGC_DEF_GOLAY_S1   32'h340E_9CA0
`define AGC_DEF_GOLAY_S2   32'h4911_60CD
`define AGC_DEF_GOLAY_S3   32'h2615_9832
`define AGC_DEF_GOLAY_S4   32'h130A_0A5E
`define AGC_DEF_GOLAY_CEF  32'h3213_2A19
`define AGC_DEF_GOLAY_MATE 32'h3313_2A19
`define AGC_DEF_GOLAY_GI   32'h0D00_B154

`endif

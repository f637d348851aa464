// Pipelined 512-point forward FFT, eight lanes, natural order in and bit-reversed order out.
`include "agc_defs.vh"

module agc_fft512 #(
    parameter IN_W         = 12,
    parameter OUT_W        = 18,
    parameter SCALE_LOG2   = 4,
    parameter IN_SPAN_LOG2 = 9    // log2 of the span of nonzero input samples
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    input  wire                 s_first,
    input  wire [ 8*2*IN_W-1:0] s_data,
    output wire                 m_valid,
    output wire                 m_first,
    output wire [8*2*OUT_W-1:0] m_data
);

  localparam LANES = `AGC_LANES;
  localparam GUARD = 3;
  localparam GROW = (IN_SPAN_LOG2 < 9 - SCALE_LOG2) ? IN_SPAN_LOG2 : 9 - SCALE_LOG2;
  localparam W0 = IN_W + GUARD + 1;
  localparam W1 = W0 + ((1 < GROW) ? 1 : GROW);
  localparam W2 = W0 + ((2 < GROW) ? 2 : GROW);
  localparam W3 = W0 + ((3 < GROW) ? 3 : GROW);
  localparam W4 = W0 + ((4 < GROW) ? 4 : GROW);
  localparam W5 = W0 + ((5 < GROW) ? 5 : GROW);
  localparam W6 = W0 + ((6 < GROW) ? 6 : GROW);
  localparam W7 = W0 + ((7 < GROW) ? 7 : GROW);
  localparam W8 = W0 + ((8 < GROW) ? 8 : GROW);
  localparam W9 = W0 + ((9 < GROW) ? 9 : GROW);
  localparam HALVE1 = (1 > 9 - SCALE_LOG2) ? 1 : 0;
  localparam HALVE2 = (2 > 9 - SCALE_LOG2) ? 1 : 0;
  localparam HALVE3 = (3 > 9 - SCALE_LOG2) ? 1 : 0;
  localparam HALVE4 = (4 > 9 - SCALE_LOG2) ? 1 : 0;
  localparam HALVE5 = (5 > 9 - SCALE_LOG2) ? 1 : 0;
  localparam HALVE6 = (6 > 9 - SCALE_LOG2) ? 1 : 0;
  localparam HALVE7 = (7 > 9 - SCALE_LOG2) ? 1 : 0;
  localparam HALVE8 = (8 > 9 - SCALE_LOG2) ? 1 : 0;
  localparam HALVE9 = (9 > 9 - SCALE_LOG2) ? 1 : 0;

  // STAGE BUSES
  wire              in_valid;
  wire              in_first;
  wire [8*2*W0-1:0] in_data;
  wire              stage1_valid;
  wire              stage1_first;
  wire [8*2*W1-1:0] stage1_data;
  wire              stage2_valid;
  wire              stage2_first;
  wire [8*2*W2-1:0] stage2_data;
  wire              rot2_valid;
  wire              rot2_first;
  wire [8*2*W2-1:0] rot2_data;
  wire              stage3_valid;
  wire              stage3_first;
  wire [8*2*W3-1:0] stage3_data;
  wire              twiddle3_valid;
  wire              twiddle3_first;
  wire [8*2*W3-1:0] twiddle3_data;
  wire              stage4_valid;
  wire              stage4_first;
  wire [8*2*W4-1:0] stage4_data;
  wire              stage5_valid;
  wire              stage5_first;
  wire [8*2*W5-1:0] stage5_data;
  wire              rot5_valid;
  wire              rot5_first;
  wire [8*2*W5-1:0] rot5_data;
  wire              stage6_valid;
  wire              stage6_first;
  wire [8*2*W6-1:0] stage6_data;
  wire              twiddle6_valid;
  wire              twiddle6_first;
  wire [8*2*W6-1:0] twiddle6_data;
  wire              stage7_valid;
  wire              stage7_first;
  wire [8*2*W7-1:0] stage7_data;
  wire              stage8_valid;
  wire              stage8_first;
  wire [8*2*W8-1:0] stage8_data;
  wire              rot8_valid;
  wire              rot8_first;
  wire [8*2*W8-1:0] rot8_data;
  wire              stage9_valid;
  wire              stage9_first;
  wire [8*2*W9-1:0] stage9_data;

  // INPUT GUARD BITS
  assign in_valid = s_valid;
  assign in_first = s_first;

  genvar index;
  generate
    for (index = 0; index < 2 * LANES; index = index + 1) begin : g_input
      wire signed [IN_W-1:0] sample = s_data[index*IN_W+:IN_W];
      wire signed [  W0-1:0] sample_wide = {{(W0 - IN_W) {sample[IN_W-1]}}, sample};
      assign in_data[index*W0+:W0] = sample_wide <<< GUARD;
    end
  endgenerate

  // BUTTERFLY ACROSS BEATS
  agc_fft_sdf #(
      .STRIDE_LOG2(5),
      .IN_DW(W0),
      .OUT_DW(W1),
      .HALVE(HALVE1),
      .ROT_BIT(7),
      .CONJ(0)
  ) u_stage1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(in_valid),
      .s_first(in_first),
      .s_data (in_data),
      .m_valid(stage1_valid),
      .m_first(stage1_first),
      .m_data (stage1_data)
  );

  // BUTTERFLY ACROSS BEATS
  agc_fft_sdf #(
      .STRIDE_LOG2(4),
      .IN_DW(W1),
      .OUT_DW(W2),
      .HALVE(HALVE2)
  ) u_stage2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage1_valid),
      .s_first(stage1_first),
      .s_data (stage1_data),
      .m_valid(stage2_valid),
      .m_first(stage2_first),
      .m_data (stage2_data)
  );

  // EIGHTH-ROOT ROTATION
  agc_fft_w8 #(
      .DW(W2),
      .A_BIT(6),
      .CONJ(0)
  ) u_rot2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage2_valid),
      .s_first(stage2_first),
      .s_data (stage2_data),
      .m_valid(rot2_valid),
      .m_first(rot2_first),
      .m_data (rot2_data)
  );

  // BUTTERFLY ACROSS BEATS
  agc_fft_sdf #(
      .STRIDE_LOG2(3),
      .IN_DW(W2),
      .OUT_DW(W3),
      .HALVE(HALVE3)
  ) u_stage3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rot2_valid),
      .s_first(rot2_first),
      .s_data (rot2_data),
      .m_valid(stage3_valid),
      .m_first(stage3_first),
      .m_data (stage3_data)
  );

  // TWIDDLE
  agc_fft_twiddle #(
      .DW  (W3),
      .FINE(0),
      .CONJ(0)
  ) u_twiddle3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage3_valid),
      .s_first(stage3_first),
      .s_data (stage3_data),
      .m_valid(twiddle3_valid),
      .m_first(twiddle3_first),
      .m_data (twiddle3_data)
  );

  // BUTTERFLY ACROSS BEATS
  agc_fft_sdf #(
      .STRIDE_LOG2(2),
      .IN_DW(W3),
      .OUT_DW(W4),
      .HALVE(HALVE4),
      .ROT_BIT(4),
      .CONJ(0)
  ) u_stage4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(twiddle3_valid),
      .s_first(twiddle3_first),
      .s_data (twiddle3_data),
      .m_valid(stage4_valid),
      .m_first(stage4_first),
      .m_data (stage4_data)
  );

  // BUTTERFLY ACROSS BEATS
  agc_fft_sdf #(
      .STRIDE_LOG2(1),
      .IN_DW(W4),
      .OUT_DW(W5),
      .HALVE(HALVE5)
  ) u_stage5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage4_valid),
      .s_first(stage4_first),
      .s_data (stage4_data),
      .m_valid(stage5_valid),
      .m_first(stage5_first),
      .m_data (stage5_data)
  );

  // EIGHTH-ROOT ROTATION
  agc_fft_w8 #(
      .DW(W5),
      .A_BIT(3),
      .CONJ(0)
  ) u_rot5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage5_valid),
      .s_first(stage5_first),
      .s_data (stage5_data),
      .m_valid(rot5_valid),
      .m_first(rot5_first),
      .m_data (rot5_data)
  );

  // BUTTERFLY ACROSS BEATS
  agc_fft_sdf #(
      .STRIDE_LOG2(0),
      .IN_DW(W5),
      .OUT_DW(W6),
      .HALVE(HALVE6)
  ) u_stage6 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rot5_valid),
      .s_first(rot5_first),
      .s_data (rot5_data),
      .m_valid(stage6_valid),
      .m_first(stage6_first),
      .m_data (stage6_data)
  );

  // TWIDDLE
  agc_fft_twiddle #(
      .DW  (W6),
      .FINE(1),
      .CONJ(0)
  ) u_twiddle6 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage6_valid),
      .s_first(stage6_first),
      .s_data (stage6_data),
      .m_valid(twiddle6_valid),
      .m_first(twiddle6_first),
      .m_data (twiddle6_data)
  );

  // BUTTERFLY ACROSS LANES
  agc_fft_lanes #(
      .SPAN_LOG2(2),
      .IN_DW(W6),
      .OUT_DW(W7),
      .HALVE(HALVE7),
      .ROT_BIT(1),
      .CONJ(0)
  ) u_stage7 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(twiddle6_valid),
      .s_first(twiddle6_first),
      .s_data (twiddle6_data),
      .m_valid(stage7_valid),
      .m_first(stage7_first),
      .m_data (stage7_data)
  );

  // BUTTERFLY ACROSS LANES
  agc_fft_lanes #(
      .SPAN_LOG2(1),
      .IN_DW(W7),
      .OUT_DW(W8),
      .HALVE(HALVE8)
  ) u_stage8 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage7_valid),
      .s_first(stage7_first),
      .s_data (stage7_data),
      .m_valid(stage8_valid),
      .m_first(stage8_first),
      .m_data (stage8_data)
  );

  // EIGHTH-ROOT ROTATION
  agc_fft_w8 #(
      .DW(W8),
      .A_BIT(0),
      .CONJ(0)
  ) u_rot8 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage8_valid),
      .s_first(stage8_first),
      .s_data (stage8_data),
      .m_valid(rot8_valid),
      .m_first(rot8_first),
      .m_data (rot8_data)
  );

  // BUTTERFLY ACROSS LANES
  agc_fft_lanes #(
      .SPAN_LOG2(0),
      .IN_DW(W8),
      .OUT_DW(W9),
      .HALVE(HALVE9)
  ) u_stage9 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rot8_valid),
      .s_first(rot8_first),
      .s_data (rot8_data),
      .m_valid(stage9_valid),
      .m_first(stage9_first),
      .m_data (stage9_data)
  );

  // OUTPUT
  agc_fft_round #(
      .IN_DW(W9),
      .OUT_W(OUT_W),
      .SHIFT(GUARD)
  ) u_round (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage9_valid),
      .s_first(stage9_first),
      .s_data (stage9_data),
      .m_valid(m_valid),
      .m_first(m_first),
      .m_data (m_data)
  );

endmodule

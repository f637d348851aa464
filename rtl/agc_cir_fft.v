// Pruned 512-point forward FFT of a 64-tap CIR, eight lanes, bit-reversed order out.
`include "agc_defs.vh"

module agc_cir_fft #(
    parameter IN_W  = 16,
    parameter OUT_W = 18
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
  localparam POS_W = 6;
  localparam TAP_BEATS = `AGC_CIR_MAX / LANES;
  localparam IN_BEAT_W = LANES * 2 * IN_W;
  localparam GUARD = 3;

  // The widths follow agc_fft512 with IN_SPAN_LOG2 = 6 and SCALE_LOG2 = 0 from its
  // fourth stage on, so both engines give the same bits for the same taps.
  localparam W0 = IN_W + GUARD + 1;
  localparam W3 = W0 + 3;
  localparam W4 = W0 + 4;
  localparam W5 = W0 + 5;
  localparam W6 = W0 + 6;

  // STAGE BUSES
  wire              replay_valid;
  wire              replay_first;
  wire [8*2*W3-1:0] replay_data;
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
  wire [8*2*W6-1:0] stage7_data;
  wire              stage8_valid;
  wire              stage8_first;
  wire [8*2*W6-1:0] stage8_data;
  wire              rot8_valid;
  wire              rot8_first;
  wire [8*2*W6-1:0] rot8_data;
  wire              stage9_valid;
  wire              stage9_first;
  wire [8*2*W6-1:0] stage9_data;

  // POSITION
  reg  [ POS_W-1:0] pos_reg;
  wire [ POS_W-1:0] pos_in = (s_valid && s_first) ? {POS_W{1'b0}} : pos_reg;
  wire              fresh = (pos_in < TAP_BEATS[POS_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg <= {POS_W{1'b0}};
    end else begin
      pos_reg <= pos_in + 1'b1;
    end
  end

  // TAP REPLAY
  // The eight tap beats of a block enter a ring that repeats them in every group of
  // eight positions. Beats 8 to 63 of the input are never read, because the first three
  // butterfly stages of the full engine only copy and rotate zeros there.
  reg [IN_BEAT_W-1:0] ring_reg[0:TAP_BEATS-1];
  wire [IN_BEAT_W-1:0] replay_beat = fresh ? s_data : ring_reg[TAP_BEATS-1];
  integer slot;

  always @(posedge clk) begin
    ring_reg[0] <= replay_beat;
    for (slot = 1; slot < TAP_BEATS; slot = slot + 1) begin
      ring_reg[slot] <= ring_reg[slot-1];
    end
  end

  assign replay_valid = s_valid;
  assign replay_first = s_first;

  genvar index;
  generate
    for (index = 0; index < 2 * LANES; index = index + 1) begin : g_input
      wire signed [IN_W-1:0] sample = replay_beat[index*IN_W+:IN_W];
      wire signed [  W3-1:0] sample_wide = {{(W3 - IN_W) {sample[IN_W-1]}}, sample};
      assign replay_data[index*W3+:W3] = sample_wide <<< GUARD;
    end
  endgenerate

  // TWIDDLE OF EACH GROUP
  agc_fft_twiddle #(
      .DW  (W3),
      .FINE(0),
      .CONJ(0)
  ) u_twiddle3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(replay_valid),
      .s_first(replay_first),
      .s_data (replay_data),
      .m_valid(twiddle3_valid),
      .m_first(twiddle3_first),
      .m_data (twiddle3_data)
  );

  // BUTTERFLY ACROSS BEATS
  agc_fft_sdf #(
      .STRIDE_LOG2(2),
      .IN_DW(W3),
      .OUT_DW(W4),
      .HALVE(0),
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
      .HALVE(0)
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
      .HALVE(0)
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
      .OUT_DW(W6),
      .HALVE(0),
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
      .IN_DW(W6),
      .OUT_DW(W6),
      .HALVE(0)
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
      .DW(W6),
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
      .IN_DW(W6),
      .OUT_DW(W6),
      .HALVE(0)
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
      .IN_DW(W6),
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

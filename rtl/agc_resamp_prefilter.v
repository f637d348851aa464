// Seven-tap spline prefilter of the derotated stream, one beat behind its input.
`include "agc_defs.vh"

module agc_resamp_prefilter (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          s_valid,
    input  wire [        `AGC_IDX_W-1:0] s_tag,
    input  wire                          s_restart,
    input  wire [       `AGC_BEAT_W-1:0] s_data,
    output reg                           m_valid,
    output reg  [        `AGC_IDX_W-1:0] m_tag,
    output reg                           m_restart,
    output reg  [`AGC_RESAMP_BEAT_W-1:0] m_data
);

  localparam LANES = `AGC_LANES;
  localparam SW = `AGC_SW;
  localparam SAMPLE_W = `AGC_SAMPLE_W;
  localparam BEAT_W = `AGC_BEAT_W;
  localparam IDX_W = `AGC_IDX_W;
  localparam GW = `AGC_RESAMP_GW;
  localparam SUM_W = SW + 1;
  localparam PRODUCT_W = 28;
  localparam ACC_W = 30;
  localparam ROUND_SHIFT = 12;
  localparam signed [ACC_W-1:0] ROUND_HALF = 30'sd2048;

  // Taps are the least-squares inverse of the cubic B-spline kernel over seven samples,
  // scaled by 2^15 / 6 so that the Farrow stage needs no division.
  localparam signed [15:0] TAP_0 = 16'sd9457;
  localparam signed [15:0] TAP_1 = -16'sd2531;
  localparam signed [15:0] TAP_2 = 16'sd669;
  localparam signed [15:0] TAP_3 = -16'sd157;

  // HISTORY
  reg [BEAT_W-1:0] current_reg;
  reg [BEAT_W-1:0] previous_reg;
  reg              current_full_reg;
  reg [ IDX_W-1:0] current_tag_reg;
  reg              current_restart_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      current_reg         <= {BEAT_W{1'b0}};
      previous_reg        <= {BEAT_W{1'b0}};
      current_full_reg    <= 1'b0;
      current_tag_reg     <= {IDX_W{1'b0}};
      current_restart_reg <= 1'b0;
    end else if (s_valid) begin
      current_reg         <= s_data;
      previous_reg        <= current_reg;
      current_full_reg    <= 1'b1;
      current_tag_reg     <= s_tag;
      current_restart_reg <= s_restart;
    end
  end

  // PRODUCTS
  // The window is the previous beat, the beat being filtered and the new input beat.
  // verilator lint_off UNUSEDSIGNAL
  // Only three samples of each neighbour beat reach the taps.
  wire [           3*BEAT_W-1:0] window = {s_data, current_reg, previous_reg};
  // verilator lint_on UNUSEDSIGNAL
  reg                            product_valid_reg;
  reg  [              IDX_W-1:0] product_tag_reg;
  reg                            product_restart_reg;
  reg  [LANES*2*4*PRODUCT_W-1:0] product_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
    end else begin
      product_valid_reg <= s_valid && current_full_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      product_tag_reg     <= current_tag_reg;
      product_restart_reg <= current_restart_reg;
    end
  end

  genvar lane;
  genvar part;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam CENTRE = LANES + lane;
        wire signed [SW-1:0] x_0 = window[CENTRE*SAMPLE_W+part*SW+:SW];
        wire signed [SW-1:0] x_m1 = window[(CENTRE-1)*SAMPLE_W+part*SW+:SW];
        wire signed [SW-1:0] x_p1 = window[(CENTRE+1)*SAMPLE_W+part*SW+:SW];
        wire signed [SW-1:0] x_m2 = window[(CENTRE-2)*SAMPLE_W+part*SW+:SW];
        wire signed [SW-1:0] x_p2 = window[(CENTRE+2)*SAMPLE_W+part*SW+:SW];
        wire signed [SW-1:0] x_m3 = window[(CENTRE-3)*SAMPLE_W+part*SW+:SW];
        wire signed [SW-1:0] x_p3 = window[(CENTRE+3)*SAMPLE_W+part*SW+:SW];
        wire signed [SUM_W-1:0] pair_1 = x_m1 + x_p1;
        wire signed [SUM_W-1:0] pair_2 = x_m2 + x_p2;
        wire signed [SUM_W-1:0] pair_3 = x_m3 + x_p3;
        localparam BASE = ((lane * 2 + part) * 4) * PRODUCT_W;

        always @(posedge clk) begin
          if (s_valid) begin
            product_reg[BASE+:PRODUCT_W]             <= x_0 * TAP_0;
            product_reg[BASE+PRODUCT_W+:PRODUCT_W]   <= pair_1 * TAP_1;
            product_reg[BASE+2*PRODUCT_W+:PRODUCT_W] <= pair_2 * TAP_2;
            product_reg[BASE+3*PRODUCT_W+:PRODUCT_W] <= pair_3 * TAP_3;
          end
        end
      end
    end
  endgenerate

  // SUM AND ROUND
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= product_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (product_valid_reg) begin
      m_tag     <= product_tag_reg;
      m_restart <= product_restart_reg;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sum
      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam BASE = ((lane * 2 + part) * 4) * PRODUCT_W;
        wire signed [PRODUCT_W-1:0] p_0 = product_reg[BASE+:PRODUCT_W];
        wire signed [PRODUCT_W-1:0] p_1 = product_reg[BASE+PRODUCT_W+:PRODUCT_W];
        wire signed [PRODUCT_W-1:0] p_2 = product_reg[BASE+2*PRODUCT_W+:PRODUCT_W];
        wire signed [PRODUCT_W-1:0] p_3 = product_reg[BASE+3*PRODUCT_W+:PRODUCT_W];
        wire signed [ACC_W-1:0] total = {{(ACC_W - PRODUCT_W) {p_0[PRODUCT_W-1]}}, p_0} +
            {{(ACC_W - PRODUCT_W) {p_1[PRODUCT_W-1]}}, p_1} +
            {{(ACC_W - PRODUCT_W) {p_2[PRODUCT_W-1]}}, p_2} +
            {{(ACC_W - PRODUCT_W) {p_3[PRODUCT_W-1]}}, p_3} + ROUND_HALF;
        // verilator lint_off UNUSEDSIGNAL
        // The sum is bounded by 16171 * 2048 / 4096, so the top bits are sign copies.
        wire signed [ACC_W-1:0] shifted = total >>> ROUND_SHIFT;
        // verilator lint_on UNUSEDSIGNAL

        always @(posedge clk) begin
          if (product_valid_reg) begin
            m_data[(lane*2+part)*GW+:GW] <= shifted[GW-1:0];
          end
        end
      end
    end
  endgenerate

endmodule

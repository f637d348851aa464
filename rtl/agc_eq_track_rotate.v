// Rotation of one transformed chip bin by the GI phase, rounded and saturated to 18 bits.
module agc_eq_track_rotate #(
    parameter IN_W = 19
) (
    input  wire              clk,
    input  wire [2*IN_W-1:0] in_bin,   // {Q, I}, 2^8 is one
    input  wire [      15:0] rot_cos,  // 2^14 is one
    input  wire [      15:0] rot_sin,
    output reg  [      35:0] out_bin   // {Q, I}, 2^8 is one
);

  localparam LOW_W = 8;  // unsigned low part of cos and sin
  localparam HIGH_W = 16 - LOW_W;
  localparam PART_W = IN_W + LOW_W + 1;
  localparam SUM_W = IN_W + 16 + 2;
  localparam FRAC = 14;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (FRAC - 1);
  localparam signed [SUM_W-1:0] OUT_MAX = 131071;
  localparam signed [SUM_W-1:0] OUT_MIN = -131072;

  // PARTIAL PRODUCTS
  // cos and sin are split at bit LOW_W, so each stage holds one narrow multiply and the
  // halves meet again in the sums, as in the FFT twiddle.
  wire signed [IN_W-1:0] x_i = in_bin[IN_W-1:0];
  wire signed [IN_W-1:0] x_q = in_bin[2*IN_W-1:IN_W];
  wire signed [LOW_W:0] c_low = {1'b0, rot_cos[LOW_W-1:0]};
  wire signed [LOW_W:0] s_low = {1'b0, rot_sin[LOW_W-1:0]};
  wire signed [HIGH_W-1:0] c_high = rot_cos[15:LOW_W];
  wire signed [HIGH_W-1:0] s_high = rot_sin[15:LOW_W];
  reg signed [PART_W-1:0] ic_low_reg;
  reg signed [PART_W-1:0] qs_low_reg;
  reg signed [PART_W-1:0] qc_low_reg;
  reg signed [PART_W-1:0] is_low_reg;
  reg signed [PART_W-1:0] ic_high_reg;
  reg signed [PART_W-1:0] qs_high_reg;
  reg signed [PART_W-1:0] qc_high_reg;
  reg signed [PART_W-1:0] is_high_reg;

  always @(posedge clk) begin
    ic_low_reg  <= x_i * c_low;
    qs_low_reg  <= x_q * s_low;
    qc_low_reg  <= x_q * c_low;
    is_low_reg  <= x_i * s_low;
    ic_high_reg <= x_i * c_high;
    qs_high_reg <= x_q * s_high;
    qc_high_reg <= x_q * c_high;
    is_high_reg <= x_i * s_high;
  end

  // SUMS
  function signed [SUM_W-1:0] widen;
    input signed [PART_W-1:0] value;
    begin
      widen = {{(SUM_W - PART_W) {value[PART_W-1]}}, value};
    end
  endfunction

  wire signed [SUM_W-1:0] re_high = (widen(ic_high_reg) - widen(qs_high_reg)) <<< LOW_W;
  wire signed [SUM_W-1:0] im_high = (widen(qc_high_reg) + widen(is_high_reg)) <<< LOW_W;
  wire signed [SUM_W-1:0] re_sum = widen(ic_low_reg) - widen(qs_low_reg) + re_high + ROUND;
  wire signed [SUM_W-1:0] im_sum = widen(qc_low_reg) + widen(is_low_reg) + im_high + ROUND;
  reg signed  [SUM_W-1:0] re_sum_reg;
  reg signed  [SUM_W-1:0] im_sum_reg;

  always @(posedge clk) begin
    re_sum_reg <= re_sum;
    im_sum_reg <= im_sum;
  end

  // ROUNDING AND SATURATION
  /* verilator lint_off UNUSEDSIGNAL */  // the fraction bits go with the rounding
  wire signed [SUM_W-1:0] re_scaled = re_sum_reg >>> FRAC;
  wire signed [SUM_W-1:0] im_scaled = im_sum_reg >>> FRAC;
  /* verilator lint_on UNUSEDSIGNAL */

  function [17:0] sat18;
    input signed [SUM_W-1:0] value;
    begin
      if (value > OUT_MAX) begin
        sat18 = 18'h1ffff;
      end else if (value < OUT_MIN) begin
        sat18 = 18'h20000;
      end else begin
        sat18 = value[17:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    out_bin <= {sat18(im_scaled), sat18(re_scaled)};
  end

endmodule

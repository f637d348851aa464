// Three-point fit, loop filters and divider of one chain.
`include "agc_defs.vh"

module agc_timing_regress_fit (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             clear,
    input  wire       [                7:0] cfg_w1,
    input  wire       [                7:0] cfg_w2,
    input  wire                             s1_valid,
    input  wire       [  `AGC_TR_XC3_W-1:0] s1_xc3,
    input  wire                             s2_valid,
    input  wire       [  `AGC_TR_XC3_W-1:0] s2_xc3,
    input  wire                             read_stage,  // stage whose states are divided
    output reg signed [`AGC_TR_STAGE_W-1:0] value        // seven cycles after read_stage
);

  localparam XC_W = `AGC_TR_XC_W;
  localparam PAIRS = 6;
  localparam SPLIT_W = 9;
  localparam PART_W = XC_W + SPLIT_W + 1;
  localparam YH_W = PART_W + SPLIT_W;
  localparam TERM_W = 40;
  localparam DIFF_W = TERM_W + 1;
  localparam GAIN_W = 9;
  localparam SCALED_W = DIFF_W + GAIN_W + 1;
  localparam MAG_W = TERM_W - 1;
  localparam NORM_W = 20;
  localparam LEAD_W = 6;
  localparam QUOT_W = `AGC_TR_FRAC_BITS;
  localparam DIGIT_W = 3;  // quotient bits per divider stage
  localparam DIGITS = 7;
  localparam TRIAL_W = NORM_W + 4;
  localparam DIV_STAGES = 4;
  localparam [`AGC_TR_STAGE_W-1:0] LIMIT = 1 << (`AGC_TR_FRAC_BITS - 1);

  // INPUT SELECT
  reg                     in_valid_reg;
  reg                     in_stage_reg;
  reg [`AGC_TR_XC3_W-1:0] in_xc3_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s1_valid | s2_valid;
    end
  end

  always @(posedge clk) begin
    in_stage_reg <= s2_valid;
    in_xc3_reg   <= s2_valid ? s2_xc3 : s1_xc3;
  end

  wire signed [        XC_W-1:0] i_minus = in_xc3_reg[XC_W-1:0];
  wire signed [        XC_W-1:0] q_minus = in_xc3_reg[2*XC_W-1:XC_W];
  wire signed [        XC_W-1:0] i_zero = in_xc3_reg[3*XC_W-1:2*XC_W];
  wire signed [        XC_W-1:0] q_zero = in_xc3_reg[4*XC_W-1:3*XC_W];
  wire signed [        XC_W-1:0] i_plus = in_xc3_reg[5*XC_W-1:4*XC_W];
  wire signed [        XC_W-1:0] q_plus = in_xc3_reg[6*XC_W-1:5*XC_W];

  // PARTIAL PRODUCTS
  // Each 18x18 product is split at bit 9 of its second factor and summed in the next stage,
  // because a whole product with the fan-out of the shared centre sample misses the clock.
  wire        [  PAIRS*XC_W-1:0] factor_a = {q_plus, i_plus, q_zero, i_zero, q_minus, i_minus};
  wire        [  PAIRS*XC_W-1:0] factor_b = {q_zero, i_zero, q_zero, i_zero, q_zero, i_zero};

  reg                            prod_valid_reg;
  reg                            prod_stage_reg;
  reg         [PAIRS*PART_W-1:0] prod_high_reg;
  reg         [PAIRS*PART_W-1:0] prod_low_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    prod_stage_reg <= in_stage_reg;
  end

  wire [PAIRS*YH_W-1:0] term_all;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire signed [XC_W-1:0] a = factor_a[pair*XC_W+:XC_W];
      wire signed [XC_W-SPLIT_W-1:0] b_high = factor_b[pair*XC_W+SPLIT_W+:XC_W-SPLIT_W];
      wire signed [SPLIT_W:0] b_low = {1'b0, factor_b[pair*XC_W+:SPLIT_W]};
      wire signed [PART_W-1:0] high = a * b_high;
      wire signed [PART_W-1:0] low = a * b_low;
      wire [PART_W-1:0] high_reg = prod_high_reg[pair*PART_W+:PART_W];
      wire [PART_W-1:0] low_reg = prod_low_reg[pair*PART_W+:PART_W];

      always @(posedge clk) begin
        prod_high_reg[pair*PART_W+:PART_W] <= high;
        prod_low_reg[pair*PART_W+:PART_W]  <= low;
      end

      assign term_all[pair*YH_W+:YH_W] = {high_reg, {SPLIT_W{1'b0}}} +
          {{SPLIT_W{low_reg[PART_W-1]}}, low_reg};
    end
  endgenerate

  // INNER PRODUCTS
  reg                   yh_valid_reg;
  reg                   yh_stage_reg;
  reg signed [YH_W-1:0] yh_minus_reg;
  reg signed [YH_W-1:0] yh_zero_reg;
  reg signed [YH_W-1:0] yh_plus_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      yh_valid_reg <= 1'b0;
    end else begin
      yh_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    yh_stage_reg <= prod_stage_reg;
    yh_minus_reg <= term_all[0*YH_W+:YH_W] + term_all[1*YH_W+:YH_W];
    yh_zero_reg  <= term_all[2*YH_W+:YH_W] + term_all[3*YH_W+:YH_W];
    yh_plus_reg  <= term_all[4*YH_W+:YH_W] + term_all[5*YH_W+:YH_W];
  end

  // SLOPE AND CURVATURE
  wire signed [TERM_W-1:0] yh_minus_wide = {{(TERM_W - YH_W) {yh_minus_reg[YH_W-1]}}, yh_minus_reg};
  wire signed [TERM_W-1:0] yh_zero_wide = {{(TERM_W - YH_W) {yh_zero_reg[YH_W-1]}}, yh_zero_reg};
  wire signed [TERM_W-1:0] yh_plus_wide = {{(TERM_W - YH_W) {yh_plus_reg[YH_W-1]}}, yh_plus_reg};

  reg term_valid_reg;
  reg term_stage_reg;
  reg signed [TERM_W-1:0] slope_reg;
  reg signed [TERM_W-1:0] curve_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      term_valid_reg <= 1'b0;
    end else begin
      term_valid_reg <= yh_valid_reg;
    end
  end

  always @(posedge clk) begin
    term_stage_reg <= yh_stage_reg;
    slope_reg      <= yh_plus_wide - yh_minus_wide;
    curve_reg      <= (yh_zero_wide <<< 1) - yh_minus_wide - yh_plus_wide;
  end

  // FILTER STATES, index 0 for stage 1 and 1 for stage 2
  reg signed  [TERM_W-1:0] slope_state_reg                               [0:1];
  reg signed  [TERM_W-1:0] curve_state_reg                               [0:1];
  reg         [       1:0] first_reg;

  // FILTER ERROR
  reg                      error_valid_reg;
  reg                      error_stage_reg;
  reg                      error_first_reg;
  reg signed  [TERM_W-1:0] error_slope_reg;
  reg signed  [TERM_W-1:0] error_curve_reg;
  reg signed  [DIFF_W-1:0] slope_diff_reg;
  reg signed  [DIFF_W-1:0] curve_diff_reg;

  wire signed [TERM_W-1:0] slope_state = slope_state_reg[term_stage_reg];
  wire signed [TERM_W-1:0] curve_state = curve_state_reg[term_stage_reg];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      error_valid_reg <= 1'b0;
    end else begin
      error_valid_reg <= term_valid_reg;
    end
  end

  always @(posedge clk) begin
    error_stage_reg <= term_stage_reg;
    error_first_reg <= first_reg[term_stage_reg];
    error_slope_reg <= slope_reg;
    error_curve_reg <= curve_reg;
    slope_diff_reg  <= {slope_reg[TERM_W-1], slope_reg} - {slope_state[TERM_W-1], slope_state};
    curve_diff_reg  <= {curve_reg[TERM_W-1], curve_reg} - {curve_state[TERM_W-1], curve_state};
  end

  // FILTER GAIN
  // The gains are registered to keep the configuration port off the multiplier path.
  reg signed [GAIN_W:0] gain1_reg;
  reg signed [GAIN_W:0] gain2_reg;

  always @(posedge clk) begin
    gain1_reg <= $signed({1'b0, 9'd256 - {1'b0, cfg_w1}});
    gain2_reg <= $signed({1'b0, 9'd256 - {1'b0, cfg_w2}});
  end

  reg                       gain_valid_reg;
  reg                       gain_stage_reg;
  reg                       gain_first_reg;
  reg signed [  TERM_W-1:0] gain_slope_reg;
  reg signed [  TERM_W-1:0] gain_curve_reg;
  reg signed [SCALED_W-1:0] slope_scaled_reg;
  reg signed [SCALED_W-1:0] curve_scaled_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      gain_valid_reg <= 1'b0;
    end else begin
      gain_valid_reg <= error_valid_reg;
    end
  end

  always @(posedge clk) begin
    gain_stage_reg   <= error_stage_reg;
    gain_first_reg   <= error_first_reg;
    gain_slope_reg   <= error_slope_reg;
    gain_curve_reg   <= error_curve_reg;
    slope_scaled_reg <= slope_diff_reg * gain1_reg;
    curve_scaled_reg <= curve_diff_reg * gain2_reg;
  end

  // FILTER UPDATE
  // The eight-bit shift of a convex step always lands between the state and the new term,
  // so the sum fits the state width and the top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] slope_step = slope_scaled_reg >>> 8;
  wire signed [SCALED_W-1:0] curve_step = curve_scaled_reg >>> 8;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      first_reg          <= 2'b11;
      slope_state_reg[0] <= {TERM_W{1'b0}};
      slope_state_reg[1] <= {TERM_W{1'b0}};
      curve_state_reg[0] <= {TERM_W{1'b0}};
      curve_state_reg[1] <= {TERM_W{1'b0}};
    end else if (gain_valid_reg) begin
      first_reg[gain_stage_reg] <= 1'b0;
      if (gain_first_reg) begin
        slope_state_reg[gain_stage_reg] <= gain_slope_reg;
        curve_state_reg[gain_stage_reg] <= gain_curve_reg;
      end else begin
        slope_state_reg[gain_stage_reg] <= slope_state_reg[gain_stage_reg] + slope_step[TERM_W-1:0];
        curve_state_reg[gain_stage_reg] <= curve_state_reg[gain_stage_reg] + curve_step[TERM_W-1:0];
      end
    end
  end

  // DIVIDER: SIGN, CLAMP AND LEADING ONE
  // The clamp compares the signed slope with the curvature, so the magnitude is not on its
  // path. A curvature of zero or less gives no peak, whatever the clamp says.
  wire signed [TERM_W-1:0] read_slope = slope_state_reg[read_stage];
  wire signed [TERM_W-1:0] read_curve = curve_state_reg[read_stage];
  wire signed [  TERM_W:0] slope_above = {read_slope[TERM_W-1], read_slope} -
      {read_curve[TERM_W-1], read_curve};
  wire signed [  TERM_W:0] slope_below = {read_slope[TERM_W-1], read_slope} +
      {read_curve[TERM_W-1], read_curve};
  wire                     read_clamp = read_slope[TERM_W-1] ?
      (slope_below[TERM_W] || slope_below == {(TERM_W + 1) {1'b0}}) : !slope_above[TERM_W];
  // The top bit is set only by a slope of -2^39, which is clamped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_W-1:0] read_magnitude = read_slope[TERM_W-1] ? -read_slope : read_slope;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LEAD_W-1:0] lead;
  integer bit_index;

  always @(*) begin
    lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < MAG_W; bit_index = bit_index + 1) begin
      if (read_curve[bit_index]) begin
        lead = bit_index[LEAD_W-1:0];
      end
    end
  end

  reg              lead_negative_reg;
  reg              lead_no_peak_reg;
  reg              lead_clamp_reg;
  reg [ MAG_W-1:0] lead_slope_reg;
  reg [ MAG_W-1:0] lead_curve_reg;
  reg [LEAD_W-1:0] lead_shift_reg;

  always @(posedge clk) begin
    lead_negative_reg <= read_slope[TERM_W-1];
    lead_no_peak_reg  <= read_curve[TERM_W-1] | (read_curve == {TERM_W{1'b0}});
    lead_clamp_reg    <= read_clamp;
    lead_slope_reg    <= read_magnitude[MAG_W-1:0];
    lead_curve_reg    <= read_curve[MAG_W-1:0];
    lead_shift_reg    <= (MAG_W - 1) - lead;
  end

  // DIVIDER: NORMALIZE
  // Bits shifted out of the slope matter only when it is clamped anyway.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAG_W-1:0] slope_norm = lead_slope_reg << lead_shift_reg;
  wire [MAG_W-1:0] curve_norm = lead_curve_reg << lead_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [NORM_W-1:0] div_num_reg[0:DIV_STAGES];
  reg [NORM_W-1:0] div_den_reg[0:DIV_STAGES];
  reg [QUOT_W-1:0] div_quot_reg[0:DIV_STAGES];
  reg [DIV_STAGES:0] div_negative_reg;
  reg [DIV_STAGES:0] div_no_peak_reg;
  reg [DIV_STAGES:0] div_clamp_reg;

  always @(posedge clk) begin
    div_num_reg[0]      <= slope_norm[MAG_W-1-:NORM_W];
    div_den_reg[0]      <= curve_norm[MAG_W-1-:NORM_W];
    div_quot_reg[0]     <= {QUOT_W{1'b0}};
    div_negative_reg[0] <= lead_negative_reg;
    div_no_peak_reg[0]  <= lead_no_peak_reg;
    div_clamp_reg[0]    <= lead_clamp_reg;
  end

  // DIVIDER: RADIX-8 STEPS
  // Each stage finds three quotient bits at once. The digit is the largest k with
  // 8 r >= k q, found by seven subtractions side by side, and it selects the remainder
  // 8 r - k q. The bits are those of three restoring steps, with one subtraction on the
  // path instead of three in a chain. The quotient bit of weight 2^12 is set only when
  // truncation makes p equal to q. The digits then give 4095 instead of 4096, which
  // rounds to the same 2048, so that bit is left out.
  genvar stage;
  genvar multiple;
  generate
    for (stage = 0; stage < DIV_STAGES; stage = stage + 1) begin : g_div
      wire [TRIAL_W-1:0] scaled = {1'b0, div_num_reg[stage], 3'b000};
      wire [TRIAL_W-1:0] den = {4'b0000, div_den_reg[stage]};
      wire [TRIAL_W-1:0] trial   [1:DIGITS];
      wire [ DIGITS:1] reached;  // 8 r >= k q, true for every k up to the digit

      assign trial[1] = scaled - den;
      assign trial[2] = scaled - (den << 1);
      assign trial[3] = scaled - (den << 1) - den;
      assign trial[4] = scaled - (den << 2);
      assign trial[5] = scaled - (den << 2) - den;
      assign trial[6] = scaled - (den << 2) - (den << 1);
      assign trial[7] = scaled - (den << 3) + den;

      for (multiple = 1; multiple <= DIGITS; multiple = multiple + 1) begin : g_multiple
        assign reached[multiple] = !trial[multiple][TRIAL_W-1];
      end

      reg     [NORM_W-1:0] remainder;
      reg     [QUOT_W-1:0] quotient;
      integer              digit;

      always @(*) begin
        remainder = reached[1] ? {NORM_W{1'b0}} : scaled[NORM_W-1:0];
        for (digit = 1; digit < DIGITS; digit = digit + 1) begin
          if (reached[digit] && !reached[digit+1]) begin
            remainder = remainder | trial[digit][NORM_W-1:0];
          end
        end
        if (reached[DIGITS]) begin
          remainder = remainder | trial[DIGITS][NORM_W-1:0];
        end
        quotient = div_quot_reg[stage];
        quotient[QUOT_W-1-DIGIT_W*stage-:DIGIT_W] = {
          reached[4],
          reached[6] | (reached[2] & !reached[4]),
          reached[7] | (reached[5] & !reached[6]) | (reached[3] & !reached[4]) |
              (reached[1] & !reached[2])
        };
      end

      always @(posedge clk) begin
        div_num_reg[stage+1]      <= remainder;
        div_den_reg[stage+1]      <= div_den_reg[stage];
        div_quot_reg[stage+1]     <= quotient;
        div_negative_reg[stage+1] <= div_negative_reg[stage];
        div_no_peak_reg[stage+1]  <= div_no_peak_reg[stage];
        div_clamp_reg[stage+1]    <= div_clamp_reg[stage];
      end
    end
  endgenerate

  // ROUND, CLAMP AND SIGN
  wire [QUOT_W-1:0] quotient_half = {1'b0, div_quot_reg[DIV_STAGES][QUOT_W-1:1]};
  wire [QUOT_W-1:0] rounded = quotient_half + {{(QUOT_W - 1) {1'b0}}, div_quot_reg[DIV_STAGES][0]};
  wire [`AGC_TR_STAGE_W-1:0] magnitude = div_clamp_reg[DIV_STAGES] ? LIMIT : {1'b0, rounded};

  always @(posedge clk) begin
    if (div_no_peak_reg[DIV_STAGES]) begin
      value <= {`AGC_TR_STAGE_W{1'b0}};
    end else if (div_negative_reg[DIV_STAGES]) begin
      value <= -magnitude;
    end else begin
      value <= magnitude;
    end
  end

endmodule

// Drift-noise scale of one band-edge lane and chain, D = p / sqrt(p^2 + A R^2 |z|^2).
module agc_fw_track_drift (
    input wire clk,

    input  wire [15:0] ratio,    // R, UQ1.15, four cycles ahead of the power
    input  wire [34:0] power,    // p = max(|z|^2, 1/64), Q4.30
    input  wire [34:0] square,   // |z|^2, Q4.30, with the power
    input  wire        floored,  // |z|^2 below 1/64, with the power
    // A = mantissa 2^-15 2^exponent, one cycle after the power; a zero mantissa is A = 0
    input  wire [23:0] level,
    output reg  [16:0] scale     // D, UQ1.16, eleven cycles after the power
);

  // Floats below hold an 18-bit mantissa in [1, 2) (UQ1.17) and a signed exponent.
  localparam M_W = 18;
  localparam X_W = 10;
  localparam [36:0] THREE = 37'd3 << 34;
  localparam [16:0] ONE = 17'h10000;

  integer index;

  // RATIO SQUARED
  reg [3:0] r_lead;
  reg [15:0] r1_mant_reg;
  reg [3:0] r1_lead_reg;
  reg r1_zero_reg;

  always @* begin
    r_lead = 4'd0;
    for (index = 0; index < 16; index = index + 1) begin
      if (ratio[index]) begin
        r_lead = index[3:0];
      end
    end
  end

  always @(posedge clk) begin
    r1_mant_reg <= ratio << (4'd15 - r_lead);
    r1_lead_reg <= r_lead;
    r1_zero_reg <= ratio == 16'd0;
  end

  /* verilator lint_off UNUSEDSIGNAL */  // bits below the mantissa
  reg [31:0] r2_square_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [3:0] r2_lead_reg;
  reg r2_zero_reg;

  always @(posedge clk) begin
    r2_square_reg <= r1_mant_reg * r1_mant_reg;
    r2_lead_reg   <= r1_lead_reg;
    r2_zero_reg   <= r1_zero_reg;
  end

  // R^2 = square 2^-30 2^(2 lead - 30)
  reg [M_W-1:0] r3_mant_reg;
  reg signed [X_W-1:0] r3_exp_reg;
  reg r3_zero_reg;
  reg [M_W-1:0] r4_mant_reg;
  reg signed [X_W-1:0] r4_exp_reg;
  reg r4_zero_reg;
  reg [M_W-1:0] r5_mant_reg;
  reg signed [X_W-1:0] r5_exp_reg;
  reg r5_zero_reg;
  wire signed [X_W-1:0] r2_exp = $signed({5'd0, r2_lead_reg, 1'b0}) - 10'sd30;

  always @(posedge clk) begin
    if (r2_square_reg[31]) begin
      r3_mant_reg <= r2_square_reg[31:14];
      r3_exp_reg  <= r2_exp + 10'sd1;
    end else begin
      r3_mant_reg <= r2_square_reg[30:13];
      r3_exp_reg  <= r2_exp;
    end
    r3_zero_reg <= r2_zero_reg;
    r4_mant_reg <= r3_mant_reg;
    r4_exp_reg  <= r3_exp_reg;
    r4_zero_reg <= r3_zero_reg;
    r5_mant_reg <= r4_mant_reg;
    r5_exp_reg  <= r4_exp_reg;
    r5_zero_reg <= r4_zero_reg;
  end

  // STAGE 1: POWER AND u = |z|^2 / p AS FLOATS
  // p lies in [2^-6, 4], and u is one unless the power was floored, where it is 64 |z|^2.
  reg [5:0] p_lead;
  reg [4:0] u_lead;

  always @* begin
    p_lead = 6'd0;
    for (index = 0; index < 35; index = index + 1) begin
      if (power[index]) begin
        p_lead = index[5:0];
      end
    end
    u_lead = 5'd0;
    for (index = 0; index < 24; index = index + 1) begin
      if (square[index]) begin
        u_lead = index[4:0];
      end
    end
  end

  // The bits below the mantissas are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [34:0] p_wide = power << (6'd34 - p_lead);
  wire [40:0] u_wide = {square[23:0], 17'd0} << (5'd23 - u_lead);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [M_W-1:0] s1_p_mant_reg;
  reg signed [X_W-1:0] s1_p_exp_reg;
  reg [M_W-1:0] s1_u_mant_reg;
  reg signed [X_W-1:0] s1_u_exp_reg;
  reg s1_u_zero_reg;

  always @(posedge clk) begin
    s1_p_mant_reg <= p_wide[34:17];
    s1_p_exp_reg  <= $signed({4'd0, p_lead}) - 10'sd30;
    if (floored) begin
      s1_u_mant_reg <= u_wide[40:23];
      s1_u_exp_reg  <= $signed({5'd0, u_lead}) - 10'sd24;
      s1_u_zero_reg <= square[23:0] == 24'd0;
    end else begin
      s1_u_mant_reg <= 18'h20000;
      s1_u_exp_reg  <= 10'sd0;
      s1_u_zero_reg <= 1'b0;
    end
  end

  // STAGE 2: R^2 u
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the mantissa
  wire [2*M_W-1:0] ru_product = r5_mant_reg * s1_u_mant_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [M_W-1:0] s2_mant_reg;
  reg signed [X_W-1:0] s2_exp_reg;
  reg s2_zero_reg;
  reg [M_W-1:0] s2_p_mant_reg;
  reg signed [X_W-1:0] s2_p_exp_reg;

  always @(posedge clk) begin
    if (ru_product[35]) begin
      s2_mant_reg <= ru_product[35:18];
      s2_exp_reg  <= r5_exp_reg + s1_u_exp_reg + 10'sd1;
    end else begin
      s2_mant_reg <= ru_product[34:17];
      s2_exp_reg  <= r5_exp_reg + s1_u_exp_reg;
    end
    s2_zero_reg   <= r5_zero_reg || s1_u_zero_reg;
    s2_p_mant_reg <= s1_p_mant_reg;
    s2_p_exp_reg  <= s1_p_exp_reg;
  end

  // STAGE 3: b = A R^2 u
  // The level comes from a memory, so it is registered before any logic.
  reg [23:0] level_reg;

  always @(posedge clk) begin
    level_reg <= level;
  end

  wire [15:0] level_mant = level_reg[15:0];
  wire signed [X_W-1:0] level_exp = {{(X_W - 8) {level_reg[23]}}, level_reg[23:16]};
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the mantissa
  wire [33:0] b_product = level_mant * s2_mant_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [M_W-1:0] s3_mant_reg;
  reg signed [X_W-1:0] s3_exp_reg;
  reg s3_zero_reg;
  reg [M_W-1:0] s3_p_mant_reg;
  reg signed [X_W-1:0] s3_p_exp_reg;

  always @(posedge clk) begin
    if (b_product[33]) begin
      s3_mant_reg <= b_product[33:16];
      s3_exp_reg  <= s2_exp_reg + level_exp + 10'sd1;
    end else begin
      s3_mant_reg <= b_product[32:15];
      s3_exp_reg  <= s2_exp_reg + level_exp;
    end
    s3_zero_reg   <= s2_zero_reg || !level_mant[15];
    s3_p_mant_reg <= s2_p_mant_reg;
    s3_p_exp_reg  <= s2_p_exp_reg;
  end

  // STAGE 4: s = p + b
  wire signed [X_W:0] exp_diff = s3_exp_reg - s3_p_exp_reg;
  wire b_larger = !s3_zero_reg && !exp_diff[X_W];
  wire [X_W:0] shift_wide = b_larger ? exp_diff : -exp_diff;
  wire [4:0] shift = (shift_wide > 11'd18) ? 5'd19 : shift_wide[4:0];
  wire [M_W-1:0] greater = b_larger ? s3_mant_reg : s3_p_mant_reg;
  wire [M_W-1:0] lesser_full = b_larger ? s3_p_mant_reg : s3_mant_reg;
  wire [M_W-1:0] lesser = s3_zero_reg ? {M_W{1'b0}} : lesser_full >> shift;
  wire signed [X_W-1:0] greater_exp = b_larger ? s3_exp_reg : s3_p_exp_reg;
  wire [M_W:0] sum = {1'b0, greater} + {1'b0, lesser};
  reg [M_W-1:0] s4_mant_reg;
  reg signed [X_W-1:0] s4_exp_reg;
  reg s4_zero_reg;
  reg [M_W-1:0] s4_p_mant_reg;
  reg signed [X_W-1:0] s4_p_exp_reg;

  always @(posedge clk) begin
    if (sum[M_W]) begin
      s4_mant_reg <= sum[M_W:1];
      s4_exp_reg  <= greater_exp + 10'sd1;
    end else begin
      s4_mant_reg <= sum[M_W-1:0];
      s4_exp_reg  <= greater_exp;
    end
    s4_zero_reg   <= s3_zero_reg;
    s4_p_mant_reg <= s3_p_mant_reg;
    s4_p_exp_reg  <= s3_p_exp_reg;
  end

  // STAGE 5: x = p s
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the mantissa
  reg [2*M_W-1:0] s5_x_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [X_W-1:0] s5_exp_reg;
  reg s5_zero_reg;
  reg [M_W-1:0] s5_p_mant_reg;
  reg signed [X_W-1:0] s5_p_exp_reg;

  always @(posedge clk) begin
    s5_x_reg      <= s4_p_mant_reg * s4_mant_reg;
    s5_exp_reg    <= s4_p_exp_reg + s4_exp_reg;
    s5_zero_reg   <= s4_zero_reg;
    s5_p_mant_reg <= s4_p_mant_reg;
    s5_p_exp_reg  <= s4_p_exp_reg;
  end

  // STAGE 6: SEED
  // x = m' 2^(2 h) with m' in [1, 4), and the seed is 1 / sqrt(m') from the table.
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the mantissa
  wire [M_W-1:0] x_mant = s5_x_reg[35] ? s5_x_reg[35:18] : s5_x_reg[34:17];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [X_W-1:0] x_exp = s5_exp_reg + (s5_x_reg[35] ? 10'sd1 : 10'sd0);
  wire x_odd = x_exp[0];
  wire signed [X_W-1:0] x_even = x_exp - (x_odd ? 10'sd1 : 10'sd0);
  wire [14:0] seed;

  agc_fw_track_rsqrt_rom u_seed (
      .addr({x_odd, x_mant[16:10]}),
      .seed(seed)
  );

  reg [14:0] s6_seed_reg;
  reg [M_W-1:0] s6_root_reg;  // m', UQ2.16
  reg signed [X_W-1:0] s6_half_reg;
  reg s6_zero_reg;
  reg [M_W-1:0] s6_p_mant_reg;
  reg signed [X_W-1:0] s6_p_exp_reg;

  always @(posedge clk) begin
    s6_seed_reg   <= seed;
    s6_root_reg   <= x_odd ? x_mant : {1'b0, x_mant[M_W-1:1]};
    s6_half_reg   <= x_even >>> 1;
    s6_zero_reg   <= s5_zero_reg;
    s6_p_mant_reg <= s5_p_mant_reg;
    s6_p_exp_reg  <= s5_p_exp_reg;
  end

  // STAGES 7 TO 10: NEWTON STEP y (3 - m' y^2) / 2, TIMES p
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the mantissa
  reg [29:0] s7_seed_sq_reg;
  reg [32:0] s7_py_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [M_W-1:0] s7_root_reg;
  reg signed [X_W-1:0] s7_half_reg;
  reg s7_zero_reg;
  reg signed [X_W-1:0] s7_p_exp_reg;

  always @(posedge clk) begin
    s7_seed_sq_reg <= s6_seed_reg * s6_seed_reg;
    s7_py_reg      <= s6_p_mant_reg * s6_seed_reg;
    s7_root_reg    <= s6_root_reg;
    s7_half_reg    <= s6_half_reg;
    s7_zero_reg    <= s6_zero_reg;
    s7_p_exp_reg   <= s6_p_exp_reg;
  end

  reg [35:0] s8_t_reg;
  reg [M_W-1:0] s8_py_reg;
  reg signed [X_W-1:0] s8_half_reg;
  reg s8_zero_reg;
  reg signed [X_W-1:0] s8_p_exp_reg;

  always @(posedge clk) begin
    s8_t_reg     <= s7_root_reg * s7_seed_sq_reg[29:12];
    s8_py_reg    <= s7_py_reg[32:15];
    s8_half_reg  <= s7_half_reg;
    s8_zero_reg  <= s7_zero_reg;
    s8_p_exp_reg <= s7_p_exp_reg;
  end

  // m' y^2 lies within 2^-7 of one, so (3 - m' y^2) / 2 fits UQ1.19.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [36:0] correction = THREE - {1'b0, s8_t_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [19:0] s9_c_reg;
  reg [M_W-1:0] s9_py_reg;
  reg [X_W:0] s9_shift_reg;
  reg s9_zero_reg;

  always @(posedge clk) begin
    s9_c_reg     <= correction[35:16];
    s9_py_reg    <= s8_py_reg;
    s9_shift_reg <= 11'sd20 + s8_half_reg - s8_p_exp_reg;
    s9_zero_reg  <= s8_zero_reg;
  end

  reg [37:0] s10_d_reg;  // UQ2.36 before the exponent
  reg [X_W:0] s10_shift_reg;
  reg s10_zero_reg;

  always @(posedge clk) begin
    s10_d_reg     <= s9_py_reg * s9_c_reg;
    s10_shift_reg <= s9_shift_reg;
    s10_zero_reg  <= s9_zero_reg;
  end

  // STAGE 11: D = p y 2^(e_p - h), rounded to UQ1.16
  // x is at least p^2, so the shift is at least 19, and a D that rounds above one is one.
  wire [ 5:0] d_shift = (s10_shift_reg[X_W] || s10_shift_reg > 11'd40) ? 6'd40 : s10_shift_reg[5:0];
  wire [38:0] d_half = {38'd0, 1'b1} << (d_shift - 6'd1);
  /* verilator lint_off UNUSEDSIGNAL */  // the shift is at least 19
  wire [38:0] d_rounded = ({1'b0, s10_d_reg} + d_half) >> d_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (s10_zero_reg || d_rounded[19:0] > {3'd0, ONE}) begin
      scale <= ONE;
    end else begin
      scale <= d_rounded[16:0];
    end
  end

endmodule

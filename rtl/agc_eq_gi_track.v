// Guard-interval correlation, error variance and phase loop of one stream.
`include "agc_defs.vh"

module agc_eq_gi_track (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [            5:0] in_beat,
    input  wire [          255:0] in_y,           // 8 x {Q, I}, 2^10 is unit amplitude
    input  wire [`AGC_GI_LEN-1:0] in_gi_seq,
    input  wire [            3:0] in_phase_gain,
    input  wire                   in_block0,
    output reg                    gi_done,
    output reg                    gi_missed,
    output reg  [           23:0] gi_err_var,     // 2^-20 of the symbol energy
    output reg                    rot_ready,
    output reg  [           15:0] rot_cos,        // 2^14 is one
    output reg  [           15:0] rot_sin
);

  localparam LANES = `AGC_LANES;
  localparam [5:0] BEAT_LATCH = 6'd40;
  localparam [5:0] BEAT_GI_FIRST = 6'd56;
  localparam [5:0] BEAT_GI_LAST = 6'd63;
  localparam [5:0] BEAT_ROTATE = 6'd16;
  localparam [44:0] MISS_LEVEL = 45'd1073741824;  // |c|^2 at half the expected gain
  localparam [33:0] ERR_MIN = 34'd16;
  localparam [33:0] ERR_MAX = 34'd16777215;
  localparam [15:0] CORDIC_UNIT = 16'd9949;  // 2^14 over the CORDIC gain

  // BLOCK FIELDS
  reg [`AGC_GI_LEN-1:0] seq_reg;
  reg [            3:0] phase_gain_reg;

  always @(posedge clk) begin
    if (in_valid && (in_beat == BEAT_LATCH)) begin
      seq_reg <= in_gi_seq;
      phase_gain_reg <= in_phase_gain;
    end
  end

  // LANE TERMS
  wire        gi_beat = in_valid && (in_beat >= BEAT_GI_FIRST);
  wire [ 2:0] gi_index = in_beat[2:0];
  reg         g1_valid_reg;
  reg         g1_first_reg;
  reg         g1_last_reg;
  reg  [31:0] g1_power_reg                                     [0:LANES-1];
  reg  [16:0] g1_term_i_reg                                    [0:LANES-1];
  reg  [16:0] g1_term_q_reg                                    [0:LANES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      g1_valid_reg <= 1'b0;
    end else begin
      g1_valid_reg <= gi_beat;
    end
  end

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      wire signed [15:0] sample_i = in_y[32*j+:16];
      wire signed [15:0] sample_q = in_y[32*j+16+:16];
      wire               chip_neg = seq_reg[8*gi_index+j];
      wire signed [31:0] square_i = sample_i * sample_i;
      wire signed [31:0] square_q = sample_q * sample_q;
      wire signed [16:0] ext_i = {sample_i[15], sample_i};
      wire signed [16:0] ext_q = {sample_q[15], sample_q};

      always @(posedge clk) begin
        if (gi_beat) begin
          g1_power_reg[j]  <= square_i + square_q;
          g1_term_i_reg[j] <= chip_neg ? -ext_i : ext_i;
          g1_term_q_reg[j] <= chip_neg ? -ext_q : ext_q;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (gi_beat) begin
      g1_first_reg <= (in_beat == BEAT_GI_FIRST);
      g1_last_reg  <= (in_beat == BEAT_GI_LAST);
    end
  end

  // LANE SUMS
  reg        [34:0] lane_power;
  reg signed [19:0] lane_corr_i;
  reg signed [19:0] lane_corr_q;
  integer           n;

  always @(*) begin
    lane_power  = 35'd0;
    lane_corr_i = 20'sd0;
    lane_corr_q = 20'sd0;
    for (n = 0; n < LANES; n = n + 1) begin
      lane_power  = lane_power + {3'd0, g1_power_reg[n]};
      lane_corr_i = lane_corr_i + {{3{g1_term_i_reg[n][16]}}, g1_term_i_reg[n]};
      lane_corr_q = lane_corr_q + {{3{g1_term_q_reg[n][16]}}, g1_term_q_reg[n]};
    end
  end

  reg        g2_valid_reg;
  reg        g2_first_reg;
  reg        g2_last_reg;
  reg [34:0] g2_power_reg;
  reg [19:0] g2_corr_i_reg;
  reg [19:0] g2_corr_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g2_valid_reg <= 1'b0;
    end else begin
      g2_valid_reg <= g1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (g1_valid_reg) begin
      g2_first_reg  <= g1_first_reg;
      g2_last_reg   <= g1_last_reg;
      g2_power_reg  <= lane_power;
      g2_corr_i_reg <= lane_corr_i;
      g2_corr_q_reg <= lane_corr_q;
    end
  end

  // ACCUMULATION OVER THE GI
  reg [37:0] acc_power_reg;
  reg [21:0] acc_corr_i_reg;
  reg [21:0] acc_corr_q_reg;
  reg        acc_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_done_reg <= 1'b0;
    end else begin
      acc_done_reg <= g2_valid_reg && g2_last_reg;
    end
  end

  always @(posedge clk) begin
    if (g2_valid_reg) begin
      if (g2_first_reg) begin
        acc_power_reg  <= {3'd0, g2_power_reg};
        acc_corr_i_reg <= {{2{g2_corr_i_reg[19]}}, g2_corr_i_reg};
        acc_corr_q_reg <= {{2{g2_corr_q_reg[19]}}, g2_corr_q_reg};
      end else begin
        acc_power_reg  <= acc_power_reg + {3'd0, g2_power_reg};
        acc_corr_i_reg <= acc_corr_i_reg + {{2{g2_corr_i_reg[19]}}, g2_corr_i_reg};
        acc_corr_q_reg <= acc_corr_q_reg + {{2{g2_corr_q_reg[19]}}, g2_corr_q_reg};
      end
    end
  end

  // CORRELATION POWER
  // The variance uses the exact correlation so that LSB changes of the samples cancel
  // between the power and the fitted gain.
  wire signed [21:0] corr_i = acc_corr_i_reg;
  wire signed [21:0] corr_q = acc_corr_q_reg;
  wire signed [43:0] corr_sq_i = corr_i * corr_i;
  wire signed [43:0] corr_sq_q = corr_q * corr_q;
  reg                g4_valid_reg;
  reg         [43:0] g4_corr_sq_i_reg;
  reg         [43:0] g4_corr_sq_q_reg;
  reg         [43:0] g4_power_reg;
  reg         [15:0] g4_gain_i_reg;
  reg         [15:0] g4_gain_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g4_valid_reg <= 1'b0;
    end else begin
      g4_valid_reg <= acc_done_reg;
    end
  end

  always @(posedge clk) begin
    if (acc_done_reg) begin
      g4_corr_sq_i_reg <= corr_sq_i;
      g4_corr_sq_q_reg <= corr_sq_q;
      g4_power_reg     <= {acc_power_reg, 6'd0};
      g4_gain_i_reg    <= acc_corr_i_reg[21:6];
      g4_gain_q_reg    <= acc_corr_q_reg[21:6];
    end
  end

  // ERROR VARIANCE AND MISS
  wire [44:0] corr_power = {1'b0, g4_corr_sq_i_reg} + {1'b0, g4_corr_sq_q_reg};
  // The low bits go with the division by 4096.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [45:0] err_full = {2'b00, g4_power_reg} - {1'b0, corr_power};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [33:0] err_raw = err_full[45:12];
  wire        err_low = err_raw[33] || (err_raw < ERR_MIN);
  wire        err_high = !err_raw[33] && (err_raw > ERR_MAX);

  always @(posedge clk) begin
    if (!rst_n) begin
      gi_done <= 1'b0;
    end else begin
      gi_done <= g4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (g4_valid_reg) begin
      gi_missed <= (corr_power < MISS_LEVEL);
      if (err_low) begin
        gi_err_var <= ERR_MIN[23:0];
      end else if (err_high) begin
        gi_err_var <= ERR_MAX[23:0];
      end else begin
        gi_err_var <= err_raw[23:0];
      end
    end
  end

  // GI ANGLE
  wire        angle_valid;
  wire [15:0] angle;
  wire [15:0] angle_x_unused;
  wire [15:0] angle_y_unused;

  agc_eq_cordic #(
      .VECTORING(1)
  ) u_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (g4_valid_reg),
      .in_x     (g4_gain_i_reg),
      .in_y     (g4_gain_q_reg),
      .in_z     (16'd0),
      .out_valid(angle_valid),
      .out_x    (angle_x_unused),
      .out_y    (angle_y_unused),
      .out_z    (angle)
  );

  // PHASE LOOP
  reg         [15:0] theta_used_reg;
  reg         [15:0] theta_loop_reg;
  wire signed [15:0] theta_diff = angle - theta_used_reg;
  wire signed [15:0] theta_step = theta_diff >>> phase_gain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      theta_loop_reg <= 16'd0;
    end else if (angle_valid) begin
      theta_loop_reg <= theta_used_reg + theta_step;
    end
  end

  wire        rot_start = in_valid && (in_beat == BEAT_ROTATE);
  wire [15:0] theta_next = in_block0 ? 16'd0 : theta_loop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      theta_used_reg <= 16'd0;
    end else if (rot_start) begin
      theta_used_reg <= theta_next;
    end
  end

  // COS AND SIN OF THE BLOCK PHASE
  wire        trig_valid;
  wire [15:0] trig_cos;
  wire [15:0] trig_sin;
  wire [15:0] trig_z_unused;

  agc_eq_cordic #(
      .VECTORING(0)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rot_start),
      .in_x     (CORDIC_UNIT),
      .in_y     (16'd0),
      .in_z     (theta_next),
      .out_valid(trig_valid),
      .out_x    (trig_cos),
      .out_y    (trig_sin),
      .out_z    (trig_z_unused)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rot_ready <= 1'b0;
    end else begin
      rot_ready <= trig_valid;
    end
  end

  always @(posedge clk) begin
    if (trig_valid) begin
      rot_cos <= trig_cos;
      rot_sin <= trig_sin;
    end
  end

endmodule

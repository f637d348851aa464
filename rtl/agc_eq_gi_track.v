// Guard-interval correlation, error variance and phase loop of one stream.
`include "agc_defs.vh"

module agc_eq_gi_track (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [            5:0] in_beat,
    input  wire [          255:0] in_y,            // 8 x {Q, I}, 2^10 is unit amplitude
    input  wire [`AGC_GI_LEN-1:0] in_gi_seq,
    input  wire [            3:0] in_phase_gain,
    input  wire                   in_block0,
    input  wire                   rot0_start,      // block 0 descriptor pushed
    output reg                    gi_done,
    output reg                    gi_missed,
    output reg  [           23:0] gi_err_var,      // 2^-20 of the symbol energy
    output reg                    rot_ready,
    output reg  [           15:0] rot_cos,         // 2^14 is one
    output reg  [           15:0] rot_sin,
    output wire                   gi_angle_valid,
    output wire [           15:0] gi_angle         // phi of the trailing GI, 2^16 is one turn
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

  // LANE TERMS AND CORRELATION
  // The signed lane terms go straight into the correlation accumulator, so the GI result
  // is ready three cycles after the last GI beat.
  wire              gi_beat = in_valid && (in_beat >= BEAT_GI_FIRST);
  wire              gi_first = (in_beat == BEAT_GI_FIRST);
  wire       [ 2:0] gi_index = in_beat[2:0];
  reg               g1_valid_reg;
  reg               g1_first_reg;
  reg               g1_last_reg;
  reg        [31:0] g1_power_reg                                     [0:LANES-1];
  reg        [21:0] acc_corr_i_reg;
  reg        [21:0] acc_corr_q_reg;
  reg signed [21:0] corr_sum_i;
  reg signed [21:0] corr_sum_q;
  integer           n;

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
      wire signed [31:0] square_i = sample_i * sample_i;
      wire signed [31:0] square_q = sample_q * sample_q;

      always @(posedge clk) begin
        if (gi_beat) begin
          g1_power_reg[j] <= square_i + square_q;
        end
      end
    end
  endgenerate

  always @(*) begin
    corr_sum_i = gi_first ? 22'sd0 : acc_corr_i_reg;
    corr_sum_q = gi_first ? 22'sd0 : acc_corr_q_reg;
    for (n = 0; n < LANES; n = n + 1) begin
      if (seq_reg[8*gi_index+n]) begin
        corr_sum_i = corr_sum_i - {{6{in_y[32*n+15]}}, in_y[32*n+:16]};
        corr_sum_q = corr_sum_q - {{6{in_y[32*n+31]}}, in_y[32*n+16+:16]};
      end else begin
        corr_sum_i = corr_sum_i + {{6{in_y[32*n+15]}}, in_y[32*n+:16]};
        corr_sum_q = corr_sum_q + {{6{in_y[32*n+31]}}, in_y[32*n+16+:16]};
      end
    end
  end

  always @(posedge clk) begin
    if (gi_beat) begin
      g1_first_reg   <= gi_first;
      g1_last_reg    <= (in_beat == BEAT_GI_LAST);
      acc_corr_i_reg <= corr_sum_i;
      acc_corr_q_reg <= corr_sum_q;
    end
  end

  // POWER ACCUMULATION AND CORRELATION POWER
  // The variance uses the exact correlation so that LSB changes of the samples cancel
  // between the power and the fitted gain.
  reg         [37:0] power_sum;
  reg         [37:0] acc_power_reg;
  wire signed [21:0] corr_i = acc_corr_i_reg;
  wire signed [21:0] corr_q = acc_corr_q_reg;
  wire signed [43:0] corr_sq_i = corr_i * corr_i;
  wire signed [43:0] corr_sq_q = corr_q * corr_q;
  wire               corr_done = g1_valid_reg && g1_last_reg;
  reg                g2_valid_reg;
  reg         [43:0] g2_corr_sq_i_reg;
  reg         [43:0] g2_corr_sq_q_reg;
  reg         [15:0] g2_gain_i_reg;
  reg         [15:0] g2_gain_q_reg;

  always @(*) begin
    power_sum = g1_first_reg ? 38'd0 : acc_power_reg;
    for (n = 0; n < LANES; n = n + 1) begin
      power_sum = power_sum + {6'd0, g1_power_reg[n]};
    end
  end

  always @(posedge clk) begin
    if (g1_valid_reg) begin
      acc_power_reg <= power_sum;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      g2_valid_reg <= 1'b0;
    end else begin
      g2_valid_reg <= corr_done;
    end
  end

  always @(posedge clk) begin
    if (corr_done) begin
      g2_corr_sq_i_reg <= corr_sq_i;
      g2_corr_sq_q_reg <= corr_sq_q;
      g2_gain_i_reg    <= acc_corr_i_reg[21:6];
      g2_gain_q_reg    <= acc_corr_q_reg[21:6];
    end
  end

  // ERROR VARIANCE AND MISS
  wire [44:0] corr_power = {1'b0, g2_corr_sq_i_reg} + {1'b0, g2_corr_sq_q_reg};
  // The low bits go with the division by 4096.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [45:0] err_full = {2'b00, acc_power_reg, 6'd0} - {1'b0, corr_power};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [33:0] err_raw = err_full[45:12];
  wire        err_low = err_raw[33] || (err_raw < ERR_MIN);
  wire        err_high = !err_raw[33] && (err_raw > ERR_MAX);

  always @(posedge clk) begin
    if (!rst_n) begin
      gi_done <= 1'b0;
    end else begin
      gi_done <= g2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (g2_valid_reg) begin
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
      .in_valid (g2_valid_reg),
      .in_x     (g2_gain_i_reg),
      .in_y     (g2_gain_q_reg),
      .in_z     (16'd0),
      .out_valid(angle_valid),
      .out_x    (angle_x_unused),
      .out_y    (angle_y_unused),
      .out_z    (angle)
  );

  assign gi_angle_valid = angle_valid;
  assign gi_angle = angle;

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

  // Block 0 takes its cos and sin from a rotation by zero started with rot0_start, well
  // before its data, and the per-block rotation below is skipped for it.
  wire        phase_latch = in_valid && (in_beat == BEAT_ROTATE);
  wire [15:0] theta_next = in_block0 ? 16'd0 : theta_loop_reg;
  wire        rot_start = (phase_latch && !in_block0) || rot0_start;
  wire [15:0] rot_theta = rot0_start ? 16'd0 : theta_loop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      theta_used_reg <= 16'd0;
    end else if (phase_latch) begin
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
      .in_z     (rot_theta),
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

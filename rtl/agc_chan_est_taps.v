// Taps of the copy alignment filter of one chain, for copy 1 and copy 2 of the large CEF.
`include "agc_defs.vh"

module agc_chan_est_taps #(
    parameter TAPS = 17
) (
    input wire clk,
    input wire rst_n,

    // Frame settings
    input wire                   s_valid,
    input wire [            3:0] s_cef_log2,  // K_C
    input wire [           15:0] s_phase,     // psi, 2^-16 sample
    input wire [           15:0] s_rate,      // SCO, signed, 2^-28 sample per sample
    input wire [`AGC_FOLD_W-1:0] fold_table,

    // Taps -8 .. 8, {Q, I} per tap, 2^-12
    output reg               m_valid,
    output reg [TAPS*32-1:0] m_taps1,
    output reg [TAPS*32-1:0] m_taps2
);

  localparam HALF = (TAPS - 1) / 2;
  localparam TAP_W = 16;
  localparam RATE_W = 19;
  localparam PHASE_W = 28;
  localparam UNIT_W = 18;  // S1.16
  localparam RATIO_W = 16;  // UQ1.15
  localparam FOLD_W = 19;
  localparam PROD_W = 38;
  localparam RECIP_IN_W = 24;
  localparam RECIP_W = 16;
  localparam CROSS_W = 20;  // 2^-16
  localparam GAIN_W = 22;  // 2^-16
  localparam TWIDDLE_W = 17;
  localparam TERM_W = 40;
  localparam ACC_W = 48;  // 2^-32
  localparam EDGE_FIRST = 205;
  localparam EDGE_ENTRIES = 52;
  localparam FLOOR = 35'd67108864;  // 2^-6 in 2^-32
  localparam [ACC_W-1:0] DC_TERM = 48'd4294967296;
  localparam RECIP_LATENCY = 7;
  localparam GAIN_DELAY = 14;
  localparam BIN_LATENCY = 18;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_SETUP = 3'd1;
  localparam [2:0] STATE_BINS = 3'd2;
  localparam [2:0] STATE_DRAIN = 3'd3;

  integer k;
  genvar t;

  // FRAME SETTINGS
  reg [2:0] state_reg;
  reg copy_reg;
  reg [4:0] wait_reg;
  reg [3:0] log2_reg;
  reg [15:0] psi_reg;
  reg signed [RATE_W-1:0] step_reg;  // 5 rho in 2^-28 turn per bin
  reg [8:0] bin_reg;
  reg signed [PHASE_W-1:0] delay_phase_reg;
  wire [8:0] half_len = 9'd1 << (log2_reg - 4'd1);
  wire signed [RATE_W-1:0] rate_five = $signed(s_rate) * 19'sd5;
  wire signed [RATE_W-1:0] copy_step = copy_reg ? -step_reg : step_reg;
  wire signed [PHASE_W-1:0] copy_delay = $signed(
      {{(PHASE_W - RATE_W) {copy_step[RATE_W-1]}}, copy_step}
  ) <<< log2_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      log2_reg <= s_cef_log2;
      psi_reg  <= s_phase;
      step_reg <= rate_five;
    end
  end

  // STARTING AND MOVED PHASE
  wire signed [UNIT_W-1:0] start_cos;
  wire signed [UNIT_W-1:0] start_sin;
  wire signed [UNIT_W-1:0] moved_cos;
  wire signed [UNIT_W-1:0] moved_sin;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below 2^-20 turn
  reg [PHASE_W-1:0] moved_phase_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    moved_phase_reg <= {psi_reg, 12'd0} + copy_delay;
  end

  agc_chan_est_sincos u_start (
      .clk     (clk),
      .s_phase ({psi_reg, 4'd0}),
      .m_cosine(start_cos),
      .m_sine  (start_sin)
  );

  agc_chan_est_sincos u_moved (
      .clk     (clk),
      .s_phase (moved_phase_reg[PHASE_W-1-:20]),
      .m_cosine(moved_cos),
      .m_sine  (moved_sin)
  );

  // BIN SEQUENCE
  reg [BIN_LATENCY-1:0] issue_reg;
  wire issue = (state_reg == STATE_BINS);
  wire bins_done = issue && (bin_reg == half_len);
  wire drained = (state_reg == STATE_DRAIN) && (wait_reg == 5'd0);

  always @(posedge clk) begin
    if (!rst_n || s_valid) begin
      state_reg <= s_valid ? STATE_SETUP : STATE_IDLE;
      copy_reg  <= 1'b0;
      wait_reg  <= 5'd6;
      m_valid   <= 1'b0;
    end else begin
      case (state_reg)
        STATE_SETUP: begin
          wait_reg <= wait_reg - 5'd1;
          if (wait_reg == 5'd0) begin
            state_reg <= STATE_BINS;
          end
        end
        STATE_BINS: begin
          if (bins_done) begin
            state_reg <= STATE_DRAIN;
            wait_reg  <= BIN_LATENCY[4:0];
          end
        end
        STATE_DRAIN: begin
          wait_reg <= wait_reg - 5'd1;
          if (drained) begin
            copy_reg  <= 1'b1;
            wait_reg  <= 5'd6;
            state_reg <= copy_reg ? STATE_IDLE : STATE_SETUP;
            m_valid   <= copy_reg;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_SETUP) begin
      bin_reg <= 9'd1;
      delay_phase_reg <= $signed({{(PHASE_W - RATE_W) {copy_step[RATE_W-1]}}, copy_step});
    end else if (issue) begin
      bin_reg <= bin_reg + 9'd1;
      delay_phase_reg <= delay_phase_reg + $signed(
          {{(PHASE_W - RATE_W) {copy_step[RATE_W-1]}}, copy_step}
      );
    end
  end

  always @(posedge clk) begin
    if (!rst_n || s_valid) begin
      issue_reg <= {BIN_LATENCY{1'b0}};
    end else begin
      issue_reg <= {issue_reg[BIN_LATENCY-2:0], issue};
    end
  end

  // STAGE 0, RATIO OF THE BIN
  /* verilator lint_off UNUSEDSIGNAL */  // bins above 256 do not occur
  wire [12:0] bin_wide = {4'd0, bin_reg} << (4'd9 - log2_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [8:0] bin_abs = bin_wide[8:0];
  wire [8:0] entry = bin_abs - EDGE_FIRST[8:0];
  wire on_edge = (bin_abs >= EDGE_FIRST[8:0]);
  // Padded to 64 entries, so that no index can pass its end
  wire [64*RATIO_W-1:0] table_padded = {{((64 - EDGE_ENTRIES) * RATIO_W) {1'b0}}, fold_table};
  reg [RATIO_W-1:0] ratio0_reg;
  reg edge0_reg;
  reg nyquist0_reg;
  reg [8:0] bin0_reg;

  always @(posedge clk) begin
    ratio0_reg <= (on_edge && entry < EDGE_ENTRIES) ? table_padded[entry[5:0]*RATIO_W+:RATIO_W] :
        {RATIO_W{1'b0}};
    edge0_reg <= on_edge;
    nyquist0_reg <= (bin_reg == half_len);
    bin0_reg <= bin_reg;
  end

  // DELAY FACTOR
  wire signed [UNIT_W-1:0] delay_cos;
  wire signed [UNIT_W-1:0] delay_sin;

  agc_chan_est_sincos u_delay (
      .clk     (clk),
      .s_phase (delay_phase_reg[PHASE_W-1-:20]),
      .m_cosine(delay_cos),
      .m_sine  (delay_sin)
  );

  // STAGE 1, RATIO PRODUCTS
  reg signed  [PROD_W-1:0] start_re1_reg;
  reg signed  [PROD_W-1:0] start_im1_reg;
  reg signed  [PROD_W-1:0] moved_re1_reg;
  reg signed  [PROD_W-1:0] moved_im1_reg;
  wire signed [ RATIO_W:0] ratio_signed = {1'b0, ratio0_reg};

  always @(posedge clk) begin
    start_re1_reg <= ratio_signed * start_cos;
    start_im1_reg <= ratio_signed * start_sin;
    moved_re1_reg <= ratio_signed * moved_cos;
    moved_im1_reg <= ratio_signed * moved_sin;
  end

  // STAGE 2, 1 + R e(psi) AND 1 + R e(psi + delta)
  localparam signed [PROD_W-1:0] ONE_31 = 38'sd2147483648;
  localparam signed [PROD_W-1:0] HALF_15 = 38'sd16384;
  reg signed  [FOLD_W-1:0] start_re2_reg;
  reg signed  [FOLD_W-1:0] start_im2_reg;
  reg signed  [FOLD_W-1:0] moved_re2_reg;
  reg signed  [FOLD_W-1:0] moved_im2_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below 2^-16 and above 2
  wire signed [PROD_W-1:0] start_re_sum = (start_re1_reg + ONE_31 + HALF_15) >>> 15;
  wire signed [PROD_W-1:0] start_im_sum = (start_im1_reg + HALF_15) >>> 15;
  wire signed [PROD_W-1:0] moved_re_sum = (moved_re1_reg + ONE_31 + HALF_15) >>> 15;
  wire signed [PROD_W-1:0] moved_im_sum = (moved_im1_reg + HALF_15) >>> 15;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    start_re2_reg <= start_re_sum[FOLD_W-1:0];
    start_im2_reg <= start_im_sum[FOLD_W-1:0];
    moved_re2_reg <= moved_re_sum[FOLD_W-1:0];
    moved_im2_reg <= moved_im_sum[FOLD_W-1:0];
  end

  // STAGE 3, POWER AND CROSS PRODUCTS
  reg signed [PROD_W-1:0] power_re3_reg;
  reg signed [PROD_W-1:0] power_im3_reg;
  reg signed [PROD_W-1:0] cross_rr3_reg;
  reg signed [PROD_W-1:0] cross_ii3_reg;
  reg signed [PROD_W-1:0] cross_ir3_reg;
  reg signed [PROD_W-1:0] cross_ri3_reg;

  always @(posedge clk) begin
    power_re3_reg <= moved_re2_reg * moved_re2_reg;
    power_im3_reg <= moved_im2_reg * moved_im2_reg;
    cross_rr3_reg <= start_re2_reg * moved_re2_reg;
    cross_ii3_reg <= start_im2_reg * moved_im2_reg;
    cross_ir3_reg <= start_im2_reg * moved_re2_reg;
    cross_ri3_reg <= start_re2_reg * moved_im2_reg;
  end

  // STAGE 4, FLOORED POWER AND (1 + R e(psi)) conj(1 + R e(psi + delta))
  /* verilator lint_off UNUSEDSIGNAL */  // the power is below 4 and the cross product below 4
  wire [PROD_W-1:0] power = $unsigned(power_re3_reg + power_im3_reg);
  wire [PROD_W-1:0] power_floored = (power < {3'd0, FLOOR}) ? {3'd0, FLOOR} : power;
  wire signed [PROD_W-1:0] cross_re = (cross_rr3_reg + cross_ii3_reg + 38'sd32768) >>> 16;
  wire signed [PROD_W-1:0] cross_im = (cross_ir3_reg - cross_ri3_reg + 38'sd32768) >>> 16;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [RECIP_IN_W-1:0] power4_reg;  // 2^-20
  reg signed [CROSS_W-1:0] cross_re4_reg;
  reg signed [CROSS_W-1:0] cross_im4_reg;

  always @(posedge clk) begin
    power4_reg <= power_floored[12+:RECIP_IN_W];
    cross_re4_reg <= cross_re[CROSS_W-1:0];
    cross_im4_reg <= cross_im[CROSS_W-1:0];
  end

  // RECIPROCAL OF THE POWER
  /* verilator lint_off UNUSEDSIGNAL */
  wire               recip_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECIP_W-1:0] recip_mant;
  wire [        5:0] recip_exp;

  agc_recip #(
      .IN_W (RECIP_IN_W),
      .OUT_W(RECIP_W)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_reg[4]),
      .s_data (power4_reg),
      .m_valid(recip_valid),
      .m_mant (recip_mant),
      .m_exp  (recip_exp)
  );

  reg signed [CROSS_W-1:0] cross_re_delay[0:RECIP_LATENCY-1];
  reg signed [CROSS_W-1:0] cross_im_delay[0:RECIP_LATENCY-1];

  always @(posedge clk) begin
    cross_re_delay[0] <= cross_re4_reg;
    cross_im_delay[0] <= cross_im4_reg;
    for (k = 1; k < RECIP_LATENCY; k = k + 1) begin
      cross_re_delay[k] <= cross_re_delay[k-1];
      cross_im_delay[k] <= cross_im_delay[k-1];
    end
  end

  // STAGE 12, FOLD FACTOR PRODUCT
  // 1 / power = mant 2^(5 - exp), with exp from 14 to 23 for a power of 2^-6 to 4.
  localparam SCALED_W = CROSS_W + RECIP_W + 1;
  reg signed [SCALED_W-1:0] fold_re12_reg;
  reg signed [SCALED_W-1:0] fold_im12_reg;
  reg [5:0] shift12_reg;
  wire signed [RECIP_W:0] recip_signed = {1'b0, recip_mant};

  always @(posedge clk) begin
    fold_re12_reg <= cross_re_delay[RECIP_LATENCY-1] * recip_signed;
    fold_im12_reg <= cross_im_delay[RECIP_LATENCY-1] * recip_signed;
    shift12_reg   <= recip_exp - 6'd5;
  end

  // STAGE 13, FOLD FACTOR
  /* verilator lint_off UNUSEDSIGNAL */  // the factor stays below 16
  wire signed [SCALED_W-1:0] fold_half = $signed(
      {{(SCALED_W - 1) {1'b0}}, 1'b1} << (shift12_reg - 6'd1)
  );
  wire signed [SCALED_W-1:0] fold_re_shifted = (fold_re12_reg + fold_half) >>> shift12_reg;
  wire signed [SCALED_W-1:0] fold_im_shifted = (fold_im12_reg + fold_half) >>> shift12_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [GAIN_W-1:0] fold_re13_reg;
  reg signed [GAIN_W-1:0] fold_im13_reg;

  always @(posedge clk) begin
    fold_re13_reg <= fold_re_shifted[GAIN_W-1:0];
    fold_im13_reg <= fold_im_shifted[GAIN_W-1:0];
  end

  // DELAY FACTOR AND BIN FLAGS ALONG THE FOLD PATH
  reg signed [UNIT_W-1:0] delay_cos_delay[0:10];
  reg signed [UNIT_W-1:0] delay_sin_delay[0:10];
  reg [GAIN_DELAY-1:0] edge_delay;
  reg [GAIN_DELAY-1:0] nyquist_delay;
  reg [8:0] bin_delay[0:GAIN_DELAY-1];

  always @(posedge clk) begin
    delay_cos_delay[0] <= delay_cos;
    delay_sin_delay[0] <= delay_sin;
    for (k = 1; k < 11; k = k + 1) begin
      delay_cos_delay[k] <= delay_cos_delay[k-1];
      delay_sin_delay[k] <= delay_sin_delay[k-1];
    end
    edge_delay <= {edge_delay[GAIN_DELAY-2:0], edge0_reg};
    nyquist_delay <= {nyquist_delay[GAIN_DELAY-2:0], nyquist0_reg};
    bin_delay[0] <= bin0_reg;
    for (k = 1; k < GAIN_DELAY; k = k + 1) begin
      bin_delay[k] <= bin_delay[k-1];
    end
  end

  // STAGE 14, DELAY TIMES FOLD
  localparam GAIN_PROD_W = UNIT_W + GAIN_W;
  reg signed [GAIN_PROD_W-1:0] gain_rr14_reg;
  reg signed [GAIN_PROD_W-1:0] gain_ii14_reg;
  reg signed [GAIN_PROD_W-1:0] gain_ri14_reg;
  reg signed [GAIN_PROD_W-1:0] gain_ir14_reg;
  reg signed [UNIT_W-1:0] delay_cos14_reg;
  reg signed [UNIT_W-1:0] delay_sin14_reg;

  always @(posedge clk) begin
    gain_rr14_reg   <= delay_cos_delay[10] * fold_re13_reg;
    gain_ii14_reg   <= delay_sin_delay[10] * fold_im13_reg;
    gain_ri14_reg   <= delay_cos_delay[10] * fold_im13_reg;
    gain_ir14_reg   <= delay_sin_delay[10] * fold_re13_reg;
    delay_cos14_reg <= delay_cos_delay[10];
    delay_sin14_reg <= delay_sin_delay[10];
  end

  // STAGE 15, BIN RESPONSE AND TWIDDLES
  /* verilator lint_off UNUSEDSIGNAL */  // the response stays below 32
  wire signed [GAIN_PROD_W-1:0] gain_re = (gain_rr14_reg - gain_ii14_reg + 40'sd32768) >>> 16;
  wire signed [GAIN_PROD_W-1:0] gain_im = (gain_ri14_reg + gain_ir14_reg + 40'sd32768) >>> 16;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [GAIN_W-1:0] gain_re15_reg;
  reg signed [GAIN_W-1:0] gain_im15_reg;
  reg nyquist15_reg;
  reg signed [TWIDDLE_W-1:0] twiddle_cos15_reg[1:HALF];
  reg signed [TWIDDLE_W-1:0] twiddle_sin15_reg[1:HALF];
  wire [8:0] bin14 = bin_delay[GAIN_DELAY-1];

  always @(posedge clk) begin
    gain_re15_reg <= edge_delay[GAIN_DELAY-1] ? gain_re[GAIN_W-1:0] :
        {{(GAIN_W - UNIT_W) {delay_cos14_reg[UNIT_W-1]}}, delay_cos14_reg};
    gain_im15_reg <= edge_delay[GAIN_DELAY-1] ? gain_im[GAIN_W-1:0] :
        {{(GAIN_W - UNIT_W) {delay_sin14_reg[UNIT_W-1]}}, delay_sin14_reg};
    nyquist15_reg <= nyquist_delay[GAIN_DELAY-1];
  end

  // The angle m k / N_C lies on a grid of 1/256 turn. Table entries 4 j - 1 and 4 j
  // straddle it by half a step, so their sum is twice the value at the grid point.
  for (t = 1; t <= HALF; t = t + 1) begin : g_twiddle
    /* verilator lint_off UNUSEDSIGNAL */  // turns above one wrap
    localparam [7:0] TAP = t;
    wire [16:0] grid_wide = (bin14 * TAP) << (4'd8 - log2_reg);
    /* verilator lint_on UNUSEDSIGNAL */
    wire [9:0] upper = {grid_wide[7:0], 2'd0};
    wire [9:0] lower = upper - 10'd1;
    wire signed [15:0] upper_cos;
    wire signed [15:0] upper_sin;
    wire signed [15:0] lower_cos;
    wire signed [15:0] lower_sin;

    agc_sincos_rom u_upper (
        .phase (upper),
        .cosine(upper_cos),
        .sine  (upper_sin)
    );

    agc_sincos_rom u_lower (
        .phase (lower),
        .cosine(lower_cos),
        .sine  (lower_sin)
    );

    always @(posedge clk) begin
      twiddle_cos15_reg[t] <= upper_cos + lower_cos;
      twiddle_sin15_reg[t] <= upper_sin + lower_sin;
    end
  end

  // STAGE 16, TWIDDLE PRODUCTS
  reg signed [TERM_W-1:0] real16_reg[1:HALF];
  reg signed [TERM_W-1:0] imag16_reg[1:HALF];
  reg signed [GAIN_W-1:0] gain_re16_reg;
  reg signed [GAIN_W-1:0] nyquist_im16_reg;
  reg nyquist16_reg;

  always @(posedge clk) begin
    for (k = 1; k <= HALF; k = k + 1) begin
      real16_reg[k] <= gain_re15_reg * twiddle_cos15_reg[k];
      imag16_reg[k] <= gain_im15_reg * twiddle_sin15_reg[k];
    end
    gain_re16_reg <= gain_re15_reg;
    nyquist16_reg <= nyquist15_reg;
    if (issue_reg[15] && nyquist15_reg) begin
      nyquist_im16_reg <= gain_im15_reg;
    end
  end

  // STAGE 17, TERMS OF TAPS k AND -k
  // Bins 1 .. N_C / 2 - 1 stand for their negative mates as well and count twice.
  reg signed [ACC_W-1:0] term17_reg[0:TAPS-1];
  reg signed [ACC_W-1:0] term[0:TAPS-1];
  reg signed [ACC_W-1:0] real_wide;
  reg signed [ACC_W-1:0] imag_wide;

  always @* begin
    term[HALF] = $signed({{(ACC_W - GAIN_W - 16) {gain_re16_reg[GAIN_W-1]}}, gain_re16_reg, 16'd0});
    for (k = 1; k <= HALF; k = k + 1) begin
      real_wide = $signed({{(ACC_W - TERM_W) {real16_reg[k][TERM_W-1]}}, real16_reg[k]});
      imag_wide = $signed({{(ACC_W - TERM_W) {imag16_reg[k][TERM_W-1]}}, imag16_reg[k]});
      term[HALF+k] = real_wide - imag_wide;
      term[HALF-k] = real_wide + imag_wide;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < TAPS; k = k + 1) begin
      term17_reg[k] <= nyquist16_reg ? term[k] : term[k] <<< 1;
    end
  end

  // STAGE 18, ACCUMULATION
  reg signed [ACC_W-1:0] acc_reg[0:TAPS-1];

  always @(posedge clk) begin
    for (k = 0; k < TAPS; k = k + 1) begin
      if (state_reg == STATE_SETUP) begin
        acc_reg[k] <= $signed(DC_TERM);
      end else if (issue_reg[17]) begin
        acc_reg[k] <= acc_reg[k] + term17_reg[k];
      end
    end
  end

  // ROUNDED TAPS
  // The imaginary part of every tap comes from the Nyquist bin alone, with the sign of
  // (-1)^(k + 1).
  reg [TAPS*32-1:0] taps;
  /* verilator lint_off UNUSEDSIGNAL */  // every tap stays below 8
  reg signed [ACC_W-1:0] tap_re;
  reg signed [GAIN_W:0] tap_im;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [GAIN_W:0] nyquist_im;

  always @* begin
    taps = {TAPS * 32{1'b0}};
    for (k = 0; k < TAPS; k = k + 1) begin
      tap_re = (acc_reg[k] + ($signed({{(ACC_W - 1) {1'b0}}, 1'b1}) <<< (5'd19 + log2_reg))) >>>
          (5'd20 + log2_reg);
      nyquist_im = ((k - HALF) % 2 != 0) ? {nyquist_im16_reg[GAIN_W-1], nyquist_im16_reg} :
          -{nyquist_im16_reg[GAIN_W-1], nyquist_im16_reg};
      tap_im = (nyquist_im + ($signed({{GAIN_W{1'b0}}, 1'b1}) <<< (4'd3 + log2_reg))) >>>
          (4'd4 + log2_reg);
      taps[k*2*TAP_W+:TAP_W] = tap_re[TAP_W-1:0];
      taps[k*2*TAP_W+TAP_W+:TAP_W] = tap_im[TAP_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (drained && !copy_reg) begin
      m_taps1 <= taps;
    end
    if (drained && copy_reg) begin
      m_taps2 <= taps;
    end
  end

endmodule

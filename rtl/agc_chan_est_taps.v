// Taps of the copy alignment filter of every chain, for copy 1 and copy 2 of the large CEF.
`include "agc_defs.vh"

module agc_chan_est_taps #(
    parameter NUM_CHAINS = 4,
    parameter TAPS = 17
) (
    input wire clk,
    input wire rst_n,

    // Frame settings
    input wire                     s_valid,
    input wire [              3:0] s_cef_log2,  // K_C
    input wire [NUM_CHAINS*16-1:0] s_phase,     // psi per chain, 2^-16 sample
    input wire [             15:0] s_rate,      // SCO, signed, 2^-28 sample per sample
    input wire [  `AGC_FOLD_W-1:0] fold_table,

    // Taps -8 .. 8 per chain, {Q, I} per tap, 2^-12
    output reg                          m_valid,
    output reg [NUM_CHAINS*TAPS*32-1:0] m_taps1,  // kept taps, saturated
    output reg [NUM_CHAINS*TAPS*32-1:0] m_taps2
);

  localparam NC = NUM_CHAINS;
  localparam CHAIN_W = (NC > 1) ? $clog2(NC) : 1;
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
  localparam PHASE_LATENCY = 3;  // chain phase select and its sine table, ahead of the ratio
  localparam DELAY_LINE = 11 + PHASE_LATENCY;
  localparam GAIN_DELAY = 14 + PHASE_LATENCY;
  localparam BIN_LATENCY = 18 + PHASE_LATENCY;
  localparam TAG_W = CHAIN_W + 4;
  localparam WIDE_W = 12;  // kept taps -1 and 1
  localparam NARROW_W = 10;  // the other kept taps
  localparam NYQUIST_W = 6;
  localparam signed [TAP_W-1:0] NYQUIST_MAX = (1 <<< (NYQUIST_W - 1)) - 1;
  localparam integer LAST_CHAIN = NC - 1;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SETUP = 2'd1;
  localparam [1:0] STATE_BINS = 2'd2;

  integer k;
  genvar t;
  genvar c;

  // FRAME SETTINGS
  reg [1:0] state_reg;
  reg [3:0] log2_reg;
  reg [NC*16-1:0] psi_reg;
  reg signed [RATE_W-1:0] step_reg;  // 5 rho in 2^-28 turn per bin
  wire [8:0] half_len = 9'd1 << (log2_reg - 4'd1);
  /* verilator lint_off UNUSEDSIGNAL */  // edges past bin 256 do not occur
  wire [12:0] edge_wide = ({4'd0, EDGE_FIRST[8:0]} + (13'd1 << (4'd9 - log2_reg)) - 13'd1) >>
      (4'd9 - log2_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [8:0] edge_bin = edge_wide[8:0];  // first bin with a fold ratio
  wire signed [RATE_W-1:0] rate_five = $signed(s_rate) * 19'sd5;

  always @(posedge clk) begin
    if (s_valid) begin
      log2_reg <= s_cef_log2;
      psi_reg  <= s_phase;
      step_reg <= rate_five;
    end
  end

  // BIN SEQUENCE
  // Each copy takes the bins below the fold ratio once, since their response is the delay
  // factor alone, and then the bins of the band edge once per chain. The taps of a chain
  // are the sum of both parts.
  reg copy_reg;
  reg common_reg;
  reg [CHAIN_W-1:0] chain_reg;
  reg [8:0] bin_reg;
  reg signed [PHASE_W-1:0] delay_phase_reg;
  reg signed [PHASE_W-1:0] edge_phase_reg;
  wire issue = (state_reg == STATE_BINS);
  wire chain_last = (chain_reg == LAST_CHAIN[CHAIN_W-1:0]);
  wire bin_last = common_reg ? (bin_reg == edge_bin - 9'd1) : (bin_reg == half_len);
  wire signed [RATE_W-1:0] copy_step = copy_reg ? -step_reg : step_reg;
  wire signed [PHASE_W-1:0] step_wide = $signed(
      {{(PHASE_W - RATE_W) {copy_step[RATE_W-1]}}, copy_step}
  );
  wire signed [PHASE_W-1:0] copy_delay = step_wide <<< log2_reg;
  wire signed [PHASE_W-1:0] next_phase = delay_phase_reg + step_wide;

  always @(posedge clk) begin
    if (!rst_n || s_valid) begin
      state_reg <= s_valid ? STATE_SETUP : STATE_IDLE;
    end else if (state_reg == STATE_SETUP) begin
      state_reg <= STATE_BINS;
    end else if (issue && bin_last && !common_reg && chain_last && copy_reg) begin
      state_reg <= STATE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_SETUP) begin
      copy_reg <= 1'b0;
      common_reg <= 1'b1;
      chain_reg <= {CHAIN_W{1'b0}};
      bin_reg <= 9'd1;
      delay_phase_reg <= $signed({{(PHASE_W - RATE_W) {step_reg[RATE_W-1]}}, step_reg});
    end else if (issue) begin
      if (!bin_last) begin
        bin_reg <= bin_reg + 9'd1;
        delay_phase_reg <= next_phase;
      end else if (common_reg) begin
        common_reg <= 1'b0;
        bin_reg <= edge_bin;
        delay_phase_reg <= next_phase;
        edge_phase_reg <= next_phase;
      end else if (!chain_last) begin
        chain_reg <= chain_reg + 1'b1;
        bin_reg <= edge_bin;
        delay_phase_reg <= edge_phase_reg;
      end else begin
        // Copy 2 starts with the negated step.
        copy_reg <= 1'b1;
        common_reg <= 1'b1;
        chain_reg <= {CHAIN_W{1'b0}};
        bin_reg <= 9'd1;
        delay_phase_reg <= -step_wide;
      end
    end
  end

  reg [BIN_LATENCY-1:0] issue_reg;

  always @(posedge clk) begin
    if (!rst_n || s_valid) begin
      issue_reg <= {BIN_LATENCY{1'b0}};
    end else begin
      issue_reg <= {issue_reg[BIN_LATENCY-2:0], issue};
    end
  end

  // STARTING AND MOVED PHASE OF THE CHAIN
  wire signed [UNIT_W-1:0] start_cos;
  wire signed [UNIT_W-1:0] start_sin;
  wire signed [UNIT_W-1:0] moved_cos;
  wire signed [UNIT_W-1:0] moved_sin;
  wire [15:0] chain_psi = psi_reg[chain_reg*16+:16];
  reg [19:0] start_phase_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below 2^-20 turn
  reg [PHASE_W-1:0] moved_phase_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    start_phase_reg <= {chain_psi, 4'd0};
    moved_phase_reg <= {chain_psi, 12'd0} + copy_delay;
  end

  agc_chan_est_sincos u_start (
      .clk     (clk),
      .s_phase (start_phase_reg),
      .m_cosine(start_cos),
      .m_sine  (start_sin)
  );

  agc_chan_est_sincos u_moved (
      .clk     (clk),
      .s_phase (moved_phase_reg[PHASE_W-1-:20]),
      .m_cosine(moved_cos),
      .m_sine  (moved_sin)
  );

  // STAGE 0, RATIO OF THE BIN AND ITS TAG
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
  reg [TAG_W-1:0] tag0_reg;  // copy, chain, band edge, first and last bin of its pass

  always @(posedge clk) begin
    ratio0_reg <= (on_edge && entry < EDGE_ENTRIES) ? table_padded[entry[5:0]*RATIO_W+:RATIO_W] :
        {RATIO_W{1'b0}};
    edge0_reg <= on_edge;
    nyquist0_reg <= (bin_reg == half_len);
    bin0_reg <= bin_reg;
    tag0_reg <= {
      copy_reg,
      chain_reg,
      common_reg,
      common_reg ? (bin_reg == 9'd1) : (bin_reg == edge_bin),
      bin_last
    };
  end

  // The ratio waits for the sine table of the chain's phases.
  reg [RATIO_W-1:0] ratio_delay[0:PHASE_LATENCY-1];

  always @(posedge clk) begin
    ratio_delay[0] <= ratio0_reg;
    for (k = 1; k < PHASE_LATENCY; k = k + 1) begin
      ratio_delay[k] <= ratio_delay[k-1];
    end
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
  wire signed [ RATIO_W:0] ratio_signed = {1'b0, ratio_delay[PHASE_LATENCY-1]};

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
      .s_valid(issue_reg[4+PHASE_LATENCY]),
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
  reg signed [UNIT_W-1:0] delay_cos_delay[0:DELAY_LINE-1];
  reg signed [UNIT_W-1:0] delay_sin_delay[0:DELAY_LINE-1];
  reg [GAIN_DELAY-1:0] edge_delay;
  reg [GAIN_DELAY-1:0] nyquist_delay;
  reg [8:0] bin_delay[0:GAIN_DELAY-1];
  reg [TAG_W-1:0] tag_delay[0:BIN_LATENCY-2];

  always @(posedge clk) begin
    delay_cos_delay[0] <= delay_cos;
    delay_sin_delay[0] <= delay_sin;
    for (k = 1; k < DELAY_LINE; k = k + 1) begin
      delay_cos_delay[k] <= delay_cos_delay[k-1];
      delay_sin_delay[k] <= delay_sin_delay[k-1];
    end
    edge_delay <= {edge_delay[GAIN_DELAY-2:0], edge0_reg};
    nyquist_delay <= {nyquist_delay[GAIN_DELAY-2:0], nyquist0_reg};
    bin_delay[0] <= bin0_reg;
    for (k = 1; k < GAIN_DELAY; k = k + 1) begin
      bin_delay[k] <= bin_delay[k-1];
    end
    tag_delay[0] <= tag0_reg;
    for (k = 1; k < BIN_LATENCY - 1; k = k + 1) begin
      tag_delay[k] <= tag_delay[k-1];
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
    gain_rr14_reg   <= delay_cos_delay[DELAY_LINE-1] * fold_re13_reg;
    gain_ii14_reg   <= delay_sin_delay[DELAY_LINE-1] * fold_im13_reg;
    gain_ri14_reg   <= delay_cos_delay[DELAY_LINE-1] * fold_im13_reg;
    gain_ir14_reg   <= delay_sin_delay[DELAY_LINE-1] * fold_re13_reg;
    delay_cos14_reg <= delay_cos_delay[DELAY_LINE-1];
    delay_sin14_reg <= delay_sin_delay[DELAY_LINE-1];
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
  // straddle it by half a step, so their sum is twice the value at the grid point. The sums
  // of the sine over the first quadrant are read from the NCO's table at constant phases,
  // which synthesis reduces to constants, and the quadrants follow by symmetry.
  wire [65*TWIDDLE_W-1:0] grid_sine;

  for (t = 0; t <= 64; t = t + 1) begin : g_grid
    localparam [9:0] UPPER = 4 * t;
    localparam [9:0] LOWER = 4 * t - 1;
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [15:0] upper_cos;
    wire signed [15:0] lower_cos;
    /* verilator lint_on UNUSEDSIGNAL */
    wire signed [15:0] upper_sin;
    wire signed [15:0] lower_sin;
    wire signed [TWIDDLE_W-1:0] sum = upper_sin + lower_sin;

    agc_sincos_rom u_upper (
        .phase (UPPER),
        .cosine(upper_cos),
        .sine  (upper_sin)
    );

    agc_sincos_rom u_lower (
        .phase (LOWER),
        .cosine(lower_cos),
        .sine  (lower_sin)
    );

    assign grid_sine[t*TWIDDLE_W+:TWIDDLE_W] = sum;
  end

  // Padded to 128 entries, so that no index can pass its end
  wire [128*TWIDDLE_W-1:0] grid_padded = {{(63 * TWIDDLE_W) {1'b0}}, grid_sine};

  for (t = 1; t <= HALF; t = t + 1) begin : g_twiddle
    /* verilator lint_off UNUSEDSIGNAL */  // turns above one wrap
    localparam [7:0] TAP = t;
    wire [16:0] grid_wide = (bin14 * TAP) << (4'd8 - log2_reg);
    /* verilator lint_on UNUSEDSIGNAL */
    wire [1:0] quadrant = grid_wide[7:6];
    wire [6:0] index = {1'b0, grid_wide[5:0]};
    wire [6:0] mirror = 7'd64 - index;
    wire signed [TWIDDLE_W-1:0] direct = grid_padded[index*TWIDDLE_W+:TWIDDLE_W];
    wire signed [TWIDDLE_W-1:0] mirrored = grid_padded[mirror*TWIDDLE_W+:TWIDDLE_W];

    always @(posedge clk) begin
      case (quadrant)
        2'd0: begin
          twiddle_sin15_reg[t] <= direct;
          twiddle_cos15_reg[t] <= mirrored;
        end
        2'd1: begin
          twiddle_sin15_reg[t] <= mirrored;
          twiddle_cos15_reg[t] <= -direct;
        end
        2'd2: begin
          twiddle_sin15_reg[t] <= -direct;
          twiddle_cos15_reg[t] <= -mirrored;
        end
        default: begin
          twiddle_sin15_reg[t] <= -mirrored;
          twiddle_cos15_reg[t] <= direct;
        end
      endcase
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
    if (issue_reg[15+PHASE_LATENCY] && nyquist15_reg) begin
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
  // The bins below the edge build the common sum of the copy. Every chain's pass over the
  // band edge starts from it.
  wire [TAG_W-1:0] acc_tag = tag_delay[BIN_LATENCY-2];
  wire acc_valid = issue_reg[BIN_LATENCY-1];
  wire acc_common = acc_tag[2];
  wire acc_first = acc_tag[1];
  wire acc_last = acc_tag[0];
  reg signed [ACC_W-1:0] common_acc_reg[0:TAPS-1];
  reg signed [ACC_W-1:0] acc_reg[0:TAPS-1];

  always @(posedge clk) begin
    for (k = 0; k < TAPS; k = k + 1) begin
      if (acc_valid && acc_common) begin
        common_acc_reg[k] <= (acc_first ? $signed(DC_TERM) : common_acc_reg[k]) + term17_reg[k];
      end
      if (acc_valid && !acc_common) begin
        acc_reg[k] <= (acc_first ? common_acc_reg[k] : acc_reg[k]) + term17_reg[k];
      end
    end
  end

  // The Nyquist bin is the last of a chain's pass, so its part is taken with that bin.
  reg store_reg;
  reg store_copy_reg;
  reg [CHAIN_W-1:0] store_chain_reg;
  reg signed [GAIN_W-1:0] store_nyquist_reg;

  always @(posedge clk) begin
    if (!rst_n || s_valid) begin
      store_reg <= 1'b0;
    end else begin
      store_reg <= acc_valid && !acc_common && acc_last;
    end
  end

  always @(posedge clk) begin
    if (acc_valid && !acc_common && acc_last) begin
      store_copy_reg <= acc_tag[TAG_W-1];
      store_chain_reg <= acc_tag[3+:CHAIN_W];
      store_nyquist_reg <= nyquist_im16_reg;
    end
  end

  // ROUNDED TAPS
  // The imaginary part of every tap comes from the Nyquist bin alone, with the sign of
  // (-1)^(k + 1), so only that of tap 1 is kept.
  /* verilator lint_off UNUSEDSIGNAL */  // every tap stays below 8
  reg [TAPS*32-1:0] taps;
  reg signed [ACC_W-1:0] tap_re;
  reg signed [GAIN_W:0] tap_im;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [GAIN_W:0] nyquist_im;

  always @* begin
    taps = {TAPS * 32{1'b0}};
    for (k = 0; k < TAPS; k = k + 1) begin
      tap_re = (acc_reg[k] + ($signed({{(ACC_W - 1) {1'b0}}, 1'b1}) <<< (5'd19 + log2_reg))) >>>
          (5'd20 + log2_reg);
      nyquist_im = ((k - HALF) % 2 != 0) ? {store_nyquist_reg[GAIN_W-1], store_nyquist_reg} :
          -{store_nyquist_reg[GAIN_W-1], store_nyquist_reg};
      tap_im = (nyquist_im + ($signed({{GAIN_W{1'b0}}, 1'b1}) <<< (4'd3 + log2_reg))) >>>
          (4'd4 + log2_reg);
      taps[k*2*TAP_W+:TAP_W] = tap_re[TAP_W-1:0];
      taps[k*2*TAP_W+TAP_W+:TAP_W] = tap_im[TAP_W-1:0];
    end
  end

  // Saturation of a tap to the width it is kept in
  function signed [TAP_W-1:0] clip_tap;
    input signed [TAP_W-1:0] value;
    input signed [TAP_W-1:0] limit;
    begin
      if (value > limit) begin
        clip_tap = limit;
      end else if (value < -limit - 16'sd1) begin
        clip_tap = -limit - 16'sd1;
      end else begin
        clip_tap = value;
      end
    end
  endfunction

  // KEPT TAPS
  // Each tap is kept as its difference from the unit centre tap, taps -1 and 1 in
  // WIDE_W bits and the others in NARROW_W, and the Nyquist part in NYQUIST_W. A tap
  // outside its range is saturated, which only an SCO beyond the specified range gives.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TAP_W-1:0] nyquist_clipped = clip_tap(
      $signed(taps[(HALF+1)*2*TAP_W+TAP_W+:TAP_W]), NYQUIST_MAX
  );
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NC*NYQUIST_W-1:0] nyquist1_reg;
  reg [NC*NYQUIST_W-1:0] nyquist2_reg;

  always @(posedge clk) begin
    if (store_reg && !store_copy_reg) begin
      nyquist1_reg[store_chain_reg*NYQUIST_W+:NYQUIST_W] <= nyquist_clipped[NYQUIST_W-1:0];
    end
    if (store_reg && store_copy_reg) begin
      nyquist2_reg[store_chain_reg*NYQUIST_W+:NYQUIST_W] <= nyquist_clipped[NYQUIST_W-1:0];
    end
  end

  for (t = 0; t < TAPS; t = t + 1) begin : g_kept
    localparam WIDE = (t == HALF - 1) || (t == HALF + 1);
    localparam WIDTH = WIDE ? WIDE_W : NARROW_W;
    localparam signed [TAP_W-1:0] LIMIT = (1 <<< (WIDTH - 1)) - 1;
    localparam signed [TAP_W-1:0] CENTRE = (t == HALF) ? 16'sd4096 : 16'sd0;
    /* verilator lint_off UNUSEDSIGNAL */  // sign bits of the saturated value
    wire signed [TAP_W-1:0] clipped = clip_tap($signed(taps[t*2*TAP_W+:TAP_W]) - CENTRE, LIMIT);
    /* verilator lint_on UNUSEDSIGNAL */
    reg [NC*WIDTH-1:0] kept1_reg;
    reg [NC*WIDTH-1:0] kept2_reg;

    always @(posedge clk) begin
      if (store_reg && !store_copy_reg) begin
        kept1_reg[store_chain_reg*WIDTH+:WIDTH] <= clipped[WIDTH-1:0];
      end
      if (store_reg && store_copy_reg) begin
        kept2_reg[store_chain_reg*WIDTH+:WIDTH] <= clipped[WIDTH-1:0];
      end
    end

    for (c = 0; c < NC; c = c + 1) begin : g_chain
      wire [WIDTH-1:0] kept1 = kept1_reg[c*WIDTH+:WIDTH];
      wire [WIDTH-1:0] kept2 = kept2_reg[c*WIDTH+:WIDTH];
      wire [NYQUIST_W-1:0] nyquist1 = nyquist1_reg[c*NYQUIST_W+:NYQUIST_W];
      wire [NYQUIST_W-1:0] nyquist2 = nyquist2_reg[c*NYQUIST_W+:NYQUIST_W];
      wire signed [TAP_W-1:0] tap1 = $signed({{(TAP_W - WIDTH) {kept1[WIDTH-1]}}, kept1}) + CENTRE;
      wire signed [TAP_W-1:0] tap2 = $signed({{(TAP_W - WIDTH) {kept2[WIDTH-1]}}, kept2}) + CENTRE;
      wire signed [TAP_W-1:0] part1 = $signed(
          {{(TAP_W - NYQUIST_W) {nyquist1[NYQUIST_W-1]}}, nyquist1}
      );
      wire signed [TAP_W-1:0] part2 = $signed(
          {{(TAP_W - NYQUIST_W) {nyquist2[NYQUIST_W-1]}}, nyquist2}
      );

      always @* begin
        m_taps1[(c*TAPS+t)*32+:32] = {((t - HALF) % 2 != 0) ? part1 : -part1, tap1};
        m_taps2[(c*TAPS+t)*32+:32] = {((t - HALF) % 2 != 0) ? part2 : -part2, tap2};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || s_valid) begin
      m_valid <= 1'b0;
    end else if (store_reg && store_copy_reg && store_chain_reg == LAST_CHAIN[CHAIN_W-1:0]) begin
      m_valid <= 1'b1;
    end
  end

endmodule

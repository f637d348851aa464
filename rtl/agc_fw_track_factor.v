// Band-edge channel factor of the tracker for lanes 1 and 6 of every W memory word of a block.
`include "agc_defs.vh"

module agc_fw_track_factor #(
    parameter NUM_CHAINS = 2
) (
    input wire clk,
    input wire rst_n,

    // Block start
    input wire                     start,
    // A whole number of samples in d_b leaves e() unchanged, so bits 15:14 are unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [             15:0] start_delay,  // d_b, 2^-14 sample
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_CHAINS*16-1:0] start_phase,  // psi per chain, 2^-16 sample
    input wire [  `AGC_FOLD_W-1:0] fold_table,   // R(k) at |k_s| = 205 + i, UQ1.15

    // Drift level A of every lane, one cycle after the word ahead
    output wire                       ahead_valid,
    output wire [                5:0] ahead_word,
    input  wire [NUM_CHAINS*2*24-1:0] drift_level,

    // Factor stream, one W memory word a cycle, and the drift-noise scale one cycle later
    output wire [              NUM_CHAINS*2*17-1:0] m_scale,
    output reg                                      m_valid,
    output reg                                      m_first,
    output reg                                      m_last,
    output reg  [                              5:0] m_word,
    output reg  [                              1:0] m_edge,
    output reg  [NUM_CHAINS*2*2*`AGC_TRACK_Q_W-1:0] m_factor
);

  localparam NC = NUM_CHAINS;
  localparam LANES_OUT = 2 * NC;
  localparam E_W = 16;
  localparam R_W = 16;
  localparam Z_W = 18;
  localparam PROD_W = E_W + R_W + 1;
  localparam POW_W = 2 * Z_W - 1;
  localparam NUM_W = 2 * Z_W + 1;
  localparam MANT_W = 16;
  localparam SCALED_W = NUM_W + MANT_W + 1;
  localparam Q_W = `AGC_TRACK_Q_W;
  localparam RECIP_LAT = 7;
  localparam [5:0] LANE6_FIRST = 6'd13;
  localparam [5:0] LANE1_LAST = 6'd51;
  localparam [POW_W-1:0] POWER_FLOOR = 35'd1 << 24;  // 1/64 in Q4.30
  localparam signed [PROD_W-1:0] ONE_WIDE = 33'sd1 << 30;
  localparam signed [PROD_W-1:0] ROUND_Z = 33'sd1 << 14;
  localparam signed [SCALED_W-1:0] Q_MAX = (54'sd1 <<< (Q_W - 1)) - 54'sd1;
  localparam signed [SCALED_W-1:0] Q_MIN = -(54'sd1 <<< (Q_W - 1));

  // BLOCK SETTINGS
  reg                 load_reg;
  reg     [NC*10-1:0] phase_reg;
  reg     [NC*10-1:0] turned_reg;
  reg                 busy_reg;
  reg     [      5:0] word_reg;
  reg     [NC*10-1:0] phase_next;
  reg     [NC*10-1:0] turned_next;
  // The bits below the table's phase step are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [     15:0] turned;
  /* verilator lint_on UNUSEDSIGNAL */
  integer             chain;
  genvar c;

  // Only the table's 1024 phases a turn are kept.
  always @* begin
    for (chain = 0; chain < NC; chain = chain + 1) begin
      turned = start_phase[chain*16+:16] + {start_delay[13:0], 2'b00};
      turned_next[chain*10+:10] = turned[15:6];
      phase_next[chain*10+:10] = start_phase[chain*16+6+:10];
    end
  end

  always @(posedge clk) begin
    if (start) begin
      phase_reg  <= phase_next;
      turned_reg <= turned_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg <= 1'b0;
      busy_reg <= 1'b0;
      word_reg <= 6'd0;
    end else begin
      load_reg <= start;
      if (load_reg) begin
        busy_reg <= 1'b1;
        word_reg <= 6'd0;
      end else if (busy_reg) begin
        word_reg <= word_reg + 6'd1;
        if (word_reg == 6'd63) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  // PHASE TABLE
  // e(psi) and e(psi + d_b) of every chain are read once per block. The sines are also
  // kept negated for lane 1, so that no negation sits ahead of the ratio products.
  reg [NC*4*E_W-1:0] turn_reg;
  reg [NC*4*E_W-1:0] turn_conj_reg;

  generate
    for (c = 0; c < NC; c = c + 1) begin : g_table
      wire signed [E_W-1:0] start_cos;
      wire signed [E_W-1:0] start_sin;
      wire signed [E_W-1:0] block_cos;
      wire signed [E_W-1:0] block_sin;

      agc_sincos_rom u_start (
          .phase (phase_reg[c*10+:10]),
          .cosine(start_cos),
          .sine  (start_sin)
      );

      agc_sincos_rom u_block (
          .phase (turned_reg[c*10+:10]),
          .cosine(block_cos),
          .sine  (block_sin)
      );

      wire signed [E_W-1:0] start_sin_conj = -start_sin;
      wire signed [E_W-1:0] block_sin_conj = -block_sin;

      always @(posedge clk) begin
        if (load_reg) begin
          turn_reg[c*4*E_W+:4*E_W] <= {block_sin, block_cos, start_sin, start_cos};
          turn_conj_reg[c*4*E_W+:4*E_W] <= {block_sin_conj, block_cos, start_sin_conj, start_cos};
        end
      end
    end
  endgenerate

  // STAGE A: BINS AND RATIOS
  // Lane 6 of word w holds k = 192 + bitrev6(w) and lane 1 holds k_s = bitrev6(w) - 256.
  reg a_valid;
  reg a_first;
  reg a_last;
  reg [5:0] a_word;
  reg [1:0] a_edge;
  reg [15:0] a_ratio1;
  reg [15:0] a_ratio6;
  reg [NC*4*E_W-1:0] a_turn;
  reg [NC*4*E_W-1:0] a_turn_conj;
  wire [5:0] reversed = {
    word_reg[0], word_reg[1], word_reg[2], word_reg[3], word_reg[4], word_reg[5]
  };
  wire edge1 = reversed <= LANE1_LAST;
  wire edge6 = reversed >= LANE6_FIRST;

  // The table is laid out by word once, so the lookup is a plain mux on the word counter
  // and no index arithmetic sits ahead of it. Words outside the edge select 0.
  wire [64*R_W-1:0] ratio1_by_word;
  wire [64*R_W-1:0] ratio6_by_word;
  genvar w;

  generate
    for (w = 0; w < 64; w = w + 1) begin : g_by_word
      localparam [5:0] BIN = {w[0], w[1], w[2], w[3], w[4], w[5]};
      if (BIN <= LANE1_LAST) begin : g_lane1
        assign ratio1_by_word[w*R_W+:R_W] = fold_table[(LANE1_LAST-BIN)*R_W+:R_W];
      end else begin : g_lane1_none
        assign ratio1_by_word[w*R_W+:R_W] = {R_W{1'b0}};
      end
      if (BIN >= LANE6_FIRST) begin : g_lane6
        assign ratio6_by_word[w*R_W+:R_W] = fold_table[(BIN-LANE6_FIRST)*R_W+:R_W];
      end else begin : g_lane6_none
        assign ratio6_by_word[w*R_W+:R_W] = {R_W{1'b0}};
      end
    end
  endgenerate

  wire [R_W-1:0] ratio1 = ratio1_by_word[word_reg*R_W+:R_W];
  wire [R_W-1:0] ratio6 = ratio6_by_word[word_reg*R_W+:R_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= busy_reg;
    end
  end

  always @(posedge clk) begin
    a_first <= word_reg == 6'd0;
    a_last <= word_reg == 6'd63;
    a_word <= word_reg;
    a_edge <= {edge6, edge1};
    a_ratio1 <= ratio1;
    a_ratio6 <= ratio6;
    a_turn <= turn_reg;
    a_turn_conj <= turn_conj_reg;
  end

  // STAGE B: RATIO PRODUCTS
  // Lane 1 lies on the negative side, so it takes the conjugate of e.
  reg        [LANES_OUT*4*PROD_W-1:0] b_product;
  reg        [LANES_OUT*4*PROD_W-1:0] product_next;
  reg                                 b_valid;
  reg                                 b_first;
  reg                                 b_last;
  reg        [                   5:0] b_word;
  reg        [                   1:0] b_edge;
  reg signed [               E_W-1:0] turn_part;
  reg signed [                 R_W:0] ratio_signed;
  integer                             lane;
  integer                             part;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      ratio_signed = {1'b0, (lane % 2 == 0) ? a_ratio1 : a_ratio6};
      for (part = 0; part < 4; part = part + 1) begin
        if (lane % 2 == 0) begin
          turn_part = a_turn_conj[((lane/2)*4+part)*E_W+:E_W];
        end else begin
          turn_part = a_turn[((lane/2)*4+part)*E_W+:E_W];
        end
        product_next[(lane*4+part)*PROD_W+:PROD_W] = ratio_signed * turn_part;
      end
    end
  end

  always @(posedge clk) begin
    b_product <= product_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always @(posedge clk) begin
    b_first <= a_first;
    b_last  <= a_last;
    b_word  <= a_word;
    b_edge  <= a_edge;
  end

  // STAGE C: START AND BLOCK TERMS
  // z = 1 + R e rounded to Q2.15, parts {start re, start im, block re, block im}.
  reg        [LANES_OUT*4*Z_W-1:0] c_z;
  reg        [LANES_OUT*4*Z_W-1:0] z_next;
  reg                              c_valid;
  reg                              c_first;
  reg                              c_last;
  reg        [                5:0] c_word;
  reg        [                1:0] c_edge;
  reg signed [         PROD_W-1:0] sum_wide;
  // The bits below Q2.15 are rounded off.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [         PROD_W-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      for (part = 0; part < 4; part = part + 1) begin
        sum_wide = $signed(b_product[(lane*4+part)*PROD_W+:PROD_W]);
        if (part % 2 == 0) begin
          sum_wide = sum_wide + ONE_WIDE;
        end
        rounded = (sum_wide + ROUND_Z) >>> 15;
        z_next[(lane*4+part)*Z_W+:Z_W] = rounded[Z_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    c_z <= z_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always @(posedge clk) begin
    c_first <= b_first;
    c_last  <= b_last;
    c_word  <= b_word;
    c_edge  <= b_edge;
  end

  // STAGE D: SQUARES AND CROSS PRODUCTS
  reg        [LANES_OUT*6*POW_W-1:0] d_product;
  reg        [LANES_OUT*6*POW_W-1:0] square_next;
  reg                                d_valid;
  reg                                d_first;
  reg                                d_last;
  reg        [                  5:0] d_word;
  reg        [                  1:0] d_edge;
  reg signed [              Z_W-1:0] start_re;
  reg signed [              Z_W-1:0] start_im;
  reg signed [              Z_W-1:0] block_re;
  reg signed [              Z_W-1:0] block_im;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      start_re = c_z[(lane*4+0)*Z_W+:Z_W];
      start_im = c_z[(lane*4+1)*Z_W+:Z_W];
      block_re = c_z[(lane*4+2)*Z_W+:Z_W];
      block_im = c_z[(lane*4+3)*Z_W+:Z_W];
      square_next[(lane*6+0)*POW_W+:POW_W] = start_re * start_re;
      square_next[(lane*6+1)*POW_W+:POW_W] = start_im * start_im;
      square_next[(lane*6+2)*POW_W+:POW_W] = block_re * start_re;
      square_next[(lane*6+3)*POW_W+:POW_W] = block_im * start_im;
      square_next[(lane*6+4)*POW_W+:POW_W] = block_im * start_re;
      square_next[(lane*6+5)*POW_W+:POW_W] = block_re * start_im;
    end
  end

  always @(posedge clk) begin
    d_product <= square_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= c_valid;
    end
  end

  always @(posedge clk) begin
    d_first <= c_first;
    d_last  <= c_last;
    d_word  <= c_word;
    d_edge  <= c_edge;
  end

  // STAGE E: POWER AND NUMERATOR
  // The numerator is z_block conj(z_start), and the power of z_start is floored at 1/64.
  reg        [  LANES_OUT*POW_W-1:0] e_power;
  reg        [  LANES_OUT*POW_W-1:0] e_square;
  reg        [        LANES_OUT-1:0] e_floored;
  reg        [  LANES_OUT*POW_W-1:0] unfloored_next;
  reg        [        LANES_OUT-1:0] floored_next;
  reg        [LANES_OUT*2*NUM_W-1:0] e_numerator;
  reg        [  LANES_OUT*POW_W-1:0] power_next;
  reg        [LANES_OUT*2*NUM_W-1:0] numerator_next;
  reg                                e_valid;
  reg                                e_first;
  reg                                e_last;
  reg        [                  5:0] e_word;
  reg        [                  1:0] e_edge;
  reg        [            POW_W-1:0] power_sum;
  reg signed [            NUM_W-1:0] product_a;
  reg signed [            NUM_W-1:0] product_b;
  reg signed [            NUM_W-1:0] product_c;
  reg signed [            NUM_W-1:0] product_d;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      power_sum = d_product[(lane*6+0)*POW_W+:POW_W] + d_product[(lane*6+1)*POW_W+:POW_W];
      power_next[lane*POW_W+:POW_W] = (power_sum < POWER_FLOOR) ? POWER_FLOOR : power_sum;
      unfloored_next[lane*POW_W+:POW_W] = power_sum;
      floored_next[lane] = power_sum < POWER_FLOOR;
      product_a = {
        {(NUM_W - POW_W) {d_product[(lane*6+3)*POW_W-1]}}, d_product[(lane*6+2)*POW_W+:POW_W]
      };
      product_b = {
        {(NUM_W - POW_W) {d_product[(lane*6+4)*POW_W-1]}}, d_product[(lane*6+3)*POW_W+:POW_W]
      };
      product_c = {
        {(NUM_W - POW_W) {d_product[(lane*6+5)*POW_W-1]}}, d_product[(lane*6+4)*POW_W+:POW_W]
      };
      product_d = {
        {(NUM_W - POW_W) {d_product[(lane*6+6)*POW_W-1]}}, d_product[(lane*6+5)*POW_W+:POW_W]
      };
      numerator_next[(lane*2+0)*NUM_W+:NUM_W] = product_a + product_b;
      numerator_next[(lane*2+1)*NUM_W+:NUM_W] = product_c - product_d;
    end
  end

  always @(posedge clk) begin
    e_power     <= power_next;
    e_square    <= unfloored_next;
    e_floored   <= floored_next;
    e_numerator <= numerator_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
    end else begin
      e_valid <= d_valid;
    end
  end

  always @(posedge clk) begin
    e_first <= d_first;
    e_last  <= d_last;
    e_word  <= d_word;
    e_edge  <= d_edge;
  end

  // DRIFT-NOISE SCALE
  assign ahead_valid = e_valid;
  assign ahead_word  = e_word;

  generate
    for (c = 0; c < LANES_OUT; c = c + 1) begin : g_drift
      agc_fw_track_drift u_drift (
          .clk    (clk),
          .ratio  ((c % 2 == 0) ? a_ratio1 : a_ratio6),
          .power  (e_power[c*POW_W+:POW_W]),
          .square (e_square[c*POW_W+:POW_W]),
          .floored(e_floored[c]),
          .level  (drift_level[c*24+:24]),
          .scale  (m_scale[c*17+:17])
      );
    end
  endgenerate

  // RECIPROCALS
  // Every reciprocal runs in step, so the valid of the first one serves them all.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES_OUT-1:0] recip_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES_OUT*MANT_W-1:0] recip_mant;
  wire [LANES_OUT*6-1:0] recip_exp;

  generate
    for (c = 0; c < LANES_OUT; c = c + 1) begin : g_recip
      agc_recip #(
          .IN_W (POW_W),
          .OUT_W(MANT_W)
      ) u_recip (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(e_valid),
          .s_data (e_power[c*POW_W+:POW_W]),
          .m_valid(recip_valid[c]),
          .m_mant (recip_mant[c*MANT_W+:MANT_W]),
          .m_exp  (recip_exp[c*6+:6])
      );
    end
  endgenerate

  // The numerator and the flags wait for the reciprocal.
  reg [LANES_OUT*2*NUM_W-1:0] wait_numerator[0:RECIP_LAT-1];
  reg [9:0] wait_flags[0:RECIP_LAT-1];
  integer step;

  always @(posedge clk) begin
    wait_numerator[0] <= e_numerator;
    wait_flags[0] <= {e_first, e_last, e_word, e_edge};
    for (step = 1; step < RECIP_LAT; step = step + 1) begin
      wait_numerator[step] <= wait_numerator[step-1];
      wait_flags[step] <= wait_flags[step-1];
    end
  end

  // STAGE F: SCALED NUMERATOR
  // The numerator is taken in an upper signed and a lower unsigned half, and the two
  // products are added in the shift stage. One 37 x 17-bit product missed the clock.
  localparam LOW_W = 18;
  localparam HIGH_W = NUM_W - LOW_W;
  localparam HIGH_PROD_W = HIGH_W + MANT_W + 1;
  localparam LOW_PROD_W = LOW_W + MANT_W;
  reg        [LANES_OUT*2*HIGH_PROD_W-1:0] f_high;
  reg        [ LANES_OUT*2*LOW_PROD_W-1:0] f_low;
  reg        [LANES_OUT*2*HIGH_PROD_W-1:0] high_next;
  reg        [ LANES_OUT*2*LOW_PROD_W-1:0] low_next;
  reg        [            LANES_OUT*6-1:0] f_exp;
  reg                                      f_valid;
  reg        [                        9:0] f_flags;
  reg signed [                 HIGH_W-1:0] numerator_high;
  reg        [                  LOW_W-1:0] numerator_low;
  reg signed [                   MANT_W:0] mant_signed;
  reg        [                 MANT_W-1:0] mant;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      mant = recip_mant[lane*MANT_W+:MANT_W];
      mant_signed = {1'b0, mant};
      for (part = 0; part < 2; part = part + 1) begin
        numerator_high = wait_numerator[RECIP_LAT-1][(lane*2+part)*NUM_W+LOW_W+:HIGH_W];
        numerator_low = wait_numerator[RECIP_LAT-1][(lane*2+part)*NUM_W+:LOW_W];
        high_next[(lane*2+part)*HIGH_PROD_W+:HIGH_PROD_W] = numerator_high * mant_signed;
        low_next[(lane*2+part)*LOW_PROD_W+:LOW_PROD_W] = numerator_low * mant;
      end
    end
  end

  always @(posedge clk) begin
    f_high  <= high_next;
    f_low   <= low_next;
    f_exp   <= recip_exp;
    f_flags <= wait_flags[RECIP_LAT-1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      f_valid <= 1'b0;
    end else begin
      f_valid <= recip_valid[0];
    end
  end

  // STAGE G: SHIFT
  // q = numerator m 2^-(3 + e) in Q5.12, because 1/power = m 2^-15 2^-e. The halves of
  // the product are added here, and the value is shifted by all but one bit and rounded
  // in the next stage, which gives the same result as adding the rounding half ahead of
  // the whole shift but keeps a second wide adder out of this stage.
  reg signed [            SCALED_W-1:0] g_half;
  reg signed [            SCALED_W-1:0] half_next;
  reg                                   g_valid;
  reg        [                     9:0] g_flags;
  reg        [LANES_OUT*2*SCALED_W-1:0] g_part;
  reg        [                     5:0] shift;

  reg signed [            SCALED_W-1:0] scaled;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      shift = f_exp[lane*6+:6] + 6'd2;
      for (part = 0; part < 2; part = part + 1) begin
        scaled = {
          f_high[(lane*2+part)*HIGH_PROD_W+:HIGH_PROD_W], {LOW_W{1'b0}}
        } + {{(SCALED_W - LOW_PROD_W) {1'b0}}, f_low[(lane*2+part)*LOW_PROD_W+:LOW_PROD_W]};
        half_next = scaled >>> shift;
        g_part[(lane*2+part)*SCALED_W+:SCALED_W] = half_next;
      end
    end
  end

  reg [LANES_OUT*2*SCALED_W-1:0] g_shifted;

  always @(posedge clk) begin
    g_shifted <= g_part;
    g_flags   <= f_flags;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      g_valid <= 1'b0;
    end else begin
      g_valid <= f_valid;
    end
  end

  // STAGE H: ROUND AND SATURATE
  reg [NC*2*2*Q_W-1:0] factor_next;

  always @* begin
    for (lane = 0; lane < LANES_OUT * 2; lane = lane + 1) begin
      g_half = $signed(g_shifted[lane*SCALED_W+:SCALED_W]);
      g_half = (g_half + 54'sd1) >>> 1;
      if (g_half > Q_MAX) begin
        factor_next[lane*Q_W+:Q_W] = Q_MAX[Q_W-1:0];
      end else if (g_half < Q_MIN) begin
        factor_next[lane*Q_W+:Q_W] = Q_MIN[Q_W-1:0];
      end else begin
        factor_next[lane*Q_W+:Q_W] = g_half[Q_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
      m_first <= 1'b0;
      m_last  <= 1'b0;
    end else begin
      m_valid <= g_valid;
      m_first <= g_valid && g_flags[9];
      m_last  <= g_valid && g_flags[8];
    end
  end

  always @(posedge clk) begin
    m_word   <= g_flags[7:2];
    m_edge   <= g_flags[1:0];
    m_factor <= factor_next;
  end

endmodule

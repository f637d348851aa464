// MMSE weights of one subcarrier for two chains and two streams.
`include "agc_defs.vh"

module agc_fw_weight_cell (
    input wire clk,

    input wire        [4*`AGC_BIN_C_W-1:0] h,       // chain c, stream s at 2c + s
    input wire        [   `AGC_NVAR_W-1:0] nvar,
    input wire signed [               6:0] k_noise,

    output reg [4*`AGC_BIN_C_W-1:0] w,      // stream s, chain c at 2s + c
    output reg [               5:0] shift,
    output reg [              35:0] beta    // stream s at [18s +: 18], UQ2.16
);

  localparam BIN_W = `AGC_BIN_W;
  localparam HP_W = 16;  // normalized channel
  localparam SQ_W = 2 * HP_W;
  localparam G_W = 30;  // Gram entries after dropping four bits
  localparam G_DROP = 4;
  localparam DET_W = 2 * G_W;
  localparam AP_W = G_W + 1 + HP_W;  // one adjugate product
  localparam A_W = AP_W + 2;
  localparam QP_W = A_W + HP_W;
  localparam Q_W = QP_W + 2;
  localparam M_W = 16;
  localparam P_W = A_W + M_W + 1;
  localparam LEAD_W = 6;
  localparam P_LEAD_W = 7;
  localparam QT_W = 18;
  localparam RECIP_LAT = 7;
  localparam signed [6:0] K_TOP = 7'sd14;

  integer index;
  integer step;

  // UNPACK
  wire signed [BIN_W-1:0] h_re[0:3];
  wire signed [BIN_W-1:0] h_im[0:3];

  genvar entry;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_unpack
      assign h_re[entry] = h[entry*`AGC_BIN_C_W+:BIN_W];
      assign h_im[entry] = h[entry*`AGC_BIN_C_W+BIN_W+:BIN_W];
    end
  endgenerate

  // STAGE 1, MAGNITUDE MASK
  reg [BIN_W-2:0] mask;
  reg [BIN_W-2:0] mask1_reg;
  reg signed [BIN_W-1:0] h1_re[0:3];
  reg signed [BIN_W-1:0] h1_im[0:3];

  always @(*) begin
    mask = {(BIN_W - 1) {1'b0}};
    for (index = 0; index < 4; index = index + 1) begin
      mask = mask | (h_re[index][BIN_W-2:0] ^ {(BIN_W - 1) {h_re[index][BIN_W-1]}}) |
          (h_im[index][BIN_W-2:0] ^ {(BIN_W - 1) {h_im[index][BIN_W-1]}});
    end
  end

  always @(posedge clk) begin
    mask1_reg <= mask;
    for (index = 0; index < 4; index = index + 1) begin
      h1_re[index] <= h_re[index];
      h1_im[index] <= h_im[index];
    end
  end

  // STAGE 2, CHANNEL EXPONENT
  reg [LEAD_W-1:0] lead_h;
  reg signed [6:0] k_next;
  reg signed [6:0] k2_reg;
  reg signed [BIN_W-1:0] h2_re[0:3];
  reg signed [BIN_W-1:0] h2_im[0:3];

  always @(*) begin
    lead_h = {LEAD_W{1'b0}};
    for (index = 0; index < BIN_W - 1; index = index + 1) begin
      if (mask1_reg[index]) begin
        lead_h = index[LEAD_W-1:0];
      end
    end
    k_next = $signed({1'b0, lead_h}) - K_TOP;
    if ((mask1_reg == {(BIN_W - 1) {1'b0}}) || (k_next < k_noise)) begin
      k_next = k_noise;
    end
  end

  always @(posedge clk) begin
    k2_reg <= k_next;
    for (index = 0; index < 4; index = index + 1) begin
      h2_re[index] <= h1_re[index];
      h2_im[index] <= h1_im[index];
    end
  end

  // STAGE 3, NORMALIZE
  localparam SH_W = BIN_W + 18;
  localparam signed [SH_W-1:0] HP_MAX = (1 <<< (HP_W - 1)) - 1;
  localparam signed [SH_W-1:0] HP_MIN = -(1 <<< (HP_W - 1));
  localparam NV_W = `AGC_NVAR_W + 32;
  localparam SIG_W = G_W + 1;
  localparam [NV_W-1:0] SIG_CAP = (1 << SIG_W) - 1;
  localparam [SIG_W:0] NV_MAX = (1 << G_W) - 1;

  reg signed [HP_W-1:0] hp3_re[0:3];
  reg signed [HP_W-1:0] hp3_im[0:3];
  reg [SIG_W-1:0] sig3_reg;  // one bit below the noise LSB while sig_round3_reg is set
  reg sig_round3_reg;
  reg signed [6:0] k3_reg;

  // A right shift is taken on the 19-bit value before the rounding LSB is added. Shifts of
  // 36 and more are written out because the rounding constant leaves the 36-bit range there.
  localparam N_W = BIN_W + 1;
  localparam signed [N_W-1:0] N_ONE = 1;

  function automatic signed [HP_W-1:0] normalize(input signed [BIN_W-1:0] value,
                                                 input signed [6:0] k);
    reg signed [SH_W-1:0] wide;
    reg signed [ N_W-1:0] narrow;
    begin
      wide   = {{(SH_W - BIN_W) {value[BIN_W-1]}}, value};
      narrow = {value[BIN_W-1], value};
      if (k > 7'sd36) begin
        wide = {SH_W{value[BIN_W-1]}};
      end else if (k == 7'sd36) begin
        wide = {SH_W{~value[BIN_W-1]}};
      end else if (k > 0) begin
        narrow = ((narrow >>> (k - 1)) + N_ONE) >>> 1;
        wide   = {{(SH_W - N_W) {narrow[N_W-1]}}, narrow};
      end else begin
        wide = wide <<< (-k);
      end
      if (wide > HP_MAX) normalize = HP_MAX[HP_W-1:0];
      else if (wide < HP_MIN) normalize = HP_MIN[HP_W-1:0];
      else normalize = wide[HP_W-1:0];
    end
  endfunction

  reg signed [7:0] sig_shift;
  reg [NV_W-1:0] sig_wide;

  always @(*) begin
    sig_shift = {k2_reg, 1'b0} + G_DROP[7:0];
    sig_wide  = {{(NV_W - `AGC_NVAR_W) {1'b0}}, nvar};
    if (sig_shift > 0) begin
      sig_wide = sig_wide >> (sig_shift - 1);
    end else begin
      sig_wide = sig_wide << (-sig_shift);
    end
    if (sig_wide > SIG_CAP) begin
      sig_wide = SIG_CAP;
    end
  end

  // The noise keeps one bit more here and is rounded in stage 4, so neither stage holds a
  // wide adder. Anything at the cap saturates in stage 4 as well.
  always @(posedge clk) begin
    sig3_reg       <= sig_wide[SIG_W-1:0];
    sig_round3_reg <= (sig_shift > 0);
    k3_reg         <= k2_reg;
    for (index = 0; index < 4; index = index + 1) begin
      hp3_re[index] <= normalize(h2_re[index], k2_reg);
      hp3_im[index] <= normalize(h2_im[index], k2_reg);
    end
  end

  // STAGE 4, GRAM PRODUCTS
  // Entry 2c + s holds chain c, stream s.
  reg signed [SQ_W-1:0] sq4[0:7];  // |h_c0|^2 parts at 0..3, |h_c1|^2 parts at 4..7
  reg signed [SQ_W-1:0] cross4[0:7];  // conj(h_c0) h_c1, chain c at 4c
  wire [SIG_W:0] sig_full = {1'b0, sig3_reg};
  wire [SIG_W:0] sig_rounded = sig_round3_reg ? ((sig_full + 1'b1) >> 1) : sig_full;
  reg [G_W-1:0] sig4_reg;
  reg signed [HP_W-1:0] hp4_re[0:3];
  reg signed [HP_W-1:0] hp4_im[0:3];
  reg signed [6:0] k4_reg;

  always @(posedge clk) begin
    sq4[0]    <= hp3_re[0] * hp3_re[0];
    sq4[1]    <= hp3_im[0] * hp3_im[0];
    sq4[2]    <= hp3_re[2] * hp3_re[2];
    sq4[3]    <= hp3_im[2] * hp3_im[2];
    sq4[4]    <= hp3_re[1] * hp3_re[1];
    sq4[5]    <= hp3_im[1] * hp3_im[1];
    sq4[6]    <= hp3_re[3] * hp3_re[3];
    sq4[7]    <= hp3_im[3] * hp3_im[3];
    cross4[0] <= hp3_re[0] * hp3_re[1];
    cross4[1] <= hp3_im[0] * hp3_im[1];
    cross4[2] <= hp3_re[0] * hp3_im[1];
    cross4[3] <= hp3_im[0] * hp3_re[1];
    cross4[4] <= hp3_re[2] * hp3_re[3];
    cross4[5] <= hp3_im[2] * hp3_im[3];
    cross4[6] <= hp3_re[2] * hp3_im[3];
    cross4[7] <= hp3_im[2] * hp3_re[3];
    sig4_reg  <= (sig_rounded > NV_MAX) ? NV_MAX[G_W-1:0] : sig_rounded[G_W-1:0];
    k4_reg    <= k3_reg;
    for (index = 0; index < 4; index = index + 1) begin
      hp4_re[index] <= hp3_re[index];
      hp4_im[index] <= hp3_im[index];
    end
  end

  // STAGE 5, GRAM MATRIX PLUS NOISE
  // The noise goes in above the dropped bits, which equals adding it after the rounding
  // and leaves one carry chain per entry.
  localparam GS_W = SQ_W + 6;
  localparam signed [GS_W-1:0] G_ROUND = 1 <<< (G_DROP - 1);
  localparam signed [GS_W-1:0] G_MAX = (1 <<< G_W) - 1;

  function automatic signed [GS_W-1:0] widen_sq(input signed [SQ_W-1:0] value);
    begin
      widen_sq = {{(GS_W - SQ_W) {value[SQ_W-1]}}, value};
    end
  endfunction

  wire signed [GS_W-1:0] sig_high = {{(GS_W - G_W - G_DROP) {1'b0}}, sig4_reg, {G_DROP{1'b0}}};
  wire signed [GS_W-1:0] g00_sum = widen_sq(
      sq4[0]
  ) + widen_sq(
      sq4[1]
  ) + widen_sq(
      sq4[2]
  ) + widen_sq(
      sq4[3]
  ) + G_ROUND + sig_high;
  wire signed [GS_W-1:0] g11_sum = widen_sq(
      sq4[4]
  ) + widen_sq(
      sq4[5]
  ) + widen_sq(
      sq4[6]
  ) + widen_sq(
      sq4[7]
  ) + G_ROUND + sig_high;
  /* verilator lint_off UNUSEDSIGNAL */  // the off-diagonal sums are within G_W bits
  wire signed [GS_W-1:0] g01r_sum = widen_sq(
      cross4[0]
  ) + widen_sq(
      cross4[1]
  ) + widen_sq(
      cross4[4]
  ) + widen_sq(
      cross4[5]
  ) + G_ROUND;
  wire signed [GS_W-1:0] g01i_sum = widen_sq(
      cross4[2]
  ) - widen_sq(
      cross4[3]
  ) + widen_sq(
      cross4[6]
  ) - widen_sq(
      cross4[7]
  ) + G_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [GS_W-1:0] g00_scaled = g00_sum >>> G_DROP;
  wire signed [GS_W-1:0] g11_scaled = g11_sum >>> G_DROP;

  reg [G_W-1:0] g00_5_reg;
  reg [G_W-1:0] g11_5_reg;
  reg signed [G_W-1:0] g01r_5_reg;
  reg signed [G_W-1:0] g01i_5_reg;
  reg signed [HP_W-1:0] hp5_re[0:3];
  reg signed [HP_W-1:0] hp5_im[0:3];
  reg signed [6:0] k5_reg;

  always @(posedge clk) begin
    g00_5_reg  <= (g00_scaled > G_MAX) ? G_MAX[G_W-1:0] : g00_scaled[G_W-1:0];
    g11_5_reg  <= (g11_scaled > G_MAX) ? G_MAX[G_W-1:0] : g11_scaled[G_W-1:0];
    g01r_5_reg <= g01r_sum[G_DROP+:G_W];
    g01i_5_reg <= g01i_sum[G_DROP+:G_W];
    k5_reg     <= k4_reg;
    for (index = 0; index < 4; index = index + 1) begin
      hp5_re[index] <= hp4_re[index];
      hp5_im[index] <= hp4_im[index];
    end
  end

  // STAGE 6, DETERMINANT HALF PRODUCTS
  // Every 30-bit factor is split into a high half (signed for g01) and an unsigned low
  // half, because a whole 30 x 30 product does not fit one cycle.
  localparam HALF_W = 15;
  localparam HH_W = 2 * HALF_W;

  wire signed [HALF_W-1:0] g01r_high = g01r_5_reg[G_W-1:HALF_W];
  wire signed [HALF_W:0] g01r_low = {1'b0, g01r_5_reg[HALF_W-1:0]};
  wire signed [HALF_W-1:0] g01i_high = g01i_5_reg[G_W-1:HALF_W];
  wire signed [HALF_W:0] g01i_low = {1'b0, g01i_5_reg[HALF_W-1:0]};

  reg [HH_W-1:0] dd6[0:3];  // high high, high low, low high, low low
  reg signed [HH_W-1:0] dr6_high;
  reg signed [HH_W:0] dr6_cross;
  reg [HH_W-1:0] dr6_low;
  reg signed [HH_W-1:0] di6_high;
  reg signed [HH_W:0] di6_cross;
  reg [HH_W-1:0] di6_low;
  reg [G_W-1:0] g00_6_reg;
  reg [G_W-1:0] g11_6_reg;
  reg signed [G_W-1:0] g01r_6_reg;
  reg signed [G_W-1:0] g01i_6_reg;
  reg signed [HP_W-1:0] hp6_re[0:3];
  reg signed [HP_W-1:0] hp6_im[0:3];
  reg signed [6:0] k6_reg;

  always @(posedge clk) begin
    dd6[0]     <= g00_5_reg[G_W-1:HALF_W] * g11_5_reg[G_W-1:HALF_W];
    dd6[1]     <= g00_5_reg[G_W-1:HALF_W] * g11_5_reg[HALF_W-1:0];
    dd6[2]     <= g00_5_reg[HALF_W-1:0] * g11_5_reg[G_W-1:HALF_W];
    dd6[3]     <= g00_5_reg[HALF_W-1:0] * g11_5_reg[HALF_W-1:0];
    dr6_high   <= g01r_high * g01r_high;
    dr6_cross  <= g01r_high * g01r_low;
    dr6_low    <= g01r_5_reg[HALF_W-1:0] * g01r_5_reg[HALF_W-1:0];
    di6_high   <= g01i_high * g01i_high;
    di6_cross  <= g01i_high * g01i_low;
    di6_low    <= g01i_5_reg[HALF_W-1:0] * g01i_5_reg[HALF_W-1:0];
    g00_6_reg  <= g00_5_reg;
    g11_6_reg  <= g11_5_reg;
    g01r_6_reg <= g01r_5_reg;
    g01i_6_reg <= g01i_5_reg;
    k6_reg     <= k5_reg;
    for (index = 0; index < 4; index = index + 1) begin
      hp6_re[index] <= hp5_re[index];
      hp6_im[index] <= hp5_im[index];
    end
  end

  // STAGE 7, DETERMINANT SUMS AND ADJUGATE PRODUCTS
  wire signed [G_W:0] g00_s = {1'b0, g00_6_reg};
  wire signed [G_W:0] g11_s = {1'b0, g11_6_reg};
  wire signed [G_W:0] g01r_s = {g01r_6_reg[G_W-1], g01r_6_reg};
  wire signed [G_W:0] g01i_s = {g01i_6_reg[G_W-1], g01i_6_reg};

  localparam DS_W = DET_W + 1;

  function automatic [DS_W-1:0] square(input signed [HH_W-1:0] high, input signed [HH_W:0] middle,
                                       input [HH_W-1:0] low);
    begin
      square = {1'b0, high, {HH_W{1'b0}}} + ({{(DS_W - HH_W - 1) {middle[HH_W]}}, middle} << (HALF_W + 1)) +
          {{(DS_W - HH_W) {1'b0}}, low};
    end
  endfunction

  reg [DS_W-1:0] det7_reg;  // two's complement
  reg signed [AP_W-1:0] ap7[0:23];
  reg signed [HP_W-1:0] hp7_re[0:3];
  reg signed [HP_W-1:0] hp7_im[0:3];
  reg signed [6:0] k7_reg;

  // Products for W[s][c] = adj(G) H^H, chain c uses entries 2c (stream 0) and 2c + 1.
  always @(posedge clk) begin
    det7_reg <= {1'b0, dd6[0], {HH_W{1'b0}}} + {{(HALF_W + 1) {1'b0}}, dd6[1], {HALF_W{1'b0}}} +
        {{(HALF_W + 1) {1'b0}}, dd6[2], {HALF_W{1'b0}}} + {{(HH_W + 1) {1'b0}}, dd6[3]} -
        square(
        dr6_high, dr6_cross, dr6_low
    ) - square(
        di6_high, di6_cross, di6_low
    );
    for (index = 0; index < 2; index = index + 1) begin
      ap7[12*index+0]  <= g11_s * hp6_re[2*index];
      ap7[12*index+1]  <= g01r_s * hp6_re[2*index+1];
      ap7[12*index+2]  <= g01i_s * hp6_im[2*index+1];
      ap7[12*index+3]  <= g11_s * hp6_im[2*index];
      ap7[12*index+4]  <= g01i_s * hp6_re[2*index+1];
      ap7[12*index+5]  <= g01r_s * hp6_im[2*index+1];
      ap7[12*index+6]  <= g01r_s * hp6_re[2*index];
      ap7[12*index+7]  <= g01i_s * hp6_im[2*index];
      ap7[12*index+8]  <= g00_s * hp6_re[2*index+1];
      ap7[12*index+9]  <= g01r_s * hp6_im[2*index];
      ap7[12*index+10] <= g01i_s * hp6_re[2*index];
      ap7[12*index+11] <= g00_s * hp6_im[2*index+1];
    end
    k7_reg <= k6_reg;
    for (index = 0; index < 4; index = index + 1) begin
      hp7_re[index] <= hp6_re[index];
      hp7_im[index] <= hp6_im[index];
    end
  end

  // STAGE 8, DETERMINANT AND ADJUGATE SUMS
  wire det_low = det7_reg[DS_W-1] || (det7_reg == {DS_W{1'b0}});

  reg [DET_W-1:0] det8_reg;
  reg signed [A_W-1:0] a8_re[0:3];  // stream s, chain c at 2s + c
  reg signed [A_W-1:0] a8_im[0:3];
  reg signed [HP_W-1:0] hp8_re[0:3];
  reg signed [HP_W-1:0] hp8_im[0:3];
  reg signed [6:0] k8_reg;

  function automatic signed [A_W-1:0] sum3(
      input signed [AP_W-1:0] first, input signed [AP_W-1:0] second, input signed [AP_W-1:0] third);
    begin
      sum3 = {{2{first[AP_W-1]}}, first} + {{2{second[AP_W-1]}}, second} +
          {{2{third[AP_W-1]}}, third};
    end
  endfunction

  // A zero determinant only occurs with no noise and a singular channel; one LSB keeps
  // the reciprocal defined.
  always @(posedge clk) begin
    det8_reg <= det_low ? {{(DET_W - 1) {1'b0}}, 1'b1} : det7_reg[DET_W-1:0];
    for (index = 0; index < 2; index = index + 1) begin
      a8_re[index]   <= sum3(ap7[12*index+0], -ap7[12*index+1], -ap7[12*index+2]);
      a8_im[index]   <= sum3(-ap7[12*index+3], -ap7[12*index+4], ap7[12*index+5]);
      a8_re[2+index] <= sum3(-ap7[12*index+6], ap7[12*index+7], ap7[12*index+8]);
      a8_im[2+index] <= sum3(ap7[12*index+9], ap7[12*index+10], -ap7[12*index+11]);
    end
    k8_reg <= k7_reg;
    for (index = 0; index < 4; index = index + 1) begin
      hp8_re[index] <= hp7_re[index];
      hp8_im[index] <= hp7_im[index];
    end
  end

  // RECIPROCAL OF THE DETERMINANT
  wire [M_W-1:0] recip_mant;
  wire [5:0] recip_exp;

  /* verilator lint_off PINCONNECTEMPTY */  // the cell runs in every cycle
  agc_recip #(
      .IN_W (DET_W),
      .OUT_W(M_W)
  ) u_recip (
      .clk    (clk),
      .rst_n  (1'b1),
      .s_valid(1'b1),
      .s_data (det8_reg),
      .m_valid(),
      .m_mant (recip_mant),
      .m_exp  (recip_exp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STAGE 9, BIAS PRODUCTS
  // (A H)_ss = sum_c Re(A[s][c] H[c][s]), entry 2c + s of H. The bias path has slack
  // until the reciprocal is out, so its products are taken in 16-bit slices of A and
  // summed over stages 10 to 12.
  localparam SLICE_W = 16;
  localparam QS_P_W = SLICE_W + HP_W + 1;  // one slice product
  localparam QS_S_W = QS_P_W + 2;  // four slice products

  reg signed [QS_P_W-1:0] qs9[0:23];  // product n, slice j at 3n + j
  reg signed [A_W-1:0] a9_re[0:3];
  reg signed [A_W-1:0] a9_im[0:3];
  reg signed [6:0] k9_reg;

  function automatic signed [QS_P_W-1:0] slice_product(
      input signed [A_W-1:0] value, input [1:0] slice, input signed [HP_W-1:0] factor);
    begin
      if (slice == 2'd2) begin
        slice_product = $signed(value[A_W-1:2*SLICE_W]) * factor;
      end else if (slice == 2'd1) begin
        slice_product = $signed({1'b0, value[2*SLICE_W-1:SLICE_W]}) * factor;
      end else begin
        slice_product = $signed({1'b0, value[SLICE_W-1:0]}) * factor;
      end
    end
  endfunction

  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      for (step = 0; step < 3; step = step + 1) begin
        qs9[6*index+step]   <= slice_product(a8_re[index], step[1:0], hp8_re[2*index[0]+index[1]]);
        qs9[6*index+3+step] <= slice_product(a8_im[index], step[1:0], hp8_im[2*index[0]+index[1]]);
      end
      a9_re[index] <= a8_re[index];
      a9_im[index] <= a8_im[index];
    end
    k9_reg <= k8_reg;
  end

  // STAGE 10, SLICE SUMS
  // Stream s adds products 4s and 4s + 2 and subtracts 4s + 1 and 4s + 3.
  reg signed [QS_S_W-1:0] qs10[0:5];  // stream s, slice j at 3s + j

  function automatic signed [QS_S_W-1:0] widen_slice(input signed [QS_P_W-1:0] value);
    begin
      widen_slice = {{(QS_S_W - QS_P_W) {value[QS_P_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    for (index = 0; index < 2; index = index + 1) begin
      for (step = 0; step < 3; step = step + 1) begin
        qs10[3*index+step] <= widen_slice(qs9[12*index+step]) - widen_slice(qs9[12*index+3+step]) +
            widen_slice(qs9[12*index+6+step]) - widen_slice(qs9[12*index+9+step]);
      end
    end
  end

  // STAGES 11 AND 12, BIAS SUMS
  reg signed [Q_W-1:0] q11_low[0:1];
  reg signed [QS_S_W-1:0] q11_top[0:1];
  reg signed [Q_W-1:0] q12[0:1];

  function automatic signed [Q_W-1:0] widen_sum(input signed [QS_S_W-1:0] value);
    begin
      widen_sum = {{(Q_W - QS_S_W) {value[QS_S_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    for (index = 0; index < 2; index = index + 1) begin
      q11_low[index] <= widen_sum(qs10[3*index]) + (widen_sum(qs10[3*index+1]) <<< SLICE_W);
      q11_top[index] <= qs10[3*index+2];
      q12[index] <= q11_low[index] + (widen_sum(q11_top[index]) <<< (2 * SLICE_W));
    end
  end

  // ALIGN WITH THE RECIPROCAL
  localparam A_DELAY = RECIP_LAT - 1;
  localparam Q_DELAY = RECIP_LAT - 5;
  reg signed [A_W-1:0] a_line_re[0:A_DELAY-1][0:3];
  reg signed [A_W-1:0] a_line_im[0:A_DELAY-1][0:3];
  reg [Q_W-1:0] q13[0:1];
  reg [Q_W-1:0] q_line[0:Q_DELAY-1][0:1];
  reg signed [6:0] k_line[0:A_DELAY-1];

  always @(posedge clk) begin
    for (index = 0; index < 2; index = index + 1) begin
      q13[index] <= q12[index][Q_W-1] ? {Q_W{1'b0}} : q12[index];
    end
    for (index = 0; index < 4; index = index + 1) begin
      a_line_re[0][index] <= a9_re[index];
      a_line_im[0][index] <= a9_im[index];
    end
    k_line[0] <= k9_reg;
    q_line[0][0] <= q13[0];
    q_line[0][1] <= q13[1];
    for (step = 1; step < A_DELAY; step = step + 1) begin
      for (index = 0; index < 4; index = index + 1) begin
        a_line_re[step][index] <= a_line_re[step-1][index];
        a_line_im[step][index] <= a_line_im[step-1][index];
      end
      k_line[step] <= k_line[step-1];
    end
    for (step = 1; step < Q_DELAY; step = step + 1) begin
      q_line[step][0] <= q_line[step-1][0];
      q_line[step][1] <= q_line[step-1][1];
    end
  end

  wire signed [A_W-1:0] a_al_re[0:3];
  wire signed [A_W-1:0] a_al_im[0:3];
  wire [Q_W-1:0] q_al[0:1];
  wire signed [6:0] k_al = k_line[A_DELAY-1];

  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_align
      assign a_al_re[entry] = a_line_re[A_DELAY-1][entry];
      assign a_al_im[entry] = a_line_im[A_DELAY-1][entry];
    end
  endgenerate
  assign q_al[0] = q_line[Q_DELAY-1][0];
  assign q_al[1] = q_line[Q_DELAY-1][1];

  // STAGE 16, SCALE BY 1/det
  localparam QS_W = Q_W + 8;
  localparam signed [6:0] Q_OFFSET = 17 - G_DROP;
  localparam [QS_W-1:0] QT_MAX = (1 << QT_W) - 1;

  localparam PART_W = 2 * M_W + 1;
  localparam TOP_W = A_W - 2 * M_W;

  // The weight product is taken in three 16-bit slices of the adjugate entry and added in
  // stage 17, because the whole product does not fit one cycle.
  reg signed [PART_W-1:0] low16_re[0:3];
  reg signed [PART_W-1:0] low16_im[0:3];
  reg signed [PART_W-1:0] mid16_re[0:3];
  reg signed [PART_W-1:0] mid16_im[0:3];
  reg signed [TOP_W+M_W:0] top16_re[0:3];
  reg signed [TOP_W+M_W:0] top16_im[0:3];
  reg [QT_W-1:0] qt16[0:1];
  reg [M_W-1:0] m16_reg;
  reg [5:0] e16_reg;
  reg signed [6:0] k16_reg;
  reg [QS_W-1:0] q_shifted[0:1];
  reg signed [6:0] q_shift;

  always @(*) begin
    q_shift = $signed({1'b0, recip_exp}) - Q_OFFSET;
    for (index = 0; index < 2; index = index + 1) begin
      q_shifted[index] = {8'd0, q_al[index]};
      if (q_shift >= 0) begin
        q_shifted[index] = q_shifted[index] >> q_shift;
      end else begin
        q_shifted[index] = q_shifted[index] << (-q_shift);
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      low16_re[index] <= $signed({1'b0, a_al_re[index][M_W-1:0]}) * $signed({1'b0, recip_mant});
      low16_im[index] <= $signed({1'b0, a_al_im[index][M_W-1:0]}) * $signed({1'b0, recip_mant});
      mid16_re[index] <= $signed({1'b0, a_al_re[index][2*M_W-1:M_W]}) * $signed({1'b0, recip_mant});
      mid16_im[index] <= $signed({1'b0, a_al_im[index][2*M_W-1:M_W]}) * $signed({1'b0, recip_mant});
      top16_re[index] <= $signed(a_al_re[index][A_W-1:2*M_W]) * $signed({1'b0, recip_mant});
      top16_im[index] <= $signed(a_al_im[index][A_W-1:2*M_W]) * $signed({1'b0, recip_mant});
    end
    for (index = 0; index < 2; index = index + 1) begin
      qt16[index] <= (q_shifted[index] > QT_MAX) ? QT_MAX[QT_W-1:0] : q_shifted[index][QT_W-1:0];
    end
    m16_reg <= recip_mant;
    e16_reg <= recip_exp;
    k16_reg <= k_al;
  end

  // STAGE 17, WEIGHT PRODUCT AND BIAS PRODUCT
  reg signed [P_W-1:0] p17_re[0:3];
  reg signed [P_W-1:0] p17_im[0:3];
  reg [QT_W+M_W-1:0] bp17[0:1];
  reg [5:0] e17_reg;
  reg signed [6:0] k17_reg;

  function automatic signed [P_W-1:0] slices(
      input signed [PART_W-1:0] low, input signed [PART_W-1:0] mid, input signed [TOP_W+M_W:0] top);
    begin
      slices = {{(P_W - PART_W) {low[PART_W-1]}}, low} +
          ({{(P_W - PART_W) {mid[PART_W-1]}}, mid} <<< M_W) +
          ({{(P_W - TOP_W - M_W - 1) {top[TOP_W+M_W]}}, top} <<< (2 * M_W));
    end
  endfunction

  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      p17_re[index] <= slices(low16_re[index], mid16_re[index], top16_re[index]);
      p17_im[index] <= slices(low16_im[index], mid16_im[index], top16_im[index]);
    end
    for (index = 0; index < 2; index = index + 1) begin
      bp17[index] <= qt16[index] * m16_reg;
    end
    e17_reg <= e16_reg;
    k17_reg <= k16_reg;
  end

  // STAGE 18, WEIGHT EXPONENT
  reg [P_W-2:0] p_mask;
  reg [P_LEAD_W-1:0] lead_p;
  reg [P_LEAD_W-1:0] lead18_reg;
  reg zero18_reg;
  reg signed [P_W-1:0] p18_re[0:3];
  reg signed [P_W-1:0] p18_im[0:3];
  reg [17:0] beta18[0:1];
  reg [5:0] e18_reg;
  reg signed [6:0] k18_reg;

  always @(*) begin
    p_mask = {(P_W - 1) {1'b0}};
    for (index = 0; index < 4; index = index + 1) begin
      p_mask = p_mask | (p17_re[index][P_W-2:0] ^ {(P_W - 1) {p17_re[index][P_W-1]}}) |
          (p17_im[index][P_W-2:0] ^ {(P_W - 1) {p17_im[index][P_W-1]}});
    end
    lead_p = {P_LEAD_W{1'b0}};
    for (index = 0; index < P_W - 1; index = index + 1) begin
      if (p_mask[index]) begin
        lead_p = index[P_LEAD_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    lead18_reg <= lead_p;
    zero18_reg <= (p_mask == {(P_W - 1) {1'b0}});
    for (index = 0; index < 4; index = index + 1) begin
      p18_re[index] <= p17_re[index];
      p18_im[index] <= p17_im[index];
    end
    for (index = 0; index < 2; index = index + 1) begin
      beta18[index] <= bp17[index][M_W+:18];
    end
    e18_reg <= e17_reg;
    k18_reg <= k17_reg;
  end

  // STAGE 19, WEIGHT MANTISSA AND SHIFT
  localparam signed [8:0] SHIFT_BASE = G_DROP + 16;

  // Every value is below 2^(lead + 1) in magnitude, so the value shifted to put bit lead at
  // BIN_W - 1 fits BIN_W + 1 bits. The shift comes first and the rounding adds one LSB of
  // that narrow result, which equals rounding the full product.
  localparam T_W = BIN_W + 1;
  localparam PAD_W = BIN_W - 1;
  localparam signed [T_W:0] W_MAX = (1 <<< (BIN_W - 1)) - 1;

  function automatic [BIN_W-1:0] mantissa(input signed [P_W-1:0] value, input [P_LEAD_W-1:0] lead);
    reg signed [P_W+PAD_W-1:0] aligned;
    reg signed [T_W:0] rounded;
    begin
      aligned = $signed({value, {PAD_W{1'b0}}}) >>> lead;
      rounded = {aligned[T_W-1], aligned[T_W-1:0]} + {{T_W{1'b0}}, (lead > PAD_W - 1)};
      rounded = rounded >>> 1;
      if (rounded > W_MAX) mantissa = W_MAX[BIN_W-1:0];
      else mantissa = rounded[BIN_W-1:0];
    end
  endfunction

  wire signed [8:0] shift_full = SHIFT_BASE + $signed(
      {3'b000, e18_reg}
  ) + {{2{k18_reg[6]}}, k18_reg} - $signed(
      {2'b00, lead18_reg}
  );

  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      w[index*`AGC_BIN_C_W+:BIN_W] <= zero18_reg ? {BIN_W{1'b0}} : mantissa(
          p18_re[index], lead18_reg
      );
      w[index*`AGC_BIN_C_W+BIN_W+:BIN_W] <= zero18_reg ? {BIN_W{1'b0}} : mantissa(
          p18_im[index], lead18_reg
      );
    end
    if (zero18_reg || (shift_full > 9'sd63)) begin
      shift <= 6'd63;
    end else if (shift_full < 0) begin
      shift <= 6'd0;
    end else begin
      shift <= shift_full[5:0];
    end
    beta <= {beta18[1], beta18[0]};
  end

endmodule

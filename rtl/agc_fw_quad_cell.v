// MMSE weights of one subcarrier for four chains and four streams by 2x2 block inversion.
`include "agc_defs.vh"

module agc_fw_quad_cell (
    input wire clk,

    input wire        [16*`AGC_BIN_C_W-1:0] h,       // chain c, stream s at 4c + s
    input wire        [    `AGC_NVAR_W-1:0] nvar,
    input wire signed [                6:0] k_noise,

    output reg [16*`AGC_BIN_C_W-1:0] w,      // stream s, chain c at 4s + c
    output reg [                5:0] shift,
    output reg [               71:0] beta    // stream s at [18s +: 18], UQ2.16
);

  localparam BIN_W = `AGC_BIN_W;
  localparam HP_W = 16;  // normalized channel
  localparam M_W = 22;  // block mantissas
  localparam X_W = 23;  // mantissas as product operands, negation included
  localparam WIDE = 50;  // products, sums and aligned terms
  localparam OUT_DROP = M_W - BIN_W;  // weight mantissas leave with 18 bits
  localparam E_W = 10;  // block exponents
  localparam R_W = 16;  // reciprocal mantissa
  localparam RECIP_LAT = 7;
  localparam signed [6:0] K_TOP = 7'sd14;
  localparam QA_GUARD = 20;  // extra bits given to Qa before the subtraction in U

  integer index;
  integer row;
  integer col;
  integer chain;

  // PRODUCT HELPERS
  function automatic signed [WIDE-1:0] mul_re(
      input signed [X_W-1:0] a_re, input signed [X_W-1:0] a_im, input signed [X_W-1:0] b_re,
      input signed [X_W-1:0] b_im);
    reg signed [2*X_W-1:0] first;
    reg signed [2*X_W-1:0] second;
    begin
      first = a_re * b_re;
      second = a_im * b_im;
      mul_re = {{(WIDE - 2 * X_W) {first[2*X_W-1]}}, first} -
          {{(WIDE - 2 * X_W) {second[2*X_W-1]}}, second};
    end
  endfunction

  function automatic signed [WIDE-1:0] mul_im(
      input signed [X_W-1:0] a_re, input signed [X_W-1:0] a_im, input signed [X_W-1:0] b_re,
      input signed [X_W-1:0] b_im);
    reg signed [2*X_W-1:0] first;
    reg signed [2*X_W-1:0] second;
    begin
      first = a_re * b_im;
      second = a_im * b_re;
      mul_im = {{(WIDE - 2 * X_W) {first[2*X_W-1]}}, first} +
          {{(WIDE - 2 * X_W) {second[2*X_W-1]}}, second};
    end
  endfunction

  function automatic signed [WIDE-1:0] shift_down(input signed [WIDE-1:0] value,
                                                  input [E_W-1:0] amount);
    begin
      if (amount >= WIDE) begin
        shift_down = value[WIDE-1] ? -1 : 0;
      end else begin
        shift_down = value >>> amount;
      end
    end
  endfunction

  function automatic signed [WIDE-1:0] widen(input [M_W-1:0] value);
    begin
      widen = {{(WIDE - M_W) {value[M_W-1]}}, value};
    end
  endfunction

  function automatic signed [X_W-1:0] ext(input [M_W-1:0] value);
    begin
      ext = {value[M_W-1], value};
    end
  endfunction

  function automatic signed [X_W-1:0] ext_w(input [BIN_W-1:0] value);
    begin
      ext_w = {{(X_W - BIN_W) {value[BIN_W-1]}}, value};
    end
  endfunction

  function automatic signed [X_W-1:0] ext_h(input [HP_W-1:0] value);
    begin
      ext_h = {{(X_W - HP_W) {value[HP_W-1]}}, value};
    end
  endfunction

  // STAGE F1, MAGNITUDE MASK
  reg [BIN_W-2:0] mask;
  reg [BIN_W-2:0] mask1_reg;
  reg [16*`AGC_BIN_C_W-1:0] h1_reg;

  always @(*) begin
    mask = {(BIN_W - 1) {1'b0}};
    for (index = 0; index < 32; index = index + 1) begin
      mask = mask | (h[index*BIN_W+:BIN_W-1] ^ {(BIN_W - 1) {h[index*BIN_W+BIN_W-1]}});
    end
  end

  always @(posedge clk) begin
    mask1_reg <= mask;
    h1_reg    <= h;
  end

  // STAGE F2, CHANNEL EXPONENT
  reg [5:0] lead_h;
  reg signed [6:0] k_next;
  reg signed [6:0] k2_reg;
  reg [16*`AGC_BIN_C_W-1:0] h2_reg;

  always @(*) begin
    lead_h = 6'd0;
    for (index = 0; index < BIN_W - 1; index = index + 1) begin
      if (mask1_reg[index]) begin
        lead_h = index[5:0];
      end
    end
    k_next = $signed({1'b0, lead_h}) - K_TOP;
    if ((mask1_reg == {(BIN_W - 1) {1'b0}}) || (k_next < k_noise)) begin
      k_next = k_noise;
    end
  end

  always @(posedge clk) begin
    k2_reg <= k_next;
    h2_reg <= h1_reg;
  end

  // STAGE F3, NORMALIZE
  localparam SH_W = BIN_W + 18;
  localparam signed [SH_W-1:0] HP_MAX = (1 <<< (HP_W - 1)) - 1;
  localparam signed [SH_W-1:0] HP_MIN = -(1 <<< (HP_W - 1));
  localparam NV_W = `AGC_NVAR_W + 40;
  localparam [NV_W-1:0] NV_MAX = (1 << 35) - 1;

  function automatic signed [HP_W-1:0] normalize(input signed [BIN_W-1:0] value,
                                                 input signed [6:0] k);
    reg signed [SH_W-1:0] wide;
    begin
      wide = {{(SH_W - BIN_W) {value[BIN_W-1]}}, value};
      if (k > 0) begin
        wide = (wide + (1 <<< (k - 1))) >>> k;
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
  reg [34:0] vn3_reg;
  reg signed [6:0] k3_reg;
  reg [32*HP_W-1:0] hn3_reg;  // entry 4c + s, I at [32i +: 16], Q above

  always @(*) begin
    sig_shift = {k2_reg, 1'b0};
    sig_wide  = {{(NV_W - `AGC_NVAR_W) {1'b0}}, nvar};
    if (sig_shift > 0) begin
      sig_wide = (sig_wide + ({{(NV_W - 1) {1'b0}}, 1'b1} << (sig_shift - 1))) >> sig_shift;
    end else begin
      sig_wide = sig_wide << (-sig_shift);
    end
    if (sig_wide > NV_MAX) begin
      sig_wide = NV_MAX;
    end
  end

  always @(posedge clk) begin
    vn3_reg <= sig_wide[34:0];
    k3_reg  <= k2_reg;
    for (index = 0; index < 32; index = index + 1) begin
      hn3_reg[index*HP_W+:HP_W] <= normalize(h2_reg[index*BIN_W+:BIN_W], k2_reg);
    end
  end

  wire signed [HP_W-1:0] hn3_re[0:15];
  wire signed [HP_W-1:0] hn3_im[0:15];

  genvar entry;
  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_hn3
      assign hn3_re[entry] = hn3_reg[2*entry*HP_W+:HP_W];
      assign hn3_im[entry] = hn3_reg[(2*entry+1)*HP_W+:HP_W];
    end
  endgenerate

  // STAGE G1, GRAM PRODUCTS PER CHAIN
  // Entry 4i + j of the upper triangle, chain c at [c]: conj(h[c][i]) h[c][j].
  reg signed [WIDE-1:0] gp_re[0:15][0:3];
  reg signed [WIDE-1:0] gp_im[0:15][0:3];
  reg [34:0] vn4_reg;

  always @(posedge clk) begin
    for (row = 0; row < 4; row = row + 1) begin
      for (col = row; col < 4; col = col + 1) begin
        for (chain = 0; chain < 4; chain = chain + 1) begin
          gp_re[4*row+col][chain] <= mul_re(
              ext_h(
                  hn3_re[4*chain+row]
              ),
              -ext_h(
                  hn3_im[4*chain+row]
              ),
              ext_h(
                  hn3_re[4*chain+col]
              ),
              ext_h(
                  hn3_im[4*chain+col])
          );
          gp_im[4*row+col][chain] <= mul_im(
              ext_h(
                  hn3_re[4*chain+row]
              ),
              -ext_h(
                  hn3_im[4*chain+row]
              ),
              ext_h(
                  hn3_re[4*chain+col]
              ),
              ext_h(
                  hn3_im[4*chain+col])
          );
        end
      end
    end
    vn4_reg <= vn3_reg;
  end

  // STAGE G2, GRAM SUMS PLUS NOISE
  reg [32*WIDE-1:0] g5_values;  // entry 4i + j, I at scalar 2e, Q at 2e + 1

  always @(posedge clk) begin
    for (row = 0; row < 4; row = row + 1) begin
      for (col = row; col < 4; col = col + 1) begin
        g5_values[(2*(4*row+col))*WIDE+:WIDE] <= gp_re[4*row+col][0] + gp_re[4*row+col][1] +
            gp_re[4*row+col][2] + gp_re[4*row+col][3] +
            ((row == col) ? {{(WIDE - 35) {1'b0}}, vn4_reg} : {WIDE{1'b0}});
        g5_values[(2*(4*row+col)+1)*WIDE+:WIDE] <= (row == col) ? {WIDE{1'b0}} :
            gp_im[4*row+col][0] + gp_im[4*row+col][1] + gp_im[4*row+col][2] + gp_im[4*row+col][3];
        if (row != col) begin
          g5_values[(2*(4*col+row))*WIDE+:WIDE] <= gp_re[4*row+col][0] + gp_re[4*row+col][1] +
              gp_re[4*row+col][2] + gp_re[4*row+col][3];
          g5_values[(2*(4*col+row)+1)*WIDE+:WIDE] <= -(gp_im[4*row+col][0] + gp_im[4*row+col][1] +
              gp_im[4*row+col][2] + gp_im[4*row+col][3]);
        end
      end
    end
  end

  // GRAM NORMALIZATION
  wire [32*M_W-1:0] gm_values;
  wire signed [E_W-1:0] e_g;

  agc_fw_block_norm #(
      .COUNT (32),
      .IN_W  (WIDE),
      .OUT_W (M_W),
      .EXP_W (E_W),
      .SIDE_W(1)
  ) u_norm_g (
      .clk       (clk),
      .in_values (g5_values),
      .in_exp    ({E_W{1'b0}}),
      .in_side   (1'b0),
      .out_values(gm_values),
      .out_exp   (e_g),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_side  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire signed [X_W-1:0] g_re[0:15];
  wire signed [X_W-1:0] g_im[0:15];

  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_gm
      assign g_re[entry] = ext(gm_values[2*entry*M_W+:M_W]);
      assign g_im[entry] = ext(gm_values[(2*entry+1)*M_W+:M_W]);
    end
  endgenerate

  // CHANNEL AND EXPONENT LINES
  wire [32*HP_W-1:0] hn8;
  wire [32*HP_W-1:0] hn13;
  wire [32*HP_W-1:0] hn47;
  wire signed [6:0] k46;
  wire signed [E_W-1:0] e_g46;
  wire signed [E_W-1:0] e_g47;

  agc_fw_delay #(
      .WIDTH(32 * HP_W),
      .DEPTH(5)
  ) u_hn8 (
      .clk     (clk),
      .in_data (hn3_reg),
      .out_data(hn8)
  );

  agc_fw_delay #(
      .WIDTH(32 * HP_W),
      .DEPTH(5)
  ) u_hn13 (
      .clk     (clk),
      .in_data (hn8),
      .out_data(hn13)
  );

  agc_fw_delay #(
      .WIDTH(32 * HP_W),
      .DEPTH(34)
  ) u_hn47 (
      .clk     (clk),
      .in_data (hn13),
      .out_data(hn47)
  );

  agc_fw_delay #(
      .WIDTH(7),
      .DEPTH(43)
  ) u_k46 (
      .clk     (clk),
      .in_data (k3_reg),
      .out_data(k46)
  );

  agc_fw_delay #(
      .WIDTH(E_W),
      .DEPTH(38)
  ) u_e_g46 (
      .clk     (clk),
      .in_data (e_g),
      .out_data(e_g46)
  );

  agc_fw_delay #(
      .WIDTH(E_W),
      .DEPTH(1)
  ) u_e_g47 (
      .clk     (clk),
      .in_data (e_g46),
      .out_data(e_g47)
  );

  wire signed [X_W-1:0] hn8_re [0:15];
  wire signed [X_W-1:0] hn8_im [0:15];
  wire signed [X_W-1:0] hn13_re[0:15];
  wire signed [X_W-1:0] hn13_im[0:15];
  wire signed [X_W-1:0] hn47_re[0:15];
  wire signed [X_W-1:0] hn47_im[0:15];

  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_hn_lines
      assign hn8_re[entry]  = ext_h(hn8[2*entry*HP_W+:HP_W]);
      assign hn8_im[entry]  = ext_h(hn8[(2*entry+1)*HP_W+:HP_W]);
      assign hn13_re[entry] = ext_h(hn13[2*entry*HP_W+:HP_W]);
      assign hn13_im[entry] = ext_h(hn13[(2*entry+1)*HP_W+:HP_W]);
      assign hn47_re[entry] = ext_h(hn47[2*entry*HP_W+:HP_W]);
      assign hn47_im[entry] = ext_h(hn47[(2*entry+1)*HP_W+:HP_W]);
    end
  endgenerate

  // STAGE A1, ADJ(A) PRODUCTS
  // A = G[0:1][0:1], B = G[0:1][2:3]. Columns 0 and 1 are those of B, columns 2 to 5 are
  // conj(h[c][0]), conj(h[c][1]) of chain c = column - 2.
  reg signed [ X_W-1:0] x0_re[0:5];
  reg signed [ X_W-1:0] x0_im[0:5];
  reg signed [ X_W-1:0] x1_re[0:5];
  reg signed [ X_W-1:0] x1_im[0:5];
  reg signed [WIDE-1:0] ap_re[0:5] [0:3];  // a11 x0, a01 x1, a00 x1, conj(a01) x0
  reg signed [WIDE-1:0] ap_im[0:5] [0:3];
  reg signed [WIDE-1:0] dp9  [0:2];

  always @(*) begin
    for (col = 0; col < 2; col = col + 1) begin
      x0_re[col] = g_re[2+col];
      x0_im[col] = g_im[2+col];
      x1_re[col] = g_re[6+col];
      x1_im[col] = g_im[6+col];
    end
    for (col = 2; col < 6; col = col + 1) begin
      x0_re[col] = hn8_re[4*(col-2)];
      x0_im[col] = -hn8_im[4*(col-2)];
      x1_re[col] = hn8_re[4*(col-2)+1];
      x1_im[col] = -hn8_im[4*(col-2)+1];
    end
  end

  always @(posedge clk) begin
    for (col = 0; col < 6; col = col + 1) begin
      ap_re[col][0] <= mul_re(g_re[5], 0, x0_re[col], x0_im[col]);
      ap_im[col][0] <= mul_im(g_re[5], 0, x0_re[col], x0_im[col]);
      ap_re[col][1] <= mul_re(g_re[1], g_im[1], x1_re[col], x1_im[col]);
      ap_im[col][1] <= mul_im(g_re[1], g_im[1], x1_re[col], x1_im[col]);
      ap_re[col][2] <= mul_re(g_re[0], 0, x1_re[col], x1_im[col]);
      ap_im[col][2] <= mul_im(g_re[0], 0, x1_re[col], x1_im[col]);
      ap_re[col][3] <= mul_re(g_re[1], -g_im[1], x0_re[col], x0_im[col]);
      ap_im[col][3] <= mul_im(g_re[1], -g_im[1], x0_re[col], x0_im[col]);
    end
    dp9[0] <= mul_re(g_re[0], 0, g_re[5], 0);
    dp9[1] <= mul_re(g_re[1], 0, g_re[1], 0);
    dp9[2] <= mul_re(g_im[1], 0, g_im[1], 0);
  end

  // STAGE A2, ADJ(A) SUMS AND det(A)
  // Pa = adj(A) B at scalars 2(2i + j) and 2(2i + j) + 1, Qa = adj(A) H1^H at 2(4i + c).
  reg [8*WIDE-1:0] pa10_values;
  reg [16*WIDE-1:0] qa10_values;
  reg [WIDE-1:0] da10_value;
  reg signed [WIDE-1:0] det_a;

  always @(*) begin
    det_a = dp9[0] - dp9[1] - dp9[2];
  end

  always @(posedge clk) begin
    for (col = 0; col < 2; col = col + 1) begin
      pa10_values[(2*col)*WIDE+:WIDE]       <= ap_re[col][0] - ap_re[col][1];
      pa10_values[(2*col+1)*WIDE+:WIDE]     <= ap_im[col][0] - ap_im[col][1];
      pa10_values[(2*(2+col))*WIDE+:WIDE]   <= ap_re[col][2] - ap_re[col][3];
      pa10_values[(2*(2+col)+1)*WIDE+:WIDE] <= ap_im[col][2] - ap_im[col][3];
    end
    for (col = 2; col < 6; col = col + 1) begin
      qa10_values[(2*(col-2))*WIDE+:WIDE]   <= ap_re[col][0] - ap_re[col][1];
      qa10_values[(2*(col-2)+1)*WIDE+:WIDE] <= ap_im[col][0] - ap_im[col][1];
      qa10_values[(2*(col+2))*WIDE+:WIDE]   <= ap_re[col][2] - ap_re[col][3];
      qa10_values[(2*(col+2)+1)*WIDE+:WIDE] <= ap_im[col][2] - ap_im[col][3];
    end
    // Rounding of G can leave a singular A slightly negative; one LSB keeps 1/det defined.
    da10_value <= (det_a <= 0) ? {{(WIDE - 1) {1'b0}}, 1'b1} : det_a;
  end

  // A NORMALIZATIONS
  wire [8*M_W-1:0] pa_values;
  wire [16*M_W-1:0] qa_values;
  wire [M_W-1:0] da_value;
  wire signed [E_W-1:0] e_p;
  wire signed [E_W-1:0] e_q;
  wire signed [E_W-1:0] e_d;

  /* verilator lint_off PINCONNECTEMPTY */
  agc_fw_block_norm #(
      .COUNT(8),
      .IN_W (WIDE),
      .OUT_W(M_W),
      .EXP_W(E_W)
  ) u_norm_pa (
      .clk       (clk),
      .in_values (pa10_values),
      .in_exp    ({E_W{1'b0}}),
      .in_side   (1'b0),
      .out_values(pa_values),
      .out_exp   (e_p),
      .out_side  ()
  );

  agc_fw_block_norm #(
      .COUNT(16),
      .IN_W (WIDE),
      .OUT_W(M_W),
      .EXP_W(E_W)
  ) u_norm_qa (
      .clk       (clk),
      .in_values (qa10_values),
      .in_exp    ({E_W{1'b0}}),
      .in_side   (1'b0),
      .out_values(qa_values),
      .out_exp   (e_q),
      .out_side  ()
  );

  agc_fw_block_norm #(
      .COUNT(1),
      .IN_W (WIDE),
      .OUT_W(M_W),
      .EXP_W(E_W)
  ) u_norm_da (
      .clk       (clk),
      .in_values (da10_value),
      .in_exp    ({E_W{1'b0}}),
      .in_side   (1'b0),
      .out_values(da_value),
      .out_exp   (e_d),
      .out_side  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The Gram blocks B and D are needed again after the A normalizations.
  wire [32*M_W-1:0] gm13_values;

  agc_fw_delay #(
      .WIDTH(32 * M_W),
      .DEPTH(5)
  ) u_gm13 (
      .clk     (clk),
      .in_data (gm_values),
      .out_data(gm13_values)
  );

  wire signed [X_W-1:0] g13_re[0:15];
  wire signed [X_W-1:0] g13_im[0:15];
  wire signed [X_W-1:0] pa_re[0:3];  // 2i + j
  wire signed [X_W-1:0] pa_im[0:3];
  wire signed [X_W-1:0] qa_re[0:7];  // 4i + c
  wire signed [X_W-1:0] qa_im[0:7];
  wire signed [X_W-1:0] da = ext(da_value);

  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_g13
      assign g13_re[entry] = ext(gm13_values[2*entry*M_W+:M_W]);
      assign g13_im[entry] = ext(gm13_values[(2*entry+1)*M_W+:M_W]);
    end
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_pa
      assign pa_re[entry] = ext(pa_values[2*entry*M_W+:M_W]);
      assign pa_im[entry] = ext(pa_values[(2*entry+1)*M_W+:M_W]);
    end
    for (entry = 0; entry < 8; entry = entry + 1) begin : g_qa
      assign qa_re[entry] = ext(qa_values[2*entry*M_W+:M_W]);
      assign qa_im[entry] = ext(qa_values[(2*entry+1)*M_W+:M_W]);
    end
  endgenerate

  // RECIPROCAL OF det(A)
  wire [R_W-1:0] recip_a_mant;
  wire [5:0] recip_a_exp;

  /* verilator lint_off PINCONNECTEMPTY */  // the cell runs in every cycle
  agc_recip #(
      .IN_W (M_W),
      .OUT_W(R_W)
  ) u_recip_a (
      .clk    (clk),
      .rst_n  (1'b1),
      .s_valid(1'b1),
      .s_data (da_value),
      .m_valid(),
      .m_mant (recip_a_mant),
      .m_exp  (recip_a_exp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STAGE B1, SCHUR PRODUCTS
  // S' = det(A) D - B^H Pa and R' = det(A) H2^H - B^H Qa, with (B^H)[i][l] = conj(G[l][2 + i]).
  reg signed [WIDE-1:0] s1_re[0:3];  // det(A) D, entry 2i + j
  reg signed [WIDE-1:0] s1_im[0:3];
  reg signed [WIDE-1:0] s2_re[0:3][0:1];  // B^H Pa terms l = 0, 1
  reg signed [WIDE-1:0] s2_im[0:3][0:1];
  reg signed [WIDE-1:0] r1_re[0:7];  // det(A) conj(h[c][2 + i]), entry 4i + c
  reg signed [WIDE-1:0] r1_im[0:7];
  reg signed [WIDE-1:0] r2_re[0:7][0:1];
  reg signed [WIDE-1:0] r2_im[0:7][0:1];
  reg signed [E_W-1:0] e_d14_reg;
  reg signed [E_W-1:0] e_p14_reg;
  reg signed [E_W-1:0] e_q14_reg;
  integer inner;

  always @(posedge clk) begin
    for (row = 0; row < 2; row = row + 1) begin
      for (col = 0; col < 2; col = col + 1) begin
        s1_re[2*row+col] <= mul_re(da, 0, g13_re[4*(2+row)+2+col], g13_im[4*(2+row)+2+col]);
        s1_im[2*row+col] <= mul_im(da, 0, g13_re[4*(2+row)+2+col], g13_im[4*(2+row)+2+col]);
        for (inner = 0; inner < 2; inner = inner + 1) begin
          s2_re[2*row+col][inner] <= mul_re(
              g13_re[4*inner+2+row], -g13_im[4*inner+2+row], pa_re[2*inner+col], pa_im[2*inner+col]
          );
          s2_im[2*row+col][inner] <= mul_im(
              g13_re[4*inner+2+row], -g13_im[4*inner+2+row], pa_re[2*inner+col], pa_im[2*inner+col]
          );
        end
      end
      for (col = 0; col < 4; col = col + 1) begin
        r1_re[4*row+col] <= mul_re(da, 0, hn13_re[4*col+2+row], -hn13_im[4*col+2+row]);
        r1_im[4*row+col] <= mul_im(da, 0, hn13_re[4*col+2+row], -hn13_im[4*col+2+row]);
        for (inner = 0; inner < 2; inner = inner + 1) begin
          r2_re[4*row+col][inner] <= mul_re(
              g13_re[4*inner+2+row], -g13_im[4*inner+2+row], qa_re[4*inner+col], qa_im[4*inner+col]
          );
          r2_im[4*row+col][inner] <= mul_im(
              g13_re[4*inner+2+row], -g13_im[4*inner+2+row], qa_re[4*inner+col], qa_im[4*inner+col]
          );
        end
      end
    end
    e_d14_reg <= e_d;
    e_p14_reg <= e_p;
    e_q14_reg <= e_q;
  end

  // STAGE B2, SCHUR SUMS AND EXPONENT ALIGNMENT
  reg signed [WIDE-1:0] s1_15_re[0:3];
  reg signed [WIDE-1:0] s1_15_im[0:3];
  reg signed [WIDE-1:0] s2_15_re[0:3];
  reg signed [WIDE-1:0] s2_15_im[0:3];
  reg signed [WIDE-1:0] r1_15_re[0:7];
  reg signed [WIDE-1:0] r1_15_im[0:7];
  reg signed [WIDE-1:0] r2_15_re[0:7];
  reg signed [WIDE-1:0] r2_15_im[0:7];
  reg signed [E_W-1:0] e_s15_reg;
  reg signed [E_W-1:0] e_r15_reg;
  reg [E_W-1:0] sh_s1_reg;
  reg [E_W-1:0] sh_s2_reg;
  reg [E_W-1:0] sh_r1_reg;
  reg [E_W-1:0] sh_r2_reg;

  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      s1_15_re[index] <= s1_re[index];
      s1_15_im[index] <= s1_im[index];
      s2_15_re[index] <= s2_re[index][0] + s2_re[index][1];
      s2_15_im[index] <= s2_im[index][0] + s2_im[index][1];
    end
    for (index = 0; index < 8; index = index + 1) begin
      r1_15_re[index] <= r1_re[index];
      r1_15_im[index] <= r1_im[index];
      r2_15_re[index] <= r2_re[index][0] + r2_re[index][1];
      r2_15_im[index] <= r2_im[index][0] + r2_im[index][1];
    end
    if (e_d14_reg >= e_p14_reg) begin
      e_s15_reg <= e_d14_reg;
      sh_s1_reg <= {E_W{1'b0}};
      sh_s2_reg <= e_d14_reg - e_p14_reg;
    end else begin
      e_s15_reg <= e_p14_reg;
      sh_s1_reg <= e_p14_reg - e_d14_reg;
      sh_s2_reg <= {E_W{1'b0}};
    end
    if (e_d14_reg >= e_q14_reg) begin
      e_r15_reg <= e_d14_reg;
      sh_r1_reg <= {E_W{1'b0}};
      sh_r2_reg <= e_d14_reg - e_q14_reg;
    end else begin
      e_r15_reg <= e_q14_reg;
      sh_r1_reg <= e_q14_reg - e_d14_reg;
      sh_r2_reg <= {E_W{1'b0}};
    end
  end

  // STAGE B3, ALIGNED DIFFERENCES
  reg [4*WIDE-1:0] s16_values;  // s00, s11, s01 I, s01 Q
  reg [16*WIDE-1:0] r16_values;
  reg signed [E_W-1:0] e_s16_reg;
  reg signed [E_W-1:0] e_r16_reg;

  always @(posedge clk) begin
    s16_values[0*WIDE+:WIDE] <= shift_down(
        s1_15_re[0], sh_s1_reg
    ) - shift_down(
        s2_15_re[0], sh_s2_reg
    );
    s16_values[1*WIDE+:WIDE] <= shift_down(
        s1_15_re[3], sh_s1_reg
    ) - shift_down(
        s2_15_re[3], sh_s2_reg
    );
    s16_values[2*WIDE+:WIDE] <= shift_down(
        s1_15_re[1], sh_s1_reg
    ) - shift_down(
        s2_15_re[1], sh_s2_reg
    );
    s16_values[3*WIDE+:WIDE] <= shift_down(
        s1_15_im[1], sh_s1_reg
    ) - shift_down(
        s2_15_im[1], sh_s2_reg
    );
    for (index = 0; index < 8; index = index + 1) begin
      r16_values[(2*index)*WIDE+:WIDE] <= shift_down(
          r1_15_re[index], sh_r1_reg
      ) - shift_down(
          r2_15_re[index], sh_r2_reg
      );
      r16_values[(2*index+1)*WIDE+:WIDE] <= shift_down(
          r1_15_im[index], sh_r1_reg
      ) - shift_down(
          r2_15_im[index], sh_r2_reg
      );
    end
    e_s16_reg <= e_s15_reg;
    e_r16_reg <= e_r15_reg;
  end

  // SCHUR NORMALIZATIONS
  wire [4*M_W-1:0] s_values;
  wire [16*M_W-1:0] r_values;
  wire signed [E_W-1:0] e_s;
  wire signed [E_W-1:0] e_r;

  /* verilator lint_off PINCONNECTEMPTY */
  agc_fw_block_norm #(
      .COUNT(4),
      .IN_W (WIDE),
      .OUT_W(M_W),
      .EXP_W(E_W)
  ) u_norm_s (
      .clk       (clk),
      .in_values (s16_values),
      .in_exp    (e_s16_reg),
      .in_side   (1'b0),
      .out_values(s_values),
      .out_exp   (e_s),
      .out_side  ()
  );

  agc_fw_block_norm #(
      .COUNT(16),
      .IN_W (WIDE),
      .OUT_W(M_W),
      .EXP_W(E_W)
  ) u_norm_r (
      .clk       (clk),
      .in_values (r16_values),
      .in_exp    (e_r16_reg),
      .in_side   (1'b0),
      .out_values(r_values),
      .out_exp   (e_r),
      .out_side  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire signed [X_W-1:0] s00 = ext(s_values[0*M_W+:M_W]);
  wire signed [X_W-1:0] s11 = ext(s_values[1*M_W+:M_W]);
  wire signed [X_W-1:0] s01_re = ext(s_values[2*M_W+:M_W]);
  wire signed [X_W-1:0] s01_im = ext(s_values[3*M_W+:M_W]);
  wire signed [X_W-1:0] r_re[0:7];
  wire signed [X_W-1:0] r_im[0:7];

  generate
    for (entry = 0; entry < 8; entry = entry + 1) begin : g_r
      assign r_re[entry] = ext(r_values[2*entry*M_W+:M_W]);
      assign r_im[entry] = ext(r_values[(2*entry+1)*M_W+:M_W]);
    end
  endgenerate

  // STAGE C1, ADJ(S) PRODUCTS
  reg signed [WIDE-1:0] vp_re[0:3][0:3];  // s11 r0, s01 r1, s00 r1, conj(s01) r0
  reg signed [WIDE-1:0] vp_im[0:3][0:3];
  reg signed [WIDE-1:0] dsp[0:2];
  reg signed [E_W-1:0] e_rs20_reg;

  always @(posedge clk) begin
    for (col = 0; col < 4; col = col + 1) begin
      vp_re[col][0] <= mul_re(s11, 0, r_re[col], r_im[col]);
      vp_im[col][0] <= mul_im(s11, 0, r_re[col], r_im[col]);
      vp_re[col][1] <= mul_re(s01_re, s01_im, r_re[4+col], r_im[4+col]);
      vp_im[col][1] <= mul_im(s01_re, s01_im, r_re[4+col], r_im[4+col]);
      vp_re[col][2] <= mul_re(s00, 0, r_re[4+col], r_im[4+col]);
      vp_im[col][2] <= mul_im(s00, 0, r_re[4+col], r_im[4+col]);
      vp_re[col][3] <= mul_re(s01_re, -s01_im, r_re[col], r_im[col]);
      vp_im[col][3] <= mul_im(s01_re, -s01_im, r_re[col], r_im[col]);
    end
    dsp[0] <= mul_re(s00, 0, s11, 0);
    dsp[1] <= mul_re(s01_re, 0, s01_re, 0);
    dsp[2] <= mul_re(s01_im, 0, s01_im, 0);
    // W2 = adj(S') R' / det(S') carries 2^(e_r - e_s) besides its own mantissas.
    e_rs20_reg <= e_r - e_s;
  end

  // STAGE C2, ADJ(S) SUMS AND det(S)
  reg [16*WIDE-1:0] v21_values;  // 4i + c
  reg [WIDE-1:0] ds21_value;
  reg signed [WIDE-1:0] det_s;
  reg signed [E_W-1:0] e_rs21_reg;

  always @(*) begin
    det_s = dsp[0] - dsp[1] - dsp[2];
  end

  always @(posedge clk) begin
    for (col = 0; col < 4; col = col + 1) begin
      v21_values[(2*col)*WIDE+:WIDE]       <= vp_re[col][0] - vp_re[col][1];
      v21_values[(2*col+1)*WIDE+:WIDE]     <= vp_im[col][0] - vp_im[col][1];
      v21_values[(2*(4+col))*WIDE+:WIDE]   <= vp_re[col][2] - vp_re[col][3];
      v21_values[(2*(4+col)+1)*WIDE+:WIDE] <= vp_im[col][2] - vp_im[col][3];
    end
    ds21_value <= (det_s <= 0) ? {{(WIDE - 1) {1'b0}}, 1'b1} : det_s;
    e_rs21_reg <= e_rs20_reg;
  end

  // C NORMALIZATIONS
  wire [16*M_W-1:0] v_values;
  wire [M_W-1:0] ds_value;
  wire signed [E_W-1:0] e_v;
  wire signed [E_W-1:0] e_ds;
  wire [E_W-1:0] e_rs24;

  agc_fw_block_norm #(
      .COUNT (16),
      .IN_W  (WIDE),
      .OUT_W (M_W),
      .EXP_W (E_W),
      .SIDE_W(E_W)
  ) u_norm_v (
      .clk       (clk),
      .in_values (v21_values),
      .in_exp    ({E_W{1'b0}}),
      .in_side   (e_rs21_reg),
      .out_values(v_values),
      .out_exp   (e_v),
      .out_side  (e_rs24)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  agc_fw_block_norm #(
      .COUNT(1),
      .IN_W (WIDE),
      .OUT_W(M_W),
      .EXP_W(E_W)
  ) u_norm_ds (
      .clk       (clk),
      .in_values (ds21_value),
      .in_exp    ({E_W{1'b0}}),
      .in_side   (1'b0),
      .out_values(ds_value),
      .out_exp   (e_ds),
      .out_side  ()
  );

  wire [R_W-1:0] recip_s_mant;
  wire [5:0] recip_s_exp;

  agc_recip #(
      .IN_W (M_W),
      .OUT_W(R_W)
  ) u_recip_s (
      .clk    (clk),
      .rst_n  (1'b1),
      .s_valid(1'b1),
      .s_data (ds_value),
      .m_valid(),
      .m_mant (recip_s_mant),
      .m_exp  (recip_s_exp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Exponent of W2 before its mantissa product: e_v + e_r - e_s - e_ds - 15.
  wire signed [E_W-1:0] e_w2_base = e_v + $signed(e_rs24) - e_ds - 10'sd15;
  wire [16*M_W+E_W-1:0] v31;

  agc_fw_delay #(
      .WIDTH(16 * M_W + E_W),
      .DEPTH(RECIP_LAT)
  ) u_v31 (
      .clk     (clk),
      .in_data ({e_w2_base, v_values}),
      .out_data(v31)
  );

  // STAGE D1, W2 = V / det(S)
  reg [16*WIDE-1:0] w2_32_values;
  reg signed [E_W-1:0] e_w2_32_reg;
  wire signed [X_W-1:0] recip_s = {{(X_W - R_W) {1'b0}}, recip_s_mant};

  always @(posedge clk) begin
    for (index = 0; index < 16; index = index + 1) begin
      w2_32_values[index*WIDE+:WIDE] <= mul_re(ext(v31[index*M_W+:M_W]), 0, recip_s, 0);
    end
    e_w2_32_reg <= $signed(v31[16*M_W+:E_W]) - $signed({{(E_W - 6) {1'b0}}, recip_s_exp});
  end

  wire [16*M_W-1:0] w2_values;
  wire signed [E_W-1:0] e_w2;

  /* verilator lint_off PINCONNECTEMPTY */
  agc_fw_block_norm #(
      .COUNT(16),
      .IN_W (WIDE),
      .OUT_W(M_W),
      .EXP_W(E_W)
  ) u_norm_w2 (
      .clk       (clk),
      .in_values (w2_32_values),
      .in_exp    (e_w2_32_reg),
      .in_side   (1'b0),
      .out_values(w2_values),
      .out_exp   (e_w2),
      .out_side  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A-SIDE LINES TO THE W1 STEP
  localparam A_LINE_W = 8 * M_W + 16 * M_W + 2 * E_W;
  wire [A_LINE_W-1:0] a35;
  wire [E_W-1:0] e_d20;
  wire [R_W+6+E_W-1:0] recip_a41;

  agc_fw_delay #(
      .WIDTH(E_W),
      .DEPTH(RECIP_LAT)
  ) u_e_d20 (
      .clk     (clk),
      .in_data (e_d),
      .out_data(e_d20)
  );

  agc_fw_delay #(
      .WIDTH(A_LINE_W),
      .DEPTH(22)
  ) u_a35 (
      .clk     (clk),
      .in_data ({e_q, e_p, qa_values, pa_values}),
      .out_data(a35)
  );

  agc_fw_delay #(
      .WIDTH(R_W + 6 + E_W),
      .DEPTH(21)
  ) u_recip_a41 (
      .clk     (clk),
      .in_data ({e_d20, recip_a_exp, recip_a_mant}),
      .out_data(recip_a41)
  );

  wire signed [X_W-1:0] pa35_re[0:3];
  wire signed [X_W-1:0] pa35_im[0:3];
  wire signed [E_W-1:0] e_p35 = a35[24*M_W+:E_W];
  wire signed [E_W-1:0] e_q35 = a35[24*M_W+E_W+:E_W];

  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_pa35
      assign pa35_re[entry] = ext(a35[2*entry*M_W+:M_W]);
      assign pa35_im[entry] = ext(a35[(2*entry+1)*M_W+:M_W]);
    end
  endgenerate

  wire signed [X_W-1:0] w2_re[0:7];
  wire signed [X_W-1:0] w2_im[0:7];

  generate
    for (entry = 0; entry < 8; entry = entry + 1) begin : g_w2
      assign w2_re[entry] = ext(w2_values[2*entry*M_W+:M_W]);
      assign w2_im[entry] = ext(w2_values[(2*entry+1)*M_W+:M_W]);
    end
  endgenerate

  // STAGE E1, Pa W2 PRODUCTS
  reg signed [WIDE-1:0] u_re[0:7][0:1];
  reg signed [WIDE-1:0] u_im[0:7][0:1];
  reg [16*M_W-1:0] qa36_values;
  reg signed [E_W-1:0] e_q36_reg;
  reg signed [E_W-1:0] e_pw36_reg;

  always @(posedge clk) begin
    for (row = 0; row < 2; row = row + 1) begin
      for (col = 0; col < 4; col = col + 1) begin
        for (inner = 0; inner < 2; inner = inner + 1) begin
          u_re[4*row+col][inner] <= mul_re(
              pa35_re[2*row+inner], pa35_im[2*row+inner], w2_re[4*inner+col], w2_im[4*inner+col]
          );
          u_im[4*row+col][inner] <= mul_im(
              pa35_re[2*row+inner], pa35_im[2*row+inner], w2_re[4*inner+col], w2_im[4*inner+col]
          );
        end
      end
    end
    qa36_values <= a35[8*M_W+:16*M_W];
    e_q36_reg   <= e_q35 - QA_GUARD;
    e_pw36_reg  <= e_p35 + e_w2;
  end

  // STAGE E2, SUMS AND ALIGNMENT
  reg signed [WIDE-1:0] pw37[0:15];
  reg signed [WIDE-1:0] qa37[0:15];
  reg signed [E_W-1:0] e_u37_reg;
  reg [E_W-1:0] sh_q37_reg;
  reg [E_W-1:0] sh_pw37_reg;

  always @(posedge clk) begin
    for (index = 0; index < 8; index = index + 1) begin
      pw37[2*index]   <= u_re[index][0] + u_re[index][1];
      pw37[2*index+1] <= u_im[index][0] + u_im[index][1];
    end
    for (index = 0; index < 16; index = index + 1) begin
      qa37[index] <= widen(qa36_values[index*M_W+:M_W]) <<< QA_GUARD;
    end
    if (e_q36_reg >= e_pw36_reg) begin
      e_u37_reg   <= e_q36_reg;
      sh_q37_reg  <= {E_W{1'b0}};
      sh_pw37_reg <= e_q36_reg - e_pw36_reg;
    end else begin
      e_u37_reg   <= e_pw36_reg;
      sh_q37_reg  <= e_pw36_reg - e_q36_reg;
      sh_pw37_reg <= {E_W{1'b0}};
    end
  end

  // STAGE E3, U = Qa - Pa W2
  reg [16*WIDE-1:0] u38_values;
  reg signed [E_W-1:0] e_u38_reg;

  always @(posedge clk) begin
    for (index = 0; index < 16; index = index + 1) begin
      u38_values[index*WIDE+:WIDE] <= shift_down(qa37[index], sh_q37_reg) -
          shift_down(pw37[index], sh_pw37_reg);
    end
    e_u38_reg <= e_u37_reg;
  end

  wire [16*M_W-1:0] u_values;
  wire signed [E_W-1:0] e_u;

  /* verilator lint_off PINCONNECTEMPTY */
  agc_fw_block_norm #(
      .COUNT(16),
      .IN_W (WIDE),
      .OUT_W(M_W),
      .EXP_W(E_W)
  ) u_norm_u (
      .clk       (clk),
      .in_values (u38_values),
      .in_exp    (e_u38_reg),
      .in_side   (1'b0),
      .out_values(u_values),
      .out_exp   (e_u),
      .out_side  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STAGE E4, W1 = U / det(A)
  reg [16*WIDE-1:0] w1_42_values;
  reg signed [E_W-1:0] e_w1_42_reg;
  wire signed [X_W-1:0] recip_a = {{(X_W - R_W) {1'b0}}, recip_a41[R_W-1:0]};
  wire [5:0] recip_a41_exp = recip_a41[R_W+:6];
  wire signed [E_W-1:0] e_d41 = recip_a41[R_W+6+:E_W];

  always @(posedge clk) begin
    for (index = 0; index < 16; index = index + 1) begin
      w1_42_values[index*WIDE+:WIDE] <= mul_re(ext(u_values[index*M_W+:M_W]), 0, recip_a, 0);
    end
    e_w1_42_reg <= e_u - 10'sd15 - $signed({{(E_W - 6) {1'b0}}, recip_a41_exp}) - e_d41;
  end

  wire [16*M_W-1:0] w1_values;
  wire signed [E_W-1:0] e_w1;

  /* verilator lint_off PINCONNECTEMPTY */
  agc_fw_block_norm #(
      .COUNT(16),
      .IN_W (WIDE),
      .OUT_W(M_W),
      .EXP_W(E_W)
  ) u_norm_w1 (
      .clk       (clk),
      .in_values (w1_42_values),
      .in_exp    (e_w1_42_reg),
      .in_side   (1'b0),
      .out_values(w1_values),
      .out_exp   (e_w1),
      .out_side  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [16*M_W+E_W-1:0] w2_45;

  agc_fw_delay #(
      .WIDTH(16 * M_W + E_W),
      .DEPTH(10)
  ) u_w2_45 (
      .clk     (clk),
      .in_data ({e_w2, w2_values}),
      .out_data(w2_45)
  );

  // STAGE F1, COMMON EXPONENT
  reg [32*M_W-1:0] w46_values;  // W1 rows then W2 rows, 4s + c
  reg signed [E_W-1:0] e_f46_reg;
  reg [E_W-1:0] sh_w1_46_reg;
  reg [E_W-1:0] sh_w2_46_reg;
  wire signed [E_W-1:0] e_w2_45 = w2_45[16*M_W+:E_W];

  always @(posedge clk) begin
    w46_values <= {w2_45[16*M_W-1:0], w1_values};
    if (e_w1 >= e_w2_45) begin
      e_f46_reg    <= e_w1;
      sh_w1_46_reg <= {E_W{1'b0}};
      sh_w2_46_reg <= e_w1 - e_w2_45;
    end else begin
      e_f46_reg    <= e_w2_45;
      sh_w1_46_reg <= e_w2_45 - e_w1;
      sh_w2_46_reg <= {E_W{1'b0}};
    end
  end

  // STAGE F2, SHARED MANTISSAS AND APPLY SHIFT
  // X = W_m Y_q 2^-shift with shift = e_g + k - 15 - e_f.
  localparam signed [WIDE-1:0] W_ROUND = 1 <<< (OUT_DROP - 1);
  localparam signed [WIDE-1:0] W_MAX = (1 <<< (BIN_W - 1)) - 1;
  reg signed [WIDE-1:0] w_wide[0:31];
  reg signed [E_W-1:0] shift_full;
  reg [32*BIN_W-1:0] w47_values;
  reg [5:0] shift47_reg;
  reg signed [E_W-1:0] e_f47_reg;

  always @(*) begin
    shift_full = e_g46 + {{(E_W - 7) {k46[6]}}, k46} - 10'sd15 - e_f46_reg - OUT_DROP;
    for (index = 0; index < 32; index = index + 1) begin
      w_wide[index] = shift_down(
        widen(
          w46_values[index*M_W+:M_W]
        ) + W_ROUND,
        ((index < 16) ? sh_w1_46_reg : sh_w2_46_reg) + OUT_DROP
      );
      if (w_wide[index] > W_MAX) begin
        w_wide[index] = W_MAX;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < 32; index = index + 1) begin
      w47_values[index*BIN_W+:BIN_W] <= w_wide[index][BIN_W-1:0];
    end
    if (shift_full > 10'sd63) begin
      shift47_reg <= 6'd63;
    end else if (shift_full < 0) begin
      shift47_reg <= 6'd0;
    end else begin
      shift47_reg <= shift_full[5:0];
    end
    e_f47_reg <= e_f46_reg + OUT_DROP;
  end

  // STAGE H1, BIAS PRODUCTS
  // (W H)_ss = 2^(e_f - e_g) Re(sum_c W_m[s][c] h[c][s]).
  reg signed [WIDE-1:0] bp48[0:15];  // 4s + c
  reg [32*BIN_W-1:0] w48_values;
  reg [5:0] shift48_reg;
  reg signed [E_W-1:0] sh_b48_reg;

  always @(posedge clk) begin
    for (row = 0; row < 4; row = row + 1) begin
      for (col = 0; col < 4; col = col + 1) begin
        bp48[4*row+col] <= mul_re(
            ext_w(
                w47_values[2*(4*row+col)*BIN_W+:BIN_W]
            ),
            ext_w(
                w47_values[(2*(4*row+col)+1)*BIN_W+:BIN_W]
            ),
            hn47_re[4*col+row],
            hn47_im[4*col+row]
        );
      end
    end
    w48_values  <= w47_values;
    shift48_reg <= shift47_reg;
    sh_b48_reg  <= e_g47 - e_f47_reg - 10'sd16;
  end

  // STAGE H2, BIAS SUMS
  reg signed [WIDE-1:0] bs49[0:3];
  reg [32*BIN_W-1:0] w49_values;
  reg [5:0] shift49_reg;
  reg signed [E_W-1:0] sh_b49_reg;

  always @(posedge clk) begin
    for (row = 0; row < 4; row = row + 1) begin
      bs49[row] <= bp48[4*row] + bp48[4*row+1] + bp48[4*row+2] + bp48[4*row+3];
    end
    w49_values  <= w48_values;
    shift49_reg <= shift48_reg;
    sh_b49_reg  <= sh_b48_reg;
  end

  // STAGE H3, BIAS IN UQ2.16 AND OUTPUT
  localparam signed [WIDE-1:0] BETA_MAX = (1 <<< 18) - 1;

  function automatic [17:0] bias(input signed [WIDE-1:0] sum, input signed [E_W-1:0] amount);
    reg signed [WIDE-1:0] wide;
    begin
      if (amount >= 0) begin
        wide = shift_down(sum, amount);
      end else if (amount < -10'sd20) begin
        wide = sum[WIDE-1] ? {WIDE{1'b0}} : BETA_MAX;
      end else begin
        wide = sum <<< (-amount);
      end
      if (wide < 0) begin
        wide = {WIDE{1'b0}};
      end else if (wide > BETA_MAX) begin
        wide = BETA_MAX;
      end
      bias = wide[17:0];
    end
  endfunction

  always @(posedge clk) begin
    for (row = 0; row < 4; row = row + 1) begin
      beta[18*row+:18] <= bias(bs49[row], sh_b49_reg);
    end
    for (index = 0; index < 16; index = index + 1) begin
      w[index*`AGC_BIN_C_W+:BIN_W] <= w49_values[2*index*BIN_W+:BIN_W];
      w[index*`AGC_BIN_C_W+BIN_W+:BIN_W] <= w49_values[(2*index+1)*BIN_W+:BIN_W];
    end
    shift <= shift49_reg;
  end

endmodule

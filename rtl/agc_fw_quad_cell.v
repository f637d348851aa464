// MMSE weights of one subcarrier for four chains and four streams by 2x2 block inversion.
`include "agc_defs.vh"

module agc_fw_quad_cell (
    input wire clk,

    input wire        [16*`AGC_BIN_C_W-1:0] h,       // chain c, stream s at 4c + s
    input wire        [    `AGC_NVAR_W-1:0] nvar,
    input wire signed [                6:0] k_noise,

    output wire [16*`AGC_BIN_C_W-1:0] w,      // stream s, chain c at 4s + c
    output wire [                5:0] shift,
    output wire [               71:0] beta    // stream s at [18s +: 18], UQ2.16
);

  localparam HP_W = 16;  // normalized channel
  localparam M_W = 22;  // block mantissas
  localparam X_W = 23;  // mantissas as product operands, negation included
  localparam WIDE = 50;  // products, sums and aligned terms
  localparam E_W = 10;  // block exponents
  localparam R_W = 16;  // reciprocal mantissa
  localparam RECIP_LAT = 7;
  localparam QA_GUARD = 20;  // extra bits given to Qa before the subtraction in U

  integer index;
  integer row;
  integer col;
  integer inner;

  // OPERAND HELPERS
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

  // NORMALIZED CHANNEL AND GRAM MATRIX
  wire [32*HP_W-1:0] hn3_reg;
  wire signed [6:0] k3_reg;
  wire [32*M_W-1:0] gm_values;
  wire signed [E_W-1:0] e_g;

  agc_fw_quad_gram u_gram (
      .clk      (clk),
      .h        (h),
      .nvar     (nvar),
      .k_noise  (k_noise),
      .hn3_reg  (hn3_reg),
      .k3_reg   (k3_reg),
      .gm_values(gm_values),
      .e_g      (e_g)
  );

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

  // BLOCK A AND SCHUR COMPLEMENT
  wire [8*M_W-1:0] pa_values;
  wire [16*M_W-1:0] qa_values;
  wire signed [E_W-1:0] e_p;
  wire signed [E_W-1:0] e_q;
  wire signed [E_W-1:0] e_d;
  wire [R_W-1:0] recip_a_mant;
  wire [5:0] recip_a_exp;
  wire [4*M_W-1:0] s_values;
  wire [16*M_W-1:0] r_values;
  wire signed [E_W-1:0] e_s;
  wire signed [E_W-1:0] e_r;

  agc_fw_quad_schur u_schur (
      .clk         (clk),
      .gm_values   (gm_values),
      .hn8         (hn8),
      .hn13        (hn13),
      .pa_values   (pa_values),
      .qa_values   (qa_values),
      .e_p         (e_p),
      .e_q         (e_q),
      .e_d         (e_d),
      .recip_a_mant(recip_a_mant),
      .recip_a_exp (recip_a_exp),
      .s_values    (s_values),
      .r_values    (r_values),
      .e_s         (e_s),
      .e_r         (e_r)
  );

  genvar entry;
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
  // Sum c is s11 r0 - s01 r1 of column c, sum 4 + c is s00 r1 - conj(s01) r0.
  reg [16*X_W-1:0] vc_a_re;
  reg [16*X_W-1:0] vc_a_im;
  reg [16*X_W-1:0] vc_b_re;
  reg [16*X_W-1:0] vc_b_im;
  wire [8*WIDE-1:0] vc_re;
  wire [8*WIDE-1:0] vc_im;
  wire signed [WIDE-1:0] det_s;
  reg signed [E_W-1:0] e_rs20_reg;

  always @(*) begin
    for (col = 0; col < 4; col = col + 1) begin
      vc_a_re[(2*col)*X_W+:X_W]       = s11;
      vc_a_im[(2*col)*X_W+:X_W]       = {X_W{1'b0}};
      vc_b_re[(2*col)*X_W+:X_W]       = r_re[col];
      vc_b_im[(2*col)*X_W+:X_W]       = r_im[col];
      vc_a_re[(2*col+1)*X_W+:X_W]     = s01_re;
      vc_a_im[(2*col+1)*X_W+:X_W]     = s01_im;
      vc_b_re[(2*col+1)*X_W+:X_W]     = r_re[4+col];
      vc_b_im[(2*col+1)*X_W+:X_W]     = r_im[4+col];
      vc_a_re[(2*(4+col))*X_W+:X_W]   = s00;
      vc_a_im[(2*(4+col))*X_W+:X_W]   = {X_W{1'b0}};
      vc_b_re[(2*(4+col))*X_W+:X_W]   = r_re[4+col];
      vc_b_im[(2*(4+col))*X_W+:X_W]   = r_im[4+col];
      vc_a_re[(2*(4+col)+1)*X_W+:X_W] = s01_re;
      vc_a_im[(2*(4+col)+1)*X_W+:X_W] = -s01_im;
      vc_b_re[(2*(4+col)+1)*X_W+:X_W] = r_re[col];
      vc_b_im[(2*(4+col)+1)*X_W+:X_W] = r_im[col];
    end
  end

  agc_fw_cdot #(
      .COUNT (8),
      .TERMS (2),
      .A_W   (X_W),
      .B_W   (X_W),
      .OUT_W (WIDE),
      .NEGATE(2'b10)
  ) u_dot_adj_s (
      .clk   (clk),
      .a_re  (vc_a_re),
      .a_im  (vc_a_im),
      .b_re  (vc_b_re),
      .b_im  (vc_b_im),
      .sum_re(vc_re),
      .sum_im(vc_im)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  agc_fw_cdot #(
      .COUNT (1),
      .TERMS (3),
      .A_W   (X_W),
      .B_W   (X_W),
      .OUT_W (WIDE),
      .NEGATE(3'b110)
  ) u_dot_det_s (
      .clk   (clk),
      .a_re  ({s01_im, s01_re, s00}),
      .a_im  ({(3 * X_W) {1'b0}}),
      .b_re  ({s01_im, s01_re, s11}),
      .b_im  ({(3 * X_W) {1'b0}}),
      .sum_re(det_s),
      .sum_im()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W2 = adj(S') R' / det(S') carries 2^(e_r - e_s) besides its own mantissas.
  always @(posedge clk) begin
    e_rs20_reg <= e_r - e_s;
  end

  // STAGE C2, ADJ(S) SUMS AND det(S)
  reg [16*WIDE-1:0] v21_values;  // 4i + c
  reg [WIDE-1:0] ds21_value;
  reg signed [E_W-1:0] e_rs21_reg;

  always @(posedge clk) begin
    for (col = 0; col < 4; col = col + 1) begin
      v21_values[(2*col)*WIDE+:WIDE]       <= vc_re[col*WIDE+:WIDE];
      v21_values[(2*col+1)*WIDE+:WIDE]     <= vc_im[col*WIDE+:WIDE];
      v21_values[(2*(4+col))*WIDE+:WIDE]   <= vc_re[(4+col)*WIDE+:WIDE];
      v21_values[(2*(4+col)+1)*WIDE+:WIDE] <= vc_im[(4+col)*WIDE+:WIDE];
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
  // Sum 4i + c is Pa[i][0] W2[0][c] + Pa[i][1] W2[1][c].
  reg [16*X_W-1:0] pw_a_re;
  reg [16*X_W-1:0] pw_a_im;
  reg [16*X_W-1:0] pw_b_re;
  reg [16*X_W-1:0] pw_b_im;
  wire [8*WIDE-1:0] pw_re;
  wire [8*WIDE-1:0] pw_im;
  reg [16*M_W-1:0] qa36_values;
  reg signed [E_W-1:0] e_q36_reg;
  reg signed [E_W-1:0] e_pw36_reg;

  always @(*) begin
    for (row = 0; row < 2; row = row + 1) begin
      for (col = 0; col < 4; col = col + 1) begin
        for (inner = 0; inner < 2; inner = inner + 1) begin
          pw_a_re[(2*(4*row+col)+inner)*X_W+:X_W] = pa35_re[2*row+inner];
          pw_a_im[(2*(4*row+col)+inner)*X_W+:X_W] = pa35_im[2*row+inner];
          pw_b_re[(2*(4*row+col)+inner)*X_W+:X_W] = w2_re[4*inner+col];
          pw_b_im[(2*(4*row+col)+inner)*X_W+:X_W] = w2_im[4*inner+col];
        end
      end
    end
  end

  agc_fw_cdot #(
      .COUNT (8),
      .TERMS (2),
      .A_W   (X_W),
      .B_W   (X_W),
      .OUT_W (WIDE),
      .NEGATE(2'b00)
  ) u_dot_pw (
      .clk   (clk),
      .a_re  (pw_a_re),
      .a_im  (pw_a_im),
      .b_re  (pw_b_re),
      .b_im  (pw_b_im),
      .sum_re(pw_re),
      .sum_im(pw_im)
  );

  always @(posedge clk) begin
    qa36_values <= a35[8*M_W+:16*M_W];
    e_q36_reg   <= e_q35 - QA_GUARD;
    e_pw36_reg  <= e_p35 + e_w2;
  end

  // STAGE E2, SUMS AND ALIGNMENT
  // Both terms are shifted here, where Qa is a plain register and the Pa W2 sums leave
  // time to spare, so the subtraction in U has its stage to itself.
  reg signed [WIDE-1:0] pw37[0:15];
  reg signed [WIDE-1:0] qa37[0:15];
  reg signed [E_W-1:0] e_u37_reg;
  wire q_leads = (e_q36_reg >= e_pw36_reg);
  wire [E_W-1:0] sh_q36 = q_leads ? {E_W{1'b0}} : e_pw36_reg - e_q36_reg;
  wire [E_W-1:0] sh_pw36 = q_leads ? e_q36_reg - e_pw36_reg : {E_W{1'b0}};

  always @(posedge clk) begin
    for (index = 0; index < 8; index = index + 1) begin
      pw37[2*index]   <= shift_down(pw_re[index*WIDE+:WIDE], sh_pw36);
      pw37[2*index+1] <= shift_down(pw_im[index*WIDE+:WIDE], sh_pw36);
    end
    for (index = 0; index < 16; index = index + 1) begin
      qa37[index] <= shift_down(widen(qa36_values[index*M_W+:M_W]) <<< QA_GUARD, sh_q36);
    end
    e_u37_reg <= q_leads ? e_q36_reg : e_pw36_reg;
  end

  // STAGE E3, U = Qa - Pa W2
  reg [16*WIDE-1:0] u38_values;
  reg signed [E_W-1:0] e_u38_reg;

  always @(posedge clk) begin
    for (index = 0; index < 16; index = index + 1) begin
      u38_values[index*WIDE+:WIDE] <= qa37[index] - pw37[index];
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

  // COMMON EXPONENT, MANTISSAS AND BIAS
  agc_fw_quad_output u_output (
      .clk      (clk),
      .w1_values(w1_values),
      .e_w1     (e_w1),
      .w2_45    (w2_45),
      .e_g46    (e_g46),
      .k46      (k46),
      .e_g47    (e_g47),
      .hn47     (hn47),
      .w        (w),
      .shift    (shift),
      .beta     (beta)
  );

endmodule

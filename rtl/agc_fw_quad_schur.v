// Block A inversion and Schur complement of the 4x4 weight cell.
module agc_fw_quad_schur (
    input wire clk,

    input wire [32*22-1:0] gm_values,  // Gram mantissas, entry 4i + j
    input wire [32*16-1:0] hn8,        // normalized channel for Qa
    input wire [32*16-1:0] hn13,       // normalized channel for R'

    output wire [8*22-1:0] pa_values,
    output wire [16*22-1:0] qa_values,
    output wire signed [9:0] e_p,
    output wire signed [9:0] e_q,
    output wire signed [9:0] e_d,
    output wire [15:0] recip_a_mant,
    output wire [5:0] recip_a_exp,
    output wire [4*22-1:0] s_values,  // s00, s11, s01 I, s01 Q
    output wire [16*22-1:0] r_values,
    output wire signed [9:0] e_s,
    output wire signed [9:0] e_r
);

  localparam HP_W = 16;  // normalized channel
  localparam M_W = 22;  // block mantissas
  localparam X_W = 23;  // mantissas as product operands, negation included
  localparam WIDE = 50;  // products, sums and aligned terms
  localparam E_W = 10;  // block exponents
  localparam R_W = 16;  // reciprocal mantissa

  integer index;
  integer row;
  integer col;

  // OPERAND HELPERS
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

  function automatic signed [X_W-1:0] ext(input [M_W-1:0] value);
    begin
      ext = {value[M_W-1], value};
    end
  endfunction

  function automatic signed [X_W-1:0] ext_h(input [HP_W-1:0] value);
    begin
      ext_h = {{(X_W - HP_W) {value[HP_W-1]}}, value};
    end
  endfunction

  // GRAM AND CHANNEL ENTRIES
  genvar entry;
  wire signed [X_W-1:0] g_re[0:15];
  wire signed [X_W-1:0] g_im[0:15];

  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_gm
      assign g_re[entry] = ext(gm_values[2*entry*M_W+:M_W]);
      assign g_im[entry] = ext(gm_values[(2*entry+1)*M_W+:M_W]);
    end
  endgenerate

  wire signed [X_W-1:0] hn8_re [0:15];
  wire signed [X_W-1:0] hn8_im [0:15];
  wire signed [X_W-1:0] hn13_re[0:15];
  wire signed [X_W-1:0] hn13_im[0:15];

  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_hn
      assign hn8_re[entry]  = ext_h(hn8[2*entry*HP_W+:HP_W]);
      assign hn8_im[entry]  = ext_h(hn8[(2*entry+1)*HP_W+:HP_W]);
      assign hn13_re[entry] = ext_h(hn13[2*entry*HP_W+:HP_W]);
      assign hn13_im[entry] = ext_h(hn13[(2*entry+1)*HP_W+:HP_W]);
    end
  endgenerate

  // STAGE A1, ADJ(A) PRODUCTS
  // A = G[0:1][0:1], B = G[0:1][2:3]. Columns 0 and 1 are those of B, columns 2 to 5 are
  // conj(h[c][0]), conj(h[c][1]) of chain c = column - 2. Sum n is a11 x0 - a01 x1 of
  // column n, sum 6 + n is a00 x1 - conj(a01) x0.
  reg signed [X_W-1:0] x0_re[0:5];
  reg signed [X_W-1:0] x0_im[0:5];
  reg signed [X_W-1:0] x1_re[0:5];
  reg signed [X_W-1:0] x1_im[0:5];
  reg [24*X_W-1:0] ap_a_re;
  reg [24*X_W-1:0] ap_a_im;
  reg [24*X_W-1:0] ap_x_re;
  reg [24*X_W-1:0] ap_x_im;
  wire [12*WIDE-1:0] ap_re;
  wire [12*WIDE-1:0] ap_im;
  wire signed [WIDE-1:0] det_a;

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

  always @(*) begin
    for (col = 0; col < 6; col = col + 1) begin
      ap_a_re[(2*col)*X_W+:X_W]       = g_re[5];
      ap_a_im[(2*col)*X_W+:X_W]       = {X_W{1'b0}};
      ap_x_re[(2*col)*X_W+:X_W]       = x0_re[col];
      ap_x_im[(2*col)*X_W+:X_W]       = x0_im[col];
      ap_a_re[(2*col+1)*X_W+:X_W]     = g_re[1];
      ap_a_im[(2*col+1)*X_W+:X_W]     = g_im[1];
      ap_x_re[(2*col+1)*X_W+:X_W]     = x1_re[col];
      ap_x_im[(2*col+1)*X_W+:X_W]     = x1_im[col];
      ap_a_re[(2*(6+col))*X_W+:X_W]   = g_re[0];
      ap_a_im[(2*(6+col))*X_W+:X_W]   = {X_W{1'b0}};
      ap_x_re[(2*(6+col))*X_W+:X_W]   = x1_re[col];
      ap_x_im[(2*(6+col))*X_W+:X_W]   = x1_im[col];
      ap_a_re[(2*(6+col)+1)*X_W+:X_W] = g_re[1];
      ap_a_im[(2*(6+col)+1)*X_W+:X_W] = -g_im[1];
      ap_x_re[(2*(6+col)+1)*X_W+:X_W] = x0_re[col];
      ap_x_im[(2*(6+col)+1)*X_W+:X_W] = x0_im[col];
    end
  end

  agc_fw_cdot #(
      .COUNT (12),
      .TERMS (2),
      .A_W   (X_W),
      .B_W   (X_W),
      .OUT_W (WIDE),
      .NEGATE(2'b10)
  ) u_dot_adj_a (
      .clk   (clk),
      .a_re  (ap_a_re),
      .a_im  (ap_a_im),
      .b_re  (ap_x_re),
      .b_im  (ap_x_im),
      .sum_re(ap_re),
      .sum_im(ap_im)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  agc_fw_cdot #(
      .COUNT (1),
      .TERMS (3),
      .A_W   (X_W),
      .B_W   (X_W),
      .OUT_W (WIDE),
      .NEGATE(3'b110)
  ) u_dot_det_a (
      .clk   (clk),
      .a_re  ({g_im[1], g_re[1], g_re[0]}),
      .a_im  ({(3 * X_W) {1'b0}}),
      .b_re  ({g_im[1], g_re[1], g_re[5]}),
      .b_im  ({(3 * X_W) {1'b0}}),
      .sum_re(det_a),
      .sum_im()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STAGE A2, ADJ(A) SUMS AND det(A)
  // Pa = adj(A) B at scalars 2(2i + j) and 2(2i + j) + 1, Qa = adj(A) H1^H at 2(4i + c).
  reg [8*WIDE-1:0] pa10_values;
  reg [16*WIDE-1:0] qa10_values;
  reg [WIDE-1:0] da10_value;

  always @(posedge clk) begin
    for (col = 0; col < 2; col = col + 1) begin
      pa10_values[(2*col)*WIDE+:WIDE]       <= ap_re[col*WIDE+:WIDE];
      pa10_values[(2*col+1)*WIDE+:WIDE]     <= ap_im[col*WIDE+:WIDE];
      pa10_values[(2*(2+col))*WIDE+:WIDE]   <= ap_re[(6+col)*WIDE+:WIDE];
      pa10_values[(2*(2+col)+1)*WIDE+:WIDE] <= ap_im[(6+col)*WIDE+:WIDE];
    end
    for (col = 2; col < 6; col = col + 1) begin
      qa10_values[(2*(col-2))*WIDE+:WIDE]   <= ap_re[col*WIDE+:WIDE];
      qa10_values[(2*(col-2)+1)*WIDE+:WIDE] <= ap_im[col*WIDE+:WIDE];
      qa10_values[(2*(col+2))*WIDE+:WIDE]   <= ap_re[(6+col)*WIDE+:WIDE];
      qa10_values[(2*(col+2)+1)*WIDE+:WIDE] <= ap_im[(6+col)*WIDE+:WIDE];
    end
    // Rounding of G can leave a singular A slightly negative; one LSB keeps 1/det defined.
    da10_value <= (det_a <= 0) ? {{(WIDE - 1) {1'b0}}, 1'b1} : det_a;
  end

  // A NORMALIZATIONS
  wire [M_W-1:0] da_value;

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
  // The det(A) terms and the B^H sums are placed at 2i + j for S' and 4 + 4i + c for R'.
  reg [12*X_W-1:0] sd_b_re;
  reg [12*X_W-1:0] sd_b_im;
  reg [24*X_W-1:0] sb_a_re;
  reg [24*X_W-1:0] sb_a_im;
  reg [24*X_W-1:0] sb_b_re;
  reg [24*X_W-1:0] sb_b_im;
  wire [12*WIDE-1:0] sd_re;
  wire [12*WIDE-1:0] sd_im;
  wire [12*WIDE-1:0] sb_re;
  wire [12*WIDE-1:0] sb_im;
  reg signed [E_W-1:0] e_d14_reg;
  reg signed [E_W-1:0] e_p14_reg;
  reg signed [E_W-1:0] e_q14_reg;
  integer inner;

  always @(*) begin
    for (row = 0; row < 2; row = row + 1) begin
      for (col = 0; col < 2; col = col + 1) begin
        sd_b_re[(2*row+col)*X_W+:X_W] = g13_re[4*(2+row)+2+col];
        sd_b_im[(2*row+col)*X_W+:X_W] = g13_im[4*(2+row)+2+col];
        for (inner = 0; inner < 2; inner = inner + 1) begin
          sb_a_re[(2*(2*row+col)+inner)*X_W+:X_W] = g13_re[4*inner+2+row];
          sb_a_im[(2*(2*row+col)+inner)*X_W+:X_W] = -g13_im[4*inner+2+row];
          sb_b_re[(2*(2*row+col)+inner)*X_W+:X_W] = pa_re[2*inner+col];
          sb_b_im[(2*(2*row+col)+inner)*X_W+:X_W] = pa_im[2*inner+col];
        end
      end
      for (col = 0; col < 4; col = col + 1) begin
        sd_b_re[(4+4*row+col)*X_W+:X_W] = hn13_re[4*col+2+row];
        sd_b_im[(4+4*row+col)*X_W+:X_W] = -hn13_im[4*col+2+row];
        for (inner = 0; inner < 2; inner = inner + 1) begin
          sb_a_re[(2*(4+4*row+col)+inner)*X_W+:X_W] = g13_re[4*inner+2+row];
          sb_a_im[(2*(4+4*row+col)+inner)*X_W+:X_W] = -g13_im[4*inner+2+row];
          sb_b_re[(2*(4+4*row+col)+inner)*X_W+:X_W] = qa_re[4*inner+col];
          sb_b_im[(2*(4+4*row+col)+inner)*X_W+:X_W] = qa_im[4*inner+col];
        end
      end
    end
  end

  agc_fw_cdot #(
      .COUNT (12),
      .TERMS (1),
      .A_W   (X_W),
      .B_W   (X_W),
      .OUT_W (WIDE),
      .NEGATE(1'b0)
  ) u_dot_det_d (
      .clk   (clk),
      .a_re  ({12{da}}),
      .a_im  ({(12 * X_W) {1'b0}}),
      .b_re  (sd_b_re),
      .b_im  (sd_b_im),
      .sum_re(sd_re),
      .sum_im(sd_im)
  );

  agc_fw_cdot #(
      .COUNT (12),
      .TERMS (2),
      .A_W   (X_W),
      .B_W   (X_W),
      .OUT_W (WIDE),
      .NEGATE(2'b00)
  ) u_dot_schur (
      .clk   (clk),
      .a_re  (sb_a_re),
      .a_im  (sb_a_im),
      .b_re  (sb_b_re),
      .b_im  (sb_b_im),
      .sum_re(sb_re),
      .sum_im(sb_im)
  );

  always @(posedge clk) begin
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
      s1_15_re[index] <= sd_re[index*WIDE+:WIDE];
      s1_15_im[index] <= sd_im[index*WIDE+:WIDE];
      s2_15_re[index] <= sb_re[index*WIDE+:WIDE];
      s2_15_im[index] <= sb_im[index*WIDE+:WIDE];
    end
    for (index = 0; index < 8; index = index + 1) begin
      r1_15_re[index] <= sd_re[(4+index)*WIDE+:WIDE];
      r1_15_im[index] <= sd_im[(4+index)*WIDE+:WIDE];
      r2_15_re[index] <= sb_re[(4+index)*WIDE+:WIDE];
      r2_15_im[index] <= sb_im[(4+index)*WIDE+:WIDE];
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

endmodule

// Band-edge factor, start-term inverse and phase derivative of both lanes of one W memory word.
`include "agc_defs.vh"

module agc_fw_track_upd_bins #(
    parameter NUM_CHAINS = 2
) (
    input wire clk,
    input wire rst_n,

    // One word, with the block's phase terms
    input wire                       s_valid,
    input wire [               15:0] s_ratio1,    // R(k) of lane 1, UQ1.15
    input wire [               15:0] s_ratio6,    // R(k) of lane 6, UQ1.15
    input wire [NUM_CHAINS*4*16-1:0] s_turn,      // {sin_b, cos_b, sin_s, cos_s} per chain
    input wire [NUM_CHAINS*4*16-1:0] s_turn_conj, // the same with the sines negated

    // Per chain lane 1 then lane 6, {Q, I} each
    output wire                       q_valid,
    output wire [NUM_CHAINS*2*36-1:0] q_data,   // q, Q5.12
    output wire                       g_valid,
    output reg  [NUM_CHAINS*2*36-1:0] g_data    // 2 pi D inv^2, Q10.7
);

  localparam NC = NUM_CHAINS;
  localparam LANES_OUT = 2 * NC;
  localparam E_W = 16;
  localparam R_W = 16;
  localparam Z_W = 18;
  localparam D_W = Z_W + 1;
  localparam PROD_W = E_W + R_W + 1;
  localparam POW_W = 2 * Z_W - 1;
  localparam MANT_W = 16;
  localparam INV_W = 18;
  localparam SCALED_W = Z_W + MANT_W + 2;
  localparam WIDE_W = 2 * INV_W + 2;
  localparam RECIP_LAT = 7;
  localparam TERMS_W = 2 * Z_W + 2 * D_W;
  localparam WAIT_W = 2 * Z_W + TERMS_W;
  localparam Q_LAT = 16;
  localparam G_LAT = 18;
  localparam [POW_W-1:0] POWER_FLOOR = 35'd1 << 24;  // 1/64 in Q4.30
  localparam signed [PROD_W-1:0] ONE_ROUND = (33'sd1 << 30) + (33'sd1 << 14);
  localparam signed [PROD_W-1:0] ROUND_Z = 33'sd1 << 14;
  localparam signed [WIDE_W-1:0] ROUND_16 = 38'sd1 <<< 15;
  localparam signed [INV_W-1:0] TWO_PI = 18'sd102944;  // Q3.14

  integer lane;
  integer part;
  genvar c;

  // VALID LINE
  reg [G_LAT-1:0] valid_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_line_reg <= {G_LAT{1'b0}};
    end else begin
      valid_line_reg <= {valid_line_reg[G_LAT-2:0], s_valid};
    end
  end

  assign q_valid = valid_line_reg[Q_LAT-1];
  assign g_valid = valid_line_reg[G_LAT-1];

  // RATIO PRODUCTS
  // Lane 1 lies on the negative side, so it takes the conjugate of e.
  reg        [LANES_OUT*4*PROD_W-1:0] b_product;
  reg        [LANES_OUT*4*PROD_W-1:0] product_next;
  reg signed [               E_W-1:0] turn_part;
  reg signed [                 R_W:0] ratio_signed;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      ratio_signed = {1'b0, (lane % 2 == 0) ? s_ratio1 : s_ratio6};
      for (part = 0; part < 4; part = part + 1) begin
        if (lane % 2 == 0) begin
          turn_part = s_turn_conj[((lane/2)*4+part)*E_W+:E_W];
        end else begin
          turn_part = s_turn[((lane/2)*4+part)*E_W+:E_W];
        end
        product_next[(lane*4+part)*PROD_W+:PROD_W] = ratio_signed * turn_part;
      end
    end
  end

  always @(posedge clk) begin
    b_product <= product_next;
  end

  // START AND BLOCK TERMS
  // z = 1 + R e rounded to Q2.15, parts {start re, start im, block re, block im}.
  reg        [LANES_OUT*4*Z_W-1:0] c_z;
  reg        [LANES_OUT*4*Z_W-1:0] z_next;
  reg signed [         PROD_W-1:0] sum_wide;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below Q2.15
  reg signed [         PROD_W-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      for (part = 0; part < 4; part = part + 1) begin
        sum_wide = $signed(b_product[(lane*4+part)*PROD_W+:PROD_W]);
        if (part % 2 == 0) begin
          rounded = (sum_wide + ONE_ROUND) >>> 15;
        end else begin
          rounded = (sum_wide + ROUND_Z) >>> 15;
        end
        z_next[(lane*4+part)*Z_W+:Z_W] = rounded[Z_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    c_z <= z_next;
  end

  // SQUARES AND DIFFERENCE
  // D = z_block - z_start is R e(psi) (e(d) - 1) with the table's two phases.
  reg        [LANES_OUT*2*POW_W-1:0] d_square;
  reg        [LANES_OUT*2*POW_W-1:0] square_next;
  reg        [ LANES_OUT*WAIT_W-1:0] d_terms;
  reg        [ LANES_OUT*WAIT_W-1:0] terms_next;
  reg signed [              Z_W-1:0] start_re;
  reg signed [              Z_W-1:0] start_im;
  reg signed [              Z_W-1:0] block_re;
  reg signed [              Z_W-1:0] block_im;
  reg signed [              D_W-1:0] diff_re;
  reg signed [              D_W-1:0] diff_im;
  reg signed [              Z_W-1:0] start_im_neg;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      start_re = c_z[(lane*4+0)*Z_W+:Z_W];
      start_im = c_z[(lane*4+1)*Z_W+:Z_W];
      block_re = c_z[(lane*4+2)*Z_W+:Z_W];
      block_im = c_z[(lane*4+3)*Z_W+:Z_W];
      diff_re = block_re - start_re;
      diff_im = block_im - start_im;
      start_im_neg = -start_im;
      square_next[(lane*2+0)*POW_W+:POW_W] = start_re * start_re;
      square_next[(lane*2+1)*POW_W+:POW_W] = start_im * start_im;
      terms_next[lane*WAIT_W+:WAIT_W] = {
        diff_im, diff_re, block_im, block_re, start_im_neg, start_re
      };
    end
  end

  always @(posedge clk) begin
    d_square <= square_next;
    d_terms  <= terms_next;
  end

  // POWER, FLOORED AT 1/64
  reg [LANES_OUT*POW_W-1:0] e_power;
  reg [LANES_OUT*POW_W-1:0] power_next;
  reg [LANES_OUT*WAIT_W-1:0] e_terms;
  reg [POW_W-1:0] power_sum;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      power_sum = d_square[(lane*2+0)*POW_W+:POW_W] + d_square[(lane*2+1)*POW_W+:POW_W];
      power_next[lane*POW_W+:POW_W] = (power_sum < POWER_FLOOR) ? POWER_FLOOR : power_sum;
    end
  end

  always @(posedge clk) begin
    e_power <= power_next;
    e_terms <= d_terms;
  end

  // RECIPROCALS
  // Every reciprocal runs in step, so the valid line above serves them all.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES_OUT-1:0] recip_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES_OUT*MANT_W-1:0] recip_mant;
  wire [LANES_OUT*6-1:0] recip_exp;
  wire [LANES_OUT*WAIT_W-1:0] wait_terms;

  generate
    for (c = 0; c < LANES_OUT; c = c + 1) begin : g_recip
      agc_recip #(
          .IN_W (POW_W),
          .OUT_W(MANT_W)
      ) u_recip (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(valid_line_reg[3]),
          .s_data (e_power[c*POW_W+:POW_W]),
          .m_valid(recip_valid[c]),
          .m_mant (recip_mant[c*MANT_W+:MANT_W]),
          .m_exp  (recip_exp[c*6+:6])
      );
    end
  endgenerate

  agc_fw_delay #(
      .WIDTH(LANES_OUT * WAIT_W),
      .DEPTH(RECIP_LAT)
  ) u_wait (
      .clk     (clk),
      .in_data (e_terms),
      .out_data(wait_terms)
  );

  // INVERSE, PRODUCTS WITH THE MANTISSA
  // inv = conj(z_start) / power = conj(z_start) m 2^-e with z in Q2.15 and the power in
  // Q4.30, so the Q4.13 inverse is the product shifted by e - 13.
  reg [LANES_OUT*2*SCALED_W-1:0] f_scaled;
  reg [LANES_OUT*2*SCALED_W-1:0] scaled_next;
  reg [LANES_OUT*6-1:0] f_exp;
  reg [LANES_OUT*TERMS_W-1:0] f_terms;
  reg [LANES_OUT*TERMS_W-1:0] f_terms_next;
  reg signed [MANT_W:0] mant_signed;
  reg signed [Z_W-1:0] start_part;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      mant_signed = {1'b0, recip_mant[lane*MANT_W+:MANT_W]};
      for (part = 0; part < 2; part = part + 1) begin
        start_part = wait_terms[lane*WAIT_W+part*Z_W+:Z_W];
        scaled_next[(lane*2+part)*SCALED_W+:SCALED_W] = start_part * mant_signed;
      end
      f_terms_next[lane*TERMS_W+:TERMS_W] = wait_terms[lane*WAIT_W+2*Z_W+:TERMS_W];
    end
  end

  always @(posedge clk) begin
    f_scaled <= scaled_next;
    f_terms  <= f_terms_next;
    f_exp    <= recip_exp;
  end

  // INVERSE, SHIFT WITH ONE EXTRA BIT
  reg [LANES_OUT*2*SCALED_W-1:0] g_half;
  reg [LANES_OUT*2*SCALED_W-1:0] half_next;
  reg [LANES_OUT*TERMS_W-1:0] g_terms;
  reg [5:0] shift;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      shift = f_exp[lane*6+:6] - 6'd14;
      for (part = 0; part < 2; part = part + 1) begin
        half_next[(lane*2+part)*SCALED_W+:SCALED_W] =
            $signed(f_scaled[(lane*2+part)*SCALED_W+:SCALED_W]) >>> shift;
      end
    end
  end

  always @(posedge clk) begin
    g_half  <= half_next;
    g_terms <= f_terms;
  end

  // INVERSE, ROUND
  // |inv| is at most 8 by the floor, so Q4.13 holds it without saturation.
  reg [LANES_OUT*2*INV_W-1:0] h_inverse;
  reg [LANES_OUT*2*INV_W-1:0] inverse_next;
  reg [LANES_OUT*TERMS_W-1:0] h_terms;
  /* verilator lint_off UNUSEDSIGNAL */  // the extra bit and the sign extension
  reg signed [SCALED_W-1:0] inverse_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (lane = 0; lane < LANES_OUT * 2; lane = lane + 1) begin
      inverse_wide = ($signed(g_half[lane*SCALED_W+:SCALED_W]) + 1) >>> 1;
      inverse_next[lane*INV_W+:INV_W] = inverse_wide[INV_W-1:0];
    end
  end

  always @(posedge clk) begin
    h_inverse <= inverse_next;
    h_terms   <= g_terms;
  end

  // FACTOR, DIFFERENCE AND SCALED INVERSE, PRODUCTS
  reg        [LANES_OUT*10*WIDE_W-1:0] i_product;
  reg        [LANES_OUT*10*WIDE_W-1:0] i_product_next;
  reg signed [              INV_W-1:0] inv_re;
  reg signed [              INV_W-1:0] inv_im;
  reg signed [                Z_W-1:0] zb_re;
  reg signed [                Z_W-1:0] zb_im;
  reg signed [                D_W-1:0] dd_re;
  reg signed [                D_W-1:0] dd_im;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      inv_re = h_inverse[(lane*2+0)*INV_W+:INV_W];
      inv_im = h_inverse[(lane*2+1)*INV_W+:INV_W];
      zb_re = h_terms[lane*TERMS_W+:Z_W];
      zb_im = h_terms[lane*TERMS_W+Z_W+:Z_W];
      dd_re = h_terms[lane*TERMS_W+2*Z_W+:D_W];
      dd_im = h_terms[lane*TERMS_W+2*Z_W+D_W+:D_W];
      i_product_next[(lane*10+0)*WIDE_W+:WIDE_W] = zb_re * inv_re;
      i_product_next[(lane*10+1)*WIDE_W+:WIDE_W] = zb_im * inv_im;
      i_product_next[(lane*10+2)*WIDE_W+:WIDE_W] = zb_re * inv_im;
      i_product_next[(lane*10+3)*WIDE_W+:WIDE_W] = zb_im * inv_re;
      i_product_next[(lane*10+4)*WIDE_W+:WIDE_W] = dd_re * inv_re;
      i_product_next[(lane*10+5)*WIDE_W+:WIDE_W] = dd_im * inv_im;
      i_product_next[(lane*10+6)*WIDE_W+:WIDE_W] = dd_re * inv_im;
      i_product_next[(lane*10+7)*WIDE_W+:WIDE_W] = dd_im * inv_re;
      i_product_next[(lane*10+8)*WIDE_W+:WIDE_W] = inv_re * TWO_PI;
      i_product_next[(lane*10+9)*WIDE_W+:WIDE_W] = inv_im * TWO_PI;
    end
  end

  always @(posedge clk) begin
    i_product <= i_product_next;
  end

  // FACTOR, DIFFERENCE AND SCALED INVERSE, SUMS
  // q and K = D inv in Q5.12 (|q| <= 16, |K| <= 17) and 2 pi inv in Q6.11 (below 51), so
  // none of them needs saturation.
  reg        [LANES_OUT*6*INV_W-1:0] j_term;
  reg        [LANES_OUT*6*INV_W-1:0] term_next;
  reg signed [           WIDE_W-1:0] product_a;
  reg signed [           WIDE_W-1:0] product_b;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the result and the sign extension
  reg signed [           WIDE_W-1:0] term_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      for (part = 0; part < 4; part = part + 1) begin
        product_a = i_product[(lane*10+2*part)*WIDE_W+:WIDE_W];
        product_b = i_product[(lane*10+2*part+1)*WIDE_W+:WIDE_W];
        if (part % 2 == 0) begin
          term_sum = (product_a - product_b + ROUND_16) >>> 16;
        end else begin
          term_sum = (product_a + product_b + ROUND_16) >>> 16;
        end
        term_next[(lane*6+part)*INV_W+:INV_W] = term_sum[INV_W-1:0];
      end
      for (part = 4; part < 6; part = part + 1) begin
        product_a = i_product[(lane*10+4+part)*WIDE_W+:WIDE_W];
        term_sum = (product_a + ROUND_16) >>> 16;
        term_next[(lane*6+part)*INV_W+:INV_W] = term_sum[INV_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    j_term <= term_next;
  end

  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < LANES_OUT; out_lane = out_lane + 1) begin : g_q
      assign q_data[out_lane*2*INV_W+:2*INV_W] = j_term[out_lane*6*INV_W+:2*INV_W];
    end
  endgenerate

  // PHASE DERIVATIVE, PRODUCTS
  reg        [LANES_OUT*4*WIDE_W-1:0] k_product;
  reg        [LANES_OUT*4*WIDE_W-1:0] k_product_next;
  reg signed [             INV_W-1:0] diff_inv_re;
  reg signed [             INV_W-1:0] diff_inv_im;
  reg signed [             INV_W-1:0] scaled_re;
  reg signed [             INV_W-1:0] scaled_im;

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      diff_inv_re = j_term[(lane*6+2)*INV_W+:INV_W];
      diff_inv_im = j_term[(lane*6+3)*INV_W+:INV_W];
      scaled_re = j_term[(lane*6+4)*INV_W+:INV_W];
      scaled_im = j_term[(lane*6+5)*INV_W+:INV_W];
      k_product_next[(lane*4+0)*WIDE_W+:WIDE_W] = diff_inv_re * scaled_re;
      k_product_next[(lane*4+1)*WIDE_W+:WIDE_W] = diff_inv_im * scaled_im;
      k_product_next[(lane*4+2)*WIDE_W+:WIDE_W] = diff_inv_re * scaled_im;
      k_product_next[(lane*4+3)*WIDE_W+:WIDE_W] = diff_inv_im * scaled_re;
    end
  end

  always @(posedge clk) begin
    k_product <= k_product_next;
  end

  // PHASE DERIVATIVE, SUMS
  // G = 2 pi D inv^2 in Q10.7 (below 870), without the factor j sgn(k).
  reg [NC*2*36-1:0] g_next;
  reg signed [WIDE_W-1:0] g_product_a;
  reg signed [WIDE_W-1:0] g_product_b;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the result and the sign extension
  reg signed [WIDE_W-1:0] g_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (lane = 0; lane < LANES_OUT; lane = lane + 1) begin
      g_product_a = k_product[(lane*4+0)*WIDE_W+:WIDE_W];
      g_product_b = k_product[(lane*4+1)*WIDE_W+:WIDE_W];
      g_sum = (g_product_a - g_product_b + ROUND_16) >>> 16;
      g_next[(lane*2+0)*INV_W+:INV_W] = g_sum[INV_W-1:0];
      g_product_a = k_product[(lane*4+2)*WIDE_W+:WIDE_W];
      g_product_b = k_product[(lane*4+3)*WIDE_W+:WIDE_W];
      g_sum = (g_product_a + g_product_b + ROUND_16) >>> 16;
      g_next[(lane*2+1)*INV_W+:INV_W] = g_sum[INV_W-1:0];
    end
  end

  always @(posedge clk) begin
    g_data <= g_next;
  end

endmodule

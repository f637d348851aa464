// Shared weight exponent, apply shift and bias of the 4x4 weight cell.
`include "agc_defs.vh"

module agc_fw_quad_output (
    input wire clk,

    input wire        [16*22-1:0] w1_values,  // streams 0 and 1, 4s + c
    input wire signed [      9:0] e_w1,
    input wire        [16*22+9:0] w2_45,      // exponent above the mantissas of streams 2 and 3
    input wire signed [      9:0] e_g46,
    input wire signed [      6:0] k46,
    input wire signed [      9:0] e_g47,
    input wire        [32*16-1:0] hn47,       // normalized channel, entry 4c + s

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

  function automatic signed [WIDE-1:0] widen(input [M_W-1:0] value);
    begin
      widen = {{(WIDE - M_W) {value[M_W-1]}}, value};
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

  // CHANNEL ENTRIES
  wire signed [X_W-1:0] hn47_re[0:15];
  wire signed [X_W-1:0] hn47_im[0:15];

  genvar entry;
  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_hn
      assign hn47_re[entry] = ext_h(hn47[2*entry*HP_W+:HP_W]);
      assign hn47_im[entry] = ext_h(hn47[(2*entry+1)*HP_W+:HP_W]);
    end
  endgenerate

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
  reg [16*X_W-1:0] bp_a_re;
  reg [16*X_W-1:0] bp_a_im;
  reg [16*X_W-1:0] bp_b_re;
  reg [16*X_W-1:0] bp_b_im;
  wire [4*WIDE-1:0] bp_re;
  reg [32*BIN_W-1:0] w48_values;
  reg [5:0] shift48_reg;
  reg signed [E_W-1:0] sh_b48_reg;

  always @(*) begin
    for (row = 0; row < 4; row = row + 1) begin
      for (col = 0; col < 4; col = col + 1) begin
        bp_a_re[(4*row+col)*X_W+:X_W] = ext_w(w47_values[2*(4*row+col)*BIN_W+:BIN_W]);
        bp_a_im[(4*row+col)*X_W+:X_W] = ext_w(w47_values[(2*(4*row+col)+1)*BIN_W+:BIN_W]);
        bp_b_re[(4*row+col)*X_W+:X_W] = hn47_re[4*col+row];
        bp_b_im[(4*row+col)*X_W+:X_W] = hn47_im[4*col+row];
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  agc_fw_cdot #(
      .COUNT (4),
      .TERMS (4),
      .A_W   (X_W),
      .B_W   (X_W),
      .OUT_W (WIDE),
      .NEGATE(4'b0000)
  ) u_dot_bias (
      .clk   (clk),
      .a_re  (bp_a_re),
      .a_im  (bp_a_im),
      .b_re  (bp_b_re),
      .b_im  (bp_b_im),
      .sum_re(bp_re),
      .sum_im()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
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
      bs49[row] <= bp_re[row*WIDE+:WIDE];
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

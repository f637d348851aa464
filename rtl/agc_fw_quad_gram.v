// Channel normalization and Gram matrix plus noise of the 4x4 weight cell.
`include "agc_defs.vh"

module agc_fw_quad_gram (
    input wire clk,

    input wire        [16*`AGC_BIN_C_W-1:0] h,       // chain c, stream s at 4c + s
    input wire        [    `AGC_NVAR_W-1:0] nvar,
    input wire signed [                6:0] k_noise,

    output reg         [32*16-1:0] hn3_reg,    // entry 4c + s, I at [32i +: 16], Q above
    output reg signed  [      6:0] k3_reg,
    output wire        [32*22-1:0] gm_values,  // entry 4i + j, I at 2e, Q at 2e + 1
    output wire signed [      9:0] e_g
);

  localparam BIN_W = `AGC_BIN_W;
  localparam HP_W = 16;  // normalized channel
  localparam M_W = 22;  // block mantissas
  localparam X_W = 23;  // mantissas as product operands, negation included
  localparam WIDE = 50;  // products, sums and aligned terms
  localparam E_W = 10;  // block exponents
  localparam signed [6:0] K_TOP = 7'sd14;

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
  localparam CAP_W = 36;
  localparam [NV_W-1:0] NV_CAP = (1 << CAP_W) - 1;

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
  reg [CAP_W-1:0] vn3_reg;  // one bit below the noise LSB while vn_round3_reg is set
  reg vn_round3_reg;

  always @(*) begin
    sig_shift = {k2_reg, 1'b0};
    sig_wide  = {{(NV_W - `AGC_NVAR_W) {1'b0}}, nvar};
    if (sig_shift > 0) begin
      sig_wide = sig_wide >> (sig_shift - 1);
    end else begin
      sig_wide = sig_wide << (-sig_shift);
    end
    if (sig_wide > NV_CAP) begin
      sig_wide = NV_CAP;
    end
  end

  // The noise keeps one bit more here and is rounded in stage G1, so neither stage holds a
  // wide adder. Anything at the cap saturates in stage G1 as well.
  always @(posedge clk) begin
    vn3_reg       <= sig_wide[CAP_W-1:0];
    vn_round3_reg <= (sig_shift > 0);
    k3_reg        <= k2_reg;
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
  wire [NV_W-1:0] vn_full = {{(NV_W - CAP_W) {1'b0}}, vn3_reg};
  wire [NV_W-1:0] vn_rounded = vn_round3_reg ? ((vn_full + 1'b1) >> 1) : vn_full;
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
    vn4_reg <= (vn_rounded > NV_MAX) ? NV_MAX[34:0] : vn_rounded[34:0];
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

endmodule

// Phase correction and max-log LLRs of one symbol lane.
`include "agc_defs.vh"

module agc_eq_llr_lane (
    input  wire        clk,
    input  wire [31:0] in_y,         // {Q, I}, 2^10 is unit amplitude
    input  wire [15:0] rot_cos,      // applies to in_y
    input  wire [15:0] rot_sin,
    input  wire [ 1:0] mod_grid,     // modulation of the beat leaving the rotation
    input  wire [ 1:0] mod_demap,    // modulation of the beat entering the demap
    input  wire [15:0] scale_mant,   // applies to the beat entering the scaling
    input  wire [ 5:0] scale_shift,  // applies to the beat entering the rounding
    output wire [35:0] out_llr,      // I bits 0..2, then Q bits 0..2
    output wire [27:0] out_u         // {Q, I} on the odd-integer grid, 8 fractional bits
);

  localparam LLR_W = `AGC_LLR_W;
  localparam D_W = 20;
  localparam PROD_W = D_W + 17;
  localparam [15:0] GRID_QPSK = 16'd11585;  // sqrt(2) x 2^13
  localparam [15:0] GRID_QAM16 = 16'd25905;  // sqrt(10) x 2^13
  localparam [15:0] GRID_QAM64 = 16'd53090;  // sqrt(42) x 2^13
  localparam signed [32:0] U_MAX = 33'sd8191;
  localparam signed [PROD_W-1:0] ONE = 1;

  function [15:0] sat16;
    input signed [33:0] value;
    begin
      if (value > 34'sd32767) begin
        sat16 = 16'h7fff;
      end else if (value < -34'sd32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[15:0];
      end
    end
  endfunction

  // ROTATION PRODUCTS
  wire signed [15:0] y_i = in_y[15:0];
  wire signed [15:0] y_q = in_y[31:16];
  wire signed [15:0] c = rot_cos;
  wire signed [15:0] s = rot_sin;
  wire signed [31:0] prod_ic = y_i * c;
  wire signed [31:0] prod_qs = y_q * s;
  wire signed [31:0] prod_qc = y_q * c;
  wire signed [31:0] prod_is = y_i * s;
  reg signed  [31:0] ic_reg;
  reg signed  [31:0] qs_reg;
  reg signed  [31:0] qc_reg;
  reg signed  [31:0] is_reg;

  always @(posedge clk) begin
    ic_reg <= prod_ic;
    qs_reg <= prod_qs;
    qc_reg <= prod_qc;
    is_reg <= prod_is;
  end

  // ROTATED SYMBOL
  wire signed [33:0] ic_ext = {{2{ic_reg[31]}}, ic_reg};
  wire signed [33:0] qs_ext = {{2{qs_reg[31]}}, qs_reg};
  wire signed [33:0] qc_ext = {{2{qc_reg[31]}}, qc_reg};
  wire signed [33:0] is_ext = {{2{is_reg[31]}}, is_reg};
  wire signed [33:0] sum_i = ic_ext + qs_ext + 34'sd8192;
  wire signed [33:0] sum_q = qc_ext - is_ext + 34'sd8192;
  reg signed  [15:0] rot_i_reg;
  reg signed  [15:0] rot_q_reg;

  always @(posedge clk) begin
    rot_i_reg <= sat16(sum_i >>> 14);
    rot_q_reg <= sat16(sum_q >>> 14);
  end

  // GRID NORMALIZATION
  reg [15:0] grid;
  always @(*) begin
    case (mod_grid)
      `AGC_MOD_QPSK:  grid = GRID_QPSK;
      `AGC_MOD_QAM16: grid = GRID_QAM16;
      default:        grid = GRID_QAM64;
    endcase
  end

  wire signed [16:0] grid_s = {1'b0, grid};
  wire signed [32:0] grid_i = rot_i_reg * grid_s;
  wire signed [32:0] grid_q = rot_q_reg * grid_s;
  reg signed  [32:0] grid_i_reg;
  reg signed  [32:0] grid_q_reg;

  always @(posedge clk) begin
    grid_i_reg <= grid_i;
    grid_q_reg <= grid_q;
  end

  function [13:0] clamp_u;
    input signed [32:0] value;
    reg signed [32:0] rounded;
    begin
      rounded = (value + 33'sd16384) >>> 15;
      if (rounded > U_MAX) begin
        clamp_u = U_MAX[13:0];
      end else if (rounded < -U_MAX) begin
        clamp_u = -U_MAX[13:0];
      end else begin
        clamp_u = rounded[13:0];
      end
    end
  endfunction

  reg [13:0] u_i_reg;  // 8 fractional bits
  reg [13:0] u_q_reg;

  always @(posedge clk) begin
    u_i_reg <= clamp_u(grid_i_reg);
    u_q_reg <= clamp_u(grid_q_reg);
  end

  assign out_u = {u_q_reg, u_i_reg};

  // MAGNITUDE AND MULTIPLES
  reg  [12:0] v_i_reg;
  reg  [12:0] v_q_reg;
  reg         neg_i_reg;
  reg         neg_q_reg;
  reg  [16:0] v12_i_reg;
  reg  [16:0] v12_q_reg;

  wire [12:0] abs_i = u_i_reg[13] ? (~u_i_reg[12:0] + 13'd1) : u_i_reg[12:0];
  wire [12:0] abs_q = u_q_reg[13] ? (~u_q_reg[12:0] + 13'd1) : u_q_reg[12:0];

  always @(posedge clk) begin
    v_i_reg   <= abs_i;
    v_q_reg   <= abs_q;
    neg_i_reg <= u_i_reg[13];
    neg_q_reg <= u_q_reg[13];
    v12_i_reg <= {1'b0, abs_i, 3'b000} + {2'b00, abs_i, 2'b00};
    v12_q_reg <= {1'b0, abs_q, 3'b000} + {2'b00, abs_q, 2'b00};
  end

  // PIECEWISE MAX-LOG, 8 FRACTIONAL BITS
  function [3*D_W-1:0] axis_llr;
    input [1:0] modulation;
    input [12:0] v;
    input [16:0] v12;
    input neg;
    reg signed [D_W-1:0] v4;
    reg signed [D_W-1:0] v8;
    reg signed [D_W-1:0] v16;
    reg signed [D_W-1:0] v12s;
    reg signed [D_W-1:0] sign_mag;
    reg signed [D_W-1:0] bit1;
    reg signed [D_W-1:0] bit2;
    reg signed [D_W-1:0] dist4;
    begin
      v4 = {{(D_W - 15) {1'b0}}, v, 2'b00};
      v8 = {{(D_W - 16) {1'b0}}, v, 3'b000};
      v16 = {{(D_W - 17) {1'b0}}, v, 4'b0000};
      v12s = {{(D_W - 17) {1'b0}}, v12};
      dist4 = (v >= 13'd1024) ? (v4 - 20'sd4096) : (20'sd4096 - v4);
      bit1 = 20'sd0;
      bit2 = 20'sd0;
      case (modulation)
        `AGC_MOD_QPSK: begin
          sign_mag = v4;
        end
        `AGC_MOD_QAM16: begin
          sign_mag = (v <= 13'd512) ? v4 : (v8 - 20'sd2048);
          bit1 = 20'sd2048 - v4;
        end
        default: begin
          if (v <= 13'd512) begin
            sign_mag = v4;
            bit1 = 20'sd6144 - v8;
          end else if (v <= 13'd1024) begin
            sign_mag = v8 - 20'sd2048;
            bit1 = 20'sd4096 - v4;
          end else if (v <= 13'd1536) begin
            sign_mag = v12s - 20'sd6144;
            bit1 = 20'sd4096 - v4;
          end else begin
            sign_mag = v16 - 20'sd12288;
            bit1 = 20'sd10240 - v8;
          end
          bit2 = dist4 - 20'sd2048;
        end
      endcase
      axis_llr = {bit2, bit1, neg ? -sign_mag : sign_mag};
    end
  endfunction

  reg [3*D_W-1:0] dist_i_reg;
  reg [3*D_W-1:0] dist_q_reg;

  always @(posedge clk) begin
    dist_i_reg <= axis_llr(mod_demap, v_i_reg, v12_i_reg, neg_i_reg);
    dist_q_reg <= axis_llr(mod_demap, v_q_reg, v12_q_reg, neg_q_reg);
  end

  // SCALING AND ROUNDING
  wire signed [16:0] mant_s = {1'b0, scale_mant};
  wire [5:0] pre_shift = (scale_shift > 6'd37) ? 6'd36 : (scale_shift - 6'd1);

  genvar k;
  generate
    for (k = 0; k < 6; k = k + 1) begin : g_bit
      wire signed [D_W-1:0] distance = (k < 3) ? dist_i_reg[D_W*(k%3)+:D_W] : dist_q_reg[D_W*(k%3)+:D_W];
      wire signed [PROD_W-1:0] product = distance * mant_s;
      reg signed [PROD_W-1:0] product_reg;
      reg [LLR_W-1:0] llr_reg;
      wire signed [PROD_W-1:0] halved = product_reg >>> pre_shift;
      wire signed [PROD_W-1:0] rounded = (halved + ONE) >>> 1;

      always @(posedge clk) begin
        product_reg <= product;
      end

      always @(posedge clk) begin
        if (rounded > 31) begin
          llr_reg <= 6'sd31;
        end else if (rounded < -31) begin
          llr_reg <= -6'sd31;
        end else begin
          llr_reg <= rounded[LLR_W-1:0];
        end
      end

      assign out_llr[LLR_W*k+:LLR_W] = llr_reg;
    end
  endgenerate

endmodule

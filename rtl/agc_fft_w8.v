// Rotation by a power of the eighth root of unity, chosen per position.
`include "agc_defs.vh"

module agc_fft_w8 #(
    parameter DW    = 16,
    parameter A_BIT = 0,   // exponent is (p[A+2] + 2 p[A+1]) where p[A] is set
    parameter CONJ  = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_valid,
    input  wire              s_first,
    input  wire [8*2*DW-1:0] s_data,
    output reg               m_valid,
    output reg               m_first,
    output reg  [8*2*DW-1:0] m_data
);

  localparam LANES = `AGC_LANES;
  localparam POS_W = 6;
  localparam SUM_W = DW + 1;
  localparam COEF_W = 18;
  localparam PROD_W = SUM_W + COEF_W;
  localparam FRAC = 16;
  localparam signed [COEF_W-1:0] HALF_ROOT2 = 18'sd46341;  // 2^16 / sqrt(2)
  localparam signed [PROD_W-1:0] ROUND = 1 <<< (FRAC - 1);

  // POSITION
  reg  [POS_W-1:0] pos_reg;
  wire [POS_W-1:0] pos_in = (s_valid && s_first) ? {POS_W{1'b0}} : pos_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg <= {POS_W{1'b0}};
    end else begin
      pos_reg <= pos_in + 1'b1;
    end
  end

  // FLAGS
  reg valid_reg;
  reg first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      first_reg <= 1'b0;
      m_valid   <= 1'b0;
      m_first   <= 1'b0;
    end else begin
      valid_reg <= s_valid;
      first_reg <= s_valid && s_first;
      m_valid   <= valid_reg;
      m_first   <= first_reg;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [8:0] position = {pos_in, lane[2:0]};
      wire [1:0] exponent = position[A_BIT] ? {position[A_BIT+1], position[A_BIT+2]} : 2'd0;
      wire signed [DW-1:0] re = s_data[2*lane*DW+:DW];
      wire signed [DW-1:0] im = s_data[(2*lane+1)*DW+:DW];
      wire signed [SUM_W-1:0] re_wide = {re[DW-1], re};
      wire signed [SUM_W-1:0] im_wide = {im[DW-1], im};
      reg signed [SUM_W-1:0] u_next;
      reg signed [SUM_W-1:0] v_next;
      reg signed [SUM_W-1:0] u_reg;
      reg signed [SUM_W-1:0] v_reg;
      /* verilator lint_off UNUSEDSIGNAL */  // the top bit is a copy of the sign after an even step
      /* verilator lint_on UNUSEDSIGNAL */
      reg odd_reg;

      // SUMS
      always @(*) begin
        case ({
          CONJ != 0, exponent
        })
          3'b001: begin
            u_next = re_wide + im_wide;
            v_next = im_wide - re_wide;
          end
          3'b010: begin
            u_next = im_wide;
            v_next = -re_wide;
          end
          3'b011: begin
            u_next = im_wide - re_wide;
            v_next = -(re_wide + im_wide);
          end
          3'b101: begin
            u_next = re_wide - im_wide;
            v_next = re_wide + im_wide;
          end
          3'b110: begin
            u_next = -im_wide;
            v_next = re_wide;
          end
          3'b111: begin
            u_next = -(re_wide + im_wide);
            v_next = re_wide - im_wide;
          end
          default: begin
            u_next = re_wide;
            v_next = im_wide;
          end
        endcase
      end

      always @(posedge clk) begin
        u_reg   <= u_next;
        v_reg   <= v_next;
        odd_reg <= exponent[0];
      end

      // SCALE BY 1/SQRT(2)
      wire signed [PROD_W-1:0] u_prod = {{COEF_W{u_reg[SUM_W-1]}}, u_reg} * {{SUM_W{1'b0}}, HALF_ROOT2} + ROUND;
      wire signed [PROD_W-1:0] v_prod = {{COEF_W{v_reg[SUM_W-1]}}, v_reg} * {{SUM_W{1'b0}}, HALF_ROOT2} + ROUND;
      /* verilator lint_off UNUSEDSIGNAL */  // only the in-range bits of the scaled value are kept
      wire signed [PROD_W-1:0] u_scaled = u_prod >>> FRAC;
      wire signed [PROD_W-1:0] v_scaled = v_prod >>> FRAC;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        m_data[2*lane*DW+:DW]     <= odd_reg ? u_scaled[DW-1:0] : u_reg[DW-1:0];
        m_data[(2*lane+1)*DW+:DW] <= odd_reg ? v_scaled[DW-1:0] : v_reg[DW-1:0];
      end
    end
  endgenerate

endmodule

// Twiddle multiplication between radix-2^3 groups.
`include "agc_defs.vh"

module agc_fft_twiddle #(
    parameter DW   = 16,
    parameter FINE = 0,   // 0 after the third butterfly, 1 after the sixth
    parameter CONJ = 0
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
  localparam TW_W = 18;
  localparam FRAC = 16;
  localparam PROD_W = DW + TW_W;
  localparam SUM_W = PROD_W + 1;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (FRAC - 1);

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
  reg [1:0] valid_reg;
  reg [1:0] first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 2'b00;
      first_reg <= 2'b00;
      m_valid   <= 1'b0;
      m_first   <= 1'b0;
    end else begin
      valid_reg <= {valid_reg[0], s_valid};
      first_reg <= {first_reg[0], s_valid && s_first};
      m_valid   <= valid_reg[1];
      m_first   <= first_reg[1];
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [2*TW_W-1:0] twiddle;
      reg signed [DW-1:0] re_reg;
      reg signed [DW-1:0] im_reg;
      reg signed [TW_W-1:0] wr_reg;
      reg signed [TW_W-1:0] wi_reg;
      reg signed [PROD_W-1:0] rr_reg;
      reg signed [PROD_W-1:0] ii_reg;
      reg signed [PROD_W-1:0] ri_reg;
      reg signed [PROD_W-1:0] ir_reg;

      agc_fft_twiddle_rom u_rom (
          .addr   ({FINE[0], lane[2:0], pos_in}),
          .twiddle(twiddle)
      );

      // LOOKUP
      always @(posedge clk) begin
        re_reg <= s_data[2*lane*DW+:DW];
        im_reg <= s_data[(2*lane+1)*DW+:DW];
        wr_reg <= twiddle[TW_W-1:0];
        wi_reg <= (CONJ != 0) ? -$signed(twiddle[2*TW_W-1:TW_W]) : twiddle[2*TW_W-1:TW_W];
      end

      // PRODUCTS
      always @(posedge clk) begin
        rr_reg <= {{TW_W{re_reg[DW-1]}}, re_reg} * {{DW{wr_reg[TW_W-1]}}, wr_reg};
        ii_reg <= {{TW_W{im_reg[DW-1]}}, im_reg} * {{DW{wi_reg[TW_W-1]}}, wi_reg};
        ri_reg <= {{TW_W{re_reg[DW-1]}}, re_reg} * {{DW{wi_reg[TW_W-1]}}, wi_reg};
        ir_reg <= {{TW_W{im_reg[DW-1]}}, im_reg} * {{DW{wr_reg[TW_W-1]}}, wr_reg};
      end

      // SUMS
      wire signed [SUM_W-1:0] re_sum = {rr_reg[PROD_W-1], rr_reg} - {ii_reg[PROD_W-1], ii_reg} + ROUND;
      wire signed [SUM_W-1:0] im_sum = {ri_reg[PROD_W-1], ri_reg} + {ir_reg[PROD_W-1], ir_reg} + ROUND;
      /* verilator lint_off UNUSEDSIGNAL */  // only the in-range bits of the rotated value are kept
      wire signed [SUM_W-1:0] re_scaled = re_sum >>> FRAC;
      wire signed [SUM_W-1:0] im_scaled = im_sum >>> FRAC;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        m_data[2*lane*DW+:DW]     <= re_scaled[DW-1:0];
        m_data[(2*lane+1)*DW+:DW] <= im_scaled[DW-1:0];
      end
    end
  endgenerate

endmodule

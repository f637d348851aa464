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
  localparam LOW_W = TW_W / 2;  // unsigned low part of the twiddle
  localparam HIGH_W = TW_W - LOW_W;
  localparam PART_W = DW + LOW_W + 1;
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
      reg signed [PART_W-1:0] rr_low_reg;
      reg signed [PART_W-1:0] ii_low_reg;
      reg signed [PART_W-1:0] ri_low_reg;
      reg signed [PART_W-1:0] ir_low_reg;
      reg signed [PART_W-1:0] rr_high_reg;
      reg signed [PART_W-1:0] ii_high_reg;
      reg signed [PART_W-1:0] ri_high_reg;
      reg signed [PART_W-1:0] ir_high_reg;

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

      // PARTIAL PRODUCTS
      // The twiddle is split at bit LOW_W, so each stage holds about one 16x9 multiply and
      // the two halves meet again in the sums.
      wire signed [LOW_W:0] wr_low = {1'b0, wr_reg[LOW_W-1:0]};
      wire signed [LOW_W:0] wi_low = {1'b0, wi_reg[LOW_W-1:0]};
      wire signed [HIGH_W-1:0] wr_high = wr_reg[TW_W-1:LOW_W];
      wire signed [HIGH_W-1:0] wi_high = wi_reg[TW_W-1:LOW_W];

      always @(posedge clk) begin
        rr_low_reg  <= re_reg * wr_low;
        ii_low_reg  <= im_reg * wi_low;
        ri_low_reg  <= re_reg * wi_low;
        ir_low_reg  <= im_reg * wr_low;
        rr_high_reg <= re_reg * wr_high;
        ii_high_reg <= im_reg * wi_high;
        ri_high_reg <= re_reg * wi_high;
        ir_high_reg <= im_reg * wr_high;
      end

      // SUMS
      wire signed [SUM_W-1:0] re_high = ({{(SUM_W - PART_W) {rr_high_reg[PART_W-1]}}, rr_high_reg} -
          {{(SUM_W - PART_W) {ii_high_reg[PART_W-1]}}, ii_high_reg}) <<< LOW_W;
      wire signed [SUM_W-1:0] im_high = ({{(SUM_W - PART_W) {ri_high_reg[PART_W-1]}}, ri_high_reg} +
          {{(SUM_W - PART_W) {ir_high_reg[PART_W-1]}}, ir_high_reg}) <<< LOW_W;
      wire signed [SUM_W-1:0] re_sum = {{(SUM_W - PART_W) {rr_low_reg[PART_W-1]}}, rr_low_reg} -
          {{(SUM_W - PART_W) {ii_low_reg[PART_W-1]}}, ii_low_reg} + re_high + ROUND;
      wire signed [SUM_W-1:0] im_sum = {{(SUM_W - PART_W) {ri_low_reg[PART_W-1]}}, ri_low_reg} +
          {{(SUM_W - PART_W) {ir_low_reg[PART_W-1]}}, ir_low_reg} + im_high + ROUND;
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

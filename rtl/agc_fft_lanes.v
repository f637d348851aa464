// Radix-2 butterflies between lanes of one beat.
`include "agc_defs.vh"

module agc_fft_lanes #(
    parameter SPAN_LOG2 = 2,   // butterfly span in lanes
    parameter IN_DW     = 16,
    parameter OUT_DW    = 17,
    parameter HALVE     = 0,
    parameter ROT_BIT   = -1,  // rotate by -j where position bits ROT_BIT+1 and ROT_BIT are set
    parameter CONJ      = 0
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_valid,
    input  wire                  s_first,
    input  wire [ 8*2*IN_DW-1:0] s_data,
    output reg                   m_valid,
    output reg                   m_first,
    output reg  [8*2*OUT_DW-1:0] m_data
);

  localparam LANES = `AGC_LANES;
  localparam SPAN = 1 << SPAN_LOG2;
  localparam SUM_W = OUT_DW + 1;

  // FLAGS
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
      m_first <= 1'b0;
    end else begin
      m_valid <= s_valid;
      m_first <= s_valid && s_first;
    end
  end

  // BUTTERFLIES
  wire [8*2*OUT_DW-1:0] out_next;

  genvar lane;
  genvar part;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam PARTNER = lane ^ SPAN;
      localparam UPPER = (lane & SPAN) != 0;
      localparam ROTATE = (ROT_BIT >= 0) && (((lane >> (ROT_BIT >= 0 ? ROT_BIT : 0)) & 3) == 3);
      wire signed [OUT_DW-1:0] result[0:1];

      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire signed [IN_DW-1:0] low = s_data[(2*(UPPER?PARTNER : lane)+part)*IN_DW+:IN_DW];
        wire signed [IN_DW-1:0] high = s_data[(2*(UPPER?lane : PARTNER)+part)*IN_DW+:IN_DW];
        wire signed [SUM_W-1:0] low_wide = {{(SUM_W - IN_DW) {low[IN_DW-1]}}, low};
        wire signed [SUM_W-1:0] high_wide = {{(SUM_W - IN_DW) {high[IN_DW-1]}}, high};
        wire signed [SUM_W-1:0] value = UPPER ? (low_wide - high_wide) : (low_wide + high_wide);
        /* verilator lint_off UNUSEDSIGNAL */  // the top bit is a copy of the sign once in range
        wire signed [SUM_W-1:0] scaled = (HALVE != 0) ? ((value + 1'b1) >>> 1) : value;
        /* verilator lint_on UNUSEDSIGNAL */

        assign result[part] = scaled[OUT_DW-1:0];
      end

      if (ROTATE) begin : g_rotate
        wire signed [OUT_DW-1:0] rot_re = (CONJ != 0) ? -result[1] : result[1];
        wire signed [OUT_DW-1:0] rot_im = (CONJ != 0) ? result[0] : -result[0];
        assign out_next[2*lane*OUT_DW+:2*OUT_DW] = {rot_im, rot_re};
      end else begin : g_pass
        assign out_next[2*lane*OUT_DW+:2*OUT_DW] = {result[1], result[0]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    m_data <= out_next;
  end

endmodule

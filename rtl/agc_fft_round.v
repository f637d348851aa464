// Rounding and saturation of the FFT engine outputs.
`include "agc_defs.vh"

module agc_fft_round #(
    parameter IN_DW = 24,
    parameter OUT_W = 18,
    parameter SHIFT = 3
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    input  wire                 s_first,
    input  wire [8*2*IN_DW-1:0] s_data,
    output reg                  m_valid,
    output reg                  m_first,
    output reg  [8*2*OUT_W-1:0] m_data
);

  localparam VALUES = 2 * `AGC_LANES;
  localparam SUM_W = IN_DW + 1;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (SHIFT - 1);
  localparam signed [SUM_W-1:0] MAX_OUT = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [SUM_W-1:0] MIN_OUT = -(1 <<< (OUT_W - 1));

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

  // ROUND AND SATURATE
  genvar index;
  generate
    for (index = 0; index < VALUES; index = index + 1) begin : g_value
      wire signed [IN_DW-1:0] value = s_data[index*IN_DW+:IN_DW];
      wire signed [SUM_W-1:0] value_wide = {value[IN_DW-1], value};
      wire signed [SUM_W-1:0] shifted = (value_wide + ROUND) >>> SHIFT;

      always @(posedge clk) begin
        if (shifted > MAX_OUT) begin
          m_data[index*OUT_W+:OUT_W] <= MAX_OUT[OUT_W-1:0];
        end else if (shifted < MIN_OUT) begin
          m_data[index*OUT_W+:OUT_W] <= MIN_OUT[OUT_W-1:0];
        end else begin
          m_data[index*OUT_W+:OUT_W] <= shifted[OUT_W-1:0];
        end
      end
    end
  endgenerate

endmodule

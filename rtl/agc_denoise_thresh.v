// Universal threshold from a median bin and a table gain.
`include "agc_defs.vh"

module agc_denoise_thresh (
    input  wire [ 5:0] bin,
    input  wire [15:0] gain,
    output reg  [31:0] lambda
);

  localparam GAIN_FRAC = 12;
  localparam MID_FRAC = 2;
  localparam PROD_W = 19;
  localparam WIDE_W = PROD_W + 31;

  reg [       4:0] lead;
  reg [PROD_W-1:0] product;
  // The bits below the binary point are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WIDE_W-1:0] wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bin k > 0 covers [2^e (1 + m/2), 2^e (1.5 + m/2)) with k = 2e + m + 1, and its
  // midpoint (5 + 2m) 2^(e-2) stands for every value in it.
  always @* begin
    lead = bin[5:1] - {4'd0, !bin[0]};
    product = {gain, 2'b00} + {3'd0, gain} + (bin[0] ? {PROD_W{1'b0}} : {2'd0, gain, 1'b0});
    if (bin == 6'd0) begin
      product = {PROD_W{1'b0}};
    end
    wide = {{(WIDE_W - PROD_W) {1'b0}}, product} << lead;

    if (|wide[WIDE_W-1:32+GAIN_FRAC+MID_FRAC]) begin
      lambda = 32'hFFFF_FFFF;
    end else begin
      lambda = wide[32+GAIN_FRAC+MID_FRAC-1:GAIN_FRAC+MID_FRAC];
    end
  end

endmodule

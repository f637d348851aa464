// Behavioural model of a single-port SRAM macro.
module agc_macro_sram #(
    parameter WORDS  = 64,
    parameter BITS   = 28,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [  BITS-1:0] wd_in,
    output reg  [  BITS-1:0] rd_out
);

  reg [BITS-1:0] mem[0:WORDS-1];

  // A write cycle leaves the read output as it was.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// Behavioural model of a one-read one-write register-file macro.
module agc_macro_regfile #(
    parameter WORDS  = 32,
    parameter BITS   = 46,
    parameter ADDR_W = 5
) (
    input  wire              rclk,
    input  wire              wclk,
    input  wire              ren_in,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] raddr_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [  BITS-1:0] wdata_in,
    input  wire [  BITS-1:0] wmask_in,
    output reg  [  BITS-1:0] rdata_out
);

  reg [BITS-1:0] mem[0:WORDS-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read of the row written in the same cycle returns X, and a read port that is
  // not enabled holds its output.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= {BITS{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule

// Simulation model of the register-file macro fakeregfile_32x46.
module fakeregfile_32x46 (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire wen_in,
    input wire [4:0] raddr_in,
    input wire [4:0] waddr_in,
    input wire [45:0] wdata_in,
    input wire [45:0] wmask_in,
    output wire [45:0] rdata_out
);

  agc_macro_regfile #(
      .WORDS (32),
      .BITS  (46),
      .ADDR_W(5)
  ) u_core (
      .rclk(rclk),
      .wclk(wclk),
      .ren_in(ren_in),
      .wen_in(wen_in),
      .raddr_in(raddr_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

// Simulation model of the SRAM macro fakeram7_256x32.
module fakeram7_256x32 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  agc_macro_sram #(
      .WORDS (256),
      .BITS  (32),
      .ADDR_W(8)
  ) u_core (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

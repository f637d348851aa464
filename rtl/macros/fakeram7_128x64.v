// Simulation model of the SRAM macro fakeram7_128x64.
module fakeram7_128x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [6:0] addr_in,
    input wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  agc_macro_sram #(
      .WORDS (128),
      .BITS  (64),
      .ADDR_W(7)
  ) u_core (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

// Simulation model of the SRAM macro fakeram7_64x28.
module fakeram7_64x28 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [27:0] wd_in,
    output wire [27:0] rd_out
);

  agc_macro_sram #(
      .WORDS (64),
      .BITS  (28),
      .ADDR_W(6)
  ) u_core (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

// One-read one-write RAM wrapper with a one-cycle registered read.
module agc_ram_1r1w #(
    parameter DATA_W = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [DATA_W-1:0] rd_data
);

  localparam DEPTH = 1 << ADDR_W;

  // SIMULATION MODEL
  // Layout maps this array to a register-file macro, so the behaviour below is the
  // macro's contract: a read of the address written in the same cycle is undefined.
  reg [DATA_W-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      if (wr_en && (wr_addr == rd_addr)) begin
        rd_data <= {DATA_W{1'bx}};
      end else begin
        rd_data <= mem[rd_addr];
      end
    end
  end

endmodule

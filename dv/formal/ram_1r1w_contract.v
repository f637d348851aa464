// Contract of the one-read one-write RAM wrapper, for the proofs.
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

  // The proofs read the words of this array, which the wrapper's macro banks hide, so
  // the jobs take the wrapper's contract in its place: a registered read, and X for a
  // read of the address written in the same cycle.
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

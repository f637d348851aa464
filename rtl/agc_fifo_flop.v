// Flop-based first-word fall-through FIFO.
module agc_fifo_flop #(
    parameter DATA_W     = 32,
    parameter DEPTH_LOG2 = 4
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                s_valid,
    output wire                s_ready,
    input  wire [  DATA_W-1:0] s_data,
    output wire                m_valid,
    input  wire                m_ready,
    output wire [  DATA_W-1:0] m_data,
    output wire [DEPTH_LOG2:0] count
);

  localparam DEPTH = 1 << DEPTH_LOG2;

  reg  [    DATA_W-1:0] mem                       [0:DEPTH-1];
  reg  [DEPTH_LOG2-1:0] wr_ptr_reg;
  reg  [DEPTH_LOG2-1:0] rd_ptr_reg;
  reg  [  DEPTH_LOG2:0] count_reg;

  wire                  push = s_valid && s_ready;
  wire                  pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[DEPTH_LOG2:0]);
  assign m_valid = (count_reg != {(DEPTH_LOG2 + 1) {1'b0}});
  assign m_data  = mem[rd_ptr_reg];
  assign count   = count_reg;

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= s_data;
    end
  end

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {DEPTH_LOG2{1'b0}};
      rd_ptr_reg <= {DEPTH_LOG2{1'b0}};
      count_reg  <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

endmodule

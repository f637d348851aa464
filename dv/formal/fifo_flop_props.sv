// Order, loss and occupancy proof of the flop FIFO at 4 words of 4 bits.
module fifo_flop_props (
    input logic       clk,
    input logic       rst_n,
    input logic       s_valid,
    input logic [3:0] s_data,
    input logic       m_ready,
    input logic       pick      // free choice of the tracked word
);

  localparam int DATA_W = 4;
  localparam int DEPTH_LOG2 = 2;
  localparam int DEPTH = 1 << DEPTH_LOG2;

  logic                s_ready;
  logic                m_valid;
  logic [  DATA_W-1:0] m_data;
  logic [DEPTH_LOG2:0] count;

  agc_fifo_flop #(
      .DATA_W    (DATA_W),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // SHADOW LEVEL
  logic [7:0] level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= 8'd0;
    end else begin
      level <= level + 8'(push) - 8'(pop);
    end
  end

  // TRACKED WORD
  logic              tracking;
  logic [DATA_W-1:0] tracked_data;
  logic [       7:0] ahead;  // words still in front of it

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead    <= 8'd0;
    end else if (!tracking) begin
      if (pick && push) begin
        tracking     <= 1'b1;
        tracked_data <= s_data;
        ahead        <= 8'(count) - 8'(pop);
      end
    end else if (pop) begin
      if (ahead == 8'd0) begin
        tracking <= 1'b0;
      end else begin
        ahead <= ahead - 8'd1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen) begin
      assert (8'(count) == level);
      assert (count <= DEPTH);
      assert (s_ready == (count < DEPTH));
      assert (m_valid == (count != 0));
      assert (!tracking || ahead < 8'(count));
      assert (!(tracking && ahead == 8'd0) || m_data == tracked_data);
    end
  end

  // INDUCTION HELPERS
  // Pointer distance and the tracked slot are stated on the internal state so that
  // k-induction closes at a small depth instead of walking through idle states.
  always_comb begin
    if (reset_seen) begin
      assert (DEPTH_LOG2'(dut.wr_ptr_reg - dut.rd_ptr_reg) == count[DEPTH_LOG2-1:0]);
      assert (!tracking || dut.mem[DEPTH_LOG2'(dut.rd_ptr_reg + ahead[DEPTH_LOG2-1:0])] == tracked_data);
    end
  end

endmodule

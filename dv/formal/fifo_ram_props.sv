// Order, loss and occupancy proof of the FIFO behind the RAM wrapper, with words of 4 bits.
module fifo_ram_props #(
    parameter int DEPTH_LOG2 = 5
) (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       s_valid,
    input logic [3:0] s_data,
    input logic       m_ready,
    input logic       pick      // free choice of the tracked word
);

  localparam int DATA_W = 4;
  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int CNT_W = DEPTH_LOG2 + 2;

  logic                s_ready;
  logic                m_valid;
  logic [  DATA_W-1:0] m_data;
  logic [DEPTH_LOG2:0] count;

  agc_fifo_ram #(
      .DATA_W    (DATA_W),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  wire push = s_valid && s_ready && !flush;
  wire pop = m_valid && m_ready && !flush;

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // SHADOW LEVEL
  logic [CNT_W-1:0] level;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      level <= '0;
    end else begin
      level <= level + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // TRACKED WORD
  // A flush empties the FIFO, so it also ends the tracking.
  logic              tracking;
  logic [DATA_W-1:0] tracked_data;
  logic [ CNT_W-1:0] ahead;  // words still in front of it

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (!tracking) begin
      if (pick && push) begin
        tracking     <= 1'b1;
        tracked_data <= s_data;
        ahead        <= CNT_W'(count) - CNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead == '0) begin
        tracking <= 1'b0;
      end else begin
        ahead <= ahead - CNT_W'(1);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen && rst_n) begin
      assert (CNT_W'(count) == level);
      assert (count <= DEPTH);
      assert (s_ready == (count < DEPTH));
      assert (!tracking || ahead < CNT_W'(count));
      assert (!(tracking && ahead == '0 && m_valid) || m_data == tracked_data);
    end
  end

  // INDUCTION HELPERS
  // The words lie in the output register, the skid register, the read in flight and the
  // RAM, in this order.
  wire [1:0] staged = 2'(dut.out_valid_reg) + 2'(dut.skid_valid_reg) + 2'(dut.rd_pending_reg);
  wire [DEPTH_LOG2:0] stored = dut.wr_ptr_reg - dut.rd_ptr_reg;
  wire [CNT_W-1:0] in_ram = ahead - CNT_W'(staged);
  wire [DEPTH_LOG2-1:0] tracked_addr = DEPTH_LOG2'(dut.rd_ptr_reg) + DEPTH_LOG2'(in_ram);

  always_comb begin
    if (reset_seen && rst_n) begin
      assert (dut.count_reg == (DEPTH_LOG2 + 1)'(stored) + (DEPTH_LOG2 + 1)'(staged));
      assert (stored <= DEPTH);
      assert (staged <= 2'd2);
      assert (!dut.skid_valid_reg || dut.out_valid_reg);
      if (tracking) begin
        if (ahead == '0 && dut.out_valid_reg) begin
          assert (dut.out_data_reg == tracked_data);
        end else if (ahead == CNT_W'(dut.out_valid_reg) && dut.skid_valid_reg) begin
          assert (dut.skid_data_reg == tracked_data);
        end else if (ahead == CNT_W'(dut.out_valid_reg) + CNT_W'(dut.skid_valid_reg) && dut.rd_pending_reg) begin
          assert (dut.u_ram.rd_data == tracked_data);
        end else begin
          assert (ahead >= CNT_W'(staged));
          assert (dut.u_ram.mem[tracked_addr] == tracked_data);
        end
      end
    end
  end

endmodule

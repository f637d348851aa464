// Handshake and occupancy rules of the common FIFO.
module agc_fifo_chk #(
    parameter DATA_W     = 32,
    parameter DEPTH_LOG2 = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_valid,
    input logic                  s_ready,
    input logic                  m_valid,
    input logic                  m_ready,
    input logic [    DATA_W-1:0] m_data,
    input logic [DEPTH_LOG2:0]   count
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int DEPTH = 1 << DEPTH_LOG2;

  // OCCUPANCY
  a_count_bound : assert property (@(posedge clk) disable iff (!rst_n || in_reset) count <= DEPTH);
  a_ready_full : assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_ready == (count < DEPTH));
  a_no_valid_empty : assert property (@(posedge clk) disable iff (!rst_n || in_reset) (count == 0) |-> !m_valid);

  // OUTPUT HELD UNTIL TAKEN
  a_hold : assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (m_valid && !m_ready) |=> (m_valid && $stable(m_data)));

  // COUNT TRACKS HANDSHAKES
  a_count_step : assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(rst_n) |-> count == $past(count) + ($past(s_valid && s_ready) ? 1 : 0) - ($past(m_valid && m_ready) ? 1 : 0));

endmodule

bind agc_fifo agc_fifo_chk #(
    .DATA_W    (DATA_W),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_agc_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

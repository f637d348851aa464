// Block rate and factor stream rules of the band-edge factor unit.
`include "agc_defs.vh"

module agc_fw_track_factor_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       busy_reg,
    input logic       load_reg,
    input logic       m_valid,
    input logic       m_first,
    input logic       m_last,
    input logic [5:0] m_word
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int BLOCK_CYCLES = 64;

  logic [7:0] since_start_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start_reg <= 8'hFF;
    end else if (start) begin
      since_start_reg <= 8'd1;
    end else if (since_start_reg != 8'hFF) begin
      since_start_reg <= since_start_reg + 8'd1;
    end
  end

  // BLOCK STARTS
  // A start reloads the phase table that the block before still reads, so starts must be
  // a block apart.
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      start |-> since_start_reg >= 8'(BLOCK_CYCLES));
  a_load_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) start |=> load_reg);

  // FACTOR STREAM
  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) m_first |-> (m_valid && m_word == 6'd0));
  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) m_last |-> (m_valid && m_word == 6'd63));
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (m_valid && !m_last) |=> (m_valid && m_word == $past(
      m_word
  ) + 6'd1));
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(
      {m_valid, m_first, m_last, busy_reg}
  ));

  c_back_to_back :
  cover property (@(posedge clk) m_last ##1 m_first);

endmodule

bind agc_fw_track_factor agc_fw_track_factor_chk u_agc_fw_track_factor_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (start),
    .busy_reg(busy_reg),
    .load_reg(load_reg),
    .m_valid (m_valid),
    .m_first (m_first),
    .m_last  (m_last),
    .m_word  (m_word)
);

// Block rate and weight stream rules of the per-block band-edge weights.
`include "agc_defs.vh"

module agc_fw_track_edge_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       blk_start,
    input logic       frame_start,
    input logic       m_valid,
    input logic [5:0] m_addr
);

  localparam int BLOCK_CYCLES = 64;

  logic [7:0] since_start_reg;
  logic       frame_pending_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start_reg <= 8'hFF;
    end else if (blk_start) begin
      since_start_reg <= 8'd1;
    end else if (since_start_reg != 8'hFF) begin
      since_start_reg <= since_start_reg + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_pending_reg <= 1'b0;
    end else if (frame_start) begin
      frame_pending_reg <= 1'b1;
    end else if (blk_start) begin
      frame_pending_reg <= 1'b0;
    end
  end

  // BLOCK ISSUES
  // A pass holds its block's delay and phase for 64 cycles, and the noise of the pass
  // before stays in the cells until the first words of the next frame's pass arrive.
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_start |-> since_start_reg >= 8'(BLOCK_CYCLES));
  a_frame_after_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start |-> since_start_reg >= 8'(BLOCK_CYCLES));

  // WEIGHT STREAM
  a_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && m_addr != 6'd63) |=> (m_valid && m_addr == $past(
      m_addr
  ) + 6'd1));
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_valid, blk_start}));

  c_back_to_back :
  cover property (@(posedge clk) blk_start ##64 blk_start);
  c_block0_after_frame :
  cover property (@(posedge clk) frame_pending_reg && blk_start);

endmodule

bind agc_fw_track_edge agc_fw_track_edge_chk u_agc_fw_track_edge_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .blk_start  (blk_start),
    .frame_start(frame_start),
    .m_valid    (m_valid),
    .m_addr     (m_addr)
);

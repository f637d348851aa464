// Block rate and weight stream rules of the per-block band-edge weights.
`include "agc_defs.vh"

module agc_fw_track_edge_chk #(
    parameter int SLOTS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  blk_start,
    input logic                  frame_start,
    input logic                  m_valid,
    input logic [           5:0] m_addr,
    input logic                  scale_valid,
    input logic [SLOTS*17-1:0]   scale,
    input logic                  scaled_valid,
    input logic [           7:0] raise,
    input logic [          23:0] nvar,
    input logic [          47:0] raised_nvar
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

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
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      blk_start |-> since_start_reg >= 8'(BLOCK_CYCLES));
  a_frame_after_block :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      frame_start |-> since_start_reg >= 8'(BLOCK_CYCLES));

  // WEIGHT STREAM
  a_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (m_valid && m_addr != 6'd63) |=> (m_valid && m_addr == $past(
      m_addr
  ) + 6'd1));
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown({m_valid, blk_start}));

  // DRIFT-NOISE SCALE
  // D never exceeds one, a lane whose every D is one keeps its rows, and the noise raised
  // by 4^m keeps every bit.
  function automatic logic lane_plain(input logic [SLOTS*17-1:0] value, input int lane);
    lane_plain = 1'b1;
    for (int slot = lane; slot < SLOTS; slot += 2) begin
      if (value[slot*17+:17] != 17'h10000) lane_plain = 1'b0;
    end
  endfunction

  function automatic logic scale_in_range(input logic [SLOTS*17-1:0] value);
    scale_in_range = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (value[slot*17+:17] > 17'h10000) scale_in_range = 1'b0;
    end
  endfunction

  a_scale_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) scale_valid |-> scale_in_range(scale));
  a_plain_lane_not_raised :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      scale_valid |=> (!lane_plain($past(scale), 0) || raise[3:0] == 4'd0) &&
      (!lane_plain($past(scale), 1) || raise[7:4] == 4'd0));
  a_noise_raise_fits :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      scaled_valid |-> (raised_nvar[23:0] >> {raise[3:0], 1'b0}) == nvar &&
      (raised_nvar[47:24] >> {raise[7:4], 1'b0}) == nvar);

  c_raised_lane :
  cover property (@(posedge clk) scaled_valid && raise != 8'd0);
  c_back_to_back :
  cover property (@(posedge clk) blk_start ##64 blk_start);
  c_block0_after_frame :
  cover property (@(posedge clk) frame_pending_reg && blk_start);

endmodule

bind agc_fw_track_edge agc_fw_track_edge_chk #(
    .SLOTS(2 * NUM_CHAINS)
) u_agc_fw_track_edge_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .blk_start   (blk_start),
    .frame_start (frame_start),
    .m_valid     (m_valid),
    .m_addr      (m_addr),
    .scale_valid (scale_valid_reg),
    .scale       (factor_scale),
    .scaled_valid(scaled_valid_reg),
    .raise       (raise_reg),
    .nvar        (scale_nvar_reg),
    .raised_nvar (raised_nvar)
);

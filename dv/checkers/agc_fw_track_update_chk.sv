// Store, pairing and order rules of the tracker's decision update.
`include "agc_defs.vh"

module agc_fw_track_update_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       frame_start,
    input logic       parity_reg,
    input logic       blk_start,
    input logic       y_valid,
    input logic [5:0] y_beat,
    input logic       trk_valid,
    input logic       trk_first,
    input logic       trk_last,
    input logic [5:0] x_word,
    input logic       m_valid,
    input logic       early_reg,
    input logic       update_valid,
    input logic [3:0] update_num,
    input logic       update_parity
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int SLOTS = 8;
  localparam int LATENCY = 8;

  // Blocks by number since reset: issued, forward bins complete, decision blocks begun and
  // updates passed, and the blocks of each parity still held.
  int issued;
  int binned;
  int begun;
  int updated;
  int held[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued  <= 0;
      binned  <= 0;
      begun   <= 0;
      updated <= 0;
      held[0] <= 0;
      held[1] <= 0;
    end else begin
      if (blk_start) issued <= issued + 1;
      if (y_valid && y_beat == 6'd63) binned <= binned + 1;
      if (trk_valid && trk_first) begun <= begun + 1;
      if (update_valid) updated <= updated + 1;
      for (int p = 0; p < 2; p++) begin
        held[p] <= held[p] + ((blk_start && parity_reg == p) ? 1 : 0) -
            ((update_valid && update_parity == p) ? 1 : 0);
      end
    end
  end

  // FORWARD BIN STORE
  // A block's slot is reused by the issue eight blocks later, so its update must have
  // passed by then.
  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) blk_start |-> issued - updated < SLOTS);

  // PAIRING
  // Every decision block takes the oldest stored block whose decisions have not come, and
  // each of its words comes after that block's forward bin of the same word.
  a_words_stored :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (trk_valid && trk_first) |-> begun < issued);
  a_words_after_bins :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      trk_valid |-> (begun - (trk_first ? 0 : 1) < binned) ||
      (begun - (trk_first ? 0 : 1) == binned && y_beat > x_word));
  a_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      trk_valid |-> (trk_first == (x_word == 6'd0)) && (trk_last == (x_word == 6'd63)));

  // UPDATE ORDER
  // Updates pass in block order, and an updating block's first word must find the update
  // of the block two before it done.
  a_update_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) update_valid |-> update_num == 4'(updated));
  a_phase_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (trk_valid && trk_first) |-> updated >= begun - 1);
  a_history_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (m_valid && !early_reg) |-> updated > issued - 1 - LATENCY);

  // FRAME PARITY
  // A frame reuses the H copy, table and start phase of the frame two before, so none of
  // that frame's blocks may still be held.
  a_parity_free :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) frame_start |-> held[!parity_reg] == 0);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(
      {frame_start, blk_start, y_valid, trk_valid, update_valid}
  ));

  c_back_to_back_words :
  cover property (@(posedge clk) trk_valid && x_word == 6'd63 ##1 trk_valid && trk_first);
  c_frames_overlap :
  cover property (@(posedge clk) frame_start && held[parity_reg] != 0);

endmodule

bind agc_fw_track_update agc_fw_track_update_chk u_agc_fw_track_update_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_start  (frame_start),
    .parity_reg   (parity_reg),
    .blk_start    (blk_start),
    .y_valid      (y_valid),
    .y_beat       (y_beat),
    .trk_valid    (trk_valid),
    .trk_first    (trk_first),
    .trk_last     (trk_last),
    .x_word       (x_word),
    .m_valid      (m_valid),
    .early_reg    (early_reg),
    .update_valid (update_valid),
    .update_num   (update_num),
    .update_parity(slot_parity[update_slot])
);

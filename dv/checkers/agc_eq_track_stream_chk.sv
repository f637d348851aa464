// Block, order and latency rules of the tracker bin stream out of the equalizer.
`include "agc_defs.vh"

module agc_eq_track_stream_chk (
    input logic clk,
    input logic rst_n,
    input logic eqb_valid,
    input logic eqb_first,
    input logic trk_valid,
    input logic trk_first,
    input logic trk_last,
    input logic trk_keep
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int LATENCY = 330;  // word 63 after the block's first eqb beat
  localparam int QUEUE = 8;

  // WORDS OF THE CURRENT BLOCK
  logic [6:0] word_reg;  // 64 when no block is open
  logic [7:0] blocks_in_reg;
  logic [7:0] blocks_out_reg;
  logic [7:0] outstanding;
  longint cycle_reg;
  longint start_reg[QUEUE];

  assign outstanding = blocks_in_reg - blocks_out_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_reg       <= 7'd64;
      blocks_in_reg  <= 8'd0;
      blocks_out_reg <= 8'd0;
      cycle_reg      <= 0;
    end else begin
      cycle_reg <= cycle_reg + 1;
      if (eqb_valid && eqb_first) begin
        start_reg[blocks_in_reg%QUEUE] <= cycle_reg;
        blocks_in_reg <= blocks_in_reg + 8'd1;
      end
      if (trk_valid) begin
        word_reg <= trk_last ? 7'd64 : (trk_first ? 7'd1 : word_reg + 7'd1);
        if (trk_last) blocks_out_reg <= blocks_out_reg + 8'd1;
      end
    end
  end

  // BLOCK SHAPE
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(
      trk_valid
  ) && (!trk_valid || !$isunknown(
      {trk_first, trk_last, trk_keep}
  )));
  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      trk_valid |-> (trk_first == (word_reg == 7'd64)));
  a_last_at_63 :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      trk_valid |-> (trk_last == (trk_first ? 1'b0 : (word_reg == 7'd63))));

  // ONE BLOCK OUT PER BLOCK IN
  a_out_after_in :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (trk_valid && trk_first) |-> (outstanding != 8'd0));
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) outstanding <= 8'(QUEUE - 1));
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (trk_valid && trk_last) |-> (cycle_reg - start_reg[blocks_out_reg%QUEUE] <= LATENCY));
  a_not_late :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (outstanding != 8'd0) |-> (cycle_reg - start_reg[blocks_out_reg%QUEUE] <= LATENCY));

  c_block_out :
  cover property (@(posedge clk) trk_valid && trk_last);
  c_block_dropped :
  cover property (@(posedge clk) trk_valid && trk_first && !trk_keep);
  c_two_in_flight :
  cover property (@(posedge clk) outstanding == 8'd2);

endmodule

// Queues of the GI rotation and the keep flag inside the tracker bins.
module agc_eq_track_queue_chk (
    input logic clk,
    input logic rst_n,
    input logic rot_push,
    input logic rot_push_ready,
    input logic keep_push,
    input logic keep_push_ready,
    input logic pop,
    input logic rot_valid,
    input logic keep_valid
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  a_rot_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) rot_push |-> rot_push_ready);
  a_keep_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) keep_push |-> keep_push_ready);
  a_rot_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) pop |-> rot_valid);
  a_keep_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) pop |-> keep_valid);

endmodule

bind agc_eq_demap agc_eq_track_stream_chk u_agc_eq_track_stream_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .eqb_valid(eqb_valid),
    .eqb_first(eqb_first),
    .trk_valid(trk_valid),
    .trk_first(trk_first),
    .trk_last (trk_last),
    .trk_keep (trk_keep)
);

bind agc_eq_track agc_eq_track_queue_chk u_agc_eq_track_queue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rot_push       (trig_valid_all[0]),
    .rot_push_ready (rot_push_ready),
    .keep_push      (blk_done),
    .keep_push_ready(keep_push_ready),
    .pop            (fft_first),
    .rot_valid      (rot_valid),
    .keep_valid     (keep_valid)
);

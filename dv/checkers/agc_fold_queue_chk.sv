// Bounds and contents of the fold-ratio snapshot queue, and the frame order it relies on.
`include "agc_defs.vh"

module agc_fold_queue_chk #(
    parameter int FOLD_W     = 832,
    parameter int DEPTH_LOG2 = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [    FOLD_W-1:0] table_active,
    input logic                  frame_reserve,
    input logic                  edge_take,
    input logic                  edge_release,
    input logic [    FOLD_W-1:0] frame_table,
    input logic [    FOLD_W-1:0] edge_table,
    input logic [  DEPTH_LOG2:0] count,
    input logic [DEPTH_LOG2-1:0] wr_ptr,
    input logic [DEPTH_LOG2-1:0] rd_addr
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int DEPTH = 1 << DEPTH_LOG2;

  // BOUNDS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      frame_reserve && !edge_release |-> count < DEPTH);
  a_release_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) edge_release |-> count != 0);
  a_take_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      edge_take |-> count > (DEPTH_LOG2 + 1)'(edge_release));
  a_take_written :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      edge_take && frame_reserve |-> rd_addr != wr_ptr);

  // SHADOW QUEUE
  // Each frame's table is the active table of the cycle before its frame_reserve, which is
  // the cycle in which the sequencer copied the configuration set. Both ports change only
  // on the edge that loads them, so they are compared in every cycle after their first load.
  logic [FOLD_W-1:0] shadow       [$];
  logic [FOLD_W-1:0] last_table;
  logic [FOLD_W-1:0] frame_expect;
  logic [FOLD_W-1:0] edge_expect;
  logic              frame_valid;
  logic              edge_valid;

  always_ff @(posedge clk) begin
    last_table <= table_active;
    if (!rst_n) begin
      shadow.delete();
      frame_valid <= 1'b0;
      edge_valid  <= 1'b0;
    end else begin
      if (frame_valid && frame_table !== frame_expect) begin
        $error("frame table differs from the snapshot of the frame's start");
      end
      if (edge_valid && edge_table !== edge_expect) begin
        $error("band-edge table differs from the snapshot of its frame");
      end
      if (edge_release && shadow.size() != 0) begin
        void'(shadow.pop_front());
      end
      if (edge_take && shadow.size() != 0) begin
        edge_expect <= shadow[0];
        edge_valid  <= 1'b1;
      end
      if (frame_reserve) begin
        shadow.push_back(last_table);
        frame_expect <= last_table;
        frame_valid  <= 1'b1;
      end
    end
  end

  // COVERAGE
  c_start_behind :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) frame_reserve && count != 0);
  c_take_behind :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) edge_take && count >= 2);
  c_copy_at_start :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) frame_reserve && table_active != last_table);

endmodule

bind agc_fold_queue agc_fold_queue_chk #(
    .FOLD_W    (`AGC_FOLD_W),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_agc_fold_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .table_active (table_active),
    .frame_reserve(frame_reserve),
    .edge_take    (edge_take),
    .edge_release (edge_release),
    .frame_table  (frame_table),
    .edge_table   (edge_table),
    .count        (count_reg),
    .wr_ptr       (wr_ptr_reg),
    .rd_addr      (edge_release ? rd_next : rd_ptr_reg)
);

`include "agc_defs.vh"

module agc_fw_control_inv_chk #(
    parameter BUF_BLOCKS  = 4,
    parameter FEED_ROUNDS = 1,
    parameter PTR_W       = 9
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc,
    input logic [          12:0] fe_nb,
    input logic                  desc_push,
    input logic [           7:0] desc_nt,
    input logic                  release_entry,
    input logic [           9:0] eq_room_beats,
    input logic [           1:0] head_mod,
    input logic                  blk_admit,
    input logic [           5:0] blk_admit_beats,
    input logic                  buf_wr_en,
    input logic [ PTR_W-1:0]     buf_wr_ptr,
    input logic                  blk_rd_start,
    input logic [ PTR_W-1:0]     blk_rd_beat,
    input logic [           2:0] blk_rd_rot,
    input logic [           1:0] state,
    input logic                  work_waiting,
    input logic                  token_room,
    input logic                  frame_done
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int BUF_BEATS = 64 * BUF_BLOCKS;

  // FRAMES IN DESCRIPTOR ORDER
  logic [PTR_W-1:0] bases[$];
  logic [     12:0] block_counts[$];
  logic [      7:0] shifts[$];
  int               issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bases.delete();
      block_counts.delete();
      shifts.delete();
      issued <= 0;
    end else begin
      if (alloc) begin
        bases.push_back(buf_wr_ptr);
        block_counts.push_back(fe_nb);
      end
      // The window starts the precursor margin ahead of n_t.
      if (desc_push) shifts.push_back(desc_nt - 8'(`AGC_CIR_MARGIN));
      if (blk_admit) issued <= issued + 1;
      if (release_entry) begin
        if (bases.size() > 0) void'(bases.pop_front());
        if (block_counts.size() > 0) void'(block_counts.pop_front());
        if (shifts.size() > 0) void'(shifts.pop_front());
        issued <= 0;
      end
    end
  end

  // READER
  // The block buffer reads beat B + k, and B + k + 1 with a rotation, k cycles after
  // the cycle that follows blk_rd_start.
  logic             reading;
  logic [PTR_W-1:0] read_beat;
  logic [      6:0] read_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading   <= 1'b0;
      read_left <= 7'd0;
    end else if (blk_rd_start) begin
      reading   <= 1'b1;
      read_beat <= blk_rd_beat;
      read_left <= 7'd64;
    end else if (reading) begin
      read_beat <= read_beat + 1'b1;
      read_left <= read_left - 7'd1;
      reading   <= (read_left != 7'd1);
    end
  end

  logic [PTR_W-1:0] expected_beat;
  logic             frame_known;

  always_comb begin
    frame_known = (bases.size() > 0) && (shifts.size() > 0) && (block_counts.size() > 0);
    expected_beat = frame_known ?
        bases[0] + PTR_W'(64 * issued) + PTR_W'(8) + PTR_W'($signed(shifts[0]) >>> 3) : '0;
  end

  // BUFFER NEVER OVERFLOWS
  a_block_written :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      blk_rd_start |-> PTR_W'(buf_wr_ptr - blk_rd_beat) >= PTR_W'(64 + (blk_rd_rot != 3'd0)));
  a_block_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      blk_rd_start |-> PTR_W'(buf_wr_ptr - blk_rd_beat) < PTR_W'(BUF_BEATS));
  a_write_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (buf_wr_en && reading) |-> PTR_W'(buf_wr_ptr - read_beat) < PTR_W'(BUF_BEATS));

  // BLOCKS IN ORDER
  a_block_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      blk_rd_start |-> frame_known && blk_rd_beat == expected_beat &&
          blk_rd_rot == shifts[0][2:0] && issued < int'(block_counts[0]));

  // CREDITS
  // The room for an admitted block is asserted by a_admit_room of agc_fft_weights_chk.
  a_admit_read :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) blk_admit |-> blk_rd_start);
  a_admit_beats :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(rst_n) && blk_admit |-> blk_admit_beats == (($past(head_mod) == `AGC_MOD_QPSK) ? 6'd14 :
                                        ($past(head_mod) == `AGC_MOD_QAM16) ? 6'd28 : 6'd42));

  // PROGRESS
  // IDLE is left in the cycle after a descriptor reaches the head, TERM in the first
  // cycle with room in the token queue, and BLOCKS once the last block's 63 read cycles
  // and the CIR feed of 64 cycles a round are over.
  localparam int BLOCKS_WAIT = 64 * FEED_ROUNDS;
  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_BLOCKS = 2'd1;
  localparam logic [1:0] ST_TERM = 2'd2;

  int done_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || state != ST_BLOCKS || !frame_done) done_wait <= 0;
    else done_wait <= done_wait + 1;
  end

  a_idle_left :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (state == ST_IDLE && work_waiting) |=> state != ST_IDLE);
  a_term_left :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (state == ST_TERM && token_room) |=> state != ST_TERM);
  a_blocks_left :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) state == ST_BLOCKS |-> done_wait <= BLOCKS_WAIT);

endmodule

bind agc_fw_control agc_fw_control_inv_chk #(
    .BUF_BLOCKS (BUF_BLOCKS),
    .FEED_ROUNDS(FEED_ROUNDS),
    .PTR_W      (PTR_W)
) u_agc_fw_control_inv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc          (alloc),
    .fe_nb          (fe_ctx[`AGC_CTX_NB]),
    .desc_push      (desc_push),
    .desc_nt        (push_ctx[`AGC_REC_NT]),
    .release_entry  (release_entry),
    .eq_room_beats  (eq_room_beats),
    .head_mod       (head_mod),
    .blk_admit      (blk_admit),
    .blk_admit_beats(blk_admit_beats),
    .buf_wr_en      (buf_wr_en),
    .buf_wr_ptr     (buf_wr_ptr),
    .blk_rd_start   (blk_rd_start),
    .blk_rd_beat    (blk_rd_beat),
    .blk_rd_rot     (blk_rd_rot),
    .state          (state_reg),
    .work_waiting   (desc_valid && (tab_count_reg != 4'd0) &&
                     (start_free || (head_error != `AGC_ERR_NONE) || head_tap_overflow)),
    .token_room     (token_ready),
    .frame_done     (head_overflow || (block_reg == head_nb) || (head_ended && !block_avail))
);

module agc_fw_control_term_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       alloc,
    input logic       release_entry,
    input logic       token_push,
    input logic       token_ready,
    input logic       issue_block,
    input logic [3:0] tab_count
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // ONE TERMINATOR PER ENTRY
  int entries;
  int unterminated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries      <= 0;
      unterminated <= 0;
    end else begin
      entries      <= entries + int'(alloc) - int'(release_entry);
      unterminated <= unterminated + int'(release_entry) - int'(token_push && !issue_block);
    end
  end

  a_entry_count :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) entries == int'(tab_count));
  a_terminator_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) unterminated == 0);
  a_release_terminates :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      release_entry |-> token_push && token_ready && !issue_block);

endmodule

bind agc_fw_control agc_fw_control_term_chk u_agc_fw_control_term_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc        (alloc),
    .release_entry(release_entry),
    .token_push   (token_push),
    .token_ready  (token_ready),
    .issue_block  (issue_block),
    .tab_count    (tab_count_reg)
);

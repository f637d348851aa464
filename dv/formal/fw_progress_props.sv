// Progress of the back end's frame sequencer: every state is left within its bound.
`include "agc_defs.vh"

module fw_progress_props #(
    parameter int FEED_ROUNDS = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fe_ctx_valid,
    input logic [`AGC_CTX_W-1:0] fe_ctx,
    input logic                  est_valid,
    input logic [`AGC_IDX_W-1:0] est_tag,
    input logic [          15:0] est_drift,
    input logic                  fe_data_abort,
    input logic [`AGC_ERR_W-1:0] fe_data_abort_code,
    input logic                  start_free,
    input logic                  cir_valid,
    input logic                  cir_first,
    input logic                  cir_last,
    input logic [`AGC_CTX_W-1:0] cir_ctx,
    input logic [           9:0] eq_room_beats,
    input logic                  out_block_first,
    input logic                  out_term
);

  localparam int BUF_BLOCKS = 2;
  localparam int PTR_W = $clog2(64 * BUF_BLOCKS) + 1;
  localparam int BLOCKS_WAIT = 64 * FEED_ROUNDS;

  logic                   blk_admit;
  logic [            5:0] blk_admit_beats;
  logic                   buf_wr_en;
  logic [      PTR_W-1:0] buf_wr_ptr;
  logic                   blk_rd_start;
  logic [      PTR_W-1:0] blk_rd_beat;
  logic [            2:0] blk_rd_rot;
  logic [           15:0] blk_rd_drift;
  logic                   tap_wr_en;
  logic [            3:0] tap_wr_addr;
  logic                   feed_valid;
  logic                   feed_first;
  logic                   feed_round;
  logic                   feed_rd_en;
  logic [            3:0] feed_rd_addr;
  logic                   frame_start;
  logic [`AGC_NVAR_W-1:0] frame_nvar;
  logic                   term_issue;
  logic [ `AGC_CTX_W-1:0] out_ctx;
  logic                   out_frame_last;
  logic                   out_block0;

  agc_fw_control #(
      .NUM_CHAINS (1),
      .BUF_BLOCKS (BUF_BLOCKS),
      .HAS_TAPS   (1),
      .FEED_ROUNDS(FEED_ROUNDS),
      .START_GAP  (1)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_ctx_valid      (fe_ctx_valid),
      .fe_ctx            (fe_ctx),
      .est_valid         (est_valid),
      .est_tag           (est_tag),
      .est_drift         (est_drift),
      .fe_data_abort     (fe_data_abort),
      .fe_data_abort_code(fe_data_abort_code),
      .cir_valid         (cir_valid),
      .cir_first         (cir_first),
      .cir_last          (cir_last),
      .cir_nvar          (`AGC_NVAR_W'(0)),
      .cir_ctx           (cir_ctx),
      .start_free        (start_free),
      .eq_room_beats     (eq_room_beats),
      .blk_admit         (blk_admit),
      .blk_admit_beats   (blk_admit_beats),
      .buf_wr_en         (buf_wr_en),
      .buf_wr_ptr        (buf_wr_ptr),
      .blk_rd_start      (blk_rd_start),
      .blk_rd_beat       (blk_rd_beat),
      .blk_rd_rot        (blk_rd_rot),
      .blk_rd_drift      (blk_rd_drift),
      .tap_wr_en         (tap_wr_en),
      .tap_wr_addr       (tap_wr_addr),
      .feed_valid        (feed_valid),
      .feed_first        (feed_first),
      .feed_round        (feed_round),
      .feed_rd_en        (feed_rd_en),
      .feed_rd_addr      (feed_rd_addr),
      .frame_start       (frame_start),
      .frame_nvar        (frame_nvar),
      .term_issue        (term_issue),
      .out_block_first   (out_block_first),
      .out_term          (out_term),
      .out_ctx           (out_ctx),
      .out_frame_last    (out_frame_last),
      .out_block0        (out_block0)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_BLOCKS = 2'd1;
  localparam logic [1:0] ST_TERM = 2'd2;

  wire [1:0] state = dut.state_reg;
  wire       work_waiting = dut.desc_valid && (dut.tab_count_reg != 4'd0) &&
      (start_free || dut.head_error != `AGC_ERR_NONE || dut.head_tap_overflow);
  wire       token_room = dut.token_ready;

  // The unit note's exit rule of a frame: every block issued, or the writing ended (or
  // overflowed) with no further complete block.
  wire       frame_done = dut.head_overflow || (dut.block_reg == dut.head_nb) ||
      (dut.head_ended && !dut.block_avail);

  // WAIT COUNTERS
  // Earlier cycles of the present stay in a state with its exit rule met, saturating
  // well above the bound.
  logic [7:0] term_wait;
  logic [7:0] done_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || state != ST_TERM) begin
      term_wait <= 8'd0;
    end else if (token_room && term_wait != 8'hFF) begin
      term_wait <= term_wait + 8'd1;
    end
    if (!rst_n || state != ST_BLOCKS || !frame_done) begin
      done_wait <= 8'd0;
    end else if (done_wait != 8'hFF) begin
      done_wait <= done_wait + 8'd1;
    end
  end

  logic idle_with_work;
  logic start_free_before;

  always_ff @(posedge clk) begin
    idle_with_work    <= rst_n && (state == ST_IDLE) && work_waiting;
    start_free_before <= start_free;
  end

  // PROPERTIES
  // IDLE is left in the cycle after a descriptor reaches the head, with the decision
  // update's parity free for a frame that starts, TERM in the first cycle with room in
  // the token queue, and BLOCKS within 64 cycles a CIR round of its exit rule, because
  // the last block read holds the reader for 63 cycles and the CIR feed runs for 64 a
  // round. A frame starts only with the parity free in the cycle before.
  always_comb begin
    if (reset_seen && rst_n) begin
      assert (state != 2'd3);
      if (idle_with_work) assert (state != ST_IDLE);
      if (dut.frame_start) assert (start_free_before);
      if (state == ST_TERM) assert (term_wait == 8'd0);
      if (state == ST_BLOCKS) assert (done_wait <= 8'(BLOCKS_WAIT));
    end
  end

  // ONE TERMINATOR PER ENTRY
  // Entries taken and released and terminator tokens pushed, counted modulo 16
  logic [3:0] entries_taken;
  logic [3:0] entries_released;
  logic [3:0] terminators;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries_taken    <= 4'd0;
      entries_released <= 4'd0;
      terminators      <= 4'd0;
    end else begin
      entries_taken    <= entries_taken + 4'(dut.alloc);
      entries_released <= entries_released + 4'(dut.release_entry);
      terminators      <= terminators + 4'(dut.token_push && !dut.issue_block);
    end
  end

  always_comb begin
    if (reset_seen && rst_n) begin
      assert (terminators == entries_released);
      assert (entries_taken - entries_released == dut.tab_count_reg);
      if (dut.release_entry) assert (dut.token_push && dut.token_ready && !dut.issue_block);
    end
  end

  // INDUCTION HELPERS
  // The reader and the feed are busy only in BLOCKS, and both count down from the
  // moment the exit rule holds.
  wire [7:0] feed_left = dut.feed_active_reg ? 8'(BLOCKS_WAIT) - 8'(dut.feed_count_reg) : 8'd0;

  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!dut.feed_active_reg || 8'(dut.feed_count_reg) < 8'(BLOCKS_WAIT));
      assert (dut.busy_reg <= 7'd63);
      if (state != ST_BLOCKS) assert (dut.busy_reg == 7'd0 && !dut.feed_active_reg);
      if (state == ST_BLOCKS) begin
        assert (9'(done_wait) + 9'(dut.busy_reg) <= 9'(BLOCKS_WAIT));
        assert (9'(done_wait) + 9'(feed_left) <= 9'(BLOCKS_WAIT));
      end
    end
  end

endmodule

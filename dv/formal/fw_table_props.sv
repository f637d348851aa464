// Frame table of the back end against the status FIFO's reservations: a descriptor always finds a free entry.
`include "agc_defs.vh"

module fw_table_props #(
    parameter bit HELPERS = 1  // off for the BMC of a planted fault
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  frame_reserve,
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
    input logic                  out_term,
    input logic                  rec_valid,
    input logic                  m_axis_tready
);

  localparam int BUF_BLOCKS = 2;
  localparam int PTR_W = $clog2(64 * BUF_BLOCKS) + 1;
  localparam int RECORDS = 8;  // status FIFO depth and frame table size, as built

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
      .FEED_ROUNDS(1),
      .START_GAP  (1)
  ) backend (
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

  logic        rec_slot_free;
  logic [ 3:0] rec_count;
  logic [ 3:0] rec_reserved;
  logic [63:0] m_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tlast;

  agc_regs_status_fifo #(
      .DEPTH_LOG2(3)
  ) records (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_reserve(frame_reserve),
      .rec_slot_free(rec_slot_free),
      .rec_valid    (rec_valid),
      .rec_data     ('0),
      .rec_count    (rec_count),
      .rec_reserved (rec_reserved),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // FRONT END AND RECORD PATH
  // The front end reserves in the cycle after it saw a free slot and sends one
  // descriptor per started frame before the next frame starts (fs_progress). A record is
  // pushed only for a terminator issued by the back end and not yet recorded, which the
  // token path, eq_output and eq_record give.
  logic       undescribed;
  logic       slot_free_before;
  logic       reserve_before;
  logic [4:0] owed;  // terminators issued whose record is not pushed

  always_ff @(posedge clk) begin
    slot_free_before <= rst_n && rec_slot_free;
    reserve_before   <= rst_n && frame_reserve;
    if (!rst_n) begin
      undescribed <= 1'b0;
      owed        <= 5'd0;
    end else begin
      undescribed <= undescribed ^ frame_reserve ^ fe_ctx_valid;
      owed        <= owed + 5'(term_issue) - 5'(rec_valid);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!frame_reserve || (!undescribed && slot_free_before && !reserve_before));
      assume (!fe_ctx_valid || (undescribed && !frame_reserve));
      assume (!rec_valid || owed != 5'd0);
    end
  end

  // PROPERTIES
  // Every descriptor is allocated, every reservation is granted and every record finds
  // its reservation open.
  wire table_full = backend.tab_count_reg == 4'(RECORDS);

  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!fe_ctx_valid || !table_full);
      assert (!frame_reserve || rec_slot_free);
      assert (!rec_valid || rec_reserved != 4'd0);
    end
  end

  // INDUCTION HELPERS
  // Each open reservation is a frame still to send its descriptor, a table entry, a
  // terminator on its way out of the back end or a record still owed. The back end
  // leaves IDLE only with an entry and releases one only from TERM, and the status FIFO
  // offers a beat only of a stored record.
  logic was_running;

  always_ff @(posedge clk) was_running <= rst_n;

  always_comb begin
    if (HELPERS && reset_seen && rst_n) begin
      assert (5'(rec_reserved) == 5'(undescribed) + 5'(backend.tab_count_reg) + 5'(term_issue) + owed);
      assert (5'(rec_count) + 5'(rec_reserved) <= 5'(RECORDS));
      assert (rec_slot_free == (was_running && 5'(rec_count) + 5'(rec_reserved) < 5'(RECORDS)));
      assert (!m_axis_tvalid || rec_count != 4'd0);
      assert (owed <= 5'(RECORDS));
      assert (backend.tab_count_reg <= 4'(RECORDS));
      assert (backend.state_reg != 2'd3);
      if (backend.state_reg != 2'd0) assert (backend.tab_count_reg != 4'd0);
    end
  end

endmodule

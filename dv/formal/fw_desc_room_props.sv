// Descriptor queue of the back end against the status FIFO's reservations: every CIR burst finds room.
`include "agc_defs.vh"

module fw_desc_room_props #(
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
  localparam int RECORDS = 8;  // status FIFO depth, frame table size and queue depth, as built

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
  // As in fw_table: a reservation in the cycle after a free slot and never two in a row,
  // one descriptor per started frame before the next start (fs_progress), and a record
  // only for a terminator that the back end issued and whose record is still owed.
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

  // CIR BURSTS
  // One burst of 1 to 8 beats without a gap per descriptor, in order, starting in a cycle
  // after its descriptor (chan_est_burst, chan_est_pace and denoise_burst). Its context
  // is free, error code included.
  logic       in_burst;
  logic [3:0] burst_beats;
  logic [4:0] unsent;  // descriptors whose burst has not ended

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst    <= 1'b0;
      burst_beats <= 4'd0;
      unsent      <= 5'd0;
    end else begin
      if (cir_valid) begin
        in_burst    <= !cir_last;
        burst_beats <= cir_last ? 4'd0 : burst_beats + 4'd1;
      end
      unsent <= unsent + 5'(fe_ctx_valid) - 5'(cir_valid && cir_last);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!frame_reserve || (!undescribed && slot_free_before && !reserve_before));
      assume (!fe_ctx_valid || (undescribed && !frame_reserve));
      assume (!rec_valid || owed != 5'd0);
      assume (!cir_first || cir_valid);
      assume (!cir_last || cir_valid);
      assume (!in_burst || (cir_valid && !cir_first));
      assume (in_burst || !cir_valid || (cir_first && unsent != 5'd0));
      assume (!cir_valid || burst_beats != 4'd7 || cir_last);
    end
  end

  // PROPERTY
  // The descriptor queue takes every burst's descriptor.
  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!backend.desc_push || backend.desc_ready);
    end
  end

  // INDUCTION HELPERS
  // The reservations of fw_table. Each table entry holds its descriptor in the queue or
  // waits for its burst, so the queue never holds more than the table's 8 entries.
  logic was_running;

  always_ff @(posedge clk) was_running <= rst_n;

  wire table_full = backend.tab_count_reg == 4'(RECORDS);
  wire [3:0] queued = backend.u_desc_fifo.g_flop.u_fifo.count_reg;

  always_comb begin
    if (HELPERS && reset_seen && rst_n) begin
      assert (!fe_ctx_valid || !table_full);
      assert (!frame_reserve || rec_slot_free);
      assert (5'(rec_reserved) == 5'(undescribed) + 5'(backend.tab_count_reg) + 5'(term_issue) + owed);
      assert (5'(rec_count) + 5'(rec_reserved) <= 5'(RECORDS));
      assert (rec_slot_free == (was_running && 5'(rec_count) + 5'(rec_reserved) < 5'(RECORDS)));
      assert (!m_axis_tvalid || rec_count != 4'd0);
      assert (owed <= 5'(RECORDS));
      assert (backend.tab_count_reg <= 4'(RECORDS));
      assert (backend.state_reg != 2'd3);
      if (backend.state_reg != 2'd0) assert (backend.tab_count_reg != 4'd0);

      assert (5'(queued) + unsent == 5'(backend.tab_count_reg));
      assert (unsent <= 5'(RECORDS));
      assert (!in_burst || unsent != 5'd0);
      assert (burst_beats <= 4'd7 && in_burst == (burst_beats != 4'd0));
      if (backend.state_reg != 2'd0) assert (queued != 4'd0);
      assert (queued <= 4'(RECORDS));
      assert (3'(backend.u_desc_fifo.g_flop.u_fifo.wr_ptr_reg - backend.u_desc_fifo.g_flop.u_fifo.rd_ptr_reg) ==
              queued[2:0]);
    end
  end

endmodule

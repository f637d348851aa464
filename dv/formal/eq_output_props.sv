// Terminator reservations of the equalizer output: one TLAST per stream and one record per frame.
`include "agc_defs.vh"

module eq_output_props (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pk_valid,
    input logic                  pk_last,
    input logic                  blk_frame_last,
    input logic                  blk_block0,
    input logic [           3:0] blk_kg,
    input logic                  gi_missed,
    input logic                  tok_valid,
    input logic [           7:0] tok_blocks,
    input logic [           7:0] tok_code,
    input logic                  blk_admit,
    input logic [           1:0] admit_mod,
    input logic                  frame_reserve,
    input logic [           1:0] llr_tready
);

  localparam int NS = 2;
  localparam int DEPTH = 512;
  localparam int RECORDS = 8;  // the status FIFO's records and reservations

  logic [`AGC_REC_W-1:0] tok_rec;
  wire  [           5:0] blk_admit_beats = (admit_mod == 2'd0) ? 6'd14 : (admit_mod == 2'd1) ? 6'd28 : 6'd42;

  always_comb begin
    tok_rec = '0;
    tok_rec[`AGC_REC_ERROR] = tok_code;
  end

  logic                             tok_ready;
  logic [                      9:0] eq_room_beats;
  logic                             term_slot_free;
  logic                             eq_gi_abort;
  logic [                     31:0] eq_gi_abort_frame;
  logic [NS*`AGC_LLR_BEAT_W-1:0]    m_axis_llr_tdata;
  logic [                   NS-1:0] m_axis_llr_tvalid;
  logic [                   NS-1:0] m_axis_llr_tlast;
  logic [                   NS-1:0] m_axis_llr_tuser;
  logic                             rec_req;
  logic [           `AGC_REC_W-1:0] rec_base;
  logic                             rec_aborted;
  logic                             rec_trunc;
  logic [                     12:0] rec_blocks;
  logic [                      7:0] rec_missed;
  logic [                  NS*37-1:0] rec_err_sum;
  logic [                  NS*16-1:0] rec_excess;
  logic [                     15:0] rec_ratio;

  agc_eq_output #(
      .NUM_STREAMS(NS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pk_valid         (pk_valid),
      .pk_last          (pk_last),
      .pk_data          ('0),
      .blk_frame_last   (blk_frame_last),
      .blk_block0       (blk_block0),
      .blk_frame_num    (32'd0),
      .blk_beta_inv     ('0),
      .blk_gi_ratio     (16'd0),
      .blk_kg           (blk_kg),
      .gi_missed        (gi_missed),
      .gi_err_var       ('0),
      .tok_valid        (tok_valid),
      .tok_ready        (tok_ready),
      .tok_blocks       (tok_blocks),
      .tok_rec          (tok_rec),
      .blk_admit        (blk_admit),
      .blk_admit_beats  (blk_admit_beats),
      .frame_reserve    (frame_reserve),
      .eq_room_beats    (eq_room_beats),
      .term_slot_free   (term_slot_free),
      .eq_gi_abort      (eq_gi_abort),
      .eq_gi_abort_frame(eq_gi_abort_frame),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(llr_tready),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .rec_req          (rec_req),
      .rec_base         (rec_base),
      .rec_aborted      (rec_aborted),
      .rec_trunc        (rec_trunc),
      .rec_blocks       (rec_blocks),
      .rec_missed       (rec_missed),
      .rec_err_sum      (rec_err_sum),
      .rec_excess       (rec_excess),
      .rec_ratio        (rec_ratio)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // INPUT RULES
  // A frame starts only with a terminator beat and a record slot free, so at most 8
  // frames are open, as the status FIFO proof shows. A block is admitted only with room
  // for its LLR beats and delivers exactly those beats, the last with pk_last, and every
  // started frame gets one token, after its blocks.
  logic [10:0] owed;         // admitted beats not yet delivered
  logic [ 7:0] open_frames;  // started frames whose token is not taken
  logic        last_seen;    // the frame's last block is in, its token not yet taken

  wire tok_take = tok_valid && tok_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed        <= 11'd0;
      open_frames <= 8'd0;
      last_seen   <= 1'b0;
    end else begin
      owed        <= owed + (blk_admit ? 11'(blk_admit_beats) : 11'd0) - 11'(pk_valid);
      open_frames <= open_frames + 8'(frame_reserve) - 8'(tok_take);
      if (tok_take) last_seen <= 1'b0;
      else if (pk_valid && pk_last && blk_frame_last) last_seen <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!frame_reserve || (term_slot_free && open_frames < 8'(RECORDS)));
      assume (!blk_admit || eq_room_beats >= 10'(blk_admit_beats));
      assume (admit_mod != 2'd3);
      assume (!pk_valid || owed != 11'd0);
      assume (!tok_valid || open_frames != 8'd0);
      assume (!pk_valid || (!last_seen && open_frames != 8'd0));
    end
  end

  // SHADOW COUNTS
  logic [15:0] tlast_words[NS];
  logic [15:0] tokens_taken;
  logic [15:0] records;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens_taken <= 16'd0;
      records      <= 16'd0;
      for (int s = 0; s < NS; s++) tlast_words[s] <= 16'd0;
    end else begin
      tokens_taken <= tokens_taken + 16'(tok_take);
      records      <= records + 16'(rec_req);
      for (int s = 0; s < NS; s++) begin
        tlast_words[s] <= tlast_words[s] + 16'(dut.fifo_write && dut.tlast_write);
      end
    end
  end

  // PROPERTIES
  // Every word written finds room, so no LLR beat and no TLAST is lost, and each taken
  // token has exactly one TLAST word per stream and one record request.
  wire ended_open = dut.ended_reg && !dut.term_pending_reg;

  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!dut.fifo_write || (&dut.fifo_ready));
      for (int s = 0; s < NS; s++) begin
        assert (tlast_words[s] == tokens_taken + 16'(ended_open));
      end
      assert (records + 16'(rec_req) == tokens_taken);
    end
  end

  // INDUCTION HELPERS
  // Room, stored words, beats in flight and reserved terminators add up to the depth in
  // every stream, and every open frame holds one terminator until its TLAST is written.
  logic was_running;
  logic signed [10:0] room_min;

  always_ff @(posedge clk) was_running <= rst_n;

  always_comb begin
    room_min = $signed(dut.room_reg[0]);
    for (int s = 1; s < NS; s++) begin
      if ($signed(dut.room_reg[s]) < room_min) room_min = $signed(dut.room_reg[s]);
    end
  end

  always_comb begin
    if (reset_seen && rst_n) begin
      for (int s = 0; s < NS; s++) begin
        assert (11'(dut.room_reg[s]) + 11'(dut.fifo_count[10*s+:10]) + dut.inflight_reg +
                11'(dut.term_reserved_reg) == 11'(DEPTH));
        assert ($signed(dut.room_reg[s]) >= 0);
        assert (dut.fifo_count[10*s+:10] <= 10'(DEPTH));
      end
      assert (dut.inflight_reg == owed && owed <= 11'(DEPTH));
      assert (open_frames <= 8'(RECORDS));
      assert (8'(dut.term_reserved_reg) + 8'(ended_open) == open_frames);
      assert (!dut.term_pending_reg || dut.ended_reg);
      assert (!last_seen || dut.ended_reg || dut.discard_reg);
      assert (!(dut.ended_reg && !dut.discard_reg) || last_seen);
      assert (!dut.discard_reg || dut.ended_reg);
      assert (!dut.ended_reg || open_frames != 8'd0);
      if (was_running) begin
        assert (term_slot_free == (room_min >= 1));
        assert (eq_room_beats == ((room_min <= 1) ? 10'd0 : 10'(room_min - 1)));
      end
    end
  end

  // Each output FIFO counts its head, skid register, read in flight and RAM words.
  for (genvar stream = 0; stream < NS; stream++) begin : g_fifo_state
    wire [9:0] ram_words = dut.g_fifo[stream].u_fifo.g_ram.u_fifo.wr_ptr_reg -
        dut.g_fifo[stream].u_fifo.g_ram.u_fifo.rd_ptr_reg;
    wire out_valid = dut.g_fifo[stream].u_fifo.g_ram.u_fifo.out_valid_reg;
    wire skid_valid = dut.g_fifo[stream].u_fifo.g_ram.u_fifo.skid_valid_reg;
    wire pending = dut.g_fifo[stream].u_fifo.g_ram.u_fifo.rd_pending_reg;

    always_comb begin
      if (reset_seen && rst_n) begin
        assert (dut.g_fifo[stream].u_fifo.g_ram.u_fifo.count_reg ==
                10'(out_valid) + 10'(skid_valid) + 10'(pending) + ram_words);
        assert (ram_words <= 10'(DEPTH));
        assert (!(skid_valid && !out_valid));
        assert (3'(out_valid) + 3'(skid_valid) + 3'(pending) <= 3'd2);
      end
    end
  end

endmodule

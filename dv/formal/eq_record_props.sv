// Record path of the equalizer output: every token taken pushes exactly one record, its own.
`include "agc_defs.vh"

module eq_record_props (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          pk_valid,
    input logic                          pk_last,
    input logic                          blk_frame_last,
    input logic                          blk_block0,
    input logic [                   3:0] blk_kg,
    input logic                          gi_missed,
    input logic [                  47:0] gi_err_var,
    input logic [                  31:0] blk_beta_inv,
    input logic [                  15:0] blk_gi_ratio,
    input logic                          tok_valid,
    input logic [                   7:0] tok_blocks,
    input logic [        `AGC_REC_W-1:0] tok_rec,
    input logic                          blk_admit,
    input logic [                   5:0] blk_admit_beats,
    input logic                          frame_reserve,
    input logic [                   1:0] llr_tready
);

  localparam int NS = 2;
  localparam int LATENCY = 5;  // token taken to record pushed

  logic                          tok_ready;
  logic [                   9:0] eq_room_beats;
  logic                          term_slot_free;
  logic                          eq_gi_abort;
  logic [                  31:0] eq_gi_abort_frame;
  logic [NS*`AGC_LLR_BEAT_W-1:0] m_axis_llr_tdata;
  logic [                NS-1:0] m_axis_llr_tvalid;
  logic [                NS-1:0] m_axis_llr_tlast;
  logic [                NS-1:0] m_axis_llr_tuser;
  logic                          rec_req;
  logic [        `AGC_REC_W-1:0] rec_base;
  logic                          rec_aborted;
  logic                          rec_trunc;
  logic [                  12:0] rec_blocks;
  logic [                  12:0] rec_gi_blocks;
  logic [                   7:0] rec_missed;
  logic [               NS*37-1:0] rec_err_sum;
  logic [               NS*16-1:0] rec_excess;
  logic [                  15:0] rec_ratio;
  logic                          rec_valid;
  logic [        `AGC_REC_W-1:0] rec_data;

  agc_eq_output #(
      .NUM_STREAMS(NS)
  ) output_stage (
      .clk              (clk),
      .rst_n            (rst_n),
      .pk_valid         (pk_valid),
      .pk_last          (pk_last),
      .pk_data          ('0),
      .blk_frame_last   (blk_frame_last),
      .blk_block0       (blk_block0),
      .blk_frame_num    (32'd0),
      .blk_beta_inv     (blk_beta_inv),
      .blk_gi_ratio     (blk_gi_ratio),
      .blk_kg           (blk_kg),
      .gi_missed        (gi_missed),
      .gi_err_var       (gi_err_var),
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
      .rec_gi_blocks    (rec_gi_blocks),
      .rec_missed       (rec_missed),
      .rec_err_sum      (rec_err_sum),
      .rec_excess       (rec_excess),
      .rec_ratio        (rec_ratio)
  );

  agc_eq_record #(
      .NUM_STREAMS(NS)
  ) record_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rec_req),
      .base     (rec_base),
      .aborted  (rec_aborted),
      .trunc    (rec_trunc),
      .blocks   (rec_blocks),
      .gi_blocks(rec_gi_blocks),
      .missed   (rec_missed),
      .err_sum  (rec_err_sum),
      .excess   (rec_excess),
      .ratio    (rec_ratio),
      .rec_valid(rec_valid),
      .rec_data (rec_data)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // TOKENS TAKEN
  // The last LATENCY tokens and their records, newest first
  wire tok_take = tok_valid && tok_ready;

  logic [       LATENCY-1:0] taken;
  logic [`AGC_REC_W-1:0] taken_rec[LATENCY];
  logic [       LATENCY-1:0] reset_line;
  logic [       LATENCY-1:0] taken_aborted;

  always_ff @(posedge clk) begin
    taken         <= {taken[LATENCY-2:0], rst_n && tok_take};
    reset_line    <= {reset_line[LATENCY-2:0], !rst_n};
    taken_aborted <= {taken_aborted[LATENCY-2:0], output_stage.aborted_reg};
    taken_rec[0]  <= tok_rec;
    for (int stage = 1; stage < LATENCY; stage++) taken_rec[stage] <= taken_rec[stage-1];
  end

  // PROPERTIES
  // A record is pushed exactly LATENCY cycles after each token and at no other time. It
  // holds its token's frame number, indices, masks, lag, offsets and timing, and its
  // token's error code unless the frame was aborted.
  wire [`AGC_REC_W-1:0] own = taken_rec[LATENCY-1];
  localparam logic [7:0] ADDED_WARN = (8'd1 << `AGC_WARN_TRUNCATED) | (8'd1 << `AGC_WARN_GI_ERROR);
  wire                  settled = reset_seen && rst_n && !(|reset_line);

  always_comb begin
    if (settled) begin
      assert (rec_valid == taken[LATENCY-1]);
      if (rec_valid) begin
        assert (rec_data[95:0] == own[95:0]);
        assert (rec_data[319:112] == own[319:112]);
        assert (rec_data[`AGC_REC_ERROR] ==
                (taken_aborted[LATENCY-1] ? `AGC_ERR_TRUNCATED : own[`AGC_REC_ERROR]));
        assert ((rec_data[`AGC_REC_WARN] & ~ADDED_WARN) == (own[`AGC_REC_WARN] & ~ADDED_WARN));
        assert ((rec_data[`AGC_REC_WARN] & own[`AGC_REC_WARN]) == own[`AGC_REC_WARN]);
      end
    end
  end

endmodule

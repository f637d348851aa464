// Stream, queue and RAM rules of the channel estimator.
`include "agc_defs.vh"

module agc_chan_est_chk #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fe_ctx_valid,
    input logic                      queue_ready,
    input logic                      fe_ce_abort,
    input logic [    `AGC_IDX_W-1:0] slot_tag,
    input logic                      ce_fail,
    input logic                      cir_valid,
    input logic                      cir_first,
    input logic                      cir_last,
    input logic [    `AGC_CTX_W-1:0] cir_ctx,
    input logic [               2:0] state_reg,
    input logic [    `AGC_IDX_W-1:0] cef_idx_reg,
    input logic                      rd_req,
    input logic                      accept,
    input logic [               9:0] timing,
    input logic [               9:0] cut_start,
    input logic [               5:0] pre_lags_reg,
    input logic [NUM_STREAMS*10-1:0] own_lag_reg,
    input logic                      cut_known,
    input logic                      out_beat,
    input logic                      noise_done,
    input logic                      pop,
    input logic [               2:0] queue_count,
    input logic [              31:0] head_frame
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam logic [2:0] STATE_CAPTURE = 3'd1;
  localparam logic [2:0] STATE_OUTPUT = 3'd4;

  // DESCRIPTOR QUEUE
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fe_ctx_valid |-> queue_ready);
  a_abort_after_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fe_ctx_valid |-> !fe_ce_abort);

  // CIR BURSTS
  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cir_first |-> cir_valid);
  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cir_last |-> cir_valid);
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (cir_valid && !cir_last) |=> (cir_valid && !cir_first));
  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (cir_valid && cir_last) |=> (!cir_valid || cir_first));
  a_error_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (cir_valid && cir_first && cir_ctx[`AGC_REC_ERROR] != `AGC_ERR_NONE) |-> cir_last);
  a_fail_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      ce_fail |-> (cir_valid && cir_first && cir_ctx[`AGC_REC_ERROR] == `AGC_ERR_NO_CEF));
  a_fail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ce_fail |=> !ce_fail);
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(
      {cir_valid, cir_first, cir_last, ce_fail}
  ));

  // ONE BURST PER DESCRIPTOR
  // A descriptor leaves the queue in the cycle before its burst's last beat, and every
  // burst has one first beat, which carries the frame of the head of the queue.
  int          taken;
  int          ended;
  logic        in_burst;
  logic        popped;
  logic [31:0] head_frame_before;

  always_ff @(posedge clk) begin
    popped            <= rst_n && pop;
    head_frame_before <= head_frame;
    if (!rst_n) begin
      taken    <= 0;
      ended    <= 0;
      in_burst <= 1'b0;
    end else begin
      if (fe_ctx_valid) taken <= taken + 1;
      if (cir_valid && cir_last) ended <= ended + 1;
      if (cir_valid) in_burst <= !cir_last;
    end
  end

  a_burst_per_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) taken - ended == int'(queue_count) + int'(popped));
  a_last_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (cir_valid && cir_last) == popped);
  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cir_valid |-> (cir_first == !in_burst));
  a_burst_frame :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (cir_valid && cir_first) |-> cir_ctx[`AGC_REC_FRAME_NUM] == head_frame_before);

  // CAPTURE AND READS
  a_tag_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      accept |-> (slot_tag[2:0] == cef_idx_reg[2:0]));
  a_read_outside_capture :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      rd_req |-> (!accept && state_reg != STATE_CAPTURE));
  // n_t lies at or before every chain's own lag, clamped to the search window, and
  // lag -1 is reached only through a chain's own lag
  logic signed [9:0] own_floor;
  logic              own_minus_one;

  always_comb begin
    own_floor = '0;
    own_minus_one = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if ($signed(own_lag_reg[s*10+:10]) < own_floor) own_floor = own_lag_reg[s*10+:10];
      if ($signed(own_lag_reg[s*10+:10]) == -10'sd1) own_minus_one = 1'b1;
    end
    if (own_floor < -$signed({4'd0, pre_lags_reg})) own_floor = -$signed({4'd0, pre_lags_reg});
  end

  a_timing_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cut_known |-> ($signed(
      timing
  ) <= own_floor && ($signed(
      timing
  ) != -1 || own_minus_one) && $signed(
      timing
  ) >= -$signed(
      {4'd0, pre_lags_reg}
  )));
  a_cut_at_margin :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cut_known |-> ($signed(
      cut_start
  ) == $signed(
      timing
  ) - $signed(
      {4'd0, `AGC_CIR_MARGIN}
  )));
  a_beats_in_output :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) out_beat |-> state_reg == STATE_OUTPUT);
  a_cut_before_output :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) noise_done |-> cut_known);

  // CIR STREAM PACING
  // The rules that the denoiser's room rests on: a burst ends only for a descriptor taken
  // two cycles or more before, the queue keeps at most 3 once a burst has ended, a burst
  // has at most 8 beats, and a good burst starts at least GOOD_GAP cycles after the last
  // good one ended.
  localparam int GOOD_GAP = 12;

  int   accepted_count;
  int   accepted_before;
  int   burst_beats;
  int   since_good;
  logic good_burst;

  wire  accepted = fe_ctx_valid && queue_ready;
  wire  cir_good = cir_ctx[`AGC_REC_ERROR] == `AGC_ERR_NONE;
  wire  good_last = cir_valid && cir_last && (cir_first ? cir_good : good_burst);

  always_ff @(posedge clk) begin
    accepted_before <= (rst_n && accepted) ? 1 : 0;
    if (!rst_n) begin
      accepted_count <= 0;
      burst_beats    <= 0;
      since_good     <= GOOD_GAP;
      good_burst     <= 1'b0;
    end else begin
      if (accepted) accepted_count <= accepted_count + 1;
      if (cir_valid) begin
        burst_beats <= cir_first ? 1 : burst_beats + 1;
        if (cir_first) good_burst <= cir_good;
      end
      if (good_last) since_good <= 1;
      else if (since_good < GOOD_GAP) since_good <= since_good + 1;
    end
  end

  a_end_after_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (cir_valid && cir_last) |-> accepted_count - accepted_before - ended >= 1);
  a_room_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (cir_valid && cir_last) |-> queue_count <= 3'd3);
  a_burst_beats :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (cir_valid && !cir_first) |-> burst_beats < 8);
  a_good_gap :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (cir_valid && cir_first && cir_good) |-> since_good >= GOOD_GAP);

  c_fail :
  cover property (@(posedge clk) ce_fail);
  c_abort :
  cover property (@(posedge clk) fe_ce_abort && state_reg == STATE_CAPTURE);

endmodule

bind agc_chan_est agc_chan_est_chk #(
    .NUM_CHAINS (NUM_CHAINS),
    .NUM_STREAMS(NUM_STREAMS)
) u_agc_chan_est_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fe_ctx_valid(fe_ctx_valid),
    .queue_ready (queue_ready),
    .fe_ce_abort (fe_ce_abort),
    .slot_tag    (slot_tag_reg),
    .ce_fail     (ce_fail),
    .cir_valid   (cir_valid),
    .cir_first   (cir_first),
    .cir_last    (cir_last),
    .cir_ctx     (cir_ctx),
    .state_reg   (state_reg),
    .cef_idx_reg (cef_idx_reg),
    .rd_req      (rd_req),
    .accept      (u_acc.accept),
    .timing      (timing),
    .cut_start   (cut_start),
    .pre_lags_reg(pre_lags_reg),
    .own_lag_reg (own_lag_reg),
    .cut_known   (u_stats.cut_known),
    .out_beat    (out_beat),
    .noise_done  (noise_done),
    .pop         (pop),
    .queue_count (queue_count),
    .head_frame  (head_ctx[`AGC_REC_FRAME_NUM])
);

// Copy alignment of the large capture: taps, window and RAM access of the replay.
module agc_chan_est_align_chk #(
    parameter NUM_CHAINS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  start,
    input logic [           6:0] window,
    input logic [           4:0] word_mask,
    input logic                  taps_ready,
    input logic                  rd_en,
    input logic [           4:0] rd_addr,
    input logic                  wr_en,
    input logic [           4:0] wr_addr,
    input logic                  m_valid,
    input logic                  m_last,
    input logic [           9:0] m_lag0
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // The filter span of 8 lags on either side of the window must stay clear of the wrap.
  a_taps_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (start && window != 0) |-> taps_ready);
  a_window_clear :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (start && window != 0) |-> (int'(window) + 16 <= 8 * (int'(word_mask) + 1)));
  a_no_read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (rd_en && wr_en) |-> rd_addr != wr_addr);

  // Replayed beats follow in lag order, eight lags apart.
  logic       replaying;
  logic [9:0] next_lag0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      replaying <= 1'b0;
    end else if (m_valid) begin
      replaying <= !m_last;
      next_lag0 <= m_lag0 + 10'd8;
    end
  end

  a_lag_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || flush)
      (m_valid && replaying) |-> m_lag0 == next_lag0);

  c_aligned :
  cover property (@(posedge clk) start && window != 0);

endmodule

bind agc_chan_est_align agc_chan_est_align_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_agc_chan_est_align_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .start     (start),
    .window    (window),
    .word_mask (word_mask),
    .taps_ready(taps_ready),
    .rd_en     (rd_en),
    .rd_addr   (rd_addr),
    .wr_en     (wr_en),
    .wr_addr   (wr_addr),
    .m_valid   (m_valid),
    .m_last    (m_last),
    .m_lag0    (m_lag0)
);

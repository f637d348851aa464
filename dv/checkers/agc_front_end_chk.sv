`include "agc_defs.vh"

module agc_front_end_chk #(
    parameter int NUM_CHAINS = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_CHAINS-1:0] tready,
    input logic [NUM_CHAINS-1:0] tvalid,
    input logic                  align_load,
    input logic                  coarse_rate_load,
    input logic                  staged_load,
    input logic                  stage1_load,
    input logic [`AGC_IDX_W-1:0] load_chip,
    input logic                  grid_load,
    input logic [`AGC_IDX_W-1:0] grid_chip,
    input logic                  resamp_restart,
    input logic                  resamp_emit,
    input logic                  resamp_due,
    input logic                  resamp_held,
    input logic [`AGC_IDX_W-1:0] resamp_chip,
    input logic [`AGC_IDX_W-1:0] stage_chip,
    input logic [          29:0] resamp_drift,
    input logic [`AGC_IDX_W-1:0] boundary_idx,
    input logic [`AGC_IDX_W-1:0] search_tag,
    input logic                  frame_active,
    input logic                  ev_dropped_cycle,
    input logic                  search_load,
    input logic [NUM_CHAINS-1:0] det_busy,
    input logic [NUM_CHAINS-1:0] det_locked,
    input logic                  in_stf,
    input logic                  frac_load,
    input logic                  s1_close,
    input logic [NUM_CHAINS-1:0] s1_valid
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int DEADLINE_CYCLES = 32;

  // tready is low in reset and high from the first cycle after it
  assert property (@(posedge clk) !rst_n |=> tready == '0);
  assert property (@(posedge clk) rst_n |=> tready == '1);

  // the boundary loads arrive within 32 cycles of the beat holding p_b leaving the
  // search correlator; inside a frame every cycle carries a beat
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      align_load |-> (search_tag - {boundary_idx[`AGC_IDX_W-1:3], 3'b000}) <= 32'(8 * DEADLINE_CYCLES));

  // the coarse SCO reaches the resamplers one cycle after this
  a_coarse_rate_deadline :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      coarse_rate_load |-> (search_tag - {boundary_idx[`AGC_IDX_W-1:3], 3'b000}) <= 32'(8 * (DEADLINE_CYCLES - 1)));

  // STAGED LOADS, GRID AND RESIDUAL DELAY OF CHAIN 0
  // Every chain's resampler gets the same controls, so chain 0 stands for all.
  localparam int DRIFT_LIMIT = 161061274;  // 0.6 sample in 2^-28

  logic                         grid_set;
  logic        [`AGC_IDX_W-1:0] grid;
  logic                         grid_passed;
  logic        [`AGC_IDX_W-1:0] grid_reached;
  logic        [`AGC_IDX_W-1:0] grid_ahead;
  logic                         slip_beat;
  logic signed [          29:0] drift;

  assign grid_reached = resamp_chip - (grid - 32'd8);
  assign grid_ahead = grid - 32'd1 - resamp_chip;
  assign slip_beat = grid_set && !grid_reached[`AGC_IDX_W-1] && grid_ahead[8:0] < 9'd8;
  assign drift = $signed(resamp_drift);

  always_ff @(posedge clk) begin
    if (!rst_n || resamp_restart) begin
      grid_set    <= 1'b0;
      grid_passed <= 1'b0;
    end else begin
      if (grid_load) begin
        grid_set <= 1'b1;
        grid     <= grid_chip;
      end
      if (resamp_emit && resamp_held && slip_beat) grid_passed <= 1'b1;
    end
  end

  // a staged load (the coarse rate at p_b + 513, the fine step at T) arrives while the read
  // point is still before its chip
  a_staged_load_early :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) staged_load |-> $signed(
      load_chip - resamp_chip
  ) > 0);

  // and acts exactly at that chip
  a_staged_load_exact :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      resamp_emit && resamp_due |-> resamp_chip == stage_chip);

  // the stage-1 offset acts at once, before the first stage-2 capture at N_S = 128
  // (p_b + 385) with two beats of Farrow taps to spare
  a_stage1_before_captures :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) stage1_load |-> $signed(
      (boundary_idx + 32'd369) - resamp_chip
  ) > 0);

  // the grid is set before the resampler reads the first beat that can slip
  a_grid_early :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) grid_load |-> $signed(
      (grid_chip - 32'd8) - resamp_chip
  ) > 0);

  // once a grid point has passed, every held beat stays within 0.6 sample of the SCO
  a_drift_bound :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      resamp_emit && resamp_held && grid_passed |-> drift < DRIFT_LIMIT && drift > -DRIFT_LIMIT);

  c_grid_slip :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) resamp_emit && resamp_held && slip_beat);

  // every missing input beat is counted, inside a frame or not, and no cycle in reset
  a_dropped_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) |-> (ev_dropped_cycle == $past(
      tready[0] && tvalid != '1
  )));

  // the search vector is reloaded under a pending candidate only between frames, and
  // never under a verified lock
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && search_load |-> $past(
      det_busy
  ) == '0 || (!$past(
      frame_active
  ) && $past(
      det_locked
  ) == '0));
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) search_load |=> !frame_active);

  // STAGE-1 TIMING
  // The first offset load after the boundary is the stage-1 result. It is due from the
  // boundary loads until it comes, and while it is due the deadline must not have passed.
  logic stage1_due;

  always_ff @(posedge clk) begin
    if (!rst_n || !in_stf) stage1_due <= 1'b0;
    else if (align_load) stage1_due <= 1'b1;
    else if (frac_load) stage1_due <= 1'b0;
  end

  a_stage1_deadline :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      stage1_due && in_stf |-> (search_tag - {boundary_idx[`AGC_IDX_W-1:3], 3'b000}) <= 32'(8 * DEADLINE_CYCLES));

  // no stage-1 report follows the close
  a_stage1_after_close :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s1_close |=> s1_valid == '0);

  c_stage1_load :
  cover property (@(posedge clk) stage1_due && in_stf && frac_load);

endmodule

bind agc_front_end agc_front_end_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_agc_front_end_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tready          (s_axis_adc_tready),
    .tvalid          (s_axis_adc_tvalid),
    .align_load      (align_load),
    .coarse_rate_load(u_frame_seq.coarse_wait_reg[1] && u_frame_seq.state_reg == 3'd2),
    .staged_load     (load_at && (rate_load || frac_load || hold_load)),
    .stage1_load     (frac_load && !load_at && u_frame_seq.state_reg == 3'd2),
    .load_chip       (load_chip),
    .grid_load       (grid_load),
    .grid_chip       (grid_chip),
    .resamp_restart  (g_chain[0].u_derot_resamp.u_buffer.restart_now),
    .resamp_emit     (g_chain[0].u_derot_resamp.u_buffer.emit_now),
    .resamp_due      (g_chain[0].u_derot_resamp.u_buffer.due_reg),
    .resamp_held     (g_chain[0].u_derot_resamp.u_buffer.emit_held_reg),
    .resamp_chip     (g_chain[0].u_derot_resamp.u_buffer.chip_reg),
    .stage_chip      (g_chain[0].u_derot_resamp.u_buffer.stage_chip_reg),
    .resamp_drift    (g_chain[0].u_derot_resamp.u_buffer.drift_beat),
    .boundary_idx    (u_frame_seq.ref_pb_reg),
    .search_tag      (g_chain[0].search_tag),
    .frame_active    (frame_active),
    .ev_dropped_cycle(ev_dropped_cycle),
    .search_load     (search_load_reg),
    .det_busy        (det_busy),
    .det_locked      (det_locked),
    .in_stf          (u_frame_seq.state_reg == 3'd2),
    .frac_load       (frac_load),
    .s1_close        (est_stf_start),
    .s1_valid        (s1_valid)
);

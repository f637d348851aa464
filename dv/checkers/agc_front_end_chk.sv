`include "agc_defs.vh"

module agc_front_end_chk #(
    parameter int NUM_CHAINS = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_CHAINS-1:0] tready,
    input logic                  align_load,
    input logic                  coarse_rate_load,
    input logic [`AGC_IDX_W-1:0] boundary_idx,
    input logic [`AGC_IDX_W-1:0] search_tag,
    input logic                  frame_active,
    input logic                  all_valid,
    input logic                  ev_dropped_cycle,
    input logic                  search_load,
    input logic [NUM_CHAINS-1:0] det_busy,
    input logic [NUM_CHAINS-1:0] det_locked,
    input logic                  in_stf,
    input logic                  frac_load,
    input logic                  s1_close,
    input logic [NUM_CHAINS-1:0] s1_valid
);

  localparam int DEADLINE_CYCLES = 32;

  // tready is low in reset and high from the first cycle after it
  assert property (@(posedge clk) !rst_n |=> tready == '0);
  assert property (@(posedge clk) rst_n |=> tready == '1);

  // the boundary loads arrive within 32 cycles of the beat holding p_b leaving the
  // search correlator; inside a frame every cycle carries a beat
  assert property (@(posedge clk) disable iff (!rst_n)
      align_load |-> (search_tag - {boundary_idx[`AGC_IDX_W-1:3], 3'b000}) <= 32'(8 * DEADLINE_CYCLES));

  // the coarse SCO reaches the resamplers one cycle after this
  a_coarse_rate_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      coarse_rate_load |-> (search_tag - {boundary_idx[`AGC_IDX_W-1:3], 3'b000}) <= 32'(8 * (DEADLINE_CYCLES - 1)));

  // a missing input beat outside a frame is counted
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !all_valid && !frame_active |=> ev_dropped_cycle);

  // the search vector is reloaded under a pending candidate only between frames, and
  // never under a verified lock
  assert property (@(posedge clk) disable iff (!rst_n) search_load |-> $past(
      det_busy
  ) == '0 || (!$past(
      frame_active
  ) && $past(
      det_locked
  ) == '0));
  assert property (@(posedge clk) disable iff (!rst_n) search_load |=> !frame_active);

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
  assert property (@(posedge clk) disable iff (!rst_n)
      stage1_due && in_stf |-> (search_tag - {boundary_idx[`AGC_IDX_W-1:3], 3'b000}) <= 32'(8 * DEADLINE_CYCLES));

  // no stage-1 report follows the close
  a_stage1_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) s1_close |=> s1_valid == '0);

  c_stage1_load :
  cover property (@(posedge clk) stage1_due && in_stf && frac_load);

endmodule

bind agc_front_end agc_front_end_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_agc_front_end_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tready          (s_axis_adc_tready),
    .align_load      (align_load),
    .coarse_rate_load(u_frame_seq.coarse_wait_reg[1] && u_frame_seq.state_reg == 3'd2),
    .boundary_idx    (u_frame_seq.pb_reg),
    .search_tag      (g_chain[0].search_tag),
    .frame_active    (frame_active),
    .all_valid       (all_valid),
    .ev_dropped_cycle(ev_dropped_cycle),
    .search_load     (search_load_reg),
    .det_busy        (det_busy),
    .det_locked      (det_locked),
    .in_stf          (u_frame_seq.state_reg == 3'd2),
    .frac_load       (frac_load),
    .s1_close        (est_stf_start),
    .s1_valid        (s1_valid)
);

// Handshake, ordering and timing rules of the equalizer output and demapper.
`include "agc_defs.vh"

module agc_eq_demap_chk #(
    parameter NUM_STREAMS = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       eqb_valid,
    input logic                       eqb_first,
    input logic                       eqb_last,
    input logic                       term_valid,
    input logic                       desc_push_ready,
    input logic                       tok_push_ready,
    input logic                       desc_valid,
    input logic [    NUM_STREAMS-1:0] ifft_valid_all,
    input logic [    NUM_STREAMS-1:0] ifft_first_all,
    input logic                       d0_first,
    input logic                       d0_short,
    input logic                       d0_long,
    input logic [                5:0] d0_beat,
    input logic                       d0_block0,
    input logic                       block_first_scale,
    input logic [    NUM_STREAMS-1:0] rot_ready,
    input logic [    NUM_STREAMS-1:0] scale_ready,
    input logic [    NUM_STREAMS-1:0] gi_done,
    input logic                       pk_valid,
    input logic                       pk_last,
    input logic                       pk_fill_empty,
    input logic [NUM_STREAMS*384-1:0] m_axis_llr_tdata,
    input logic [    NUM_STREAMS-1:0] m_axis_llr_tvalid,
    input logic [    NUM_STREAMS-1:0] m_axis_llr_tready,
    input logic [    NUM_STREAMS-1:0] m_axis_llr_tlast,
    input logic [    NUM_STREAMS-1:0] m_axis_llr_tuser
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // INPUT CONTRACT
  a_term_alone :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(eqb_valid && term_valid));
  a_block_shape :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (eqb_valid && eqb_first) |=> (eqb_valid && !eqb_first && !eqb_last) [* 62] ##1 (eqb_valid && eqb_last));
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (eqb_valid && eqb_last) |-> desc_push_ready);
  a_token_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) term_valid |-> tok_push_ready);

  // TRANSFORMS IN LOCKSTEP
  a_ifft_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (ifft_valid_all == {NUM_STREAMS{ifft_valid_all[0]}}) && (ifft_first_all == {NUM_STREAMS{ifft_first_all[0]}}));
  a_ifft_desc :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (ifft_valid_all[0] && ifft_first_all[0]) |-> desc_valid);

  // DELAY LINE
  // Blocks are at least 64 cycles apart (a_block_shape), so block 1 leaves the long delay
  // after block 0 has left the short one. Block 0 falls back to the long delay right
  // after another block, so the two taps never meet and beats leave in order.
  a_delay_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(d0_short && d0_long));
  a_delay_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      ((d0_short || d0_long) && (d0_beat != 6'd63)) |=> ((d0_short || d0_long) && (d0_beat == $past(
      d0_beat
  ) + 6'd1)));
  a_delay_whole_block :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      ((d0_short || d0_long) && (d0_beat != 6'd63)) |=> (d0_short == $past(
      d0_short
  )));
  c_block0_short :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) d0_short && d0_first);
  c_block0_long :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) d0_long && d0_first && d0_block0);

  // BLOCK PARAMETERS READY BEFORE THEIR FIRST BEAT
  logic rot_fresh;
  logic scale_fresh;
  logic gi_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rot_fresh   <= 1'b0;
      scale_fresh <= 1'b0;
      gi_fresh    <= 1'b0;
    end else begin
      if (rot_ready[0]) rot_fresh <= 1'b1;
      else if (d0_first) rot_fresh <= 1'b0;
      if (scale_ready[0]) scale_fresh <= 1'b1;
      else if (block_first_scale) scale_fresh <= 1'b0;
      if (pk_valid && pk_last) gi_fresh <= 1'b0;
      else if (gi_done[0]) gi_fresh <= 1'b1;
    end
  end

  a_rotation_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) d0_first |-> rot_fresh);
  a_scale_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) block_first_scale |-> scale_fresh);
  a_rotation_kept :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) rot_ready[0] |-> !rot_fresh);
  a_scale_kept :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) scale_ready[0] |-> !scale_fresh);

  // The output stage reads the GI result with the last beat, so it may arrive in that cycle.
  a_gi_before_end :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (pk_valid && pk_last) |-> (gi_fresh || gi_done[0]));
  a_gi_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) gi_done[0] |-> !gi_fresh);
  a_pack_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (pk_valid && pk_last) |-> pk_fill_empty);

  // AXI4-STREAM STABILITY
  genvar s;
  generate
    for (s = 0; s < NUM_STREAMS; s++) begin : g_axis
      a_llr_hold :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          (m_axis_llr_tvalid[s] && !m_axis_llr_tready[s]) |=> (m_axis_llr_tvalid[s]
          && $stable(
          m_axis_llr_tdata[384*s+:384]
      ) && $stable(
          m_axis_llr_tlast[s]
      ) && $stable(
          m_axis_llr_tuser[s]
      )));
    end
  endgenerate

endmodule

// Reservation and FIFO rules of the output stage.
module agc_eq_output_chk #(
    parameter NUM_STREAMS = 2,
    parameter DEPTH_LOG2  = 9,
    parameter COUNT_W     = DEPTH_LOG2 + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fifo_write,
    input logic [  NUM_STREAMS-1:0] fifo_ready,
    input logic [NUM_STREAMS*COUNT_W-1:0] fifo_count,
    input logic [             10:0] inflight_reg,
    input logic [              5:0] term_reserved_reg,
    input logic [              9:0] eq_room_beats,
    input logic                     term_slot_free,
    input logic                     pk_valid,
    input logic                     tok_take,
    input logic                     write_data,
    input logic                     term_write,
    input logic                     blk_admit,
    input logic [              5:0] blk_admit_beats
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int DEPTH = 1 << DEPTH_LOG2;

  int room_min;
  always_comb begin
    room_min = DEPTH;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      int room;
      room = DEPTH - int'(fifo_count[COUNT_W*s+:COUNT_W]) - int'(inflight_reg) - int'(term_reserved_reg);
      if (room < room_min) room_min = room;
    end
  end

  // FIFOS NEVER REFUSE OR OVERFILL
  a_no_refusal :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fifo_write |-> (&fifo_ready));
  genvar g;
  generate
    for (g = 0; g < NUM_STREAMS; g++) begin : g_count
      a_depth :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset) fifo_count[COUNT_W*g+:COUNT_W] <= DEPTH);
    end
  endgenerate

  // RESERVATIONS
  a_room_formula :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) |-> (int'(eq_room_beats) == ((room_min > 1) ? room_min - 1 : 0)) &&
      (term_slot_free == (room_min >= 1)));
  a_room_nonneg :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) room_min >= 0);
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) inflight_reg <= DEPTH);
  a_admit_fits :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) blk_admit |-> (blk_admit_beats <= eq_room_beats));

  // ONE WRITE A CYCLE
  a_token_idle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) tok_take |-> !pk_valid);
  a_single_write :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(write_data && term_write));

endmodule

bind agc_eq_demap agc_eq_demap_chk #(
    .NUM_STREAMS(NUM_STREAMS)
) u_agc_eq_demap_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .eqb_valid        (eqb_valid),
    .eqb_first        (eqb_first),
    .eqb_last         (eqb_last),
    .term_valid       (term_valid),
    .desc_push_ready  (desc_push_ready),
    .tok_push_ready   (tok_push_ready),
    .desc_valid       (desc_valid),
    .ifft_valid_all   (ifft_valid_all),
    .ifft_first_all   (ifft_first_all),
    .d0_first         (d0_first),
    .d0_short         (d0_short),
    .d0_long          (d0_long),
    .d0_beat          (d0_beat),
    .d0_block0        (desc_ifft_reg[F_BLOCK0]),
    .block_first_scale(sb_first_reg[6]),
    .rot_ready        (rot_ready),
    .scale_ready      (scale_ready),
    .gi_done          (gi_done),
    .pk_valid         (pk_valid),
    .pk_last          (pk_last),
    .pk_fill_empty    (pk_fill_empty),
    .m_axis_llr_tdata (m_axis_llr_tdata),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tlast (m_axis_llr_tlast),
    .m_axis_llr_tuser (m_axis_llr_tuser)
);

bind agc_eq_output agc_eq_output_chk #(
    .NUM_STREAMS(NUM_STREAMS),
    .DEPTH_LOG2 (DEPTH_LOG2)
) u_agc_eq_output_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fifo_write       (fifo_write),
    .fifo_ready       (fifo_ready),
    .fifo_count       (fifo_count),
    .inflight_reg     (inflight_reg),
    .term_reserved_reg(term_reserved_reg),
    .eq_room_beats    (eq_room_beats),
    .term_slot_free   (term_slot_free),
    .pk_valid         (pk_valid),
    .tok_take         (tok_take),
    .write_data       (write_data),
    .term_write       (term_write),
    .blk_admit        (blk_admit),
    .blk_admit_beats  (blk_admit_beats)
);

module agc_eq_record_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tok_take,
    input logic                  aborted,
    input logic [`AGC_REC_W-1:0] tok_rec,
    input logic                  rec_valid,
    input logic [`AGC_REC_W-1:0] rec_data
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int LATENCY = 5;  // token taken to record pushed
  localparam logic [7:0] ADDED_WARN = (8'd1 << `AGC_WARN_TRUNCATED) | (8'd1 << `AGC_WARN_GI_ERROR);

  // TOKENS TAKEN
  logic [       LATENCY-1:0] taken;
  logic [       LATENCY-1:0] taken_aborted;
  logic [`AGC_REC_W-1:0] taken_rec[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else begin
      taken <= {taken[LATENCY-2:0], tok_take};
    end
    taken_aborted <= {taken_aborted[LATENCY-2:0], aborted};
    taken_rec[0]  <= tok_rec;
    for (int stage = 1; stage < LATENCY; stage++) taken_rec[stage] <= taken_rec[stage-1];
  end

  wire [`AGC_REC_W-1:0] own = taken_rec[LATENCY-1];
  wire [           7:0] own_code = taken_aborted[LATENCY-1] ? `AGC_ERR_TRUNCATED : own[`AGC_REC_ERROR];

  // ONE RECORD PER TOKEN, ITS OWN
  a_record_push :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) rec_valid == taken[LATENCY-1]);
  a_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      rec_valid |-> (rec_data[95:0] == own[95:0]) && (rec_data[319:112] == own[319:112]) &&
      (rec_data[`AGC_REC_ERROR] == own_code));
  a_record_warnings :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      rec_valid |-> ((rec_data[`AGC_REC_WARN] & ~ADDED_WARN) == (own[`AGC_REC_WARN] & ~ADDED_WARN)) &&
      ((rec_data[`AGC_REC_WARN] & own[`AGC_REC_WARN]) == own[`AGC_REC_WARN]));

endmodule

bind agc_eq_demap agc_eq_record_chk u_agc_eq_record_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .tok_take (u_output.tok_take),
    .aborted  (u_output.aborted_reg),
    .tok_rec  (tok_head[`AGC_REC_W-1:0]),
    .rec_valid(rec_valid),
    .rec_data (rec_data)
);

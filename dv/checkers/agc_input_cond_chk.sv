`include "agc_defs.vh"

module agc_input_cond_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic [`AGC_ADC_BEAT_W-1:0] s_adc_data,
    input logic                       all_valid,
    input logic                       frame_active,
    input logic                       dc_hold,
    input logic                       m_valid,
    input logic [     `AGC_IDX_W-1:0] m_tag,
    input logic [    `AGC_BEAT_W-1:0] m_data,
    input logic                       gain_req_valid,
    input logic [                4:0] gain_req_step,
    input logic                       in_abort,
    input logic                       ev_clip,
    input logic                       ev_dropout
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int BEAT_LATENCY = 4;
  localparam int LANES = `AGC_LANES;
  localparam int ADC_W = `AGC_ADC_W;
  localparam int SW = `AGC_SW;

  int          settled;
  logic [31:0] last_tag;
  logic        have_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      settled  <= 0;
      have_tag <= 1'b0;
    end else begin
      if (settled < BEAT_LATENCY) begin
        settled <= settled + 1;
      end
      if (m_valid) begin
        have_tag <= 1'b1;
        last_tag <= m_tag;
      end
    end
  end

  // CONDITIONED STREAM
  a_first_tag :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (m_valid && !have_tag) |-> m_tag == '0);

  a_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (m_valid && have_tag) |-> m_tag == last_tag + LANES);

  a_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) settled >= BEAT_LATENCY |-> m_valid == $past(
      all_valid, BEAT_LATENCY
  ));

  // DC HOLD
  // A held beat must leave the next beat's offset unchanged. The offset is taken from
  // lane 0 as the raw sample minus the conditioned one.
  logic [2*ADC_W-1:0] raw_delay[BEAT_LATENCY];
  logic hold_delay[BEAT_LATENCY-1];
  logic [2*SW-1:0] last_offset;
  logic last_held;
  logic have_offset;

  wire [SW-1:0] raw_i = {
    {(SW - ADC_W) {raw_delay[BEAT_LATENCY-1][ADC_W-1]}}, raw_delay[BEAT_LATENCY-1][ADC_W-1:0]
  };
  wire [SW-1:0] raw_q = {
    {(SW - ADC_W) {raw_delay[BEAT_LATENCY-1][2*ADC_W-1]}},
    raw_delay[BEAT_LATENCY-1][2*ADC_W-1:ADC_W]
  };
  wire [2*SW-1:0] offset = {raw_q - m_data[2*SW-1:SW], raw_i - m_data[SW-1:0]};

  always @(posedge clk) begin
    raw_delay[0]  <= s_adc_data[2*ADC_W-1:0];
    hold_delay[0] <= dc_hold;
    for (int stage = 1; stage < BEAT_LATENCY; stage++) begin
      raw_delay[stage] <= raw_delay[stage-1];
    end
    for (int stage = 1; stage < BEAT_LATENCY - 1; stage++) begin
      hold_delay[stage] <= hold_delay[stage-1];
    end
    if (!rst_n) begin
      have_offset <= 1'b0;
    end else if (m_valid && settled >= BEAT_LATENCY) begin
      have_offset <= 1'b1;
      last_offset <= offset;
      last_held   <= hold_delay[BEAT_LATENCY-2];
    end
  end

  a_dc_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (m_valid && have_offset && last_held) |-> offset == last_offset);

  c_dc_held :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) m_valid && have_offset && last_held);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(
      {m_valid, gain_req_valid, in_abort, ev_clip, ev_dropout}
  ));

  // EVENTS AND ABORTS
  a_abort_has_event :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && in_abort |-> (ev_clip || ev_dropout) && $past(
      frame_active
  ));

  a_event_in_frame_aborts :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && ((ev_clip || ev_dropout) && $past(
      frame_active
  )) |-> in_abort);

  a_dropout_once_per_run :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ev_dropout |=> !ev_dropout);

  // GAIN REQUESTS
  a_no_request_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && gain_req_valid |-> !$past(
      frame_active
  ));

  a_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) gain_req_valid |=> !gain_req_valid);

  a_request_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) gain_req_valid |-> gain_req_step != '0);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) in_abort);

  c_request_down :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) gain_req_valid && gain_req_step[4]);

endmodule

bind agc_input_cond agc_input_cond_chk u_agc_input_cond_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_adc_data    (s_adc_data),
    .all_valid     (all_valid),
    .frame_active  (frame_active),
    .dc_hold       (dc_hold),
    .m_valid       (m_valid),
    .m_tag         (m_tag),
    .m_data        (m_data),
    .gain_req_valid(gain_req_valid),
    .gain_req_step (gain_req_step),
    .in_abort      (in_abort),
    .ev_clip       (ev_clip),
    .ev_dropout    (ev_dropout)
);

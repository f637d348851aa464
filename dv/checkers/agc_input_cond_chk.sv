`include "agc_defs.vh"

module agc_input_cond_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  all_valid,
    input logic                  frame_active,
    input logic                  m_valid,
    input logic [`AGC_IDX_W-1:0] m_tag,
    input logic                  gain_req_valid,
    input logic [           4:0] gain_req_step,
    input logic                  in_abort,
    input logic                  ev_clip,
    input logic                  ev_dropout
);

  localparam int BEAT_LATENCY = 4;
  localparam int LANES = `AGC_LANES;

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
  assert property (@(posedge clk) disable iff (!rst_n) (m_valid && !have_tag) |-> m_tag == '0);

  a_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && have_tag) |-> m_tag == last_tag + LANES);

  a_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled >= BEAT_LATENCY |-> m_valid == $past(
      all_valid, BEAT_LATENCY
  ));

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_valid, gain_req_valid, in_abort, ev_clip, ev_dropout}
  ));

  // EVENTS AND ABORTS
  a_abort_has_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_abort |-> (ev_clip || ev_dropout) && $past(
      frame_active
  ));

  a_event_in_frame_aborts :
  assert property (@(posedge clk) disable iff (!rst_n) ((ev_clip || ev_dropout) && $past(
      frame_active
  )) |-> in_abort);

  a_dropout_once_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) ev_dropout |=> !ev_dropout);

  // GAIN REQUESTS
  a_no_request_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) gain_req_valid |-> !$past(frame_active));

  a_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gain_req_valid |=> !gain_req_valid);

  a_request_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) gain_req_valid |-> gain_req_step != '0);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) in_abort);

  c_request_down :
  cover property (@(posedge clk) disable iff (!rst_n) gain_req_valid && gain_req_step[4]);

endmodule

bind agc_input_cond agc_input_cond_chk u_agc_input_cond_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .all_valid     (all_valid),
    .frame_active  (frame_active),
    .m_valid       (m_valid),
    .m_tag         (m_tag),
    .gain_req_valid(gain_req_valid),
    .gain_req_step (gain_req_step),
    .in_abort      (in_abort),
    .ev_clip       (ev_clip),
    .ev_dropout    (ev_dropout)
);

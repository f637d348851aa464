`include "agc_defs.vh"

module agc_frame_seq_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  run,
    input logic                  rec_slot_free,
    input logic                  term_slot_free,
    input logic                  frame_reserve,
    input logic                  frame_active,
    input logic                  fe_ctx_valid,
    input logic [`AGC_CTX_W-1:0] fe_ctx,
    input logic                  fe_ce_abort,
    input logic [`AGC_ERR_W-1:0] fe_ce_abort_code,
    input logic                  fe_data_abort,
    input logic [`AGC_ERR_W-1:0] fe_data_abort_code,
    input logic                  ce_fail,
    input logic                  ev_preempt,
    input logic                  freq_load,
    input logic                  align_load,
    input logic                  slot_a_load,
    input logic                  slot_a_cef,
    input logic                  slot_b_load,
    input logic                  fine_late,
    input logic                  rate_load,
    input logic                  frac_load,
    input logic                  phase_clear,
    input logic [           2:0] state,
    input logic                  ev_slip,
    input logic                  est_valid,
    input logic                  est_ins,
    input logic                  est_del
);

  localparam logic [2:0] ST_STF = 3'd2;

  logic started;
  logic ctx_sent;
  logic ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started  <= 1'b0;
      ctx_sent <= 1'b0;
      ended    <= 1'b0;
    end else begin
      if (frame_reserve) begin
        started  <= 1'b1;
        ctx_sent <= 1'b0;
        ended    <= 1'b0;
      end
      if (fe_ctx_valid) ctx_sent <= 1'b1;
      if (fe_ce_abort || fe_data_abort || (fe_ctx_valid && fe_ctx[`AGC_REC_ERROR] != 8'd0))
        ended <= 1'b1;
    end
  end

  // a frame starts only with both slots free and RUN set
  assert property (@(posedge clk) disable iff (!rst_n) frame_reserve |-> $past(
      rec_slot_free && term_slot_free && run
  ));
  assert property (@(posedge clk) disable iff (!rst_n) frame_reserve |=> frame_active);

  // exactly one descriptor per started frame, before any abort of the CEF or data
  assert property (@(posedge clk) disable iff (!rst_n) fe_ctx_valid |-> started && !ctx_sent);
  assert property (@(posedge clk) disable iff (!rst_n) fe_ce_abort |-> ctx_sent && !ended);
  assert property (@(posedge clk) disable iff (!rst_n) fe_data_abort |-> ctx_sent && !ended);
  assert property (@(posedge clk) disable iff (!rst_n) frame_reserve && started |-> ctx_sent);
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_ce_abort && fe_data_abort));

  // abort codes are from the list and never zero
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_ce_abort |-> fe_ce_abort_code inside {[8'd1 : 8'd8]});
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_data_abort |-> fe_data_abort_code inside {[8'd1 : 8'd8]});

  // a preempted frame always sends its abort message in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_preempt |-> fe_ce_abort || fe_data_abort || (fe_ctx_valid && fe_ctx[`AGC_REC_ERROR] == 8'd6));

  // the boundary loads go out together
  assert property (@(posedge clk) disable iff (!rst_n) align_load |-> freq_load && slot_a_load && !slot_a_cef);
  assert property (@(posedge clk) disable iff (!rst_n) slot_b_load |-> slot_a_load && slot_a_cef);
  assert property (@(posedge clk) disable iff (!rst_n) slot_b_load |-> fe_ctx_valid);

  // the fine CFO is ready before the CEF reaches the derotator
  assert property (@(posedge clk) disable iff (!rst_n) !fine_late);

  // resampler rates and offsets change only at a frame start or in the STF
  a_rate_load_when :
  assert property (@(posedge clk) disable iff (!rst_n) rate_load |-> phase_clear || $past(
      state
  ) == ST_STF);
  a_frac_load_when :
  assert property (@(posedge clk) disable iff (!rst_n) frac_load |-> phase_clear || $past(
      state
  ) == ST_STF);

  // a slip event follows every slip of chain 0 inside a frame, and nothing else
  a_slip_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_slip == $past(
      frame_active && est_valid && (est_ins || est_del)
  ));

endmodule

bind agc_frame_seq agc_frame_seq_chk u_agc_frame_seq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .run               (run),
    .rec_slot_free     (rec_slot_free),
    .term_slot_free    (term_slot_free),
    .frame_reserve     (frame_reserve),
    .frame_active      (frame_active),
    .fe_ctx_valid      (fe_ctx_valid),
    .fe_ctx            (fe_ctx),
    .fe_ce_abort       (fe_ce_abort),
    .fe_ce_abort_code  (fe_ce_abort_code),
    .fe_data_abort     (fe_data_abort),
    .fe_data_abort_code(fe_data_abort_code),
    .ce_fail           (ce_fail),
    .ev_preempt        (ev_preempt),
    .freq_load         (freq_load),
    .align_load        (align_load),
    .slot_a_load       (slot_a_load),
    .slot_a_cef        (slot_a_cef),
    .slot_b_load       (slot_b_load),
    .fine_late         (fine_late),
    .rate_load         (rate_load),
    .frac_load         (frac_load),
    .phase_clear       (phase_clear),
    .state             (state_reg),
    .ev_slip           (ev_slip),
    .est_valid         (est_valid),
    .est_ins           (est_ins),
    .est_del           (est_del)
);

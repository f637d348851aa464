`include "agc_defs.vh"

module agc_frame_seq_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  run,
    input logic                  rec_slot_free,
    input logic                  term_slot_free,
    input logic                  ce_slot_free,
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

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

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

  // a frame starts only with its record slot, terminator beat and descriptor place free
  // and RUN set
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(rst_n) && frame_reserve |-> $past(
      rec_slot_free && term_slot_free && ce_slot_free && run
  ));
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) frame_reserve |=> frame_active);

  // exactly one descriptor per started frame, before any abort of the CEF or data
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fe_ctx_valid |-> started && !ctx_sent);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fe_ce_abort |-> ctx_sent && !ended);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fe_data_abort |-> ctx_sent && !ended);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) frame_reserve && started |-> ctx_sent);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(fe_ce_abort && fe_data_abort));

  // every descriptor field is defined
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fe_ctx_valid |-> !$isunknown(fe_ctx));

  // abort codes are from the list and never zero
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      fe_ce_abort |-> fe_ce_abort_code inside {[8'd1 : 8'd8]});
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      fe_data_abort |-> fe_data_abort_code inside {[8'd1 : 8'd8]});

  // descriptor pacing, taken by the channel estimator as its input rule
  a_descriptor_gap :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fe_ctx_valid |=> !fe_ctx_valid);
  a_descriptor_alone :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fe_ctx_valid |-> !fe_ce_abort);

  // a preempted frame always sends its abort message in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      ev_preempt |-> fe_ce_abort || fe_data_abort || (fe_ctx_valid && fe_ctx[`AGC_REC_ERROR] == 8'd6));

  // the boundary loads go out together
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) align_load |-> freq_load && slot_a_load && !slot_a_cef);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) slot_b_load |-> slot_a_load && slot_a_cef);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) slot_b_load |-> fe_ctx_valid);

  // the fine CFO is ready before the CEF reaches the derotator
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !fine_late);

  // resampler rates and offsets change only at a frame start or in the STF
  a_rate_load_when :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(rst_n) && rate_load |-> phase_clear || $past(
      state
  ) == ST_STF);
  a_frac_load_when :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(rst_n) && frac_load |-> phase_clear || $past(
      state
  ) == ST_STF);

  // a slip event follows every slip of chain 0 inside a frame, and nothing else
  a_slip_event :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(rst_n) |-> ev_slip == $past(
      frame_active && est_valid && (est_ins || est_del)
  ));

endmodule

bind agc_frame_seq agc_frame_seq_chk u_agc_frame_seq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .run               (run),
    .rec_slot_free     (rec_slot_free),
    .term_slot_free    (term_slot_free),
    .ce_slot_free      (ce_slot_free),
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

module agc_frame_seq_progress_chk #(
    parameter LARGE_CEF = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] state,
    input logic        start_now,
    input logic        abort_now,
    input logic [31:0] start_idx,
    input logic        short_lstf,
    input logic        per_valid,
    input logic [ 9:0] per_num,
    input logic        per_bnd,
    input logic        bnd_valid,
    input logic        bnd_seen,
    input logic        est_valid,
    input logic [31:0] est_tag,
    input logic [31:0] pb,
    input logic [31:0] cef_idx,
    input logic [31:0] data_idx,
    input logic [31:0] end_idx,
    input logic [ 7:0] cfg_rl,
    input logic [ 7:0] cfg_rx,
    input logic [ 7:0] cfg_rs,
    input logic [ 3:0] cfg_ks,
    input logic [ 3:0] cfg_kc,
    input logic [12:0] cfg_nb,
    input logic        frame_reserve,
    input logic        fe_ctx_valid
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LSTF = 3'd1;
  localparam logic [2:0] ST_STF = 3'd2;
  localparam logic [2:0] ST_CEF = 3'd3;
  localparam logic [2:0] ST_DATA = 3'd4;

  // EXIT RULES
  logic [31:0] deadline;
  logic [31:0] ahead;
  logic        field_state;
  logic        exit_due;

  always_comb begin
    field_state = (state == ST_STF) || (state == ST_CEF) || (state == ST_DATA);
    deadline = (state == ST_STF) ? cef_idx : (state == ST_CEF) ? data_idx : end_idx;
    ahead = deadline - est_tag - 32'd8;
    exit_due = ((state == ST_IDLE) && start_now) ||
        ((state == ST_LSTF) && per_valid && !per_bnd && !bnd_seen &&
         ({1'b0, per_num} >= {3'd0, cfg_rl} + {3'd0, cfg_rx})) ||
        ((state == ST_LSTF) && bnd_valid && bnd_seen) ||
        (field_state && est_valid && ahead[31]) ||
        ((state != ST_IDLE) && abort_now);
  end

  // PROGRESS
  // Every state is left in the cycle after its exit rule holds, and the fields last
  // R_S N_S + 1, 10 N_C (20 N_C for four streams) and 512 N_B + 64 chips from p_b.
  a_state_left :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) exit_due |=> state != $past(state));
  a_stf_chips :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      field_state |-> cef_idx == pb + 32'd1 + ({24'd0, cfg_rs} << cfg_ks));
  a_cef_chips :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      field_state |-> data_idx == cef_idx + ((32'd10 << cfg_kc) << LARGE_CEF));
  a_data_chips :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      field_state |-> end_idx == data_idx + ({19'd0, cfg_nb} << 9) + 32'd64);

  // L-STF WATCHDOG
  // LSTF is left by the second cycle after the estimation beat at s + (R_L + R_X) N_L + 512,
  // whatever the period tests and boundary reports.
  logic        lstf_short;
  logic [31:0] lstf_deadline;
  logic [31:0] lstf_ahead;
  logic        lstf_due;

  always_ff @(posedge clk) begin
    if (start_now) lstf_short <= short_lstf;
  end

  always_comb begin
    lstf_deadline = start_idx + (({24'd0, cfg_rl} + {24'd0, cfg_rx}) << (lstf_short ? 5 : 6)) +
        32'd512;
    lstf_ahead = lstf_deadline - est_tag - 32'd8;
    lstf_due = (state == ST_LSTF) && est_valid && lstf_ahead[31];
  end

  a_lstf_deadline :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      lstf_due |-> ##2 ($past(state) != ST_LSTF || state != ST_LSTF));

  // ONE DESCRIPTOR PER FRAME
  // Sent at the CEF start, or with the abort of a frame that ends before it.
  int undescribed;

  always_ff @(posedge clk) begin
    if (!rst_n) undescribed <= 0;
    else undescribed <= undescribed + int'(frame_reserve) - int'(fe_ctx_valid);
  end

  a_one_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      undescribed + int'(frame_reserve) - int'(fe_ctx_valid) ==
          int'(state == ST_LSTF || state == ST_STF));

endmodule

bind agc_frame_seq agc_frame_seq_progress_chk #(
    .LARGE_CEF(LARGE_CEF)
) u_agc_frame_seq_progress_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state         (state_reg),
    .start_now     (start_now),
    .abort_now     (abort_now),
    .start_idx     (start_reg),
    .short_lstf    (short_lstf),
    .per_valid     (per_valid),
    .per_num       (per_num),
    .per_bnd       (per_bnd),
    .bnd_valid     (bnd_valid),
    .bnd_seen      (bnd_seen_reg),
    .est_valid     (est_valid),
    .est_tag       (est_tag),
    .pb            (pb_reg),
    .cef_idx       (cef_idx_reg),
    .data_idx      (data_idx_reg),
    .end_idx       (end_idx_reg),
    .cfg_rl        (cfg_rl),
    .cfg_rx        (cfg_rx),
    .cfg_rs        (cfg_rs),
    .cfg_ks        (cfg_ks),
    .cfg_kc        (cfg_kc),
    .cfg_nb        (cfg_nb),
    .frame_reserve (frame_reserve),
    .fe_ctx_valid  (fe_ctx_valid)
);

module agc_frame_seq_long_chk #(
    parameter NUM_CHAINS = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              2:0] state,
    input logic                     bnd_seen,
    input logic [              1:0] ref_chain,
    input logic [   NUM_CHAINS-1:0] pk_valid,
    input logic [NUM_CHAINS*32-1:0] pk_idx,
    input logic [   NUM_CHAINS-1:0] pk_hit,
    input logic [             31:0] start_idx,
    input logic                     short_lstf,
    input logic [              7:0] cfg_rl,
    input logic [              7:0] cfg_rx,
    input logic [              3:0] cfg_kv,
    input logic                     long_lstf
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LSTF = 3'd1;

  // REFERENCE REPORT AND ITS PERIOD
  logic        report;
  logic        hit;
  logic [31:0] lead;
  int          period;
  logic        counted;
  logic        in_window;
  int          run;
  logic        third;

  always_comb begin
    report = 1'b0;
    hit    = 1'b0;
    lead   = '0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      if (chain == int'(ref_chain) && pk_valid[chain]) begin
        report = 1'b1;
        hit    = pk_hit[chain];
        lead   = pk_idx[32*chain+:32] - start_idx;
      end
    end
    period    = short_lstf ? int'(lead >> 5) : int'(lead >> 6);
    counted   = (state == ST_LSTF) && !bnd_seen && report;
    in_window = (period >= int'(cfg_rl) - int'(cfg_kv) + 2) && (period <= int'(cfg_rl) + int'(cfg_rx));
    third     = counted && hit && in_window && (run >= 2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == ST_IDLE) run <= 0;
    else if (counted) run <= (hit && in_window) ? run + 1 : 0;
  end

  // LONG_LSTF RULE
  // A reference report in the L-STF lies whole periods after the start index.
  a_long_report_period :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      counted |-> (short_lstf ? lead[4:0] == 5'd0 : lead[5:0] == 6'd0));
  a_long_set :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      third |-> ##2 (long_lstf || $past(state) != ST_LSTF));
  a_long_cause :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(rst_n) && $past(rst_n, 2) && $rose(long_lstf) |-> $past(third, 2));

endmodule

bind agc_frame_seq agc_frame_seq_long_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_agc_frame_seq_long_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (state_reg),
    .bnd_seen  (bnd_seen_reg),
    .ref_chain (ref_reg),
    .pk_valid  (det_pk_valid),
    .pk_idx    (det_pk_idx),
    .pk_hit    (det_pk_hit),
    .start_idx (start_reg),
    .short_lstf(short_lstf),
    .cfg_rl    (cfg_rl),
    .cfg_rx    (cfg_rx),
    .cfg_kv    (cfg_kv),
    .long_lstf (warn_reg[`AGC_WARN_LONG_LSTF])
);

module agc_frame_seq_main_chk #(
    parameter int NUM_CHAINS = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    align_load,
    input logic [  NUM_CHAINS-1:0] member,
    input logic [NUM_CHAINS*6-1:0] chain_off,
    input logic [             5:0] cfg_wp,
    input logic [            31:0] ref_pb,
    input logic [            31:0] pb
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // LATEST MEMBER LOCK IN THE PRECURSOR WINDOW
  int latest;
  int offset;

  always_comb begin
    latest = 0;
    offset = 0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      offset = int'($signed(chain_off[6*chain+:6]));
      if (member[chain] && offset >= 2 && offset <= int'(cfg_wp) && offset > latest)
        latest = offset;
    end
  end

  // The boundary loads follow the boundary report by a cycle, and the move is taken from
  // the offsets of the cycle before that report.
  a_main_path :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(rst_n) && $past(rst_n, 2) && align_load |-> pb - ref_pb == 32'($past(latest, 2)));

  c_main_path_moved :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) align_load && pb != ref_pb);

endmodule

bind agc_frame_seq agc_frame_seq_main_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_agc_frame_seq_main_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .align_load(align_load),
    .member    (member_reg),
    .chain_off (chain_off),
    .cfg_wp    (cfg_wp),
    .ref_pb    (ref_pb_reg),
    .pb        (pb_reg)
);

// Acquisition and field sequencer: frame start, boundary, field timing and aborts.
`include "agc_defs.vh"

module agc_frame_seq #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [           `AGC_CFG_W-1:0] cfg_active,
    input  wire                             run,
    output wire [           `AGC_CFG_W-1:0] frame_cfg,
    output wire                             frame_active,
    input  wire                             rec_slot_free,
    input  wire                             term_slot_free,
    input  wire                             ce_slot_free,
    output wire                             frame_reserve,
    input  wire                             all_valid,
    input  wire                             cycle_dropped,
    input  wire [           NUM_CHAINS-1:0] in_abort,
    input  wire                             cond_valid,
    input  wire [           `AGC_IDX_W-1:0] cond_tag,
    input  wire                             est_valid,
    input  wire [           `AGC_IDX_W-1:0] est_tag,
    input  wire                             est_ins,
    input  wire                             est_del,
    input  wire                             est_overflow,
    input  wire                             short_lstf,
    input  wire [           NUM_CHAINS-1:0] det_ver,
    input  wire [           NUM_CHAINS-1:0] det_pk_valid,
    input  wire [NUM_CHAINS*`AGC_IDX_W-1:0] det_pk_idx,
    input  wire [           NUM_CHAINS-1:0] det_pk_hit,
    input  wire [           NUM_CHAINS-1:0] det_pre,
    input  wire [NUM_CHAINS*`AGC_IDX_W-1:0] det_pre_idx,
    output wire [           NUM_CHAINS-1:0] det_hold,
    output wire [           NUM_CHAINS-1:0] det_drop,
    output wire [           NUM_CHAINS-1:0] det_take,
    output wire                             est_clear,
    output wire                             est_coarse_en,
    output wire [           `AGC_IDX_W-1:0] est_start_idx,
    output wire [                      1:0] est_ref,
    output wire [           NUM_CHAINS-1:0] est_member,
    output wire                             est_stf_start,
    output wire                             lstf_active,
    output wire [           `AGC_IDX_W-1:0] est_pb,
    input  wire                             per_valid,
    input  wire [                      9:0] per_num,
    input  wire                             per_bnd,
    input  wire                             bnd_valid,
    input  wire [           `AGC_IDX_W-1:0] bnd_idx,
    input  wire [                     23:0] coarse_cfo,
    input  wire                             coarse_range,
    input  wire [         NUM_CHAINS*6-1:0] chain_off,
    input  wire                             fine_valid,
    input  wire [                     23:0] fine_cfo,
    input  wire                             fine_range,
    input  wire [                     15:0] sco,
    input  wire [           NUM_CHAINS-1:0] stf_pass,
    input  wire                             tr_valid,
    input  wire                             tr_stage,
    input  wire [        NUM_CHAINS*16-1:0] tr_frac,
    output wire                             freq_load,
    output wire [                     23:0] freq,
    output wire                             phase_clear,
    output wire                             align_load,
    output wire [                      2:0] align_phase,
    output wire                             rate_load,
    output wire [                     23:0] rate,
    output wire                             frac_load,
    output wire [        NUM_CHAINS*16-1:0] frac,
    output wire                             hold_load,
    output wire [                     29:0] hold_drift,
    output wire                             load_at,
    output wire [           `AGC_IDX_W-1:0] load_chip,
    output wire                             grid_load,
    output wire [           `AGC_IDX_W-1:0] grid_chip,
    input  wire                             ce_nt_valid,
    input  wire [                     31:0] ce_nt_frame,
    input  wire [                      7:0] ce_nt,
    output wire                             slot_a_load,
    output wire                             slot_a_cef,
    output wire                             slot_b_load,
    output wire                             fe_ctx_valid,
    output wire [           `AGC_CTX_W-1:0] fe_ctx,
    output wire                             fe_ce_abort,
    output wire [           `AGC_ERR_W-1:0] fe_ce_abort_code,
    input  wire                             ce_fail,
    output wire                             fe_data_abort,
    output wire [           `AGC_ERR_W-1:0] fe_data_abort_code,
    input  wire                             eq_gi_abort,
    input  wire [                     31:0] eq_gi_abort_frame,
    output wire                             fine_late,
    output wire                             ev_preempt,
    output wire                             ev_missed_det,
    output wire                             ev_slip,
    output wire                             ev_dropped_cycle,
    output wire [    `AGC_SLIP_TABLE_W-1:0] slip_table
);

  localparam NC = NUM_CHAINS;
  localparam IDX_W = `AGC_IDX_W;
  localparam ERR_W = `AGC_ERR_W;
  localparam CFG_W = `AGC_CFG_W;
  localparam CTX_W = `AGC_CTX_W;
  localparam LARGE_CEF = (NUM_STREAMS > 2) ? 1'b1 : 1'b0;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LSTF = 3'd1;
  localparam [2:0] ST_STF = 3'd2;
  localparam [2:0] ST_CEF = 3'd3;
  localparam [2:0] ST_DATA = 3'd4;

  integer             chain;

  // FRAME CONFIGURATION FIELDS
  reg     [CFG_W-1:0] cfg_reg;
  wire    [      3:0] cfg_ks = `AGC_CFG(cfg_reg, `AGC_CW_FRAME0, 7, 4);
  wire    [      3:0] cfg_kc = `AGC_CFG(cfg_reg, `AGC_CW_FRAME0, 11, 8);
  wire    [      1:0] cfg_mod = `AGC_CFG(cfg_reg, `AGC_CW_FRAME0, 13, 12);
  wire    [      7:0] cfg_rl = `AGC_CFG(cfg_reg, `AGC_CW_FRAME1, 7, 0);
  wire    [      7:0] cfg_rs = `AGC_CFG(cfg_reg, `AGC_CW_FRAME1, 15, 8);
  wire    [      7:0] cfg_rx = `AGC_CFG(cfg_reg, `AGC_CW_FRAME1, 23, 16);
  wire    [     12:0] cfg_nb = `AGC_CFG(cfg_reg, `AGC_CW_FRAME2, 12, 0);
  wire    [     31:0] cfg_eq = `AGC_CFG(cfg_reg, `AGC_CW_EQ0, 31, 0);
  wire    [     31:0] cfg_gi = `AGC_CFG(cfg_reg, `AGC_CW_GOLAY_GI, 31, 0);
  wire    [      3:0] cfg_kv = `AGC_CFG(cfg_reg, `AGC_CW_DET1, 3, 0);

  // TAG COMPARISONS
  function reached;
    input valid;
    input [IDX_W-1:0] tag;
    input [IDX_W-1:0] target;
    reg [IDX_W-1:0] ahead;
    begin
      ahead   = target - tag - 32'd8;
      reached = valid && ahead[IDX_W-1];
    end
  endfunction

  // STATE
  reg  [      2:0] state_reg;
  reg  [     31:0] frame_num_reg;
  reg  [     31:0] next_num_reg;
  reg  [IDX_W-1:0] start_reg;
  reg  [      1:0] ref_reg;
  reg  [   NC-1:0] member_reg;
  reg              lost_reg;
  reg              lost_tested_reg;  // the test awaited by the lost mark has come
  reg  [      1:0] lost_per_reg;  // period of the report that set the mark
  reg              bnd_seen_reg;
  reg  [IDX_W-1:0] pb_reg;  // boundary on the main path
  reg  [IDX_W-1:0] ref_pb_reg;  // reference chain's report of the boundary period
  reg  [      4:0] main_shift_reg;  // boundary less the reference report, set under MAIN PATH
  reg  [IDX_W-1:0] cef_lead_reg;  // R_S N_S + 1 + main_shift_reg
  reg  [IDX_W-1:0] cef_idx_reg;
  reg  [IDX_W-1:0] data_idx_reg;
  reg  [IDX_W-1:0] end_idx_reg;
  reg  [     23:0] coarse_reg;
  reg  [     23:0] fine_reg;
  reg              fine_ready_reg;
  reg              fine_wait_reg;
  reg              fine_done_reg;
  reg              fine_late_reg;
  reg  [      7:0] warn_reg;
  reg  [   NC-1:0] stf_mask_reg;
  reg  [     63:0] main_tone_reg;
  reg              restart_reg;
  reg  [      1:0] restart_chain_reg;
  reg  [IDX_W-1:0] restart_idx_reg;

  wire             in_frame = (state_reg != ST_IDLE);

  // START CANDIDATE
  reg              quiet_reg;
  reg  [IDX_W-1:0] quiet_idx_reg;
  reg  [IDX_W-1:0] quiet_ahead;
  reg  [      1:0] ver_chain;
  reg  [IDX_W-1:0] ver_idx;
  reg              ver_any;
  reg              ver_early;  // the candidate lies inside the quiet window

  // The window test is made for every chain and only its result is selected, which keeps
  // the subtraction off the path from det_ver to the estimator's member mask.
  always @(*) begin
    ver_chain = 2'd0;
    ver_idx   = det_pk_idx[IDX_W-1:0];
    ver_any   = 1'b0;
    ver_early = 1'b0;
    for (chain = NC - 1; chain >= 0; chain = chain - 1) begin
      quiet_ahead = quiet_idx_reg - det_pk_idx[IDX_W*chain+:IDX_W];
      if (det_ver[chain]) begin
        ver_chain = chain[1:0];
        ver_idx   = det_pk_idx[IDX_W*chain+:IDX_W];
        ver_any   = 1'b1;
        ver_early = !quiet_ahead[IDX_W-1] && (quiet_ahead != {IDX_W{1'b0}});
      end
    end
  end

  // QUIET WINDOW AFTER A FRAME
  wire ver_quiet = quiet_reg && ver_early;
  // Reports trail the conditioned stream by the search correlator and detector latency.
  wire quiet_over = quiet_reg && reached(cond_valid, cond_tag, quiet_idx_reg + 32'd256);
  wire [7:0] act_rl = `AGC_CFG(cfg_active, `AGC_CW_FRAME1, 7, 0);
  wire [7:0] act_rs = `AGC_CFG(cfg_active, `AGC_CW_FRAME1, 15, 8);
  wire [3:0] act_kl = `AGC_CFG(cfg_active, `AGC_CW_FRAME0, 3, 0);
  wire [3:0] act_ks = `AGC_CFG(cfg_active, `AGC_CW_FRAME0, 7, 4);
  wire [IDX_W-1:0] preamble_len = ({24'd0, act_rl} << act_kl) + ({24'd0, act_rs} << act_ks) + 32'd128;

  // The window end is picked by state alone, which keeps the abort decision off its adder.
  wire [IDX_W-1:0] quiet_base = (state_reg == ST_IDLE) ?
      (restart_reg ? restart_idx_reg : ver_idx) : start_reg;
  wire [IDX_W-1:0] quiet_idx_new = (state_reg == ST_IDLE || state_reg == ST_LSTF) ?
      quiet_base + preamble_len : cef_idx_reg + 32'd64;

  wire slots_free = run && rec_slot_free && term_slot_free && ce_slot_free;
  wire ver_new = ver_any && !ver_quiet;
  wire start_normal = (state_reg == ST_IDLE) && !restart_reg && ver_new && slots_free;
  wire start_restart = (state_reg == ST_IDLE) && restart_reg && slots_free;
  wire start_now = start_normal || start_restart;
  wire missed_now = (state_reg == ST_IDLE) && slots_free == 1'b0 && run && (restart_reg || ver_new);
  wire quiet_drop = (state_reg == ST_IDLE) && ver_any && ver_quiet && !restart_reg;
  wire [IDX_W-1:0] start_idx_now = start_restart ? restart_idx_reg : ver_idx;
  wire [1:0] start_ref_now = start_restart ? restart_chain_reg : ver_chain;
  reg [NC-1:0] restart_mask;

  always @(*) begin
    for (chain = 0; chain < NC; chain = chain + 1)
    restart_mask[chain] = (chain[1:0] == restart_chain_reg);
  end

  wire [   NC-1:0] start_mask_now = start_restart ? restart_mask : det_ver;
  wire [   NC-1:0] join_now = (state_reg == ST_LSTF) ? det_ver : {NC{1'b0}};
  wire [   NC-1:0] member_now = start_now ? start_mask_now : (member_reg | join_now);

  // REFERENCE REPORTS AND PREEMPTION
  reg              ref_report;
  reg              ref_hit;
  reg              pre_any;
  reg  [      1:0] pre_chain;
  reg  [IDX_W-1:0] pre_idx;
  reg  [IDX_W-1:0] pre_past_stf;

  always @(*) begin
    ref_report = 1'b0;
    ref_hit    = 1'b0;
    pre_any    = 1'b0;
    pre_chain  = 2'd0;
    pre_idx    = det_pre_idx[IDX_W-1:0];
    for (chain = NC - 1; chain >= 0; chain = chain - 1) begin
      if (chain[1:0] == ref_reg && det_pk_valid[chain]) begin
        ref_report = 1'b1;
        ref_hit    = det_pk_hit[chain];
      end
      pre_past_stf = det_pre_idx[IDX_W*chain+:IDX_W] - cef_idx_reg - 32'd64;
      if (det_pre[chain] && (state_reg == ST_LSTF || !pre_past_stf[IDX_W-1])) begin
        pre_any   = 1'b1;
        pre_chain = chain[1:0];
        pre_idx   = det_pre_idx[IDX_W*chain+:IDX_W];
      end
    end
  end

  // REFERENCE REPORT INDEX
  // The period and the LONG_LSTF lead need only the low 16 bits.
  reg [15:0] ref_idx;

  always @(*) begin
    ref_idx = det_pk_idx[15:0];
    for (chain = 0; chain < NC; chain = chain + 1) begin
      if (chain[1:0] == ref_reg) ref_idx = det_pk_idx[IDX_W*chain+:16];
    end
  end

  // REFERENCE PERIOD
  // Numbered from the start index like the estimator's periods. Only the period bits of
  // ref_rel are used.
  // verilator lint_off UNUSEDSIGNAL
  wire [ 7:0] ref_rel = ref_idx[7:0] - start_reg[7:0] + (short_lstf ? 8'd16 : 8'd32);
  // verilator lint_on UNUSEDSIGNAL
  wire [ 1:0] ref_per = short_lstf ? ref_rel[6:5] : ref_rel[7:6];

  // LONG L-STF
  // A preamble joined at the locked phase keeps the reference hit past the periods that one
  // L-STF gives. The period comes from pk_idx - s of a registered report, and three reports
  // in a row with the peak inside the window set LONG_LSTF one cycle later. Reports lie whole
  // periods after s, so the difference is taken from bit 5 up.
  reg         long_report_reg;  // reference report in LSTF before a boundary
  reg         long_hit_reg;
  reg  [10:0] long_lead_reg;  // pk_idx - s in units of 32 samples
  reg  [ 9:0] long_first_reg;  // R_L - K_V + 2, at least 0
  reg  [ 9:0] long_last_reg;  // R_L + R_X
  reg  [ 1:0] long_run_reg;  // reports in a row with the peak inside the window
  wire [10:0] long_first_new = {3'd0, cfg_rl} + 11'd2 - {7'd0, cfg_kv};
  wire [ 9:0] long_period = short_lstf ? long_lead_reg[9:0] : long_lead_reg[10:1];
  wire        long_inside = (long_period >= long_first_reg) && (long_period <= long_last_reg);
  wire        long_count = long_report_reg && long_hit_reg && long_inside;
  wire        long_set = long_count && (long_run_reg == 2'd2) && (state_reg == ST_LSTF);

  always @(posedge clk) begin
    if (!rst_n) begin
      long_report_reg <= 1'b0;
      long_hit_reg    <= 1'b0;
      long_lead_reg   <= 11'd0;
      long_first_reg  <= 10'd0;
      long_last_reg   <= 10'd0;
      long_run_reg    <= 2'd0;
    end else begin
      long_report_reg <= (state_reg == ST_LSTF) && !bnd_seen_reg && ref_report;
      long_hit_reg    <= ref_hit;
      long_lead_reg   <= ref_idx[15:5] - start_reg[15:5];
      long_first_reg  <= long_first_new[10] ? 10'd0 : long_first_new[9:0];
      long_last_reg   <= {2'd0, cfg_rl} + {2'd0, cfg_rx};

      if (start_now) long_run_reg <= 2'd0;
      else if (long_report_reg && !long_count) long_run_reg <= 2'd0;
      else if (long_count && long_run_reg != 2'd2) long_run_reg <= long_run_reg + 2'd1;
    end
  end

  // LOST REFERENCE LOCK
  wire [1:0] lost_wait = per_num[1:0] - lost_per_reg;  // 2 is the test before the awaited one

  // The frame's own STF can correlate with S_L every 64 chips, so a candidate must have
  // recurred at least one period past the STF.
  wire lstf_lost = lost_reg && lost_tested_reg && !bnd_seen_reg;
  wire preempt_now = pre_any && ((state_reg == ST_LSTF && lstf_lost) ||
      state_reg == ST_CEF || state_reg == ST_DATA);

  // L-STF WATCHDOG
  // LSTF also ends on the estimation stream, 512 samples past period R_L + R_X, because a
  // passed test whose boundary report never comes would hold the frame there. The compare
  // is registered to keep est_tag off the abort decision.
  localparam [IDX_W-1:0] LSTF_SLACK = 512;

  wire [7:0] act_rx = `AGC_CFG(cfg_active, `AGC_CW_FRAME1, 23, 16);
  wire [IDX_W-1:0] lstf_periods = {24'd0, act_rl} + {24'd0, act_rx};
  wire [IDX_W-1:0] lstf_span = (short_lstf ? (lstf_periods << 5) : (lstf_periods << 6)) +
      LSTF_SLACK;
  reg [IDX_W-1:0] lstf_deadline_reg;
  reg lstf_expired_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lstf_deadline_reg <= {IDX_W{1'b0}};
      lstf_expired_reg  <= 1'b0;
    end else begin
      if (start_now) lstf_deadline_reg <= start_idx_now + lstf_span;
      lstf_expired_reg <= (state_reg == ST_LSTF) && reached(est_valid, est_tag, lstf_deadline_reg);
    end
  end

  // ABORT CAUSES, LOWEST CODE FIRST
  wire no_boundary_now = (state_reg == ST_LSTF) && per_valid && !per_bnd && !bnd_seen_reg &&
      ({1'b0, per_num} >= {3'd0, cfg_rl} + {3'd0, cfg_rx});
  wire lstf_timeout_now = (state_reg == ST_LSTF) && lstf_expired_reg;
  wire stream_count_now = (state_reg == ST_STF) && fine_valid && (stf_pass != {NC{1'b1}});
  wire gi_abort_now = (state_reg == ST_DATA) && eq_gi_abort && (eq_gi_abort_frame == frame_num_reg);
  reg [ERR_W-1:0] abort_code;

  always @(*) begin
    if (!in_frame) abort_code = `AGC_ERR_NONE;
    else if (no_boundary_now || lstf_timeout_now) abort_code = `AGC_ERR_NO_BOUNDARY;
    else if (stream_count_now) abort_code = `AGC_ERR_STREAM_COUNT;
    else if (|in_abort) abort_code = `AGC_ERR_INPUT;
    else if (!all_valid || gi_abort_now) abort_code = `AGC_ERR_TRUNCATED;
    else if (preempt_now) abort_code = `AGC_ERR_PREEMPTED;
    else if (est_overflow) abort_code = `AGC_ERR_OVERFLOW;
    else if (!run) abort_code = `AGC_ERR_STOPPED;
    else abort_code = `AGC_ERR_NONE;
  end

  // ce_fail belongs to a frame past its CEF start, so it only masks aborts there
  wire             ce_fail_now = ce_fail && (state_reg == ST_CEF || state_reg == ST_DATA);
  wire             abort_now = (abort_code != `AGC_ERR_NONE) && !ce_fail_now;

  // FIELD EVENTS
  wire             fine_due = reached(cond_valid, cond_tag, cef_idx_reg - 32'd8);
  wire             cef_now = (state_reg == ST_STF) && reached(est_valid, est_tag, cef_idx_reg);
  wire             data_now = (state_reg == ST_CEF) && reached(est_valid, est_tag, data_idx_reg);
  wire             end_now = (state_reg == ST_DATA) && reached(est_valid, est_tag, end_idx_reg);
  wire             ce_end_now = ce_fail_now;
  wire             boundary_now = (state_reg == ST_LSTF) && bnd_valid;

  wire [IDX_W-1:0] pb_main = bnd_idx + {27'd0, main_shift_reg};
  wire [IDX_W-1:0] cef_idx_new = bnd_idx + cef_lead_reg;
  wire [IDX_W-1:0] cef_len = (32'd10 << cfg_kc) << LARGE_CEF;
  wire [IDX_W-1:0] data_len = ({19'd0, cfg_nb} << 9) + 32'd64;
  reg  [     63:0] main_tone_new;

  always @(*) begin
    main_tone_new = 64'd0;
    for (chain = 0; chain < NC; chain = chain + 1)
    if (member_reg[chain])
      main_tone_new[16*chain+:16] = {{10{chain_off[6*chain+5]}}, chain_off[6*chain+:6]};
  end

  // RESAMPLER CONTROL
  // The estimator's SCO follows its CFO by two cycles, so the coarse rate is loaded two
  // cycles after the boundary and the fine rate waits for its own copy. The coarse rate is
  // staged for the chip p_b + 513, the loads of the fine step for T, and the fine rate
  // carries the hold.
  localparam [IDX_W-1:0] STF_LOAD_OFFSET = 513;
  localparam [IDX_W-1:0] GRID_OFFSET = 1088;  // T_data + 64 + 1024 is block 2's window

  wire bnd_take = boundary_now && bnd_seen_reg && !abort_now;
  wire                      fine_load_now = (state_reg == ST_STF && fine_due && !fine_done_reg &&
      fine_ready_reg) || (fine_wait_reg && fine_valid);
  wire [23:0] sco_rate = {{8{sco[15]}}, sco};
  reg [1:0] coarse_wait_reg;
  reg [1:0] fine_sco_wait_reg;
  reg fine_sco_ready_reg;
  reg [23:0] fine_rate_reg;
  reg fine_rate_due_reg;
  reg frac_fine_ready_reg;
  reg [NC*16-1:0] frac_fine_reg;
  reg [NC*16-1:0] frac_total_reg;
  reg rate_load_reg;
  reg [23:0] rate_reg;
  reg frac_load_reg;
  reg [NC*16-1:0] frac_reg;
  reg hold_load_reg;
  reg [29:0] hold_drift_reg;
  reg load_at_reg;
  reg [IDX_W-1:0] load_chip_reg;
  reg grid_load_reg;
  reg [IDX_W-1:0] grid_chip_reg;
  wire fine_rate_now = (fine_load_now || fine_rate_due_reg) && fine_sco_ready_reg;

  // The stage-1 offset is an immediate load, so a coarse rate due in the same cycle waits
  // one cycle rather than stage the offset with it.
  reg coarse_due_reg;
  wire coarse_now = (state_reg == ST_STF) && (coarse_wait_reg[1] || coarse_due_reg);
  wire stage1_now = (state_reg == ST_STF) && tr_valid && !tr_stage;

  // r at the first CEF chip: the fine SCO times half the CEF, 5 N_C (10 N_C in the large CEF)
  wire [29:0] fine_rho = {{14{fine_rate_reg[15]}}, fine_rate_reg[15:0]};
  wire [29:0] fine_rho_5 = (fine_rho << 2) + fine_rho;
  wire [29:0] hold_drift_now = (fine_rho_5 << cfg_kc) << LARGE_CEF;

  // n_t of the frame in progress sets the slip grid
  wire grid_now = ce_nt_valid && (ce_nt_frame == frame_num_reg) &&
      (state_reg == ST_CEF || state_reg == ST_DATA);
  wire [IDX_W-1:0] nt_offset = {{(IDX_W - 8) {ce_nt[7]}}, ce_nt};

  always @(posedge clk) begin
    if (!rst_n) begin
      coarse_wait_reg     <= 2'd0;
      fine_sco_wait_reg   <= 2'd0;
      fine_sco_ready_reg  <= 1'b0;
      fine_rate_reg       <= 24'd0;
      fine_rate_due_reg   <= 1'b0;
      frac_fine_ready_reg <= 1'b0;
      frac_fine_reg       <= {(NC * 16) {1'b0}};
      frac_total_reg      <= {(NC * 16) {1'b0}};
      rate_load_reg       <= 1'b0;
      rate_reg            <= 24'd0;
      frac_load_reg       <= 1'b0;
      frac_reg            <= {(NC * 16) {1'b0}};
      hold_load_reg       <= 1'b0;
      hold_drift_reg      <= 30'd0;
      load_at_reg         <= 1'b0;
      load_chip_reg       <= {IDX_W{1'b0}};
      coarse_due_reg      <= 1'b0;
      grid_load_reg       <= 1'b0;
      grid_chip_reg       <= {IDX_W{1'b0}};
    end else begin
      rate_load_reg     <= 1'b0;
      frac_load_reg     <= 1'b0;
      hold_load_reg     <= 1'b0;
      load_at_reg       <= 1'b0;
      grid_load_reg     <= 1'b0;
      coarse_wait_reg   <= {coarse_wait_reg[0], bnd_take};
      fine_sco_wait_reg <= {fine_sco_wait_reg[0], state_reg == ST_STF && fine_valid};

      // coarse SCO and stage-1 timing in the STF
      if (coarse_now) coarse_due_reg <= stage1_now;
      if (coarse_now && !stage1_now) begin
        rate_load_reg <= 1'b1;
        rate_reg      <= sco_rate;
        load_at_reg   <= 1'b1;
        load_chip_reg <= pb_reg + STF_LOAD_OFFSET;
      end
      if (stage1_now) begin
        frac_load_reg  <= 1'b1;
        frac_reg       <= tr_frac;
        frac_total_reg <= tr_frac;
      end
      if (state_reg == ST_STF && tr_valid && tr_stage) begin
        frac_fine_ready_reg <= 1'b1;
        frac_fine_reg       <= tr_frac;
      end

      // fine SCO, stage-2 timing and the hold with the fine CFO
      if (fine_sco_wait_reg[1]) begin
        fine_sco_ready_reg <= 1'b1;
        fine_rate_reg      <= sco_rate;
      end
      if (fine_load_now && !fine_sco_ready_reg) fine_rate_due_reg <= 1'b1;
      if (fine_rate_now) begin
        fine_rate_due_reg <= 1'b0;
        rate_load_reg     <= 1'b1;
        rate_reg          <= fine_rate_reg;
        hold_load_reg     <= 1'b1;
        hold_drift_reg    <= hold_drift_now;
        load_at_reg       <= 1'b1;
        load_chip_reg     <= cef_idx_reg;
      end
      if (fine_load_now && frac_fine_ready_reg) begin
        frac_load_reg  <= 1'b1;
        frac_reg       <= frac_fine_reg;
        frac_total_reg <= frac_fine_reg;
        load_at_reg    <= 1'b1;
        load_chip_reg  <= cef_idx_reg;
      end

      // slip grid from the channel estimator's n_t
      if (grid_now) begin
        grid_load_reg <= 1'b1;
        grid_chip_reg <= data_idx_reg + GRID_OFFSET + nt_offset;
      end

      // frame start: no SCO, no offset, loaded at once
      if (start_now) begin
        rate_load_reg       <= 1'b1;
        rate_reg            <= 24'd0;
        frac_load_reg       <= 1'b1;
        frac_reg            <= {(NC * 16) {1'b0}};
        frac_total_reg      <= {(NC * 16) {1'b0}};
        hold_load_reg       <= 1'b0;
        load_at_reg         <= 1'b0;
        coarse_due_reg      <= 1'b0;
        fine_sco_ready_reg  <= 1'b0;
        fine_rate_due_reg   <= 1'b0;
        frac_fine_ready_reg <= 1'b0;
      end
    end
  end

  // SLIP COUNTS
  // The record is written well after the front end has left the frame, so the counts of
  // the last eight frames are kept by frame number. No more than eight frames can hold a
  // status slot.
  reg [7:0] ins_count_reg;
  reg [7:0] del_count_reg;
  reg ev_slip_reg;
  reg [`AGC_SLIP_TABLE_W-1:0] slip_table_reg;
  wire count_slip = in_frame && est_valid;
  wire [               7:0] ins_count_next = (count_slip && est_ins && ins_count_reg != 8'hFF) ?
      ins_count_reg + 8'd1 : ins_count_reg;
  wire [               7:0] del_count_next = (count_slip && est_del && del_count_reg != 8'hFF) ?
      del_count_reg + 8'd1 : del_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ins_count_reg  <= 8'd0;
      del_count_reg  <= 8'd0;
      ev_slip_reg    <= 1'b0;
      slip_table_reg <= {`AGC_SLIP_TABLE_W{1'b0}};
    end else begin
      ev_slip_reg <= count_slip && (est_ins || est_del);
      if (start_now) begin
        ins_count_reg <= 8'd0;
        del_count_reg <= 8'd0;
      end else begin
        ins_count_reg <= ins_count_next;
        del_count_reg <= del_count_next;
      end
      if (in_frame) slip_table_reg[16*frame_num_reg[2:0]+:16] <= {del_count_next, ins_count_next};
    end
  end

  // OUTPUT REGISTERS
  reg             frame_reserve_reg;
  reg             ctx_valid_reg;
  reg [CTX_W-1:0] ctx_reg;
  reg             ce_abort_reg;
  reg             data_abort_reg;
  reg [ERR_W-1:0] abort_code_reg;
  reg             freq_load_reg;
  reg [     23:0] freq_reg;
  reg             phase_clear_reg;
  reg             align_load_reg;
  reg [      2:0] align_phase_reg;
  reg             slot_a_load_reg;
  reg             slot_a_cef_reg;
  reg             slot_b_load_reg;
  reg [   NC-1:0] drop_reg;
  reg [   NC-1:0] take_reg;
  reg             clear_reg;
  reg             stf_start_reg;
  reg             preempt_reg;
  reg             missed_reg;
  reg             dropped_reg;

  // descriptor of the running frame with a given error code
  function [CTX_W-1:0] descriptor;
    input [ERR_W-1:0] code;
    input [NC-1:0] stf_mask;
    reg [CTX_W-1:0] ctx;
    begin
      ctx = {CTX_W{1'b0}};
      ctx[`AGC_REC_FRAME_NUM] = frame_num_reg;
      ctx[`AGC_REC_START_IDX] = start_reg;
      ctx[`AGC_REC_BOUNDARY_IDX] = pb_reg;
      ctx[`AGC_REC_ERROR] = code;
      ctx[`AGC_REC_WARN] = warn_reg;
      ctx[112+:NC] = member_reg;
      ctx[116+:NC] = stf_mask;
      ctx[`AGC_REC_CFO_COARSE] = coarse_reg;
      ctx[`AGC_REC_CFO_FINE] = fine_reg;
      ctx[`AGC_REC_SCO] = sco;
      ctx[`AGC_REC_MAIN_TONE] = main_tone_reg;
      ctx[256+:16*NC] = frac_total_reg;
      ctx[`AGC_CTX_DATA_IDX] = data_idx_reg;
      ctx[`AGC_CTX_CEF_IDX] = cef_idx_reg;
      ctx[`AGC_CTX_MOD] = cfg_mod;
      ctx[`AGC_CTX_NB] = cfg_nb;
      ctx[`AGC_CTX_LLR_SCALE] = cfg_eq[7:0];
      ctx[`AGC_CTX_KG] = cfg_eq[11:8];
      ctx[`AGC_CTX_PHASE_GAIN] = cfg_eq[15:12];
      ctx[`AGC_CTX_GI_WORD] = cfg_gi;
      ctx[`AGC_CTX_LARGE_CEF] = LARGE_CEF;
      ctx[`AGC_CTX_GI_RATIO] = cfg_eq[31:16];
      descriptor = ctx;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_IDLE;
      frame_num_reg     <= 32'd0;
      next_num_reg      <= 32'd0;
      start_reg         <= {IDX_W{1'b0}};
      ref_reg           <= 2'd0;
      member_reg        <= {NC{1'b0}};
      lost_reg          <= 1'b0;
      lost_tested_reg   <= 1'b0;
      lost_per_reg      <= 2'd0;
      bnd_seen_reg      <= 1'b0;
      pb_reg            <= {IDX_W{1'b0}};
      ref_pb_reg        <= {IDX_W{1'b0}};
      cef_idx_reg       <= {IDX_W{1'b0}};
      data_idx_reg      <= {IDX_W{1'b0}};
      end_idx_reg       <= {IDX_W{1'b0}};
      coarse_reg        <= 24'd0;
      fine_reg          <= 24'd0;
      fine_ready_reg    <= 1'b0;
      fine_wait_reg     <= 1'b0;
      fine_done_reg     <= 1'b0;
      fine_late_reg     <= 1'b0;
      warn_reg          <= 8'd0;
      stf_mask_reg      <= {NC{1'b0}};
      main_tone_reg     <= 64'd0;
      restart_reg       <= 1'b0;
      quiet_reg         <= 1'b0;
      quiet_idx_reg     <= {IDX_W{1'b0}};
      restart_chain_reg <= 2'd0;
      restart_idx_reg   <= {IDX_W{1'b0}};
      cfg_reg           <= {CFG_W{1'b0}};
      frame_reserve_reg <= 1'b0;
      ctx_valid_reg     <= 1'b0;
      ctx_reg           <= {CTX_W{1'b0}};
      ce_abort_reg      <= 1'b0;
      data_abort_reg    <= 1'b0;
      abort_code_reg    <= {ERR_W{1'b0}};
      freq_load_reg     <= 1'b0;
      freq_reg          <= 24'd0;
      phase_clear_reg   <= 1'b0;
      align_load_reg    <= 1'b0;
      align_phase_reg   <= 3'd0;
      slot_a_load_reg   <= 1'b0;
      slot_a_cef_reg    <= 1'b0;
      slot_b_load_reg   <= 1'b0;
      drop_reg          <= {NC{1'b0}};
      take_reg          <= {NC{1'b0}};
      clear_reg         <= 1'b1;
      stf_start_reg     <= 1'b0;
      preempt_reg       <= 1'b0;
      missed_reg        <= 1'b0;
      dropped_reg       <= 1'b0;
    end else begin
      frame_reserve_reg <= 1'b0;
      ctx_valid_reg     <= 1'b0;
      ce_abort_reg      <= 1'b0;
      data_abort_reg    <= 1'b0;
      freq_load_reg     <= 1'b0;
      phase_clear_reg   <= 1'b0;
      align_load_reg    <= 1'b0;
      slot_a_load_reg   <= 1'b0;
      slot_b_load_reg   <= 1'b0;
      drop_reg          <= {NC{1'b0}};
      take_reg          <= {NC{1'b0}};
      clear_reg         <= 1'b0;
      stf_start_reg     <= 1'b0;
      preempt_reg       <= 1'b0;
      missed_reg        <= missed_now;
      dropped_reg       <= cycle_dropped;
      fine_late_reg     <= 1'b0;

      // frame start
      if (start_now) begin
        state_reg         <= ST_LSTF;
        frame_reserve_reg <= 1'b1;
        cfg_reg           <= cfg_active;
        frame_num_reg     <= next_num_reg;
        next_num_reg      <= next_num_reg + 1'b1;
        start_reg         <= start_idx_now;
        ref_reg           <= start_ref_now;
        lost_reg          <= 1'b0;
        bnd_seen_reg      <= 1'b0;
        pb_reg            <= {IDX_W{1'b0}};
        ref_pb_reg        <= {IDX_W{1'b0}};
        cef_idx_reg       <= {IDX_W{1'b0}};
        data_idx_reg      <= {IDX_W{1'b0}};
        end_idx_reg       <= {IDX_W{1'b0}};
        coarse_reg        <= 24'd0;
        fine_reg          <= 24'd0;
        fine_ready_reg    <= 1'b0;
        fine_wait_reg     <= 1'b0;
        fine_done_reg     <= 1'b0;
        warn_reg          <= 8'd0;
        stf_mask_reg      <= {NC{1'b0}};
        main_tone_reg     <= 64'd0;
        freq_load_reg     <= 1'b1;
        freq_reg          <= 24'd0;
        phase_clear_reg   <= 1'b1;
        take_reg          <= start_restart ? restart_mask : {NC{1'b0}};
      end
      if (state_reg == ST_IDLE) restart_reg <= 1'b0;

      // quiet window, so that the STF of a missed or ended frame never starts another
      if (quiet_over) quiet_reg <= 1'b0;
      if (quiet_drop) drop_reg <= det_ver;
      if (missed_now || (in_frame && (abort_now || end_now || ce_end_now))) begin
        quiet_reg     <= 1'b1;
        quiet_idx_reg <= quiet_idx_new;
      end
      member_reg <= member_now;

      // L-STF
      // The reference peak also ends after the inverted period, whose test arrives one or two
      // reports later. A miss therefore counts only from the test of the period before the
      // first missing report, and only if no boundary was found by then, so an echo's L-STF
      // tail cannot preempt the frame. Further misses keep the mark and its test.
      if (state_reg == ST_LSTF && ref_report) lost_reg <= !ref_hit;
      if (ref_report && (ref_hit || !lost_reg)) begin
        lost_tested_reg <= 1'b0;
        lost_per_reg    <= ref_per;
      end else if (per_valid && lost_wait != 2'd2) begin
        lost_tested_reg <= 1'b1;
      end

      if (long_set) warn_reg[`AGC_WARN_LONG_LSTF] <= 1'b1;

      // boundary
      if (state_reg == ST_LSTF && per_valid && per_bnd) bnd_seen_reg <= 1'b1;
      if (boundary_now && bnd_seen_reg && !abort_now) begin
        state_reg                         <= ST_STF;
        pb_reg                            <= pb_main;
        ref_pb_reg                        <= bnd_idx;
        cef_idx_reg                       <= cef_idx_new;
        data_idx_reg                      <= cef_idx_new + cef_len;
        end_idx_reg                       <= cef_idx_new + cef_len + data_len;
        coarse_reg                        <= coarse_cfo;
        fine_reg                          <= coarse_cfo;
        freq_load_reg                     <= 1'b1;
        freq_reg                          <= coarse_cfo;
        align_load_reg                    <= 1'b1;
        align_phase_reg                   <= pb_main[2:0] + 3'd1;
        slot_a_load_reg                   <= 1'b1;
        slot_a_cef_reg                    <= 1'b0;
        stf_start_reg                     <= 1'b1;
        main_tone_reg                     <= main_tone_new;
        warn_reg[`AGC_WARN_CFO_RANGE]     <= coarse_range;
        warn_reg[`AGC_WARN_CHAIN_MISSING] <= (member_reg != {NC{1'b1}});
      end

      // STF
      if (state_reg == ST_STF && fine_valid) begin
        stf_mask_reg   <= stf_pass;
        fine_reg       <= fine_cfo;
        fine_ready_reg <= 1'b1;
        if (fine_range) warn_reg[`AGC_WARN_CFO_RANGE] <= 1'b1;
      end
      if (state_reg == ST_STF && fine_due && !fine_done_reg && !fine_ready_reg && !fine_valid) begin
        fine_wait_reg <= 1'b1;
        fine_done_reg <= 1'b1;
      end
      if ((state_reg == ST_STF && fine_due && !fine_done_reg && fine_ready_reg) ||
          (fine_wait_reg && fine_valid)) begin
        freq_load_reg <= 1'b1;
        freq_reg      <= fine_wait_reg ? fine_cfo : fine_reg;
        fine_wait_reg <= 1'b0;
        fine_late_reg <= fine_wait_reg;
        fine_done_reg <= 1'b1;
      end
      if (cef_now && !abort_now) begin
        state_reg       <= ST_CEF;
        slot_a_load_reg <= 1'b1;
        slot_a_cef_reg  <= 1'b1;
        slot_b_load_reg <= 1'b1;
        ctx_valid_reg   <= 1'b1;
        ctx_reg         <= descriptor(`AGC_ERR_NONE, stf_mask_reg);
      end

      // CEF AND DATA
      if (data_now && !abort_now && !ce_fail_now) state_reg <= ST_DATA;
      if ((end_now || ce_end_now) && !abort_now) begin
        state_reg <= ST_IDLE;
        drop_reg  <= {NC{1'b1}};
        clear_reg <= 1'b1;
      end

      // aborts
      if (abort_now) begin
        state_reg      <= ST_IDLE;
        drop_reg       <= {NC{1'b1}};
        clear_reg      <= 1'b1;
        abort_code_reg <= abort_code;
        fine_wait_reg  <= 1'b0;
        if (state_reg == ST_LSTF || state_reg == ST_STF) begin
          ctx_valid_reg <= 1'b1;
          ctx_reg       <= descriptor(abort_code, stream_count_now ? stf_pass : stf_mask_reg);
        end else if (state_reg == ST_CEF) begin
          ce_abort_reg <= 1'b1;
        end else begin
          data_abort_reg <= 1'b1;
        end
        if (abort_code == `AGC_ERR_PREEMPTED) begin
          preempt_reg       <= 1'b1;
          restart_reg       <= 1'b1;
          restart_chain_reg <= pre_chain;
          restart_idx_reg   <= pre_idx;
        end
      end
    end
  end

  // MAIN PATH
  // A reference chain locked on a precursor reports ahead of the members locked on the main
  // path, so the boundary moves to the latest member lock 2 to W_P samples after the
  // reference report. The move and the lead of T are registered from the offsets of the
  // cycle before, which keeps the compares off the field adders.
  wire [5:0] cfg_wp = `AGC_CFG(cfg_reg, `AGC_CW_FRAME2, 29, 24);
  reg  [4:0] main_shift_new;

  always @(*) begin
    main_shift_new = 5'd0;
    for (chain = 0; chain < NC; chain = chain + 1) begin
      if (member_reg[chain] && !chain_off[6*chain+5] && chain_off[6*chain+:5] >= 5'd2 &&
          {1'b0, chain_off[6*chain+:5]} <= cfg_wp && chain_off[6*chain+:5] > main_shift_new)
        main_shift_new = chain_off[6*chain+:5];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      main_shift_reg <= 5'd0;
      cef_lead_reg   <= {IDX_W{1'b0}};
    end else begin
      main_shift_reg <= main_shift_new;
      cef_lead_reg   <= ({24'd0, cfg_rs} << cfg_ks) + 32'd1 + {27'd0, main_shift_new};
    end
  end

  assign frame_cfg          = cfg_reg;
  assign frame_active       = in_frame;
  assign frame_reserve      = frame_reserve_reg;
  assign det_hold           = (state_reg == ST_LSTF) ? member_reg : {NC{1'b0}};
  assign det_drop           = drop_reg;
  assign det_take           = take_reg;
  assign est_clear          = clear_reg;
  assign est_coarse_en      = start_now || (state_reg == ST_LSTF);
  assign est_start_idx      = start_now ? start_idx_now : start_reg;
  assign est_ref            = start_now ? start_ref_now : ref_reg;
  assign est_member         = member_now;
  assign est_stf_start      = stf_start_reg;
  assign lstf_active        = (state_reg == ST_LSTF);
  assign est_pb             = ref_pb_reg;
  assign freq_load          = freq_load_reg;
  assign freq               = freq_reg;
  assign phase_clear        = phase_clear_reg;
  assign align_load         = align_load_reg;
  assign align_phase        = align_phase_reg;
  assign slot_a_load        = slot_a_load_reg;
  assign slot_a_cef         = slot_a_cef_reg;
  assign slot_b_load        = slot_b_load_reg;
  assign fe_ctx_valid       = ctx_valid_reg;
  assign fe_ctx             = ctx_reg;
  assign fe_ce_abort        = ce_abort_reg;
  assign fe_ce_abort_code   = abort_code_reg;
  assign fe_data_abort      = data_abort_reg;
  assign fe_data_abort_code = abort_code_reg;
  assign fine_late          = fine_late_reg;
  assign ev_preempt         = preempt_reg;
  assign ev_missed_det      = missed_reg;
  assign ev_dropped_cycle   = dropped_reg;
  assign ev_slip            = ev_slip_reg;
  assign slip_table         = slip_table_reg;
  assign rate_load          = rate_load_reg;
  assign rate               = rate_reg;
  assign frac_load          = frac_load_reg;
  assign frac               = frac_reg;
  assign hold_load          = hold_load_reg;
  assign hold_drift         = hold_drift_reg;
  assign load_at            = load_at_reg;
  assign load_chip          = load_chip_reg;
  assign grid_load          = grid_load_reg;
  assign grid_chip          = grid_chip_reg;

endmodule

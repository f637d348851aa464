// Channel estimator: CEF capture, joint ISI-free timing, CIR cut and noise level per frame.
`include "agc_defs.vh"

module agc_chan_est #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input wire clk,
    input wire rst_n,

    // Frame descriptor
    // The unit reads six fields of the frame snapshot.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `AGC_CFG_W-1:0] frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                     fe_ctx_valid,
    input wire [   `AGC_CTX_W-1:0] fe_ctx,
    input wire [NUM_CHAINS*32-1:0] fe_stf_power,
    input wire                     fe_ce_abort,
    input wire [   `AGC_ERR_W-1:0] fe_ce_abort_code,
    output wire                    ce_slot_free,

    // Held resampler phase and fold-ratio table, for the copy alignment
    // Bits below 2^-17 sample and above one turn do not move the phase.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           27:0] est_hold_phase,  // 2^-28 sample
    input wire [           29:0] est_hold_drift,  // signed, 2^-28 sample
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`AGC_FOLD_W-1:0] fold_table,

    // Slot stream
    input wire                                 slot_valid,
    input wire [               `AGC_IDX_W-1:0] slot_tag,
    input wire [NUM_CHAINS*2*`AGC_XBEAT_W-1:0] slot_xc,

    // CIR stream
    output reg                                               ce_fail,
    output reg                                               cir_valid,
    output reg                                               cir_first,
    output reg                                               cir_last,
    output reg [NUM_CHAINS*NUM_STREAMS*8*`AGC_CIR_TAP_W-1:0] cir_taps,
    output reg [                 NUM_CHAINS*`AGC_NVAR_W-1:0] cir_nvar,
    output reg [                             `AGC_CTX_W-1:0] cir_ctx,

    // n_t of the frame, for the slip grid
    output wire                  nt_valid,
    output wire [`AGC_CTX_W-1:0] nt_ctx
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;
  localparam LANES = `AGC_LANES;
  localparam TAP_C_W = `AGC_CIR_TAP_W;
  localparam NUM_CIRS = NC * NS;
  localparam TAPS_W = NUM_CIRS * LANES * TAP_C_W;
  localparam FINES_W = NUM_CIRS * LANES * 2 * `AGC_CIR_FINE_W;
  localparam STREAMS_LOG2 = (NS > 2) ? 2 : 1;
  localparam QUEUE_W = `AGC_CTX_W + NC * 32;
  localparam LAG_W = 10;
  localparam [1:0] KIND_REREAD = 2'd1;
  localparam [1:0] KIND_OUTPUT = 2'd2;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_CAPTURE = 3'd1;
  localparam [2:0] STATE_REREAD = 3'd2;
  localparam [2:0] STATE_WAIT = 3'd3;
  localparam [2:0] STATE_OUTPUT = 3'd4;

  // DESCRIPTOR QUEUE
  // A descriptor has no backpressure. The front end starts a frame only while the queue
  // keeps a place for its descriptor after the one that may arrive in the same cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           2:0] queue_count;
  wire                  head_valid;
  wire [   QUEUE_W-1:0] head_data;
  wire                  pop;
  wire [`AGC_CTX_W-1:0] head_ctx = head_data[`AGC_CTX_W-1:0];
  wire [     NC*32-1:0] head_stf = head_data[QUEUE_W-1:`AGC_CTX_W];
  wire [`AGC_ERR_W-1:0] head_code = head_ctx[`AGC_REC_ERROR];

  agc_fifo #(
      .DATA_W    (QUEUE_W),
      .DEPTH_LOG2(2)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fe_ctx_valid),
      .s_ready(queue_ready),
      .s_data ({fe_stf_power, fe_ctx}),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head_data),
      .count  (queue_count)
  );

  assign ce_slot_free = ({1'b0, queue_count} + {3'd0, fe_ctx_valid}) <= 4'd3;

  // STATE
  reg [2:0] state_reg;
  reg [2:0] state_next;
  wire       busy = (state_reg == STATE_CAPTURE) || (state_reg == STATE_REREAD) ||
      (state_reg == STATE_WAIT);
  wire cap_late;
  wire cap_done;
  wire cef_fail;
  wire noise_done;
  wire abort_hit = busy && fe_ce_abort;
  wire fail_hit = busy && (cef_fail || cap_late);
  wire       idle_error = (state_reg == STATE_IDLE) && head_valid &&
      ((head_code != `AGC_ERR_NONE) || fe_ce_abort);
  wire error_emit = idle_error || abort_hit || fail_hit;
  wire       arm = (state_reg == STATE_IDLE) && head_valid && (head_code == `AGC_ERR_NONE) &&
      !fe_ce_abort;
  wire flush = abort_hit || fail_hit;
  wire [`AGC_ERR_W-1:0] error_code = (state_reg == STATE_IDLE) ?
      ((head_code != `AGC_ERR_NONE) ? head_code : fe_ce_abort_code) :
      (fe_ce_abort ? fe_ce_abort_code : `AGC_ERR_NO_CEF);
  wire out_beat;
  wire out_done;

  assign pop = error_emit || out_done;

  // FRAME SETTINGS
  reg     [`AGC_IDX_W-1:0] cef_idx_reg;
  reg     [           3:0] cef_log2_reg;
  reg     [           5:0] pre_lags_reg;
  reg     [           6:0] lead_lags_reg;
  reg     [           6:0] cir_len_reg;
  reg                      large_reg;
  reg     [          15:0] pre_ratio_reg;
  reg     [          15:0] spread_ratio_reg;
  reg     [          15:0] cef_ratio_reg;
  reg     [     NC*32-1:0] stf_power_reg;
  reg     [     NS*48-1:0] cef_floor_reg;
  reg     [          24:0] recip_reg;
  reg     [           4:0] nvar_shift_reg;
  reg     [     NC*16-1:0] frac_reg;
  reg     [          15:0] rate_reg;
  reg     [           6:0] align_window_reg;
  wire    [          24:0] recip;
  wire    [           5:0] search_lags = `AGC_CFG(frame_cfg, `AGC_CW_FRAME2, 29, 24);
  wire    [           8:0] cef_len = 9'd1 << cef_log2_reg;
  wire    [           8:0] lag_mask = cef_len - 9'd1;
  wire    [           7:0] noise_lags = cef_len[7:0] - {1'b0, cir_len_reg};
  wire    [           4:0] word_mask = lag_mask[7:3];
  wire    [           5:0] window_words = cef_len[8:3];
  integer                  s;

  always @(posedge clk) begin
    if (!rst_n) begin
      cef_idx_reg <= {`AGC_IDX_W{1'b0}};
      cef_log2_reg <= 4'd7;
      pre_lags_reg <= 6'd0;
      lead_lags_reg <= 7'd0;
      cir_len_reg <= 7'd1;
      large_reg <= 1'b0;
      pre_ratio_reg <= 16'd0;
      spread_ratio_reg <= 16'd0;
      cef_ratio_reg <= 16'd0;
      stf_power_reg <= {NC * 32{1'b0}};
    end else if (arm) begin
      cef_idx_reg <= head_ctx[`AGC_CTX_CEF_IDX];
      cef_log2_reg <= `AGC_CFG(frame_cfg, `AGC_CW_FRAME0, 11, 8);
      pre_lags_reg <= search_lags;
      lead_lags_reg <= {1'b0, search_lags} + {1'b0, `AGC_CIR_MARGIN};
      cir_len_reg <= `AGC_CFG(frame_cfg, `AGC_CW_FRAME2, 22, 16);
      large_reg <= (NS > 2) && head_ctx[`AGC_CTX_LARGE_CEF];
      pre_ratio_reg <= `AGC_CFG(frame_cfg, `AGC_CW_CE0, 15, 0);
      spread_ratio_reg <= `AGC_CFG(frame_cfg, `AGC_CW_CE0, 31, 16);
      cef_ratio_reg <= `AGC_CFG(frame_cfg, `AGC_CW_SYNC0, 31, 16);
      stf_power_reg <= head_stf;
    end
  end

  // The record has room for four chains.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] frac_field = head_ctx[`AGC_REC_FRAC_TIMING];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (arm) begin
      frac_reg <= frac_field[NC*16-1:0];
      rate_reg <= head_ctx[`AGC_REC_SCO];
    end
  end

  // LAG OF EVERY CHAIN'S OWN LOCK
  // The resampler keeps the frame's whole-sample alignment and applies only the chain's
  // own fraction, so a chain's path lies at its lock's distance from the main path. The
  // main path lies 0 to 31 samples past whole L-STF periods after START_IDX.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        63:0] tone_field = head_ctx[`AGC_REC_MAIN_TONE];
  wire [        31:0] start_field = head_ctx[`AGC_REC_START_IDX];
  wire [        31:0] boundary_field = head_ctx[`AGC_REC_BOUNDARY_IDX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         4:0] main_shift = boundary_field[4:0] - start_field[4:0];
  reg  [NS*LAG_W-1:0] own_lag_reg;

  always @(posedge clk) begin
    if (arm) begin
      for (s = 0; s < NS; s = s + 1) begin
        own_lag_reg[s*LAG_W+:LAG_W] <= {{(LAG_W - 7) {tone_field[s*16+6]}}, tone_field[s*16+:7]} -
            {{(LAG_W - 5) {1'b0}}, main_shift};
      end
    end
  end

  agc_chan_est_recip u_recip (
      .count(noise_lags),
      .recip(recip)
  );

  always @(posedge clk) begin
    for (s = 0; s < NS; s = s + 1) begin
      cef_floor_reg[s*48+:48] <= stf_power_reg[s*32+:32] * cef_ratio_reg;
    end
    recip_reg <= recip;
    nvar_shift_reg <= 5'd21 + STREAMS_LOG2[4:0] - {1'b0, cef_log2_reg} - {4'd0, large_reg};
    align_window_reg <= (large_reg && cef_log2_reg >= 4'd7) ? lead_lags_reg + cir_len_reg : 7'd0;
  end

  // PHASE OF EVERY CHAIN AT T
  // The chain phase of the alignment is the held phase without the tracker's fitted
  // correction, taken with the first captured beat, when the resampler holds.
  wire                cap_begin;
  reg                 align_start_reg;
  reg     [NC*16-1:0] align_phase_reg;
  reg     [NC*16-1:0] align_phase;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 only carries the rounding
  reg     [     16:0] phase_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  integer             chain;

  always @* begin
    for (chain = 0; chain < NC; chain = chain + 1) begin
      phase_sum = est_hold_phase[27:11] - est_hold_drift[27:11] +
          {frac_reg[chain*16+:12], 5'd0} + 17'd1;
      align_phase[chain*16+:16] = phase_sum[16:1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      align_start_reg <= 1'b0;
    end else begin
      align_start_reg <= cap_begin && large_reg;
    end
  end

  always @(posedge clk) begin
    if (cap_begin) begin
      align_phase_reg <= align_phase;
    end
  end

  // ACCUMULATION
  reg                          rd_req;
  reg  [                  1:0] rd_kind;
  reg                          rd_last;
  reg  [                  4:0] rd_word;
  wire                         tap_valid;
  wire [                  1:0] tap_kind;
  wire                         tap_last;
  wire [                  4:0] tap_word;
  wire [            LAG_W-1:0] tap_lag0;
  wire [            LANES-1:0] tap_final;
  wire [           TAPS_W-1:0] tap_data;
  wire [          FINES_W-1:0] tap_fine;

  // SLOT INPUT REGISTER
  // The slot beats are registered at the port, because the capture window compare in
  // the accumulator starts from slot_tag and cannot also absorb the input delay.
  reg                          slot_valid_reg;
  reg  [       `AGC_IDX_W-1:0] slot_tag_reg;
  reg  [NC*2*`AGC_XBEAT_W-1:0] slot_xc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
    end else begin
      slot_valid_reg <= slot_valid;
    end
  end

  always @(posedge clk) begin
    slot_tag_reg <= slot_tag;
    slot_xc_reg  <= slot_xc;
  end

  agc_chan_est_acc #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_acc (
      .clk             (clk),
      .rst_n           (rst_n),
      .cap_arm         (arm),
      .cap_flush       (flush),
      .cef_idx         (cef_idx_reg),
      .cef_log2        (cef_log2_reg),
      .lead_lags       (lead_lags_reg),
      .large_cef       (large_reg),
      .cap_late        (cap_late),
      .cap_begin       (cap_begin),
      .cap_done        (cap_done),
      .align_taps_start(align_start_reg),
      .align_phase     (align_phase_reg),
      .align_rate      (rate_reg),
      .fold_table      (fold_table),
      .align_window    (align_window_reg),
      .slot_valid      (slot_valid_reg),
      .slot_tag        (slot_tag_reg),
      .slot_xc         (slot_xc_reg),
      .rd_req          (rd_req),
      .rd_kind         (rd_kind),
      .rd_last         (rd_last),
      .rd_word         (rd_word),
      .tap_valid       (tap_valid),
      .tap_kind        (tap_kind),
      .tap_last        (tap_last),
      .tap_word        (tap_word),
      .tap_lag0        (tap_lag0),
      .tap_final       (tap_final),
      .tap_data        (tap_data),
      .tap_fine        (tap_fine)
  );

  // STATISTICS
  // Lags are taken modulo N_C, so their top bits are unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         LAG_W-1:0] timing;
  wire [         LAG_W-1:0] cut_start;
  wire [         LAG_W-1:0] early_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      spread;
  wire                      early_known;
  wire                      timing_new;
  wire [NC*`AGC_NVAR_W-1:0] nvar;

  agc_chan_est_stats #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm           (arm),
      .flush         (flush),
      .cef_log2      (cef_log2_reg),
      .pre_lags      (pre_lags_reg),
      .own_lag       (own_lag_reg),
      .lead_lags     (lead_lags_reg),
      .cir_len       (cir_len_reg),
      .pre_ratio     (pre_ratio_reg),
      .spread_ratio  (spread_ratio_reg),
      .cef_floor     (cef_floor_reg),
      .recip         (recip_reg),
      .nvar_shift    (nvar_shift_reg),
      .reread_started(state_reg != STATE_CAPTURE),
      .tap_valid     (tap_valid),
      .tap_kind      (tap_kind),
      .tap_last      (tap_last),
      .tap_word      (tap_word),
      .tap_lag0      (tap_lag0),
      .tap_final     (tap_final),
      .tap_data      (tap_data),
      .tap_fine      (tap_fine),
      .timing        (timing),
      .cut_start     (cut_start),
      .spread        (spread),
      .early_known   (early_known),
      .timing_new    (timing_new),
      .early_end     (early_end),
      .cef_fail      (cef_fail),
      .noise_done    (noise_done),
      .nvar          (nvar)
  );

  // READ PLAN
  reg        plan_init_reg;
  reg  [4:0] plan_word_reg;
  reg  [5:0] plan_left_reg;
  reg  [2:0] rotate_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] reread_first_q = (9'd0 - {2'd0, lead_lags_reg} - 9'd1) & lag_mask;
  wire [8:0] reread_last_q = ($unsigned(early_end[8:0]) - 9'd2) & lag_mask;
  wire [4:0] reread_words = (reread_last_q[7:3] - reread_first_q[7:3]) & word_mask;
  wire [5:0] reread_count = early_known ? {1'b0, reread_words} + 6'd1 : window_words;
  wire [8:0] cut_first_q = ($unsigned(cut_start[8:0]) - 9'd1) & lag_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] cut_words = {2'd0, cir_len_reg[6:3]} + {5'd0, |cir_len_reg[2:0]};
  wire [4:0] plan_word = plan_init_reg ? reread_first_q[7:3] : plan_word_reg;
  wire [5:0] plan_left = plan_init_reg ? reread_count : plan_left_reg;

  always @* begin
    rd_req  = 1'b0;
    rd_kind = KIND_REREAD;
    rd_last = 1'b0;
    rd_word = plan_word;
    if (state_reg == STATE_REREAD) begin
      rd_req  = 1'b1;
      rd_last = (plan_left == 6'd1);
    end else if (state_reg == STATE_OUTPUT && plan_left_reg != 6'd0) begin
      rd_req  = 1'b1;
      rd_kind = KIND_OUTPUT;
      rd_last = (plan_left_reg == 6'd1);
      rd_word = plan_word_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      plan_init_reg <= 1'b0;
      plan_word_reg <= 5'd0;
      plan_left_reg <= 6'd0;
      rotate_reg <= 3'd0;
    end else begin
      plan_init_reg <= (state_next == STATE_REREAD) && (state_reg != STATE_REREAD);
      if (state_reg == STATE_WAIT && noise_done) begin
        plan_word_reg <= cut_first_q[7:3];
        plan_left_reg <= cut_words + 6'd1;
        rotate_reg <= cut_first_q[2:0];
      end else if (rd_req) begin
        plan_word_reg <= (rd_word + 5'd1) & word_mask;
        plan_left_reg <= (state_reg == STATE_REREAD ? plan_left : plan_left_reg) - 6'd1;
      end
    end
  end

  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (arm) begin
          state_next = STATE_CAPTURE;
        end
      end
      STATE_CAPTURE: begin
        if (cap_done) begin
          state_next = STATE_REREAD;
        end
      end
      STATE_REREAD: begin
        if (plan_left == 6'd1) begin
          state_next = STATE_WAIT;
        end
      end
      STATE_WAIT: begin
        if (noise_done) begin
          state_next = STATE_OUTPUT;
        end
      end
      STATE_OUTPUT: begin
        if (out_done) begin
          state_next = STATE_IDLE;
        end
      end
      default: state_next = STATE_IDLE;
    endcase
    if (flush) begin
      state_next = STATE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // OUTPUT ALIGNMENT
  reg     [         TAPS_W-1:0] previous_reg;
  reg                           have_previous_reg;
  reg     [                3:0] beat_reg;
  reg     [         TAPS_W-1:0] aligned;
  reg     [                3:0] pick;
  reg     [2*LANES*TAP_C_W-1:0] pair;
  reg     [                6:0] tap_index;
  integer                       cir;
  integer                       lane;

  assign out_beat = tap_valid && (tap_kind == KIND_OUTPUT) && have_previous_reg;
  assign out_done = out_beat && tap_last;

  always @* begin
    aligned = {TAPS_W{1'b0}};
    for (cir = 0; cir < NUM_CIRS; cir = cir + 1) begin
      pair = {
        tap_data[cir*LANES*TAP_C_W+:LANES*TAP_C_W], previous_reg[cir*LANES*TAP_C_W+:LANES*TAP_C_W]
      };
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        pick = {1'b0, rotate_reg} + lane[3:0];
        tap_index = {beat_reg, 3'd0} + {4'd0, lane[2:0]};
        if (tap_index < cir_len_reg) begin
          aligned[(cir*LANES+lane)*TAP_C_W+:TAP_C_W] = pair[pick*TAP_C_W+:TAP_C_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || arm) begin
      have_previous_reg <= 1'b0;
      beat_reg <= 4'd0;
    end else if (tap_valid && tap_kind == KIND_OUTPUT) begin
      have_previous_reg <= 1'b1;
      if (have_previous_reg) begin
        beat_reg <= beat_reg + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (tap_valid && tap_kind == KIND_OUTPUT) begin
      previous_reg <= tap_data;
    end
  end

  // CIR STREAM
  reg [`AGC_CTX_W-1:0] result_ctx;
  reg [`AGC_CTX_W-1:0] error_ctx;
  reg [           7:0] warn_bits;

  always @* begin
    warn_bits = head_ctx[`AGC_REC_WARN];
    warn_bits[`AGC_WARN_DELAY_SPREAD] = warn_bits[`AGC_WARN_DELAY_SPREAD] | spread;
    result_ctx = head_ctx;
    result_ctx[`AGC_REC_NT] = timing[7:0];
    result_ctx[`AGC_REC_WARN] = warn_bits;
    error_ctx = head_ctx;
    error_ctx[`AGC_REC_ERROR] = error_code;
  end

  // N_T REPORT
  // The copy alignment delays the first CIR beat of the large build past the time that the
  // slip grid needs n_t, so that build reports n_t as soon as it is known. An error burst
  // reports its record as before.
  reg nt_early_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      nt_early_reg <= 1'b0;
    end else begin
      nt_early_reg <= (NS > 2) && timing_new && busy && !flush;
    end
  end

  assign nt_valid = (NS > 2) ? nt_early_reg ||
      (cir_valid && cir_first && cir_ctx[`AGC_REC_ERROR] != `AGC_ERR_NONE) :
      cir_valid && cir_first;
  assign nt_ctx = nt_early_reg ? result_ctx : cir_ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      cir_valid <= 1'b0;
      cir_first <= 1'b0;
      cir_last  <= 1'b0;
      ce_fail   <= 1'b0;
    end else begin
      cir_valid <= error_emit || out_beat;
      cir_first <= error_emit || (out_beat && beat_reg == 4'd0);
      cir_last  <= error_emit || out_done;
      ce_fail   <= fail_hit && !fe_ce_abort;
    end
  end

  always @(posedge clk) begin
    if (error_emit) begin
      cir_taps <= {TAPS_W{1'b0}};
      cir_nvar <= {NC * `AGC_NVAR_W{1'b0}};
      cir_ctx  <= error_ctx;
    end else begin
      cir_taps <= aligned;
      cir_nvar <= nvar;
      cir_ctx  <= result_ctx;
    end
  end

endmodule

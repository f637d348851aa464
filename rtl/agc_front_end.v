// Front end: conditioning, correlators, detection, derotation and frame sequencing.
`include "agc_defs.vh"

module agc_front_end #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [NUM_CHAINS*`AGC_ADC_BEAT_W-1:0] s_axis_adc_tdata,
    input  wire [                NUM_CHAINS-1:0] s_axis_adc_tvalid,
    output wire [                NUM_CHAINS-1:0] s_axis_adc_tready,
    output wire [                NUM_CHAINS-1:0] gain_req_valid,
    output wire [              NUM_CHAINS*5-1:0] gain_req_step,
    input  wire [                `AGC_CFG_W-1:0] cfg_active,
    // verilator lint_off UNUSEDSIGNAL
    // The loaded search vector is compared with the active set instead.
    input  wire                                  cfg_apply,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                                  run,
    output wire [                `AGC_CFG_W-1:0] frame_cfg,
    output wire                                  frame_active,
    input  wire                                  rec_slot_free,
    input  wire                                  term_slot_free,
    input  wire                                  ce_slot_free,
    output wire                                  frame_reserve,
    output wire                                  fe_ctx_valid,
    output wire [                `AGC_CTX_W-1:0] fe_ctx,
    output wire [             NUM_CHAINS*32-1:0] fe_stf_power,
    output wire                                  fe_ce_abort,
    output wire [                `AGC_ERR_W-1:0] fe_ce_abort_code,
    input  wire                                  ce_fail,
    input  wire                                  ce_ctx_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the frame number and n_t of the estimator's descriptor are used.
    input  wire [                `AGC_CTX_W-1:0] ce_ctx,
    // verilator lint_on UNUSEDSIGNAL
    output wire                                  slot_valid,
    output wire [                `AGC_IDX_W-1:0] slot_tag,
    output wire [ NUM_CHAINS*2*`AGC_XBEAT_W-1:0] slot_xc,
    output wire                                  est_valid,
    output wire [                `AGC_IDX_W-1:0] est_tag,
    output wire [    NUM_CHAINS*`AGC_BEAT_W-1:0] est_data,
    output wire [                          15:0] est_drift,
    output wire [                          27:0] est_hold_phase,
    output wire [                          29:0] est_hold_drift,
    output wire                                  fe_data_abort,
    output wire [                `AGC_ERR_W-1:0] fe_data_abort_code,
    input  wire                                  eq_gi_abort,
    input  wire [                          31:0] eq_gi_abort_frame,
    output wire                                  ev_false_start,
    output wire                                  ev_preempt,
    output wire                                  ev_missed_det,
    output wire                                  ev_slip,
    output wire                                  ev_dropped_cycle,
    output wire [         `AGC_SLIP_TABLE_W-1:0] fe_slip_table,
    output wire [                NUM_CHAINS-1:0] ev_clip,
    output wire [                NUM_CHAINS-1:0] ev_dropout
);

  localparam NC = NUM_CHAINS;
  localparam IDX_W = `AGC_IDX_W;
  localparam BEAT_W = `AGC_BEAT_W;
  localparam XBEAT_W = `AGC_XBEAT_W;
  localparam ADC_W = `AGC_ADC_BEAT_W;
  localparam SEARCH_LOG2 = 6;
  localparam SLOT_LOG2 = 8;

  // INPUT HANDSHAKE
  reg tready_reg;

  always @(posedge clk) begin
    if (!rst_n) tready_reg <= 1'b0;
    else tready_reg <= 1'b1;
  end

  wire all_valid = tready_reg && (&s_axis_adc_tvalid);
  wire cycle_dropped = tready_reg && !(&s_axis_adc_tvalid);

  // SEARCH VECTOR LOAD
  wire [31:0] golay_l = `AGC_CFG(cfg_active, `AGC_CW_GOLAY_L, 31, 0);
  wire [3:0] kl_active = `AGC_CFG(cfg_active, `AGC_CW_FRAME0, 3, 0);
  reg [31:0] search_word_reg;
  reg [3:0] search_log2_reg;
  reg search_loaded_reg;
  reg search_load_reg;
  wire [NC-1:0] det_busy;
  wire [NC-1:0] det_locked;
  wire [NC-1:0] det_hold;
  wire [NC-1:0] det_ver;
  wire          search_stale = !search_loaded_reg || (search_word_reg != golay_l) ||
      (search_log2_reg != kl_active);

  // A new S_L waits until no candidate is pending, because a reload empties the correlator.
  // Between frames it waits only for verified locks, since noise can keep a candidate
  // pending for as long as it lasts, and a candidate of the old vector is of no use. A
  // verification in the cycle of the reload is not passed on, because the reload flushes
  // its detector.
  wire search_idle = !(|det_busy) && !(|det_hold);
  wire search_free = !frame_active && !(|det_locked) && !(|det_ver);

  always @(posedge clk) begin
    if (!rst_n) begin
      search_word_reg   <= 32'd0;
      search_log2_reg   <= 4'd0;
      search_loaded_reg <= 1'b0;
      search_load_reg   <= 1'b0;
    end else begin
      search_load_reg <= 1'b0;
      if (search_stale && !search_load_reg && (search_idle || search_free)) begin
        search_word_reg   <= golay_l;
        search_log2_reg   <= kl_active;
        search_loaded_reg <= 1'b1;
        search_load_reg   <= 1'b1;
      end
    end
  end

  // The detector, the estimator and the sequencer take the L-STF period of the loaded
  // search vector, because every report they share comes from that correlator.
  wire                  short_lstf = (search_log2_reg == 4'd5);

  // FRAME CONFIGURATION FOR THE SLOTS
  wire [           3:0] ks_frame = `AGC_CFG(frame_cfg, `AGC_CW_FRAME0, 7, 4);
  wire [           3:0] kc_frame = `AGC_CFG(frame_cfg, `AGC_CW_FRAME0, 11, 8);
  wire [          31:0] golay_cef = `AGC_CFG(frame_cfg, `AGC_CW_GOLAY_CEF, 31, 0);
  wire [          31:0] golay_mate = `AGC_CFG(frame_cfg, `AGC_CW_GOLAY_MATE, 31, 0);

  // SEQUENCER CONTROLS
  wire                  freq_load;
  wire [          23:0] freq;
  wire                  phase_clear;
  wire                  align_load;
  wire [           2:0] align_phase;
  wire                  rate_load;
  wire [          23:0] rate;
  wire                  frac_load;
  wire [     NC*16-1:0] frac;
  wire                  hold_load;
  wire [          29:0] hold_drift;
  wire                  load_at;
  wire [     IDX_W-1:0] load_chip;
  wire                  grid_load;
  wire [     IDX_W-1:0] grid_chip;
  // The slip grid follows the FFT windows, which start the precursor margin ahead of n_t.
  wire [           7:0] ce_window = ce_ctx[`AGC_REC_NT] - {2'd0, `AGC_CIR_MARGIN};
  wire                  slot_a_load;
  wire                  slot_a_cef;
  wire                  slot_b_load;
  wire [        NC-1:0] det_drop;
  wire [        NC-1:0] det_take;

  // PER-CHAIN WIRES
  wire [        NC-1:0] cond_valid;
  wire [  NC*IDX_W-1:0] cond_tag;
  wire [ NC*BEAT_W-1:0] cond_data;
  wire [        NC-1:0] in_abort;
  wire [        NC-1:0] det_pk_valid;
  wire [  NC*IDX_W-1:0] det_pk_idx;
  wire [     NC*36-1:0] det_pk_xc;
  wire [        NC-1:0] det_pk_hit;
  wire [        NC-1:0] det_pre;
  wire [  NC*IDX_W-1:0] det_pre_idx;
  wire [     NC*30-1:0] det_pwr;
  wire [        NC-1:0] det_false_start;
  wire [        NC-1:0] derot_valid;
  wire [  NC*IDX_W-1:0] derot_tag;
  // verilator lint_off UNUSEDSIGNAL
  // Every chain slips with chain 0, so its flags stand for all.
  wire [        NC-1:0] derot_ins;
  wire [        NC-1:0] derot_del;
  wire [     NC*16-1:0] derot_drift;
  wire [     NC*28-1:0] derot_hold_phase;
  // verilator lint_on UNUSEDSIGNAL
  wire [        NC-1:0] derot_overflow;
  // verilator lint_off UNUSEDSIGNAL
  // Every chain's slots see the same valid pattern and tags, so chain 0 stands for all.
  wire [        NC-1:0] slot_a_valid;
  wire [  NC*IDX_W-1:0] slot_a_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire [NC*XBEAT_W-1:0] slot_a_xc;
  wire [NC*XBEAT_W-1:0] slot_b_xc;
  wire [        NC-1:0] regress_s2_valid;
  wire [    NC*108-1:0] regress_s2_xc3;
  wire                  regress_s2_close;
  wire [    NC*108-1:0] regress_s1_xc3;

  // DC HOLD
  // A restart after preemption passes one cycle in IDLE, which ev_preempt fills.
  wire                  dc_hold = frame_active || ev_preempt;

  genvar gc;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_chain
      wire               search_valid;
      wire [  IDX_W-1:0] search_tag;
      wire [XBEAT_W-1:0] search_xc;
      wire [ BEAT_W-1:0] search_data;
      wire [ BEAT_W-1:0] derot_data;
      wire [       35:0] det_pk_xc_prev;
      wire [       35:0] det_pk_xc_next;
      // verilator lint_off UNUSEDSIGNAL
      // Slot B runs in step with slot A, and the delayed input beats are not used.
      wire               slot_b_valid;
      wire [  IDX_W-1:0] slot_b_tag;
      wire [ BEAT_W-1:0] slot_a_data;
      wire [ BEAT_W-1:0] slot_b_data;
      // verilator lint_on UNUSEDSIGNAL
      wire [       31:0] stf_word = `AGC_CFG(frame_cfg, `AGC_CW_GOLAY_S1 + gc, 31, 0);

      // CONDITIONING
      agc_input_cond u_input_cond (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_adc_data    (s_axis_adc_tdata[ADC_W*gc+:ADC_W]),
          .all_valid     (all_valid),
          .cfg           (cfg_active),
          .frame_active  (frame_active),
          .dc_hold       (dc_hold),
          .m_valid       (cond_valid[gc]),
          .m_tag         (cond_tag[IDX_W*gc+:IDX_W]),
          .m_data        (cond_data[BEAT_W*gc+:BEAT_W]),
          .gain_req_valid(gain_req_valid[gc]),
          .gain_req_step (gain_req_step[5*gc+:5]),
          .in_abort      (in_abort[gc]),
          .ev_clip       (ev_clip[gc]),
          .ev_dropout    (ev_dropout[gc])
      );

      // SEARCH PATH
      agc_golay_corr #(
          .MAX_LOG2(SEARCH_LOG2)
      ) u_search_corr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (search_load_reg),
          .load_word(search_word_reg),
          .load_log2(search_log2_reg),
          .s_valid  (cond_valid[gc]),
          .s_tag    (cond_tag[IDX_W*gc+:IDX_W]),
          .s_data   (cond_data[BEAT_W*gc+:BEAT_W]),
          .m_valid  (search_valid),
          .m_tag    (search_tag),
          .m_xc     (search_xc),
          .m_data   (search_data)
      );

      agc_detector u_detector (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg_low_th    (`AGC_CFG(cfg_active, `AGC_CW_DET0, 15, 0)),
          .cfg_ver_th    (`AGC_CFG(cfg_active, `AGC_CW_DET0, 31, 16)),
          .cfg_ptm_floor (`AGC_CFG(cfg_active, `AGC_CW_DET1, 31, 16)),
          .cfg_kv        (`AGC_CFG(cfg_active, `AGC_CW_DET1, 3, 0)),
          .cfg_kp        (`AGC_CFG(cfg_active, `AGC_CW_DET1, 9, 4)),
          .short_lstf    (short_lstf),
          .flush         (search_load_reg),
          .c_valid       (search_valid),
          .c_tag         (search_tag),
          .c_xc          (search_xc),
          .c_data        (search_data),
          .hold          (det_hold[gc]),
          .drop          (det_drop[gc]),
          .take          (det_take[gc]),
          .busy          (det_busy[gc]),
          .locked        (det_locked[gc]),
          .pwr           (det_pwr[30*gc+:30]),
          .ver_valid     (det_ver[gc]),
          .pk_valid      (det_pk_valid[gc]),
          .pk_idx        (det_pk_idx[IDX_W*gc+:IDX_W]),
          .pk_xc         (det_pk_xc[36*gc+:36]),
          .pk_xc_prev    (det_pk_xc_prev),
          .pk_xc_next    (det_pk_xc_next),
          .pk_hit        (det_pk_hit[gc]),
          .pre_valid     (det_pre[gc]),
          .pre_idx       (det_pre_idx[IDX_W*gc+:IDX_W]),
          .ev_false_start(det_false_start[gc])
      );

      // ESTIMATION PATH
      agc_derot_resamp u_derot_resamp (
          .clk        (clk),
          .rst_n      (rst_n),
          .s_valid    (cond_valid[gc]),
          .s_tag      (cond_tag[IDX_W*gc+:IDX_W]),
          .s_data     (cond_data[BEAT_W*gc+:BEAT_W]),
          .freq_load  (freq_load),
          .freq       (freq),
          .phase_clear(phase_clear),
          .align_load (align_load),
          .align_phase(align_phase),
          .rate_load  (rate_load),
          .rate       (rate),
          .frac_load  (frac_load),
          .frac       (frac[16*gc+:16]),
          .hold_load  (hold_load),
          .hold_drift (hold_drift),
          .load_at    (load_at),
          .load_chip  (load_chip),
          .grid_load  (grid_load),
          .grid_chip  (grid_chip),
          .m_valid    (derot_valid[gc]),
          .m_tag      (derot_tag[IDX_W*gc+:IDX_W]),
          .m_data     (derot_data),
          .m_ins      (derot_ins[gc]),
          .m_del      (derot_del[gc]),
          .m_drift    (derot_drift[16*gc+:16]),
          .hold_phase (derot_hold_phase[28*gc+:28]),
          .overflow   (derot_overflow[gc])
      );

      assign est_data[BEAT_W*gc+:BEAT_W] = derot_data;
      assign regress_s1_xc3[108*gc+:108] = {det_pk_xc_next, det_pk_xc[36*gc+:36], det_pk_xc_prev};

      agc_golay_corr #(
          .MAX_LOG2(SLOT_LOG2)
      ) u_slot_a_corr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (slot_a_load),
          .load_word(slot_a_cef ? golay_cef : stf_word),
          .load_log2(slot_a_cef ? kc_frame : ks_frame),
          .s_valid  (derot_valid[gc]),
          .s_tag    (derot_tag[IDX_W*gc+:IDX_W]),
          .s_data   (derot_data),
          .m_valid  (slot_a_valid[gc]),
          .m_tag    (slot_a_tag[IDX_W*gc+:IDX_W]),
          .m_xc     (slot_a_xc[XBEAT_W*gc+:XBEAT_W]),
          .m_data   (slot_a_data)
      );

      agc_golay_corr #(
          .MAX_LOG2(SLOT_LOG2)
      ) u_slot_b_corr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (slot_b_load),
          .load_word(golay_mate),
          .load_log2(kc_frame),
          .s_valid  (derot_valid[gc]),
          .s_tag    (derot_tag[IDX_W*gc+:IDX_W]),
          .s_data   (derot_data),
          .m_valid  (slot_b_valid),
          .m_tag    (slot_b_tag),
          .m_xc     (slot_b_xc[XBEAT_W*gc+:XBEAT_W]),
          .m_data   (slot_b_data)
      );

      assign slot_xc[XBEAT_W*(2*gc)+:XBEAT_W]   = slot_a_xc[XBEAT_W*gc+:XBEAT_W];
      assign slot_xc[XBEAT_W*(2*gc+1)+:XBEAT_W] = slot_b_xc[XBEAT_W*gc+:XBEAT_W];
    end
  endgenerate

  // CFO AND SCO ESTIMATOR
  wire             est_clear;
  wire             est_coarse_en;
  wire [IDX_W-1:0] est_start_idx;
  wire [      1:0] est_ref;
  wire [   NC-1:0] est_member;
  wire             est_stf_start;
  wire [IDX_W-1:0] est_pb;
  wire             per_valid;
  wire [      9:0] per_num;
  wire             per_bnd;
  wire             bnd_valid;
  wire [IDX_W-1:0] bnd_idx;
  wire [     23:0] coarse_cfo;
  wire             coarse_range;
  wire [ NC*6-1:0] chain_off;
  wire             fine_valid;
  wire [     23:0] fine_cfo;
  wire             fine_range;
  wire [     15:0] sco;
  wire [   NC-1:0] stf_pass;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker only.
  wire             fine_late;
  // verilator lint_on UNUSEDSIGNAL

  agc_cfo_sco_est #(
      .NUM_CHAINS(NC)
  ) u_cfo_sco_est (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (est_clear),
      .coarse_en    (est_coarse_en),
      .start_idx    (est_start_idx),
      .ref_chain    (est_ref),
      .member       (est_member),
      .short_lstf   (short_lstf),
      .cfg_ks       (ks_frame),
      .cfg_rs       (`AGC_CFG(frame_cfg, `AGC_CW_FRAME1, 15, 8)),
      .cfg_sco_k    (`AGC_CFG(frame_cfg, `AGC_CW_SCO_K, 23, 0)),
      .cfg_cfo_limit(`AGC_CFG(frame_cfg, `AGC_CW_CFO_LIMIT, 23, 0)),
      .cfg_stf_th   (`AGC_CFG(frame_cfg, `AGC_CW_SYNC0, 15, 0)),
      .pk_valid     (det_pk_valid),
      .pk_idx       (det_pk_idx),
      .pk_xc        (det_pk_xc),
      .det_pwr      (det_pwr),
      .stf_start    (est_stf_start),
      .stf_pb       (est_pb),
      .slot_valid   (slot_a_valid[0]),
      .slot_tag     (slot_a_tag[0+:IDX_W]),
      .slot_xc      (slot_a_xc),
      .per_valid    (per_valid),
      .per_num      (per_num),
      .per_bnd      (per_bnd),
      .bnd_valid    (bnd_valid),
      .bnd_idx      (bnd_idx),
      .coarse_cfo   (coarse_cfo),
      .coarse_range (coarse_range),
      .chain_off    (chain_off),
      .fine_valid   (fine_valid),
      .fine_cfo     (fine_cfo),
      .fine_range   (fine_range),
      .sco          (sco),
      .stf_pass     (stf_pass),
      .stf_power    (fe_stf_power),
      .s2_valid     (regress_s2_valid),
      .s2_xc3       (regress_s2_xc3),
      .s2_close     (regress_s2_close)
  );

  // FRACTIONAL TIMING
  // Stage 1 takes every detector report of the L-STF and divides after each one. The close
  // with the boundary loads picks each chain's result of the reports up to p_b + N_L/2.
  wire             tr_valid;
  wire             tr_stage;
  wire [NC*16-1:0] tr_frac;
  wire             lstf_active;
  wire [   NC-1:0] s1_valid = det_pk_valid & {NC{lstf_active}};

  agc_timing_regress #(
      .NUM_CHAINS(NC)
  ) u_timing_regress (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (frame_reserve),
      .cfg_w     (`AGC_CFG(frame_cfg, `AGC_CW_TIMING0, 15, 0)),
      .short_lstf(short_lstf),
      .s1_valid  (s1_valid),
      .s1_idx    (det_pk_idx),
      .s1_xc3    (regress_s1_xc3),
      .s1_close  (est_stf_start),
      .s1_pb     (est_pb),
      .s2_valid  (regress_s2_valid),
      .s2_xc3    (regress_s2_xc3),
      .s2_close  (regress_s2_close),
      .frac_valid(tr_valid),
      .frac_stage(tr_stage),
      .frac      (tr_frac)
  );

  // FRAME SEQUENCER
  agc_frame_seq #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_frame_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_active        (cfg_active),
      .run               (run),
      .frame_cfg         (frame_cfg),
      .frame_active      (frame_active),
      .rec_slot_free     (rec_slot_free),
      .term_slot_free    (term_slot_free),
      .ce_slot_free      (ce_slot_free),
      .frame_reserve     (frame_reserve),
      .all_valid         (all_valid),
      .cycle_dropped     (cycle_dropped),
      .in_abort          (in_abort),
      .cond_valid        (cond_valid[0]),
      .cond_tag          (cond_tag[0+:IDX_W]),
      .est_valid         (derot_valid[0]),
      .est_tag           (derot_tag[0+:IDX_W]),
      .est_ins           (derot_ins[0]),
      .est_del           (derot_del[0]),
      .est_overflow      (|derot_overflow),
      .short_lstf        (short_lstf),
      .det_ver           (det_ver & {NC{!search_load_reg}}),
      .det_pk_valid      (det_pk_valid),
      .det_pk_idx        (det_pk_idx),
      .det_pk_hit        (det_pk_hit),
      .det_pre           (det_pre),
      .det_pre_idx       (det_pre_idx),
      .det_hold          (det_hold),
      .det_drop          (det_drop),
      .det_take          (det_take),
      .est_clear         (est_clear),
      .est_coarse_en     (est_coarse_en),
      .est_start_idx     (est_start_idx),
      .est_ref           (est_ref),
      .est_member        (est_member),
      .est_stf_start     (est_stf_start),
      .lstf_active       (lstf_active),
      .est_pb            (est_pb),
      .per_valid         (per_valid),
      .per_num           (per_num),
      .per_bnd           (per_bnd),
      .bnd_valid         (bnd_valid),
      .bnd_idx           (bnd_idx),
      .coarse_cfo        (coarse_cfo),
      .coarse_range      (coarse_range),
      .chain_off         (chain_off),
      .fine_valid        (fine_valid),
      .fine_cfo          (fine_cfo),
      .fine_range        (fine_range),
      .sco               (sco),
      .stf_pass          (stf_pass),
      .tr_valid          (tr_valid),
      .tr_stage          (tr_stage),
      .tr_frac           (tr_frac),
      .freq_load         (freq_load),
      .freq              (freq),
      .phase_clear       (phase_clear),
      .align_load        (align_load),
      .align_phase       (align_phase),
      .rate_load         (rate_load),
      .rate              (rate),
      .frac_load         (frac_load),
      .frac              (frac),
      .hold_load         (hold_load),
      .hold_drift        (hold_drift),
      .load_at           (load_at),
      .load_chip         (load_chip),
      .grid_load         (grid_load),
      .grid_chip         (grid_chip),
      .ce_nt_valid       (ce_ctx_valid),
      .ce_nt_frame       (ce_ctx[`AGC_REC_FRAME_NUM]),
      .ce_nt             (ce_window),
      .slot_a_load       (slot_a_load),
      .slot_a_cef        (slot_a_cef),
      .slot_b_load       (slot_b_load),
      .fe_ctx_valid      (fe_ctx_valid),
      .fe_ctx            (fe_ctx),
      .fe_ce_abort       (fe_ce_abort),
      .fe_ce_abort_code  (fe_ce_abort_code),
      .ce_fail           (ce_fail),
      .fe_data_abort     (fe_data_abort),
      .fe_data_abort_code(fe_data_abort_code),
      .eq_gi_abort       (eq_gi_abort),
      .eq_gi_abort_frame (eq_gi_abort_frame),
      .fine_late         (fine_late),
      .ev_preempt        (ev_preempt),
      .ev_missed_det     (ev_missed_det),
      .ev_slip           (ev_slip),
      .ev_dropped_cycle  (ev_dropped_cycle),
      .slip_table        (fe_slip_table)
  );

  // OUTPUTS
  assign s_axis_adc_tready = {NC{tready_reg}};
  assign slot_valid        = slot_a_valid[0];
  assign slot_tag          = slot_a_tag[0+:IDX_W];
  assign est_valid         = derot_valid[0];
  assign est_tag           = derot_tag[0+:IDX_W];
  assign est_drift         = derot_drift[0+:16];
  assign est_hold_phase    = derot_hold_phase[0+:28];
  assign est_hold_drift    = hold_drift;
  assign ev_false_start    = |det_false_start;

endmodule

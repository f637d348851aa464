// Descriptor pacing of the front end: never in two cycles in a row, never with a capture abort.
`include "agc_defs.vh"

module fs_descriptors_props #(
    parameter int NC      = 2,
    parameter bit HELPERS = 1   // off for the BMC of a planted fault
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   `AGC_CFG_W-1:0] cfg_active,
    input logic                     run,
    input logic                     rec_slot_free,
    input logic                     term_slot_free,
    input logic                     all_valid,
    input logic [           NC-1:0] in_abort,
    input logic                     cond_valid,
    input logic [   `AGC_IDX_W-1:0] cond_tag,
    input logic                     est_valid,
    input logic [   `AGC_IDX_W-1:0] est_tag,
    input logic                     est_ins,
    input logic                     est_del,
    input logic                     est_overflow,
    input logic                     short_lstf,
    input logic [           NC-1:0] det_ver,
    input logic [           NC-1:0] det_pk_valid,
    input logic [NC*`AGC_IDX_W-1:0] det_pk_idx,
    input logic [           NC-1:0] det_pk_hit,
    input logic [           NC-1:0] det_pre,
    input logic [NC*`AGC_IDX_W-1:0] det_pre_idx,
    input logic                     per_valid,
    input logic [              9:0] per_num,
    input logic                     per_bnd,
    input logic                     bnd_valid,
    input logic [   `AGC_IDX_W-1:0] bnd_idx,
    input logic [             23:0] coarse_cfo,
    input logic                     coarse_range,
    input logic [         NC*6-1:0] chain_off,
    input logic                     fine_valid,
    input logic [             23:0] fine_cfo,
    input logic                     fine_range,
    input logic [             15:0] sco,
    input logic [           NC-1:0] stf_pass,
    input logic                     tr_valid,
    input logic                     tr_stage,
    input logic [        NC*16-1:0] tr_frac,
    input logic                     ce_nt_valid,
    input logic [             31:0] ce_nt_frame,
    input logic [              7:0] ce_nt,
    input logic                     ce_fail,
    input logic                     eq_gi_abort,
    input logic [             31:0] eq_gi_abort_frame
);

  logic [       `AGC_CFG_W-1:0] frame_cfg;
  logic                         frame_active;
  logic                         frame_reserve;
  logic [               NC-1:0] det_hold;
  logic [               NC-1:0] det_drop;
  logic [               NC-1:0] det_take;
  logic                         est_clear;
  logic                         est_coarse_en;
  logic [       `AGC_IDX_W-1:0] est_start_idx;
  logic [                  1:0] est_ref;
  logic [               NC-1:0] est_member;
  logic                         est_stf_start;
  logic                         lstf_active;
  logic [       `AGC_IDX_W-1:0] est_pb;
  logic                         freq_load;
  logic [                 23:0] freq;
  logic                         phase_clear;
  logic                         align_load;
  logic [                  2:0] align_phase;
  logic                         rate_load;
  logic [                 23:0] rate;
  logic                         frac_load;
  logic [            NC*16-1:0] frac;
  logic                         hold_load;
  logic [                 29:0] hold_drift;
  logic                         load_at;
  logic [       `AGC_IDX_W-1:0] load_chip;
  logic                         grid_load;
  logic [       `AGC_IDX_W-1:0] grid_chip;
  logic                         slot_a_load;
  logic                         slot_a_cef;
  logic                         slot_b_load;
  logic                         fe_ctx_valid;
  logic [       `AGC_CTX_W-1:0] fe_ctx;
  logic                         fe_ce_abort;
  logic [       `AGC_ERR_W-1:0] fe_ce_abort_code;
  logic                         fe_data_abort;
  logic [       `AGC_ERR_W-1:0] fe_data_abort_code;
  logic                         fine_late;
  logic                         ev_preempt;
  logic                         ev_missed_det;
  logic                         ev_slip;
  logic                         ev_dropped_cycle;
  logic [`AGC_SLIP_TABLE_W-1:0] slip_table;

  agc_frame_seq #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(2)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_active        (cfg_active),
      .run               (run),
      .rec_slot_free     (rec_slot_free),
      .term_slot_free    (term_slot_free),
      .all_valid         (all_valid),
      .in_abort          (in_abort),
      .cond_valid        (cond_valid),
      .cond_tag          (cond_tag),
      .est_valid         (est_valid),
      .est_tag           (est_tag),
      .est_ins           (est_ins),
      .est_del           (est_del),
      .est_overflow      (est_overflow),
      .short_lstf        (short_lstf),
      .det_ver           (det_ver),
      .det_pk_valid      (det_pk_valid),
      .det_pk_idx        (det_pk_idx),
      .det_pk_hit        (det_pk_hit),
      .det_pre           (det_pre),
      .det_pre_idx       (det_pre_idx),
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
      .ce_nt_valid       (ce_nt_valid),
      .ce_nt_frame       (ce_nt_frame),
      .ce_nt             (ce_nt),
      .ce_fail           (ce_fail),
      .eq_gi_abort       (eq_gi_abort),
      .eq_gi_abort_frame (eq_gi_abort_frame),
      .frame_cfg         (frame_cfg),
      .frame_active      (frame_active),
      .frame_reserve     (frame_reserve),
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
      .slot_a_load       (slot_a_load),
      .slot_a_cef        (slot_a_cef),
      .slot_b_load       (slot_b_load),
      .fe_ctx_valid      (fe_ctx_valid),
      .fe_ctx            (fe_ctx),
      .fe_ce_abort       (fe_ce_abort),
      .fe_ce_abort_code  (fe_ce_abort_code),
      .fe_data_abort     (fe_data_abort),
      .fe_data_abort_code(fe_data_abort_code),
      .fine_late         (fine_late),
      .ev_preempt        (ev_preempt),
      .ev_missed_det     (ev_missed_det),
      .ev_slip           (ev_slip),
      .ev_dropped_cycle  (ev_dropped_cycle),
      .slip_table        (slip_table)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_CEF = 3'd3;

  // PROPERTIES
  // The channel estimator takes these three as rules on its descriptor input.
  logic ctx_before;

  always_ff @(posedge clk) ctx_before <= rst_n && fe_ctx_valid;

  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!(fe_ctx_valid && ctx_before));
      assert (!(fe_ctx_valid && fe_ce_abort));
      assert (!fe_ce_abort || fe_ce_abort_code != `AGC_ERR_NONE);
    end
  end

  // INDUCTION HELPERS
  // A descriptor leaves the sequencer in IDLE or CEF, and a capture abort in IDLE.
  always_comb begin
    if (HELPERS && reset_seen && rst_n) begin
      if (fe_ctx_valid) assert (dut.state_reg == ST_IDLE || dut.state_reg == ST_CEF);
      if (fe_ce_abort) assert (dut.state_reg == ST_IDLE && dut.abort_code_reg != `AGC_ERR_NONE);
    end
  end

endmodule

// Progress of the front end's frame sequencer: every state is left within its bound, and
// descriptors are paced as the channel estimator expects.
`include "agc_defs.vh"

module fs_progress_props #(
    parameter int NC      = 2,
    parameter bit HELPERS = 1  // off for the BMC of a planted fault
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [`AGC_CFG_W-1:0]           cfg_active,
    input logic                            run,
    input logic                            rec_slot_free,
    input logic                            term_slot_free,
    input logic                            ce_slot_free,
    input logic                            all_valid,
    input logic                            cycle_dropped,
    input logic [NC-1:0]                   in_abort,
    input logic                            cond_valid,
    input logic [`AGC_IDX_W-1:0]           cond_tag,
    input logic                            est_valid,
    input logic [`AGC_IDX_W-1:0]           est_tag,
    input logic                            est_ins,
    input logic                            est_del,
    input logic                            est_overflow,
    input logic                            short_lstf,
    input logic [NC-1:0]                   det_ver,
    input logic [NC-1:0]                   det_pk_valid,
    input logic [NC*`AGC_IDX_W-1:0]        det_pk_idx,
    input logic [NC-1:0]                   det_pk_hit,
    input logic [NC-1:0]                   det_pre,
    input logic [NC*`AGC_IDX_W-1:0]        det_pre_idx,
    input logic                            per_valid,
    input logic [9:0]                      per_num,
    input logic                            per_bnd,
    input logic                            bnd_valid,
    input logic [`AGC_IDX_W-1:0]           bnd_idx,
    input logic [23:0]                     coarse_cfo,
    input logic                            coarse_range,
    input logic [NC*6-1:0]                 chain_off,
    input logic                            fine_valid,
    input logic [23:0]                     fine_cfo,
    input logic                            fine_range,
    input logic [15:0]                     sco,
    input logic [NC-1:0]                   stf_pass,
    input logic                            tr_valid,
    input logic                            tr_stage,
    input logic [NC*16-1:0]                tr_frac,
    input logic                            ce_nt_valid,
    input logic [31:0]                     ce_nt_frame,
    input logic [7:0]                      ce_nt,
    input logic                            ce_fail,
    input logic                            eq_gi_abort,
    input logic [31:0]                     eq_gi_abort_frame
);

  logic [`AGC_CFG_W-1:0]           frame_cfg;
  logic                            frame_active;
  logic                            frame_reserve;
  logic [NC-1:0]                   det_hold;
  logic [NC-1:0]                   det_drop;
  logic [NC-1:0]                   det_take;
  logic                            est_clear;
  logic                            est_coarse_en;
  logic [`AGC_IDX_W-1:0]           est_start_idx;
  logic [1:0]                      est_ref;
  logic [NC-1:0]                   est_member;
  logic                            est_stf_start;
  logic                            lstf_active;
  logic [`AGC_IDX_W-1:0]           est_pb;
  logic                            freq_load;
  logic [23:0]                     freq;
  logic                            phase_clear;
  logic                            align_load;
  logic [2:0]                      align_phase;
  logic                            rate_load;
  logic [23:0]                     rate;
  logic                            frac_load;
  logic [NC*16-1:0]                frac;
  logic                            hold_load;
  logic [29:0]                     hold_drift;
  logic                            load_at;
  logic [`AGC_IDX_W-1:0]           load_chip;
  logic                            grid_load;
  logic [`AGC_IDX_W-1:0]           grid_chip;
  logic                            slot_a_load;
  logic                            slot_a_cef;
  logic                            slot_b_load;
  logic                            fe_ctx_valid;
  logic [`AGC_CTX_W-1:0]           fe_ctx;
  logic                            fe_ce_abort;
  logic [`AGC_ERR_W-1:0]           fe_ce_abort_code;
  logic                            fe_data_abort;
  logic [`AGC_ERR_W-1:0]           fe_data_abort_code;
  logic                            fine_late;
  logic                            ev_preempt;
  logic                            ev_missed_det;
  logic                            ev_slip;
  logic                            ev_dropped_cycle;
  logic [`AGC_SLIP_TABLE_W-1:0]    slip_table;

  agc_frame_seq #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(2)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_active          (cfg_active),
      .run                 (run),
      .rec_slot_free       (rec_slot_free),
      .term_slot_free      (term_slot_free),
      .ce_slot_free        (ce_slot_free),
      .all_valid           (all_valid),
      .cycle_dropped       (cycle_dropped),
      .in_abort            (in_abort),
      .cond_valid          (cond_valid),
      .cond_tag            (cond_tag),
      .est_valid           (est_valid),
      .est_tag             (est_tag),
      .est_ins             (est_ins),
      .est_del             (est_del),
      .est_overflow        (est_overflow),
      .short_lstf          (short_lstf),
      .det_ver             (det_ver),
      .det_pk_valid        (det_pk_valid),
      .det_pk_idx          (det_pk_idx),
      .det_pk_hit          (det_pk_hit),
      .det_pre             (det_pre),
      .det_pre_idx         (det_pre_idx),
      .per_valid           (per_valid),
      .per_num             (per_num),
      .per_bnd             (per_bnd),
      .bnd_valid           (bnd_valid),
      .bnd_idx             (bnd_idx),
      .coarse_cfo          (coarse_cfo),
      .coarse_range        (coarse_range),
      .chain_off           (chain_off),
      .fine_valid          (fine_valid),
      .fine_cfo            (fine_cfo),
      .fine_range          (fine_range),
      .sco                 (sco),
      .stf_pass            (stf_pass),
      .tr_valid            (tr_valid),
      .tr_stage            (tr_stage),
      .tr_frac             (tr_frac),
      .ce_nt_valid         (ce_nt_valid),
      .ce_nt_frame         (ce_nt_frame),
      .ce_nt               (ce_nt),
      .ce_fail             (ce_fail),
      .eq_gi_abort         (eq_gi_abort),
      .eq_gi_abort_frame   (eq_gi_abort_frame),
      .frame_cfg           (frame_cfg),
      .frame_active        (frame_active),
      .frame_reserve       (frame_reserve),
      .det_hold            (det_hold),
      .det_drop            (det_drop),
      .det_take            (det_take),
      .est_clear           (est_clear),
      .est_coarse_en       (est_coarse_en),
      .est_start_idx       (est_start_idx),
      .est_ref             (est_ref),
      .est_member          (est_member),
      .est_stf_start       (est_stf_start),
      .lstf_active         (lstf_active),
      .est_pb              (est_pb),
      .freq_load           (freq_load),
      .freq                (freq),
      .phase_clear         (phase_clear),
      .align_load          (align_load),
      .align_phase         (align_phase),
      .rate_load           (rate_load),
      .rate                (rate),
      .frac_load           (frac_load),
      .frac                (frac),
      .hold_load           (hold_load),
      .hold_drift          (hold_drift),
      .load_at             (load_at),
      .load_chip           (load_chip),
      .grid_load           (grid_load),
      .grid_chip           (grid_chip),
      .slot_a_load         (slot_a_load),
      .slot_a_cef          (slot_a_cef),
      .slot_b_load         (slot_b_load),
      .fe_ctx_valid        (fe_ctx_valid),
      .fe_ctx              (fe_ctx),
      .fe_ce_abort         (fe_ce_abort),
      .fe_ce_abort_code    (fe_ce_abort_code),
      .fe_data_abort       (fe_data_abort),
      .fe_data_abort_code  (fe_data_abort_code),
      .fine_late           (fine_late),
      .ev_preempt          (ev_preempt),
      .ev_missed_det       (ev_missed_det),
      .ev_slip             (ev_slip),
      .ev_dropped_cycle    (ev_dropped_cycle),
      .slip_table          (slip_table)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LSTF = 3'd1;
  localparam logic [2:0] ST_STF = 3'd2;
  localparam logic [2:0] ST_CEF = 3'd3;
  localparam logic [2:0] ST_DATA = 3'd4;

  wire [2:0] state = dut.state_reg;

  // FIELD DEADLINES
  // The estimation beat that holds or passes a field's first chip ends the field before it.
  function automatic logic at_or_past(input logic [31:0] tag, input logic [31:0] chip);
    logic [31:0] ahead;
    ahead = chip - tag - 32'd8;
    return ahead[31];
  endfunction

  wire [31:0] stf_chips = 32'd1 + ({24'd0, dut.cfg_rs} << dut.cfg_ks);
  wire [31:0] cef_chips = (32'd10 << dut.cfg_kc);
  wire [31:0] data_chips = ({19'd0, dut.cfg_nb} << 9) + 32'd64;
  wire [31:0] deadline = (state == ST_STF) ? dut.cef_idx_reg :
                         (state == ST_CEF) ? dut.data_idx_reg : dut.end_idx_reg;
  wire field_state = (state == ST_STF) || (state == ST_CEF) || (state == ST_DATA);

  // L-STF WATCHDOG
  // The deadline uses N_L as it was at the frame start.
  logic lstf_short;
  logic lstf_overdue;  // estimation beat at the deadline in the cycle before

  always_ff @(posedge clk) begin
    if (dut.start_now) lstf_short <= short_lstf;
  end

  wire [31:0] lstf_periods = {24'd0, dut.cfg_rl} + {24'd0, dut.cfg_rx};
  wire [31:0] lstf_deadline = dut.start_reg + (lstf_short ? (lstf_periods << 5) : (lstf_periods << 6)) +
      32'd512;
  wire lstf_due = (state == ST_LSTF) && est_valid && at_or_past(est_tag, lstf_deadline);

  always_ff @(posedge clk) lstf_overdue <= rst_n && lstf_due;

  // EXIT RULES
  // IDLE is left on a start, LSTF on the test of period R_L + R_X without a passed
  // boundary test or on the boundary report after one, and STF, CEF and DATA on the first
  // estimation beat at or past the next field's start. Any abort leaves every state but
  // IDLE too. Whatever the tests and reports, LSTF is also left in the cycle after the
  // one that follows an estimation beat at s + (R_L + R_X) N_L + 512.
  wire idle_exit = (state == ST_IDLE) && dut.start_now;
  wire lstf_exit = (state == ST_LSTF) &&
      ((per_valid && !per_bnd && !dut.bnd_seen_reg &&
        ({1'b0, per_num} >= {3'd0, dut.cfg_rl} + {3'd0, dut.cfg_rx})) ||
       (bnd_valid && dut.bnd_seen_reg));
  wire field_exit = field_state && est_valid && at_or_past(est_tag, deadline);
  wire abort_exit = (state != ST_IDLE) && dut.abort_now;
  wire watchdog_exit = (state == ST_LSTF) && lstf_overdue;

  logic exit_due;
  logic [2:0] state_before;
  logic slots_before;

  always_ff @(posedge clk) begin
    exit_due     <= rst_n && (idle_exit || lstf_exit || field_exit || abort_exit || watchdog_exit);
    state_before <= state;
    slots_before <= run && rec_slot_free && term_slot_free && ce_slot_free;
  end

  // DESCRIPTORS
  // Frames started and descriptors sent, counted modulo 4 with the pulses of this cycle
  logic [1:0] started;
  logic [1:0] described;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started   <= 2'd0;
      described <= 2'd0;
    end else begin
      started   <= started + 2'(frame_reserve);
      described <= described + 2'(fe_ctx_valid);
    end
  end

  wire [1:0] undescribed = started + 2'(frame_reserve) - described - 2'(fe_ctx_valid);
  wire       before_cef = (state == ST_LSTF) || (state == ST_STF);

  // PROPERTIES
  always_comb begin
    if (reset_seen && rst_n) begin
      assert (state <= ST_DATA);
      if (exit_due) assert (state != state_before);

      // every started frame holds a record slot, a terminator beat and a place in the
      // estimator's queue, and sends exactly one descriptor, by the CEF start or its abort
      assert (undescribed == 2'(before_cef));
      if (frame_reserve) assert (state == ST_LSTF && slots_before);
      if (fe_ctx_valid) assert (state == ST_CEF || state == ST_IDLE);

      // the watchdog's deadline is the one registered at the start
      if (HELPERS && state == ST_LSTF) assert (dut.lstf_deadline_reg == lstf_deadline);

      // fields last R_S N_S + 1, 10 N_C and 512 N_B + 64 chips from the boundary
      if (field_state) begin
        assert (dut.cef_idx_reg == dut.pb_reg + stf_chips);
        assert (dut.data_idx_reg == dut.cef_idx_reg + cef_chips);
        assert (dut.end_idx_reg == dut.data_idx_reg + data_chips);
      end
    end
  end

  // DESCRIPTOR PACING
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

  // A capture abort leaves the sequencer in IDLE.
  always_comb begin
    if (HELPERS && reset_seen && rst_n) begin
      if (fe_ce_abort) assert (state == ST_IDLE && dut.abort_code_reg != `AGC_ERR_NONE);
    end
  end

endmodule

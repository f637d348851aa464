// Multi-stream single-carrier receiver front end, top level.
`include "agc_defs.vh"

module agc_top #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input wire clk,
    input wire rst_n,

    // ADC input per chain
    input  wire [NUM_CHAINS*`AGC_ADC_BEAT_W-1:0] s_axis_adc_tdata,
    input  wire [                NUM_CHAINS-1:0] s_axis_adc_tvalid,
    output wire [                NUM_CHAINS-1:0] s_axis_adc_tready,

    // LLR output per stream
    output wire [NUM_STREAMS*`AGC_LLR_BEAT_W-1:0] m_axis_llr_tdata,
    output wire [                NUM_STREAMS-1:0] m_axis_llr_tvalid,
    input  wire [                NUM_STREAMS-1:0] m_axis_llr_tready,
    output wire [                NUM_STREAMS-1:0] m_axis_llr_tlast,
    output wire [                NUM_STREAMS-1:0] m_axis_llr_tuser,

    // Status records
    output wire [63:0] m_axis_status_tdata,
    output wire        m_axis_status_tvalid,
    input  wire        m_axis_status_tready,
    output wire        m_axis_status_tlast,

    // AXI4-Lite
    input  wire [`AGC_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [            31:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`AGC_AXIL_AW-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [            31:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    // Gain requests and interrupt
    output wire [  NUM_CHAINS-1:0] gain_req_valid,
    output wire [NUM_CHAINS*5-1:0] gain_req_step,
    output wire                    irq
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;

  // CONFIGURATION AND CONTROL
  wire [            `AGC_CFG_W-1:0] cfg_active;
  wire [            `AGC_CFG_W-1:0] frame_cfg;
  wire                              run;
  wire                              cfg_apply;
  wire [           `AGC_FOLD_W-1:0] fold_frame;
  wire [           `AGC_FOLD_W-1:0] fold_edge;
  wire                              fold_take;
  wire                              fold_release;
  wire                              rec_slot_free;
  wire                              term_slot_free;
  wire                              ce_slot_free;
  wire                              frame_reserve;
  wire                              frame_active;

  // EVENTS
  wire                              ev_false_start;
  wire                              ev_preempt;
  wire                              ev_missed_det;
  wire                              ev_slip;
  wire                              ev_dropped_cycle;
  wire [                    NC-1:0] ev_clip;
  wire [                    NC-1:0] ev_dropout;

  // FRONT END TO BACK END
  wire                              fe_ctx_valid;
  wire [            `AGC_CTX_W-1:0] fe_ctx;
  wire [                 NC*32-1:0] fe_stf_power;
  wire                              fe_ce_abort;
  wire [            `AGC_ERR_W-1:0] fe_ce_abort_code;
  wire                              ce_fail;
  wire                              slot_valid;
  wire [            `AGC_IDX_W-1:0] slot_tag;
  wire [     NC*2*`AGC_XBEAT_W-1:0] slot_xc;
  wire                              est_valid;
  wire [            `AGC_IDX_W-1:0] est_tag;
  wire [        NC*`AGC_BEAT_W-1:0] est_data;
  wire [                      15:0] est_drift;
  wire                              ce_nt_valid;
  wire [            `AGC_CTX_W-1:0] ce_nt_ctx;
  wire [                      27:0] est_hold_phase;
  wire [                      29:0] est_hold_drift;
  wire                              fe_data_abort;
  wire [            `AGC_ERR_W-1:0] fe_data_abort_code;
  wire                              eq_gi_abort;
  wire [                      31:0] eq_gi_abort_frame;

  // CIR STREAMS, RAW AND DENOISED
  wire                              raw_valid;
  wire                              raw_first;
  wire                              raw_last;
  wire [NC*NS*8*`AGC_CIR_TAP_W-1:0] raw_taps;
  wire [        NC*`AGC_NVAR_W-1:0] raw_nvar;
  wire [            `AGC_CTX_W-1:0] raw_ctx;
  wire                              cir_valid;
  wire                              cir_first;
  wire                              cir_last;
  wire [NC*NS*8*`AGC_CIR_TAP_W-1:0] cir_taps;
  wire [        NC*`AGC_NVAR_W-1:0] cir_nvar;
  wire [            `AGC_CTX_W-1:0] cir_ctx;

  // EQUALIZED BINS AND ADMISSION
  wire                              eqb_valid;
  wire                              eqb_first;
  wire                              eqb_last;
  wire [     NS*8*`AGC_BIN_C_W-1:0] eqb_bins;
  wire                              eqb_frame_last;
  wire [            `AGC_CTX_W-1:0] eqb_ctx;
  wire [        NS*`AGC_BETA_W-1:0] eqb_beta_inv;
  wire                              term_valid;
  wire [            `AGC_CTX_W-1:0] term_ctx;
  wire                              blk_admit;
  wire [                       5:0] blk_admit_beats;
  wire [                       9:0] eq_room_beats;

  // RECORDS
  wire                              rec_valid;
  wire [            `AGC_REC_W-1:0] rec_data;
  wire [     `AGC_SLIP_TABLE_W-1:0] fe_slip_table;
  reg  [            `AGC_REC_W-1:0] rec_slipped;

  // The slip counts are known only at the end of the frame, after its descriptor has
  // left, so they are taken from the front end's table when the record is written.
  always @(*) begin
    rec_slipped = rec_data;
    rec_slipped[`AGC_REC_SLIP_INS] = fe_slip_table[16*rec_data[2:0]+:8];
    rec_slipped[`AGC_REC_SLIP_DEL] = fe_slip_table[16*rec_data[2:0]+8+:8];
  end

  // REGISTERS
  agc_regs #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .m_axis_status_tdata (m_axis_status_tdata),
      .m_axis_status_tvalid(m_axis_status_tvalid),
      .m_axis_status_tready(m_axis_status_tready),
      .m_axis_status_tlast (m_axis_status_tlast),
      .irq                 (irq),
      .cfg_active          (cfg_active),
      .cfg_apply           (cfg_apply),
      .run                 (run),
      .frame_active        (frame_active),
      .rec_slot_free       (rec_slot_free),
      .frame_reserve       (frame_reserve),
      .rec_valid           (rec_valid),
      .rec_data            (rec_slipped),
      .ev_false_start      (ev_false_start),
      .ev_preempt          (ev_preempt),
      .ev_missed_det       (ev_missed_det),
      .ev_slip             (ev_slip),
      .ev_dropped_cycle    (ev_dropped_cycle),
      .ev_clip             (ev_clip),
      .ev_dropout          (ev_dropout),
      .fold_frame          (fold_frame),
      .fold_edge           (fold_edge),
      .fold_take           (fold_take),
      .fold_release        (fold_release)
  );

  // FRONT END
  agc_front_end #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_front_end (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_adc_tdata  (s_axis_adc_tdata),
      .s_axis_adc_tvalid (s_axis_adc_tvalid),
      .s_axis_adc_tready (s_axis_adc_tready),
      .gain_req_valid    (gain_req_valid),
      .gain_req_step     (gain_req_step),
      .cfg_active        (cfg_active),
      .cfg_apply         (cfg_apply),
      .run               (run),
      .frame_cfg         (frame_cfg),
      .frame_active      (frame_active),
      .rec_slot_free     (rec_slot_free),
      .term_slot_free    (term_slot_free),
      .ce_slot_free      (ce_slot_free),
      .frame_reserve     (frame_reserve),
      .fe_ctx_valid      (fe_ctx_valid),
      .fe_ctx            (fe_ctx),
      .fe_stf_power      (fe_stf_power),
      .fe_ce_abort       (fe_ce_abort),
      .fe_ce_abort_code  (fe_ce_abort_code),
      .ce_fail           (ce_fail),
      .ce_ctx_valid      (ce_nt_valid),
      .ce_ctx            (ce_nt_ctx),
      .slot_valid        (slot_valid),
      .slot_tag          (slot_tag),
      .slot_xc           (slot_xc),
      .est_valid         (est_valid),
      .est_tag           (est_tag),
      .est_data          (est_data),
      .est_drift         (est_drift),
      .est_hold_phase    (est_hold_phase),
      .est_hold_drift    (est_hold_drift),
      .fe_data_abort     (fe_data_abort),
      .fe_data_abort_code(fe_data_abort_code),
      .eq_gi_abort       (eq_gi_abort),
      .eq_gi_abort_frame (eq_gi_abort_frame),
      .ev_false_start    (ev_false_start),
      .ev_preempt        (ev_preempt),
      .ev_missed_det     (ev_missed_det),
      .ev_slip           (ev_slip),
      .ev_dropped_cycle  (ev_dropped_cycle),
      .fe_slip_table     (fe_slip_table),
      .ev_clip           (ev_clip),
      .ev_dropout        (ev_dropout)
  );

  // CHANNEL ESTIMATOR
  agc_chan_est #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_chan_est (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_cfg       (frame_cfg),
      .fe_ctx_valid    (fe_ctx_valid),
      .fe_ctx          (fe_ctx),
      .fe_stf_power    (fe_stf_power),
      .fe_ce_abort     (fe_ce_abort),
      .fe_ce_abort_code(fe_ce_abort_code),
      .ce_slot_free    (ce_slot_free),
      .est_hold_phase  (est_hold_phase),
      .est_hold_drift  (est_hold_drift),
      .fold_table      (fold_frame),
      .slot_valid      (slot_valid),
      .slot_tag        (slot_tag),
      .slot_xc         (slot_xc),
      .ce_fail         (ce_fail),
      .cir_valid       (raw_valid),
      .cir_first       (raw_first),
      .cir_last        (raw_last),
      .cir_taps        (raw_taps),
      .cir_nvar        (raw_nvar),
      .cir_ctx         (raw_ctx),
      .nt_valid        (ce_nt_valid),
      .nt_ctx          (ce_nt_ctx)
  );

  // DENOISER
  agc_denoise #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_denoise (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_cfg  (frame_cfg),
      .s_cir_valid(raw_valid),
      .s_cir_first(raw_first),
      .s_cir_last (raw_last),
      .s_cir_taps (raw_taps),
      .s_cir_nvar (raw_nvar),
      .s_cir_ctx  (raw_ctx),
      .m_cir_valid(cir_valid),
      .m_cir_first(cir_first),
      .m_cir_last (cir_last),
      .m_cir_taps (cir_taps),
      .m_cir_nvar (cir_nvar),
      .m_cir_ctx  (cir_ctx)
  );

  // DECISIONS FOR THE TRACKER
  wire                         trk_valid;
  wire                         trk_first;
  wire                         trk_last;
  wire                         trk_keep;
  wire [NS*2*`AGC_BIN_C_W-1:0] trk_bins;

  // FFT AND WEIGHTS
  agc_fft_weights #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_fft_weights (
      .clk               (clk),
      .rst_n             (rst_n),
      .fold_table        (fold_edge),
      .fold_take         (fold_take),
      .fold_release      (fold_release),
      .fe_ctx_valid      (fe_ctx_valid),
      .fe_ctx            (fe_ctx),
      .est_valid         (est_valid),
      .est_tag           (est_tag),
      .est_data          (est_data),
      .est_drift         (est_drift),
      .est_hold_phase    (est_hold_phase),
      .est_hold_drift    (est_hold_drift),
      .fe_data_abort     (fe_data_abort),
      .fe_data_abort_code(fe_data_abort_code),
      .cir_valid         (cir_valid),
      .cir_first         (cir_first),
      .cir_last          (cir_last),
      .cir_taps          (cir_taps),
      .cir_nvar          (cir_nvar),
      .cir_ctx           (cir_ctx),
      .blk_admit         (blk_admit),
      .blk_admit_beats   (blk_admit_beats),
      .eq_room_beats     (eq_room_beats),
      .eqb_valid         (eqb_valid),
      .eqb_first         (eqb_first),
      .eqb_last          (eqb_last),
      .eqb_bins          (eqb_bins),
      .eqb_frame_last    (eqb_frame_last),
      .eqb_ctx           (eqb_ctx),
      .eqb_beta_inv      (eqb_beta_inv),
      .term_valid        (term_valid),
      .term_ctx          (term_ctx),
      .trk_valid         (trk_valid),
      .trk_first         (trk_first),
      .trk_last          (trk_last),
      .trk_keep          (trk_keep),
      .trk_bins          (trk_bins)
  );

  // EQUALIZER, DEMAPPER AND OUTPUT
  agc_eq_demap #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_eq_demap (
      .clk              (clk),
      .rst_n            (rst_n),
      .eqb_valid        (eqb_valid),
      .eqb_first        (eqb_first),
      .eqb_last         (eqb_last),
      .eqb_bins         (eqb_bins),
      .eqb_frame_last   (eqb_frame_last),
      .eqb_ctx          (eqb_ctx),
      .eqb_beta_inv     (eqb_beta_inv),
      .term_valid       (term_valid),
      .term_ctx         (term_ctx),
      .blk_admit        (blk_admit),
      .blk_admit_beats  (blk_admit_beats),
      .eq_room_beats    (eq_room_beats),
      .frame_reserve    (frame_reserve),
      .term_slot_free   (term_slot_free),
      .eq_gi_abort      (eq_gi_abort),
      .eq_gi_abort_frame(eq_gi_abort_frame),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .trk_valid        (trk_valid),
      .trk_first        (trk_first),
      .trk_last         (trk_last),
      .trk_keep         (trk_keep),
      .trk_bins         (trk_bins),
      .rec_valid        (rec_valid),
      .rec_data         (rec_data)
  );

endmodule

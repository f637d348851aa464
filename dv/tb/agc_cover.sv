`include "agc_defs.vh"

module agc_cover #(
    parameter int NUM_CHAINS  = 2,
    parameter int NUM_STREAMS = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  NUM_CHAINS-1:0] adc_tvalid,
    input logic [ NUM_STREAMS-1:0] llr_tvalid,
    input logic [ NUM_STREAMS-1:0] llr_tready,
    input logic                    status_tvalid,
    input logic                    status_tready,
    input logic                    status_tlast,
    input logic                    awvalid,
    input logic                    awready,
    input logic                    wvalid,
    input logic                    wready,
    input logic                    bvalid,
    input logic                    bready,
    input logic                    arvalid,
    input logic                    arready,
    input logic [  NUM_CHAINS-1:0] gain_req_valid,
    input logic [NUM_CHAINS*5-1:0] gain_req_step,
    input logic [  `AGC_CFG_W-1:0] frame_cfg,
    input logic                    frame_reserve,
    input logic                    frame_active,
    input logic                    cfg_apply,
    input logic                    ev_false_start,
    input logic                    ev_preempt,
    input logic                    ev_missed_det,
    input logic [  NUM_CHAINS-1:0] ev_clip,
    input logic [  NUM_CHAINS-1:0] ev_dropout,
    input logic                    rec_valid,
    input logic [  `AGC_REC_W-1:0] rec_data,
    input logic                    eqb_valid,
    input logic                    eqb_first,
    input logic [  `AGC_CTX_W-1:0] eqb_ctx,
    input logic [             2:0] seq_state,
    input logic [            31:0] data_idx,
    input logic [            12:0] data_blocks,
    input logic                    slip_valid,
    input logic [            31:0] slip_tag,
    input logic                    slip_ins,
    input logic                    slip_del
);

  localparam int WINDOW   = 1024;     // cycles per backpressure window
  localparam int GI_STALL = WINDOW / 8;  // 64 of 512 chips

  typedef enum int {
    PHASE_IDLE,
    PHASE_LSTF,
    PHASE_STF,
    PHASE_CEF,
    PHASE_DATA,
    PHASE_BACK_END
  } phase_e;

  typedef enum int {
    BAD_CLIP_IDLE,
    BAD_CLIP_FRAME,
    BAD_DROPOUT_IDLE,
    BAD_DROPOUT_FRAME,
    BAD_GAIN_UP,
    BAD_GAIN_DOWN,
    BAD_FALSE_START,
    BAD_PREEMPT,
    BAD_APPLY_IN_FRAME,
    BAD_DROPPED_CYCLE_FRAME
  } bad_input_e;

  // SAMPLED VALUES
  logic [7:0] error_code;
  logic [7:0] warning;
  logic [7:0] missed_gi;
  int         warning_bit;
  logic [1:0] modulation;
  logic [3:0] lstf_log2;
  logic [3:0] stf_log2;
  logic [3:0] cef_log2;
  logic       slip_insertion;
  logic       slip_on_boundary;
  int         stall_count;
  int         valid_count;
  int         window_cycle;
  int         window_stall;
  phase_e     reset_phase;
  logic       reset_in_record;
  logic       reset_in_write;
  bad_input_e bad_input;
  logic       first_write;
  logic       first_read;
  logic       after_mid_reset;

  // FRAME OUTCOMES
  covergroup cg_outcome;
    cp_error: coverpoint error_code {
      bins none = {`AGC_ERR_NONE};
      bins no_boundary = {`AGC_ERR_NO_BOUNDARY};
      bins stream_count = {`AGC_ERR_STREAM_COUNT};
      bins input_bad = {`AGC_ERR_INPUT};
      bins truncated = {`AGC_ERR_TRUNCATED};
      bins no_cef = {`AGC_ERR_NO_CEF};
      bins preempted = {`AGC_ERR_PREEMPTED};
      bins overflow = {`AGC_ERR_OVERFLOW};
      bins stopped = {`AGC_ERR_STOPPED};
    }
    cp_final_gi_missed: coverpoint warning[`AGC_WARN_TRUNCATED] iff (error_code == `AGC_ERR_NONE) {
      bins missed = {1'b1};
    }
    cp_missed_gi: coverpoint missed_gi iff (error_code == `AGC_ERR_NONE) {
      bins some = {[1 : 255]};
    }
  endgroup

  covergroup cg_warning;
    cp_warning: coverpoint warning_bit {
      bins delay_spread = {`AGC_WARN_DELAY_SPREAD};
      bins cfo_range = {`AGC_WARN_CFO_RANGE};
      bins truncated = {`AGC_WARN_TRUNCATED};
      bins chain_missing = {`AGC_WARN_CHAIN_MISSING};
      bins gi_error = {`AGC_WARN_GI_ERROR};
    }
  endgroup

  c_missed_detection :
  cover property (@(posedge clk) disable iff (!rst_n) ev_missed_det);

  // FRAME FORMAT
  covergroup cg_modulation;
    cp_modulation: coverpoint modulation {
      bins qpsk = {`AGC_MOD_QPSK};
      bins qam16 = {`AGC_MOD_QAM16};
      bins qam64 = {`AGC_MOD_QAM64};
    }
  endgroup

  covergroup cg_lengths;
    cp_lstf: coverpoint lstf_log2 {
      bins chips_32 = {5};
      bins chips_64 = {6};
    }
    cp_stf: coverpoint stf_log2 {
      bins chips_128 = {7};
      bins chips_256 = {8};
    }
    cp_cef: coverpoint cef_log2 {
      bins chips_128 = {7};
      bins chips_256 = {8};
    }
  endgroup

  // SLIPS
  // A slip in the GI beats of a data block lies between two FFT windows, as the slip
  // monitor counts it.
  covergroup cg_slip;
    cp_boundary_slip: coverpoint slip_insertion iff (slip_on_boundary) {
      bins insertion = {1'b1};
      bins deletion = {1'b0};
    }
  endgroup

  // OUTPUT BACKPRESSURE
  covergroup cg_backpressure;
    cp_stall: coverpoint window_stall {
      bins gi_fraction = {[GI_STALL : GI_STALL + GI_STALL / 2 - 1]};
      bins beyond = {[GI_STALL + GI_STALL / 2 : WINDOW]};
    }
  endgroup

  // BAD INPUT
  covergroup cg_bad_input;
    cp_kind: coverpoint bad_input {
      bins clip_idle = {BAD_CLIP_IDLE};
      bins clip_frame = {BAD_CLIP_FRAME};
      bins dropout_idle = {BAD_DROPOUT_IDLE};
      bins dropout_frame = {BAD_DROPOUT_FRAME};
      bins gain_up = {BAD_GAIN_UP};
      bins gain_down = {BAD_GAIN_DOWN};
      bins false_start = {BAD_FALSE_START};
      bins preempt = {BAD_PREEMPT};
      bins apply_in_frame = {BAD_APPLY_IN_FRAME};
      bins dropped_cycle_frame = {BAD_DROPPED_CYCLE_FRAME};
    }
  endgroup

  // RESET
  covergroup cg_reset;
    cp_phase: coverpoint reset_phase {
      bins idle = {PHASE_IDLE};
      bins lstf = {PHASE_LSTF};
      bins stf = {PHASE_STF};
      bins cef = {PHASE_CEF};
      bins data = {PHASE_DATA};
      bins back_end = {PHASE_BACK_END};
    }
    cp_record: coverpoint reset_in_record {bins in_record = {1'b1};}
    cp_write: coverpoint reset_in_write {bins in_write = {1'b1};}
  endgroup

  covergroup cg_first_access;
    cp_write: coverpoint after_mid_reset iff (first_write) {
      bins initial_reset = {1'b0};
      bins mid_run_reset = {1'b1};
    }
    cp_read: coverpoint after_mid_reset iff (first_read) {
      bins initial_reset = {1'b0};
      bins mid_run_reset = {1'b1};
    }
  endgroup

  cg_outcome      cov_outcome = new();
  cg_warning      cov_warning = new();
  cg_modulation   cov_modulation = new();
  cg_lengths      cov_lengths = new();
  cg_slip         cov_slip = new();
  cg_backpressure cov_backpressure = new();
  cg_bad_input    cov_bad_input = new();
  cg_reset        cov_reset = new();
  cg_first_access cov_first_access = new();

  // RECORDS
  always @(posedge clk) begin
    if (rst_n && rec_valid) begin
      error_code = rec_data[`AGC_REC_ERROR];
      warning    = rec_data[`AGC_REC_WARN];
      missed_gi  = rec_data[`AGC_REC_MISSED_GI];
      cov_outcome.sample();
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (warning[bit_index]) begin
          warning_bit = bit_index;
          cov_warning.sample();
        end
      end
    end
  end

  // BLOCKS AND FRAME STARTS
  always @(posedge clk) begin
    if (rst_n && eqb_valid && eqb_first) begin
      modulation = eqb_ctx[`AGC_CTX_MOD];
      cov_modulation.sample();
    end
    if (rst_n && frame_reserve) begin
      lstf_log2 = `AGC_CFG(frame_cfg, `AGC_CW_FRAME0, 3, 0);
      stf_log2  = `AGC_CFG(frame_cfg, `AGC_CW_FRAME0, 7, 4);
      cef_log2  = `AGC_CFG(frame_cfg, `AGC_CW_FRAME0, 11, 8);
      cov_lengths.sample();
    end
  end

  // SLIPS OF CHAIN 0
  logic [31:0] data_offset;

  assign data_offset = slip_tag - data_idx;

  always @(posedge clk) begin
    if (rst_n && frame_active && slip_valid && (slip_ins || slip_del)) begin
      slip_insertion   = slip_ins;
      slip_on_boundary = data_offset < {10'd0, data_blocks, 9'd0} && data_offset[8:6] == 3'd0;
      cov_slip.sample();
    end
  end

  // BACKPRESSURE WINDOWS ON STREAM 0
  // A window counts only when stream 0 had output waiting in at least half of its
  // cycles, so idle stretches between frames do not dilute the stall fraction.
  initial begin
    window_cycle = 0;
    stall_count  = 0;
    valid_count  = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      window_cycle = 0;
      stall_count  = 0;
      valid_count  = 0;
    end else begin
      window_cycle++;
      if (llr_tvalid[0])
        valid_count++;
      if (!llr_tready[0])
        stall_count++;
      if (window_cycle == WINDOW) begin
        if (valid_count >= WINDOW / 2) begin
          window_stall = stall_count;
          cov_backpressure.sample();
        end
        window_cycle = 0;
        stall_count  = 0;
        valid_count  = 0;
      end
    end
  end

  // BAD INPUT EVENTS
  task automatic sample_bad_input(bad_input_e kind);
    bad_input = kind;
    cov_bad_input.sample();
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (|ev_clip)
        sample_bad_input(frame_active ? BAD_CLIP_FRAME : BAD_CLIP_IDLE);
      if (|ev_dropout)
        sample_bad_input(frame_active ? BAD_DROPOUT_FRAME : BAD_DROPOUT_IDLE);
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        if (gain_req_valid[chain] && $signed(gain_req_step[5*chain+:5]) > 0)
          sample_bad_input(BAD_GAIN_UP);
        if (gain_req_valid[chain] && $signed(gain_req_step[5*chain+:5]) < 0)
          sample_bad_input(BAD_GAIN_DOWN);
      end
      if (ev_false_start)
        sample_bad_input(BAD_FALSE_START);
      if (ev_preempt)
        sample_bad_input(BAD_PREEMPT);
      if (cfg_apply && frame_active)
        sample_bad_input(BAD_APPLY_IN_FRAME);
      if (frame_active && adc_tvalid != '1)
        sample_bad_input(BAD_DROPPED_CYCLE_FRAME);
    end
  end

  // RESET IN EACH PHASE
  // rst_n is synchronous, so at the first edge that samples it low every register still
  // holds its value from before the reset. The first cycle after reset follows the first
  // edge that samples rst_n high again, so its handshakes are seen at the second.
  logic rst_n_seen;
  logic rst_n_seen_before;
  logic mid_reset_seen;
  int   status_beat;
  logic write_open;

  initial begin
    rst_n_seen        = 1'b0;
    rst_n_seen_before = 1'b0;
    mid_reset_seen    = 1'b0;
    status_beat       = 0;
    write_open        = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n && rst_n_seen) begin
      case (seq_state)
        3'd1:    reset_phase = PHASE_LSTF;
        3'd2:    reset_phase = PHASE_STF;
        3'd3:    reset_phase = PHASE_CEF;
        3'd4:    reset_phase = PHASE_DATA;
        default: reset_phase = |llr_tvalid ? PHASE_BACK_END : PHASE_IDLE;
      endcase
      reset_in_record = status_beat != 0;
      reset_in_write  = write_open;
      cov_reset.sample();
      mid_reset_seen = 1'b1;
    end

    if (rst_n && rst_n_seen && !rst_n_seen_before) begin
      first_write     = awvalid && awready && wvalid && wready;
      first_read      = arvalid && arready;
      after_mid_reset = mid_reset_seen;
      cov_first_access.sample();
    end

    if (!rst_n) begin
      status_beat = 0;
      write_open  = 1'b0;
    end else begin
      if (status_tvalid && status_tready)
        status_beat = status_tlast ? 0 : status_beat + 1;
      if (awvalid || wvalid)
        write_open = 1'b1;
      if (bvalid && bready)
        write_open = 1'b0;
    end
    rst_n_seen_before = rst_n_seen;
    rst_n_seen        = rst_n;
  end

endmodule

bind agc_top agc_cover #(
    .NUM_CHAINS (NUM_CHAINS),
    .NUM_STREAMS(NUM_STREAMS)
) u_agc_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .adc_tvalid      (s_axis_adc_tvalid),
    .llr_tvalid      (m_axis_llr_tvalid),
    .llr_tready      (m_axis_llr_tready),
    .status_tvalid   (m_axis_status_tvalid),
    .status_tready   (m_axis_status_tready),
    .status_tlast    (m_axis_status_tlast),
    .awvalid         (s_axil_awvalid),
    .awready         (s_axil_awready),
    .wvalid          (s_axil_wvalid),
    .wready          (s_axil_wready),
    .bvalid          (s_axil_bvalid),
    .bready          (s_axil_bready),
    .arvalid         (s_axil_arvalid),
    .arready         (s_axil_arready),
    .gain_req_valid  (gain_req_valid),
    .gain_req_step   (gain_req_step),
    .frame_cfg       (frame_cfg),
    .frame_reserve   (frame_reserve),
    .frame_active    (frame_active),
    .cfg_apply       (cfg_apply),
    .ev_false_start  (ev_false_start),
    .ev_preempt      (ev_preempt),
    .ev_missed_det   (ev_missed_det),
    .ev_clip         (ev_clip),
    .ev_dropout      (ev_dropout),
    .rec_valid       (rec_valid),
    .rec_data        (rec_slipped),
    .eqb_valid       (eqb_valid),
    .eqb_first       (eqb_first),
    .eqb_ctx         (eqb_ctx),
`ifdef AGC_NO_FRONT_END_PROBES
    // a netlist of the front end has none of these, and the gate-level runs collect no
    // cover points
    .seq_state       (3'd0),
    .data_idx        (32'd0),
    .data_blocks     (13'd0),
    .slip_valid      (1'b0),
    .slip_tag        (32'd0),
    .slip_ins        (1'b0),
    .slip_del        (1'b0)
`else
    .seq_state       (u_front_end.u_frame_seq.state_reg),
    .data_idx        (u_front_end.u_frame_seq.data_idx_reg),
    .data_blocks     (u_front_end.u_frame_seq.cfg_nb),
    .slip_valid      (u_front_end.derot_valid[0]),
    .slip_tag        (u_front_end.derot_tag[31:0]),
    .slip_ins        (u_front_end.derot_ins[0]),
    .slip_del        (u_front_end.derot_del[0])
`endif
);

// One build of the back end (block buffer, transforms, MMSE weights, apply, delay correction) against NumPy.
`timescale 1ns / 1ps
`include "agc_defs.vh"
`include "agc_fold_ratio.vh"

module tb_weights_case #(
    parameter NC = 2,
    parameter NS = 2,
    parameter string NAME = "small"
) (
    input  wire clk,
    output reg  done,
    output reg  passed
);

  localparam BEATS = 1760;
  localparam FRAMES = 5;
  localparam BLOCKS = 9;  // 3 from frame 1, 2 each from frames 3, 4 and 5
  localparam BIN_BEATS = 64 * BLOCKS;
  localparam STALL_END = 420;  // admission held off until this beat
  localparam QUEUED = 8;  // frames of the queue run, one per frame table entry
  localparam TERMS = FRAMES + QUEUED;

  reg rst_n = 1'b0;

  // VECTORS
  reg [NC*`AGC_BEAT_W-1:0] est_mem[0:BEATS-1];
  reg [15:0] drift_mem[0:BEATS-1];
  reg [57:0] hold_mem[0:BEATS-1];
  reg [NC*NS*8*`AGC_CIR_TAP_W-1:0] cir_mem[0:8*FRAMES-1];
  reg [NS*8*`AGC_BIN_C_W-1:0] bins_mem[0:BIN_BEATS-1];
  reg [NS*8*16-1:0] tolerance_mem[0:BIN_BEATS-1];
  reg [`AGC_CTX_W-1:0] ctx_mem[0:FRAMES-1];
  reg [NC*`AGC_NVAR_W-1:0] nvar_mem[0:FRAMES-1];
  reg [15:0] ctx_beat_mem[0:FRAMES-1];
  reg [15:0] cir_beat_mem[0:FRAMES-1];
  reg [15:0] cir_len_mem[0:FRAMES-1];
  reg [15:0] abort_beat_mem[0:FRAMES-1];
  reg [7:0] abort_code_mem[0:FRAMES-1];
  reg [NS*16-1:0] beta_mem[0:FRAMES-1];
  reg [57:0] held_mem[0:FRAMES-1];  // held residual delay and phase of the frame
  reg [31:0] tag_base_mem[0:0];
  string vec_dir;

  initial begin
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      $fatal(1, "FAIL: +vec_dir not given");
    end
    vec_dir = {vec_dir, "/", NAME};
    $readmemh({vec_dir, "/est.hex"}, est_mem);
    $readmemh({vec_dir, "/drift.hex"}, drift_mem);
    $readmemh({vec_dir, "/hold.hex"}, hold_mem);
    $readmemh({vec_dir, "/cir.hex"}, cir_mem);
    $readmemh({vec_dir, "/bins.hex"}, bins_mem);
    $readmemh({vec_dir, "/tolerance.hex"}, tolerance_mem);
    $readmemh({vec_dir, "/frame_ctx.hex"}, ctx_mem);
    $readmemh({vec_dir, "/frame_nvar.hex"}, nvar_mem);
    $readmemh({vec_dir, "/frame_ctx_beat.hex"}, ctx_beat_mem);
    $readmemh({vec_dir, "/frame_cir_beat.hex"}, cir_beat_mem);
    $readmemh({vec_dir, "/frame_cir_len.hex"}, cir_len_mem);
    $readmemh({vec_dir, "/frame_abort_beat.hex"}, abort_beat_mem);
    $readmemh({vec_dir, "/frame_abort_code.hex"}, abort_code_mem);
    $readmemh({vec_dir, "/frame_beta.hex"}, beta_mem);
    $readmemh({vec_dir, "/frame_hold.hex"}, held_mem);
    $readmemh({vec_dir, "/tag_base.hex"}, tag_base_mem);
  end

  // STIMULUS, one estimation beat per cycle
  integer beat = -1;
  reg est_valid;
  reg [`AGC_IDX_W-1:0] est_tag;
  reg [NC*`AGC_BEAT_W-1:0] est_data;
  reg [15:0] est_drift;
  reg [27:0] est_hold_phase;
  reg [29:0] est_hold_drift;
  reg fe_ctx_valid;
  reg [`AGC_CTX_W-1:0] fe_ctx;
  reg fe_data_abort;
  reg [7:0] fe_data_abort_code;
  reg cir_valid;
  reg cir_first;
  reg cir_last;
  reg [NC*NS*8*`AGC_CIR_TAP_W-1:0] cir_taps;
  reg [NC*`AGC_NVAR_W-1:0] cir_nvar;
  reg [`AGC_CTX_W-1:0] cir_ctx;
  reg [9:0] eq_room_beats;

  // QUEUE RUN
  // A frame without an error waits for data beats that never come, and seven frames with
  // an error send their descriptors and bursts behind it, so the descriptor queue holds
  // one per table entry. An abort then ends the head, and every frame gets its terminator.
  reg queue_run = 1'b0;
  integer queue_cycle = 0;

  function automatic [`AGC_CTX_W-1:0] queue_ctx(input integer index);
    reg [`AGC_CTX_W-1:0] ctx;
    begin
      ctx = ctx_mem[0];
      ctx[`AGC_REC_FRAME_NUM] = 32'(FRAMES + 1 + index);
      ctx[`AGC_REC_ERROR] = (index == 0) ? `AGC_ERR_NONE : `AGC_ERR_INPUT;
      ctx[`AGC_CTX_NB] = 13'd1;
      ctx[`AGC_CTX_DATA_IDX] = tag_base_mem[0] + 32'(8 * (2 * BEATS));
      queue_ctx = ctx;
    end
  endfunction

  always @(posedge clk) begin
    integer frame;
    integer offset;
    if (!rst_n) begin
      beat <= -1;
      est_valid <= 1'b0;
      fe_ctx_valid <= 1'b0;
      fe_data_abort <= 1'b0;
      cir_valid <= 1'b0;
      cir_first <= 1'b0;
      cir_last <= 1'b0;
      eq_room_beats <= 10'd0;
    end else begin
      beat <= beat + 1;
      est_valid <= (beat + 1 < BEATS);
      est_tag <= tag_base_mem[0] + 8 * (beat + 1);
      est_data <= est_mem[(beat+1)%BEATS];
      est_drift <= drift_mem[(beat+1)%BEATS];
      {est_hold_drift, est_hold_phase} <= hold_mem[(beat+1)%BEATS];
      eq_room_beats <= (beat + 1 < STALL_END) ? 10'd20 : 10'd500;
      fe_ctx_valid <= 1'b0;
      fe_data_abort <= 1'b0;
      cir_valid <= 1'b0;
      cir_first <= 1'b0;
      cir_last <= 1'b0;
      for (frame = 0; frame < FRAMES; frame = frame + 1) begin
        if (beat + 1 == ctx_beat_mem[frame]) begin
          fe_ctx_valid <= 1'b1;
          fe_ctx <= ctx_mem[frame];
        end
        if (beat + 1 == abort_beat_mem[frame]) begin
          fe_data_abort <= 1'b1;
          fe_data_abort_code <= abort_code_mem[frame];
        end
        offset = beat + 1 - cir_beat_mem[frame];
        if (offset >= 0 && offset < cir_len_mem[frame]) begin
          cir_valid <= 1'b1;
          cir_first <= (offset == 0);
          cir_last  <= (offset == cir_len_mem[frame] - 1);
          cir_taps  <= (cir_len_mem[frame] == 1) ? '0 : cir_mem[8*frame+offset];
          cir_nvar  <= nvar_mem[frame];
          cir_ctx   <= ctx_mem[frame];
        end
      end
      if (queue_run) begin
        queue_cycle <= queue_cycle + 1;
        for (frame = 0; frame < QUEUED; frame = frame + 1) begin
          if (queue_cycle == 20 * frame + 10) begin
            fe_ctx_valid <= 1'b1;
            fe_ctx <= queue_ctx(frame);
          end
          offset = queue_cycle - (20 * frame + 15);
          if (offset >= 0 && offset < ((frame == 0) ? cir_len_mem[0] : 1)) begin
            cir_valid <= 1'b1;
            cir_first <= (offset == 0);
            cir_last  <= (offset == ((frame == 0) ? cir_len_mem[0] : 1) - 1);
            cir_taps  <= (frame == 0) ? cir_mem[offset] : '0;
            cir_nvar  <= nvar_mem[0];
            cir_ctx   <= queue_ctx(frame);
          end
        end
        if (queue_cycle == 20 * QUEUED + 100) begin
          fe_data_abort <= 1'b1;
          fe_data_abort_code <= `AGC_ERR_STOPPED;
        end
      end
    end
  end

  // DUT
  wire blk_admit;
  wire [5:0] blk_admit_beats;
  wire eqb_valid;
  wire eqb_first;
  wire eqb_last;
  wire [NS*8*`AGC_BIN_C_W-1:0] eqb_bins;
  wire eqb_frame_last;
  wire [`AGC_CTX_W-1:0] eqb_ctx;
  wire [NS*`AGC_BETA_W-1:0] eqb_beta_inv;
  wire term_valid;
  wire [`AGC_CTX_W-1:0] term_ctx;

  // DECISION WORDS
  // Every equalized beat comes back as a decision word with trk_keep low, so each block
  // passes its update without a step and the phases stay at the frame's start.
  reg trk_valid;
  reg trk_first;
  reg trk_last;

  always @(posedge clk) begin
    trk_valid <= rst_n && eqb_valid;
    trk_first <= eqb_first;
    trk_last  <= eqb_last;
  end

  agc_fft_weights #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fold_table        (`AGC_DEF_FOLD_TABLE),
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
      .trk_keep          (1'b0),
      .trk_bins          ('0)
  );

  // EXPECTED SEQUENCE: frame 1 blocks 0..2, its terminator, frame 2 terminator, frame 3
  // blocks 0 and 1, its terminator with the abort code, frame 4 blocks 0 and 1, its
  // terminator, frame 5 (CIR burst before its first data beat) blocks 0 and 1, its
  // terminator, then the terminators of the queue run, frame 6 with the abort code and
  // frames 7 to 13 with theirs
  integer errors = 0;
  integer bin_beat = 0;
  integer terms = 0;
  integer admits = 0;
  integer worst = 0;
  integer worst_ratio = 0;
  integer beta_worst = 0;
  reg [31:0] expect_frame[0:TERMS-1];
  reg [7:0] expect_code[0:TERMS-1];
  integer expect_blocks[0:TERMS-1];
  integer expect_nb[0:TERMS-1];
  integer first_block[0:TERMS-1];

  initial begin
    expect_frame[0]  = 1;
    expect_frame[1]  = 2;
    expect_frame[2]  = 3;
    expect_frame[3]  = 4;
    expect_frame[4]  = 5;
    expect_code[0]   = 0;
    expect_code[1]   = 3;
    expect_code[2]   = 4;
    expect_code[3]   = 0;
    expect_code[4]   = 0;
    expect_blocks[0] = 3;
    expect_blocks[1] = 0;
    expect_blocks[2] = 2;
    expect_blocks[3] = 2;
    expect_blocks[4] = 2;
    expect_nb[0]     = 3;
    expect_nb[1]     = 2;
    expect_nb[2]     = 4;
    expect_nb[3]     = 2;
    expect_nb[4]     = 2;
    for (int frame = FRAMES; frame < TERMS; frame++) begin
      expect_frame[frame]  = frame + 1;
      expect_code[frame]   = (frame == FRAMES) ? `AGC_ERR_STOPPED : `AGC_ERR_INPUT;
      expect_blocks[frame] = 0;
      expect_nb[frame]     = 1;
    end
    first_block[0] = 0;
    for (int frame = 1; frame < TERMS; frame++)
      first_block[frame] = first_block[frame-1] + expect_blocks[frame-1];
  end

  // HELD PHASE AT EACH FRAME START
  // Frames without an error code start in order. Frame 5 starts before its first data
  // beat, so it takes the held values from the stream rather than from the writer.
  integer starts = 0;

  always @(posedge clk) begin
    integer frame_index;
    integer seen;
    if (u_dut.u_control.frame_start && !queue_run) begin
      frame_index = -1;
      seen = 0;
      for (int frame = 0; frame < FRAMES; frame++) begin
        if (ctx_mem[frame][`AGC_REC_ERROR] == `AGC_ERR_NONE) begin
          if (seen == starts) frame_index = frame;
          seen = seen + 1;
        end
      end
      if (frame_index < 0) begin
        $error("FAIL: %s frame start %0d without a frame", NAME, starts);
        errors = errors + 1;
      end else if ({u_dut.u_control.frame_hold_drift, u_dut.u_control.frame_hold_phase} !==
                   held_mem[frame_index]) begin
        $error("FAIL: %s frame %0d starts with held drift %h phase %h, want %h", NAME,
               frame_index + 1, u_dut.u_control.frame_hold_drift,
               u_dut.u_control.frame_hold_phase, held_mem[frame_index]);
        errors = errors + 1;
      end
      starts = starts + 1;
    end
  end

  // Each bin has its own tolerance from the vectors, because the rounding of the forward
  // bins is amplified by the weights of faded subcarriers.
  always @(posedge clk) begin
    integer value;
    integer got;
    integer want;
    integer error;
    integer block;
    integer frame_index;
    integer stream;
    integer beta_got;
    integer beta_want;
    if (blk_admit) begin
      admits = admits + 1;
      if (blk_admit_beats != 6'd28) begin
        $error("FAIL: %s admitted %0d beats for a 16-QAM block", NAME, blk_admit_beats);
        errors = errors + 1;
      end
      if (beat < STALL_END) begin
        $error("FAIL: %s block admitted without room", NAME);
        errors = errors + 1;
      end
    end
    if (eqb_valid && term_valid) begin
      $error("FAIL: %s bins and terminator together", NAME);
      errors = errors + 1;
    end
    if (eqb_valid) begin
      if (bin_beat >= BIN_BEATS) begin
        $error("FAIL: %s more bins than expected", NAME);
        errors = errors + 1;
      end else begin
        block = bin_beat / 64;
        frame_index = 0;
        for (int frame = 0; frame < FRAMES; frame++)
          if (expect_blocks[frame] > 0 && block >= first_block[frame]) frame_index = frame;
        if (eqb_first !== (bin_beat % 64 == 0) || eqb_last !== (bin_beat % 64 == 63)) begin
          $error("FAIL: %s beat %0d flags first %b last %b", NAME, bin_beat, eqb_first, eqb_last);
          errors = errors + 1;
        end
        if (eqb_first) begin
          if (eqb_ctx[31:0] != expect_frame[frame_index]) begin
            $error("FAIL: %s block %0d carries frame %0d", NAME, block, eqb_ctx[31:0]);
            errors = errors + 1;
          end
          if (eqb_frame_last !== (block - first_block[frame_index] == expect_nb[frame_index] - 1)) begin
            $error("FAIL: %s block %0d frame_last %b", NAME, block, eqb_frame_last);
            errors = errors + 1;
          end
        end
        if (eqb_last && block == first_block[frame_index]) begin
          for (stream = 0; stream < NS; stream = stream + 1) begin
            beta_got = eqb_beta_inv[16*stream+:16];
            beta_want = beta_mem[frame_index][16*stream+:16];
            error = (beta_got > beta_want) ? beta_got - beta_want : beta_want - beta_got;
            if (error > beta_worst) beta_worst = error;
            if (error > 16) begin
              $error("FAIL: %s frame %0d beta_inv %0d got %h want %h", NAME, frame_index + 1,
                   stream, beta_got, beta_want);
              errors = errors + 1;
            end
          end
        end
        for (value = 0; value < 16 * NS; value = value + 1) begin
          got   = $signed(eqb_bins[value*18+:18]);
          want  = $signed(bins_mem[bin_beat][value*18+:18]);
          error = (got > want) ? got - want : want - got;
          if (error > worst) worst = error;
          if (1000 * error / tolerance_mem[bin_beat][(value/2)*16+:16] > worst_ratio)
            worst_ratio = 1000 * error / tolerance_mem[bin_beat][(value/2)*16+:16];
          if (error > tolerance_mem[bin_beat][(value/2)*16+:16] || $isunknown(
                  eqb_bins[value*18+:18]
              )) begin
            $error("FAIL: %s beat %0d value %0d got %0d want %0d", NAME, bin_beat, value, got,
                   want);
            errors = errors + 1;
          end
        end
      end
      bin_beat = bin_beat + 1;
    end
    if (term_valid) begin
      if (terms >= TERMS) begin
        $error("FAIL: %s extra terminator", NAME);
        errors = errors + 1;
      end else begin
        if (term_ctx[31:0] != expect_frame[terms] || term_ctx[`AGC_REC_ERROR] != expect_code[terms]) begin
          $error("FAIL: %s terminator %0d frame %0d code %0d", NAME, terms, term_ctx[31:0],
                 term_ctx[`AGC_REC_ERROR]);
          errors = errors + 1;
        end
        if (bin_beat != 64 * (first_block[terms] + expect_blocks[terms])) begin
          $error("FAIL: %s terminator %0d after %0d bin beats", NAME, terms, bin_beat);
          errors = errors + 1;
        end
      end
      terms = terms + 1;
    end
  end

  // RUN
  initial begin
    done   = 1'b0;
    passed = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (terms == FRAMES && bin_beat == BIN_BEATS);
    repeat (200) @(posedge clk);
    queue_run <= 1'b1;
    wait (terms == TERMS);
    repeat (200) @(posedge clk);
    if (admits != BLOCKS) begin
      $error("FAIL: %s %0d blocks admitted", NAME, admits);
      errors = errors + 1;
    end
    $display("%s: worst bin error %0d LSB, %0d/1000 of its tolerance, worst beta_inv error %0d LSB",
             NAME, worst, worst_ratio, beta_worst);
    if (errors != 0) $display("FAIL: %s build with %0d errors", NAME, errors);
    passed = (errors == 0);
    done   = 1'b1;
  end

endmodule

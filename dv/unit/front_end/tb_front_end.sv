`include "agc_defs.vh"
`include "agc_cfg_defaults.vh"

module tb_front_end;

  localparam int NC = 2;
  localparam int NS = 2;
  localparam int CTRL_W = 16;
  localparam int LINE_W = CTRL_W + NC * `AGC_ADC_BEAT_W;
  localparam int MAX_LINES = 4096;
  localparam int MAX_FRAMES = 4;
  localparam int DRAIN_CYCLES = 200;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int ALIGN_SETTLE = 512;

  // message kinds, as written by gen.py
  localparam int ENDS_WITH_DESCRIPTOR = 0;
  localparam int ENDS_WITH_CE_ABORT = 1;
  localparam int ENDS_WITH_DATA_ABORT = 2;
  localparam int ENDS_SILENT = 3;

  // field checks, as written by gen.py
  localparam int CHECK_BOUNDARY = 1;
  localparam int CHECK_CEF = 2;
  localparam int CHECK_DATA = 4;
  localparam int CHECK_CFO = 8;
  localparam int CHECK_STF = 16;
  localparam int CHECK_DET = 32;
  localparam int CHECK_ALIGN = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // CONFIGURATION FROM THE DEFAULT WORDS
  logic [`AGC_CFG_W-1:0] cfg_default;
  logic [`AGC_CFG_W-1:0] cfg_active;

  always_comb begin
    cfg_default = '0;
    `AGC_CFG(cfg_default, `AGC_CW_FRAME0, 31, 0) = `AGC_DEF_FRAME0;
    `AGC_CFG(cfg_default, `AGC_CW_FRAME1, 31, 0) = `AGC_DEF_FRAME1;
    `AGC_CFG(cfg_default, `AGC_CW_FRAME2, 31, 0) = `AGC_DEF_FRAME2;
    `AGC_CFG(cfg_default, `AGC_CW_DET0, 31, 0) = `AGC_DEF_DET0;
    `AGC_CFG(cfg_default, `AGC_CW_DET1, 31, 0) = `AGC_DEF_DET1;
    `AGC_CFG(cfg_default, `AGC_CW_SYNC0, 31, 0) = `AGC_DEF_SYNC0;
    `AGC_CFG(cfg_default, `AGC_CW_CFO_LIMIT, 31, 0) = `AGC_DEF_CFO_LIMIT;
    `AGC_CFG(cfg_default, `AGC_CW_SCO_K, 31, 0) = `AGC_DEF_SCO_K;
    `AGC_CFG(cfg_default, `AGC_CW_CE0, 31, 0) = `AGC_DEF_CE0;
    `AGC_CFG(cfg_default, `AGC_CW_IN0, 31, 0) = `AGC_DEF_IN0;
    `AGC_CFG(cfg_default, `AGC_CW_IN1, 31, 0) = `AGC_DEF_IN1;
    `AGC_CFG(cfg_default, `AGC_CW_EQ0, 31, 0) = `AGC_DEF_EQ0;
    `AGC_CFG(cfg_default, `AGC_CW_GOLAY_L, 31, 0) = `AGC_DEF_GOLAY_L;
    `AGC_CFG(cfg_default, `AGC_CW_GOLAY_S1, 31, 0) = `AGC_DEF_GOLAY_S1;
    `AGC_CFG(cfg_default, `AGC_CW_GOLAY_S2, 31, 0) = `AGC_DEF_GOLAY_S2;
    `AGC_CFG(cfg_default, `AGC_CW_GOLAY_S3, 31, 0) = `AGC_DEF_GOLAY_S3;
    `AGC_CFG(cfg_default, `AGC_CW_GOLAY_S4, 31, 0) = `AGC_DEF_GOLAY_S4;
    `AGC_CFG(cfg_default, `AGC_CW_GOLAY_CEF, 31, 0) = `AGC_DEF_GOLAY_CEF;
    `AGC_CFG(cfg_default, `AGC_CW_GOLAY_MATE, 31, 0) = `AGC_DEF_GOLAY_MATE;
    `AGC_CFG(cfg_default, `AGC_CW_GOLAY_GI, 31, 0) = `AGC_DEF_GOLAY_GI;
  end

  // DUT
  logic [NC*`AGC_ADC_BEAT_W-1:0] adc_tdata;
  logic [                NC-1:0] adc_tvalid;
  logic [                NC-1:0] adc_tready;
  logic [                NC-1:0] gain_req_valid;
  logic [              NC*5-1:0] gain_req_step;
  logic                          run;
  logic [        `AGC_CFG_W-1:0] frame_cfg;
  logic                          frame_active;
  logic                          rec_slot_free;
  logic                          term_slot_free;
  logic                          ce_slot_free;
  logic                          frame_reserve;
  logic                          fe_ctx_valid;
  logic [        `AGC_CTX_W-1:0] fe_ctx;
  logic [             NC*32-1:0] fe_stf_power;
  logic                          fe_ce_abort;
  logic [        `AGC_ERR_W-1:0] fe_ce_abort_code;
  logic                          ce_fail;
  logic                          slot_valid;
  logic [        `AGC_IDX_W-1:0] slot_tag;
  logic [ NC*2*`AGC_XBEAT_W-1:0] slot_xc;
  logic                          est_valid;
  logic [        `AGC_IDX_W-1:0] est_tag;
  logic [    NC*`AGC_BEAT_W-1:0] est_data;
  logic [                   15:0] est_drift;  // no channel estimate here, so no grid
  logic                          fe_data_abort;
  logic [        `AGC_ERR_W-1:0] fe_data_abort_code;
  logic                          eq_gi_abort;
  logic [                  31:0] eq_gi_abort_frame;
  logic                          ev_false_start;
  logic                          ev_preempt;
  logic                          ev_missed_det;
  logic                          ev_slip;
  logic                          ev_dropped_cycle;
  logic [                NC-1:0] ev_clip;
  logic [                NC-1:0] ev_dropout;

  agc_front_end #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_adc_tdata  (adc_tdata),
      .s_axis_adc_tvalid (adc_tvalid),
      .s_axis_adc_tready (adc_tready),
      .gain_req_valid    (gain_req_valid),
      .gain_req_step     (gain_req_step),
      .cfg_active        (cfg_active),
      .cfg_apply         (1'b0),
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
      .ce_ctx_valid      (1'b0),
      .ce_ctx            ('0),
      .slot_valid        (slot_valid),
      .slot_tag          (slot_tag),
      .slot_xc           (slot_xc),
      .est_valid         (est_valid),
      .est_tag           (est_tag),
      .est_data          (est_data),
      .est_drift         (est_drift),
      .fe_data_abort     (fe_data_abort),
      .fe_data_abort_code(fe_data_abort_code),
      .eq_gi_abort       (eq_gi_abort),
      .eq_gi_abort_frame (eq_gi_abort_frame),
      .ev_false_start    (ev_false_start),
      .ev_preempt        (ev_preempt),
      .ev_missed_det     (ev_missed_det),
      .ev_slip           (ev_slip),
      .ev_dropped_cycle  (ev_dropped_cycle),
      .ev_clip           (ev_clip),
      .ev_dropout        (ev_dropout)
  );

  // EXPECTED FRAMES OF THE CASE
  typedef struct {
    int code;
    int kind;
    longint boundary;
    longint cef;
    longint data;
    int det;
    int stf;
    int cfo;
    int cfo_tol;
    int flags;
  } frame_t;

  frame_t expected[MAX_FRAMES];
  int expected_count;

  // OBSERVED MESSAGES, PER STARTED FRAME
  logic [`AGC_CTX_W-1:0] seen_ctx[MAX_FRAMES];
  int seen_ctx_count[MAX_FRAMES];
  int seen_ce_abort[MAX_FRAMES];
  int seen_data_abort[MAX_FRAMES];
  int seen_ce_code[MAX_FRAMES];
  int seen_data_code[MAX_FRAMES];
  int misplaced;
  int reserves;
  int frame_ends;
  int missed;
  int preempts;
  int misaligned;
  logic monitor_on;
  bit verbose;
  logic frame_active_last;

  function automatic int current_frame();
    return (reserves > 0 && reserves <= MAX_FRAMES) ? reserves - 1 : -1;
  endfunction

  always @(posedge clk) begin
    if (monitor_on) begin
      int frame;
      frame = current_frame();

      // messages belong to the latest started frame
      if (fe_ctx_valid || fe_ce_abort || fe_data_abort) begin
        if (frame < 0) misplaced++;
        else begin
          if (fe_ctx_valid) begin
            seen_ctx[frame] = fe_ctx;
            seen_ctx_count[frame]++;
          end
          if (fe_ce_abort) begin
            seen_ce_abort[frame]++;
            seen_ce_code[frame] = int'(fe_ce_abort_code);
          end
          if (fe_data_abort) begin
            seen_data_abort[frame]++;
            seen_data_code[frame] = int'(fe_data_abort_code);
          end
        end
      end
      if (verbose && (frame_reserve || fe_ctx_valid || fe_ce_abort || fe_data_abort ||
                      ev_missed_det || ev_preempt || ev_false_start))
        $display(
            "%0t reserve %0d ctx %0d code %0d pb %0d ce_abort %0d/%0d data_abort %0d/%0d missed %0d preempt %0d false %0d est_tag %0d",
            $time,
            frame_reserve,
            fe_ctx_valid,
            fe_ctx[`AGC_REC_ERROR],
            fe_ctx[`AGC_REC_BOUNDARY_IDX],
            fe_ce_abort,
            fe_ce_abort_code,
            fe_data_abort,
            fe_data_abort_code,
            ev_missed_det,
            ev_preempt,
            ev_false_start,
            est_tag
        );
      if (frame_reserve) reserves++;
      if (ev_missed_det) missed++;
      if (ev_preempt) preempts++;
      if (frame_active_last && !frame_active) frame_ends++;
      frame_active_last = frame_active;

      // est tags sit on the STF phase from the STF on
      if (frame >= 0 && frame < expected_count && frame_active && est_valid &&
          (expected[frame].flags & CHECK_ALIGN) != 0) begin
        logic [31:0] from_stf;
        logic [31:0] phase;
        from_stf = est_tag - 32'(expected[frame].boundary + 1 + ALIGN_SETTLE);
        phase = 32'(expected[frame].boundary + 1);
        if (!from_stf[31] && est_tag[2:0] != phase[2:0]) begin
          if (misaligned == 0) $error("est_tag %0d not congruent to %0d modulo 8", est_tag, phase);
          misaligned++;
        end
      end
    end
  end

  // ESTIMATOR RESULTS AFTER A CLEAR
  // A fine result may only come between an STF start and the next clear.
  // At least one clear must meet a fine CORDIC operation in flight, or the check is empty.
  logic est_cleared;
  int late_fine;
  int clears_in_flight = 0;

  always @(posedge clk) begin
    if (!rst_n || dut.u_cfo_sco_est.clear) est_cleared <= 1'b1;
    else if (dut.u_cfo_sco_est.stf_start) est_cleared <= 1'b0;
    if (rst_n && dut.u_cfo_sco_est.fine_valid && est_cleared) late_fine++;
    if (rst_n && dut.u_cfo_sco_est.clear && dut.u_cfo_sco_est.kind_pipe_reg != '0)
      clears_in_flight++;
  end

  // CASE DRIVER
  logic [LINE_W-1:0] line_mem[MAX_LINES];
  int errors = 0;

  task automatic fail(input int index, input string text);
    errors++;
    $error("case %0d: %s", index, text);
  endtask

  task automatic check_field(input int index, input int frame, input string name,
                             input longint seen, input longint want);
    if (seen != want)
      fail(index, $sformatf("frame %0d %s %0d, expected %0d", frame, name, seen, want));
  endtask

  // DROPPED CYCLES AROUND A RESET
  // tvalid stays high before, during and after a reset of 3 cycles, so nothing may be
  // counted. One cycle without chain 0 afterwards must be counted once.
  task automatic check_reset_drops();
    int pulses;
    cfg_active = cfg_default;
    adc_tvalid <= '1;
    rst_n      <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n  <= 1'b1;
    pulses = 0;
    repeat (16) begin
      @(posedge clk);
      if (ev_dropped_cycle) pulses++;
    end
    if (pulses != 0) begin
      errors++;
      $error("%0d dropped cycles counted around a reset with every tvalid high", pulses);
    end
    adc_tvalid <= 2'b10;
    @(posedge clk);
    adc_tvalid <= '1;
    pulses = 0;
    repeat (8) begin
      @(posedge clk);
      if (ev_dropped_cycle) pulses++;
    end
    if (pulses != 1) begin
      errors++;
      $error("%0d dropped cycles counted for one cycle without chain 0", pulses);
    end
    adc_tvalid <= '0;
    rst_n      <= 1'b0;
  endtask

  task automatic run_case(input int index, input string dir, input int lines, input int missed_want,
                          input int preempts_want);
    logic [CTRL_W-1:0] control;
    int handle;

    // a missing script is only a warning of the memory load
    handle = $fopen($sformatf("%s/case%0d.hex", dir, index), "r");
    if (handle == 0) begin
      fail(index, "cannot open the cycle script");
      return;
    end
    $fclose(handle);
    $readmemh($sformatf("%s/case%0d.hex", dir, index), line_mem);

    // reset between cases
    rst_n          <= 1'b0;
    adc_tvalid     <= '0;
    run            <= 1'b0;
    rec_slot_free  <= 1'b0;
    term_slot_free <= 1'b0;
    ce_slot_free   <= 1'b0;
    ce_fail        <= 1'b0;
    eq_gi_abort    <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (adc_tready != '1) @(posedge clk);

    monitor_on = 1'b1;
    late_fine = 0;
    reserves = 0;
    frame_ends = 0;
    missed = 0;
    preempts = 0;
    misplaced = 0;
    misaligned = 0;
    frame_active_last = 1'b0;
    for (int frame = 0; frame < MAX_FRAMES; frame++) begin
      seen_ctx_count[frame]  = 0;
      seen_ce_abort[frame]   = 0;
      seen_data_abort[frame] = 0;
    end

    for (int line = 0; line < lines; line++) begin
      control = line_mem[line][LINE_W-1-:CTRL_W];
      adc_tdata         <= line_mem[line][NC*`AGC_ADC_BEAT_W-1:0];
      adc_tvalid        <= control[NC-1:0];
      run               <= control[4];
      rec_slot_free     <= control[5];
      term_slot_free    <= control[6];
      ce_slot_free      <= control[9];
      ce_fail           <= control[7];
      eq_gi_abort       <= control[8];
      eq_gi_abort_frame <= 32'(control[15:10]);
      @(posedge clk);
    end
    adc_tvalid  <= '0;
    ce_fail     <= 1'b0;
    eq_gi_abort <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    monitor_on = 1'b0;

    // starts, ends and events
    if (reserves != expected_count)
      fail(index, $sformatf("%0d frames started, expected %0d", reserves, expected_count));
    if (frame_active) fail(index, "frame still active at the end");
    if (frame_ends != reserves)
      fail(index, $sformatf("%0d frame ends for %0d starts", frame_ends, reserves));
    if (missed != missed_want)
      fail(index, $sformatf("%0d missed detections, expected %0d", missed, missed_want));
    if (preempts != preempts_want)
      fail(index, $sformatf("%0d preemptions, expected %0d", preempts, preempts_want));
    if (misplaced != 0) fail(index, "message outside a frame");
    if (late_fine != 0) fail(index, $sformatf("%0d fine CFO results after a clear", late_fine));
    if (misaligned != 0) fail(index, $sformatf("%0d misaligned estimation beats", misaligned));

    // messages of every started frame
    for (int frame = 0; frame < expected_count && frame < reserves; frame++) begin
      frame_t want;
      logic [`AGC_CTX_W-1:0] ctx;
      int ctx_code;
      int cfo_seen;
      want = expected[frame];
      ctx  = seen_ctx[frame];
      if (seen_ctx_count[frame] != 1) begin
        fail(index, $sformatf("frame %0d sent %0d descriptors", frame, seen_ctx_count[frame]));
        continue;
      end
      if (seen_ce_abort[frame] + seen_data_abort[frame] > 1)
        fail(index, $sformatf(
             "frame %0d sent %0d abort messages",
             frame,
             seen_ce_abort[frame] + seen_data_abort[frame]
             ));
      ctx_code = int'(ctx[`AGC_REC_ERROR]);
      case (want.kind)
        ENDS_WITH_DESCRIPTOR, ENDS_SILENT: begin
          check_field(index, frame, "descriptor code", longint'(ctx_code), longint'(want.code));
          check_field(index, frame, "abort messages",
                      longint'(seen_ce_abort[frame]) + longint'(seen_data_abort[frame]), 0);
        end
        ENDS_WITH_CE_ABORT: begin
          check_field(index, frame, "descriptor code", longint'(ctx_code), 0);
          check_field(index, frame, "fe_ce_abort count", longint'(seen_ce_abort[frame]), 1);
          check_field(index, frame, "fe_data_abort count", longint'(seen_data_abort[frame]), 0);
          if (seen_ce_abort[frame] == 1)
            check_field(index, frame, "fe_ce_abort_code", longint'(seen_ce_code[frame]),
                        longint'(want.code));
        end
        default: begin
          check_field(index, frame, "descriptor code", longint'(ctx_code), 0);
          check_field(index, frame, "fe_data_abort count", longint'(seen_data_abort[frame]), 1);
          check_field(index, frame, "fe_ce_abort count", longint'(seen_ce_abort[frame]), 0);
          if (seen_data_abort[frame] == 1)
            check_field(index, frame, "fe_data_abort_code", longint'(seen_data_code[frame]),
                        longint'(want.code));
        end
      endcase
      check_field(index, frame, "frame number", longint'(ctx[`AGC_REC_FRAME_NUM]), longint'(frame));
      // No case joins a preamble at the locked phase, and no_boundary runs its STF into the lock.
      check_field(index, frame, "LONG_LSTF", longint'(ctx[104+`AGC_WARN_LONG_LSTF]), 0);
      if ((want.flags & CHECK_BOUNDARY) != 0)
        check_field(index, frame, "boundary", longint'(ctx[`AGC_REC_BOUNDARY_IDX]), want.boundary);
      if ((want.flags & CHECK_CEF) != 0)
        check_field(index, frame, "CEF index", longint'(ctx[`AGC_CTX_CEF_IDX]), want.cef);
      if ((want.flags & CHECK_DATA) != 0)
        check_field(index, frame, "data index", longint'(ctx[`AGC_CTX_DATA_IDX]), want.data);
      if ((want.flags & CHECK_DET) != 0)
        check_field(index, frame, "det mask", longint'(ctx[`AGC_REC_DET_MASK]), longint'(want.det));
      if ((want.flags & CHECK_STF) != 0)
        check_field(index, frame, "STF mask", longint'(ctx[`AGC_REC_STF_MASK]), longint'(want.stf));
      if ((want.flags & CHECK_CFO) != 0) begin
        cfo_seen = int'($signed(ctx[`AGC_REC_CFO_FINE]));
        if (cfo_seen - want.cfo > want.cfo_tol || want.cfo - cfo_seen > want.cfo_tol)
          fail(index, $sformatf(
               "frame %0d CFO %0d, expected %0d within %0d", frame, cfo_seen, want.cfo, want.cfo_tol
               ));
      end
    end
    $display("case %0d: %0d cycles, %0d frames, %0d missed, %0d preempted", index, lines, reserves,
             missed, preempts);
  endtask

  initial begin
    string dir;
    int file;
    int cases;
    int lines;
    int missed_want;
    int preempts_want;
    int words;
    int word;
    logic [31:0] value;
    int code;
    if (!$value$plusargs("vec_dir=%s", dir)) dir = "build/fe/vec";
    verbose           = $test$plusargs("verbose");
    adc_tdata         = '0;
    adc_tvalid        = '0;
    run               = 1'b0;
    rec_slot_free     = 1'b0;
    term_slot_free    = 1'b0;
    ce_slot_free      = 1'b0;
    ce_fail           = 1'b0;
    eq_gi_abort       = 1'b0;
    eq_gi_abort_frame = '0;
    monitor_on        = 1'b0;
    expected_count    = 0;
    cfg_active        = cfg_default;
    file              = $fopen({dir, "/expect.txt"}, "r");
    if (file == 0) begin
      $error("cannot open %s/expect.txt", dir);
      $finish;
    end
    // let the default words settle before the first case copies them
    #1;
    check_reset_drops();
    code = $fscanf(file, "%d", cases);
    if (code != 1) begin
      errors++;
      $error("no case count in %s/expect.txt", dir);
      cases = 0;
    end
    for (int index = 0; index < cases; index++) begin
      code =
          $fscanf(file, "%d %d %d %d %d", lines, expected_count, missed_want, preempts_want, words);
      if (code != 5) begin
        fail(index, "expect.txt ends before the case");
        break;
      end

      // configuration words that differ from the defaults, in force from the case's reset on
      cfg_active = cfg_default;
      for (int k = 0; k < words; k++) begin
        code = $fscanf(file, "%d %h", word, value);
        if (code != 2) fail(index, "unreadable configuration word");
        cfg_active[32*word+:32] = value;
      end
      for (int frame = 0; frame < expected_count; frame++) begin
        code = $fscanf(
            file,
            "%d %d %d %d %d %d %d %d %d %d",
            expected[frame].code,
            expected[frame].kind,
            expected[frame].boundary,
            expected[frame].cef,
            expected[frame].data,
            expected[frame].det,
            expected[frame].stf,
            expected[frame].cfo,
            expected[frame].cfo_tol,
            expected[frame].flags
        );
        if (code != 10) fail(index, $sformatf("unreadable expectation of frame %0d", frame));
      end
      run_case(index, dir, lines, missed_want, preempts_want);
    end
    $fclose(file);
    if (clears_in_flight == 0) begin
      errors++;
      $error("no clear met a fine CORDIC operation in flight");
    end
    if (errors == 0) $display("PASS front_end: %0d cases", cases);
    else $display("FAIL front_end: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog");
    $display("FAIL front_end: watchdog");
    $finish;
  end

endmodule

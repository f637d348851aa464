`include "agc_defs.vh"
`include "agc_fold_ratio.vh"

module chan_est_bench #(
    parameter int    NUM_CHAINS  = 2,
    parameter int    NUM_STREAMS = 2,
    parameter string NAME        = "small"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int NC = NUM_CHAINS;
  localparam int NS = NUM_STREAMS;
  localparam int SLOT_W = NC * 2 * `AGC_XBEAT_W;
  localparam int TAPS_W = NC * NS * 8 * `AGC_CIR_TAP_W;
  localparam int NVAR_W = NC * `AGC_NVAR_W;
  localparam int MAX_BEATS = 24576;
  localparam int MAX_DESC = 64;
  localparam int MAX_BURSTS = 64;
  localparam int MAX_TAP_LINES = 1024;
  // The copy alignment of the large build may add 150 cycles to the 20 of the design.
  localparam int LATENCY_LIMIT = (NS > 2) ? 174 : 24;
  localparam int TAP_TOLERANCE = 1;  // LSB, frames with a copy alignment
  localparam int REPORT_LIMIT = 10;
  localparam int DRAIN_CYCLES = 200;

  // VECTORS
  logic [          31:0] count_mem   [            4];
  logic [    SLOT_W-1:0] beat_mem    [    MAX_BEATS];
  logic [          31:0] ctl_mem     [    MAX_BEATS];
  logic [`AGC_CTX_W-1:0] desc_ctx_mem[     MAX_DESC];
  logic [`AGC_CFG_W-1:0] desc_cfg_mem[     MAX_DESC];
  logic [     NC*32-1:0] desc_stf_mem[     MAX_DESC];
  logic [`AGC_CTX_W-1:0] exp_ctx_mem [   MAX_BURSTS];
  logic [    NVAR_W-1:0] exp_nvar_mem[   MAX_BURSTS];
  logic [          31:0] exp_info_mem[   MAX_BURSTS];
  logic [    TAPS_W-1:0] exp_taps_mem[MAX_TAP_LINES];
  int                    beat_count;
  int                    burst_count;

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) begin
      dir = "build/h3/vec";
    end
    $readmemh({dir, "/", NAME, "_count.hex"}, count_mem);
    $readmemh({dir, "/", NAME, "_beats.hex"}, beat_mem);
    $readmemh({dir, "/", NAME, "_ctl.hex"}, ctl_mem);
    $readmemh({dir, "/", NAME, "_desc_ctx.hex"}, desc_ctx_mem);
    $readmemh({dir, "/", NAME, "_desc_cfg.hex"}, desc_cfg_mem);
    $readmemh({dir, "/", NAME, "_desc_stf.hex"}, desc_stf_mem);
    $readmemh({dir, "/", NAME, "_exp_ctx.hex"}, exp_ctx_mem);
    $readmemh({dir, "/", NAME, "_exp_nvar.hex"}, exp_nvar_mem);
    $readmemh({dir, "/", NAME, "_exp_info.hex"}, exp_info_mem);
    $readmemh({dir, "/", NAME, "_exp_taps.hex"}, exp_taps_mem);
    beat_count  = int'(count_mem[0]);
    burst_count = int'(count_mem[2]);
    if (beat_count > MAX_BEATS || int'(count_mem[1]) > MAX_DESC || burst_count > MAX_BURSTS ||
        int'(count_mem[3]) > MAX_TAP_LINES)
      $fatal(1, "%s vectors exceed the testbench memories (%0d beats, %0d descriptors, %0d bursts, %0d tap lines)",
             NAME, beat_count, int'(count_mem[1]), burst_count, int'(count_mem[3]));
  end

  // DUT
  logic [`AGC_CFG_W-1:0] frame_cfg;
  logic                  fe_ctx_valid;
  logic [`AGC_CTX_W-1:0] fe_ctx;
  logic [     NC*32-1:0] fe_stf_power;
  logic                  fe_ce_abort;
  logic [`AGC_ERR_W-1:0] fe_ce_abort_code;
  logic                  slot_valid;
  logic [`AGC_IDX_W-1:0] slot_tag;
  logic [    SLOT_W-1:0] slot_xc;
  logic                  ce_fail;
  logic                  cir_valid;
  logic                  cir_first;
  logic                  cir_last;
  logic [    TAPS_W-1:0] cir_taps;
  logic [    NVAR_W-1:0] cir_nvar;
  logic [`AGC_CTX_W-1:0] cir_ctx;
  logic                  full_band;  // all-zero fold-ratio table, set with each descriptor

  agc_chan_est #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_cfg       (frame_cfg),
      .fe_ctx_valid    (fe_ctx_valid),
      .fe_ctx          (fe_ctx),
      .fe_stf_power    (fe_stf_power),
      .fe_ce_abort     (fe_ce_abort),
      .fe_ce_abort_code(fe_ce_abort_code),
      .ce_slot_free    (),
      .est_hold_phase  (28'd0),
      .est_hold_drift  (30'd0),
      .fold_table      (full_band ? {`AGC_FOLD_W{1'b0}} : `AGC_DEF_FOLD_TABLE),
      .slot_valid      (slot_valid),
      .slot_tag        (slot_tag),
      .slot_xc         (slot_xc),
      .ce_fail         (ce_fail),
      .cir_valid       (cir_valid),
      .cir_first       (cir_first),
      .cir_last        (cir_last),
      .cir_taps        (cir_taps),
      .cir_nvar        (cir_nvar),
      .cir_ctx         (cir_ctx)
  );

  // The taps of the alignment filter come from the model within one LSB, so the CIR taps of
  // an aligned frame may differ from it by one LSB and the noise variance by a little more.
  function automatic logic taps_close(input logic [TAPS_W-1:0] got, input logic [TAPS_W-1:0] want);
    int diff;
    taps_close = 1'b1;
    for (int part = 0; part < TAPS_W / 16; part++) begin
      diff = int'($signed(got[part*16+:16])) - int'($signed(want[part*16+:16]));
      if (diff > TAP_TOLERANCE || diff < -TAP_TOLERANCE) taps_close = 1'b0;
    end
  endfunction

  function automatic logic nvar_close(input logic [NVAR_W-1:0] got, input logic [NVAR_W-1:0] want);
    longint diff;
    nvar_close = 1'b1;
    for (int chain = 0; chain < NC; chain++) begin
      diff = longint'(got[chain*`AGC_NVAR_W+:`AGC_NVAR_W]) - longint'(want[chain*`AGC_NVAR_W+:`AGC_NVAR_W]);
      if (diff < 0) diff = -diff;
      if (diff > 2 + longint'(want[chain*`AGC_NVAR_W+:`AGC_NVAR_W]) / 64) nvar_close = 1'b0;
    end
  endfunction

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("[%s] %s", NAME, text);
    end
  endtask

  // SLOT STREAM DRIVER
  longint        cycle;
  int            beat;
  longint        marker_cycle;
  logic          marker_seen;
  logic   [31:0] tag;
  logic          steady;

  initial steady = $test$plusargs("steady");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      beat <= 0;
      tag <= 32'hFFFF_C000;
      slot_valid <= 1'b0;
      fe_ctx_valid <= 1'b0;
      fe_ce_abort <= 1'b0;
      fe_ce_abort_code <= '0;
      frame_cfg <= '0;
      fe_ctx <= '0;
      full_band <= 1'b0;
      fe_stf_power <= '0;
      slot_tag <= '0;
      slot_xc <= '0;
      marker_seen <= 1'b0;
      marker_cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      slot_valid <= 1'b0;
      fe_ctx_valid <= 1'b0;
      fe_ce_abort <= 1'b0;
      // A beat flagged in ctl[18] follows its predecessor without a bubble.
      if (beat < beat_count && (steady || ctl_mem[beat][18] || $urandom_range(7) != 0)) begin
        logic [31:0] ctl;
        ctl = ctl_mem[beat];
        slot_valid <= 1'b1;
        slot_tag <= tag;
        slot_xc <= beat_mem[beat];
        if (ctl[0]) begin
          full_band <= ctl[19];
          fe_ctx_valid <= 1'b1;
          fe_ctx <= desc_ctx_mem[int'(ctl[15:8])];
          fe_stf_power <= desc_stf_mem[int'(ctl[15:8])];
          frame_cfg <= desc_cfg_mem[int'(ctl[15:8])];
        end
        if (ctl[16]) begin
          fe_ce_abort <= 1'b1;
          fe_ce_abort_code <= ctl[31:24];
        end
        if (ctl[17]) begin
          marker_seen  <= 1'b1;
          marker_cycle <= cycle + 1;
        end
        tag  <= tag + 32'd8;
        beat <= beat + 1;
      end
    end
  end

  // CIR CHECKER
  int bursts_seen;
  int beat_in_burst;
  int latency_max;
  int latency_count;
  int idle_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_seen <= 0;
      beat_in_burst <= 0;
      latency_max <= 0;
      latency_count <= 0;
      idle_cycles <= 0;
      done <= 1'b0;
      errors <= 0;
    end else begin
      if (ce_fail && !(cir_valid && cir_first)) begin
        report("ce_fail outside an error beat");
      end
      if (cir_valid) begin
        int burst;
        int index;
        logic [31:0] info;
        burst = bursts_seen;
        index = cir_first ? 0 : beat_in_burst;
        info  = exp_info_mem[burst];
        if (burst >= burst_count) begin
          report($sformatf("unexpected burst %0d", burst));
        end else begin
          if (cir_first != (index == 0)) begin
            report($sformatf("burst %0d beat %0d: cir_first %0b", burst, index, cir_first));
          end
          if (cir_first) begin
            if (cir_ctx !== exp_ctx_mem[burst]) begin
              report($sformatf(
                     "burst %0d: ctx error %0d nt %0d warn %h, expected %0d %0d %h",
                     burst,
                     cir_ctx[`AGC_REC_ERROR],
                     $signed(
                         cir_ctx[`AGC_REC_NT]
                     ),
                     cir_ctx[`AGC_REC_WARN],
                     exp_ctx_mem[burst][`AGC_REC_ERROR],
                     $signed(
                         exp_ctx_mem[burst][`AGC_REC_NT]
                     ),
                     exp_ctx_mem[burst][`AGC_REC_WARN]
                     ));
            end
            if (info[9] && !nvar_close(cir_nvar, exp_nvar_mem[burst])) begin
              report($sformatf(
                     "burst %0d: nvar %h, expected %h within 1/64",
                     burst,
                     cir_nvar,
                     exp_nvar_mem[burst]
                     ));
            end
            if (!info[9] && cir_nvar !== exp_nvar_mem[burst]) begin
              report($sformatf(
                     "burst %0d: nvar %h, expected %h", burst, cir_nvar, exp_nvar_mem[burst]));
            end
            if (ce_fail !== info[8]) begin
              report($sformatf("burst %0d: ce_fail %0b, expected %0b", burst, ce_fail, info[8]));
            end
            if (cir_ctx[`AGC_REC_ERROR] == `AGC_ERR_NONE && marker_seen) begin
              int latency;
              latency = int'(cycle - marker_cycle);
              $display("[%s] burst %0d: first CIR beat %0d cycles after the last captured sample",
                       NAME, burst, latency);
              latency_count <= latency_count + 1;
              if (latency > latency_max) begin
                latency_max <= latency;
              end
            end
          end
          if (info[9] ? !taps_close(
                  cir_taps, exp_taps_mem[int'(info[31:16])+index]
              ) : cir_taps !== exp_taps_mem[int'(info[31:16])+index]) begin
            report($sformatf("burst %0d beat %0d: taps differ", burst, index));
            for (int k = 0; k < NC * NS * 8; k++) begin
              if (cir_taps[32*k+:32] !== exp_taps_mem[int'(info[31:16])+index][32*k+:32]) begin
                $display("  cir %0d lane %0d: got %h expected %h", k / 8, k % 8,
                         cir_taps[32*k+:32], exp_taps_mem[int'(info[31:16])+index][32*k+:32]);
              end
            end
          end
          if (cir_last != (index == int'(info[7:0]) - 1)) begin
            report($sformatf("burst %0d beat %0d: cir_last %0b", burst, index, cir_last));
          end
        end
        if (cir_last) begin
          bursts_seen   <= burst + 1;
          beat_in_burst <= 0;
        end else begin
          beat_in_burst <= index + 1;
        end
      end
      if (beat >= beat_count && bursts_seen >= burst_count) begin
        idle_cycles <= idle_cycles + 1;
      end
      if (idle_cycles == DRAIN_CYCLES) begin
        done <= 1'b1;
        $display("[%s] %0d bursts checked, worst first-beat latency %0d cycles (limit %0d)", NAME,
                 bursts_seen, latency_max, LATENCY_LIMIT);
        if (latency_max > LATENCY_LIMIT) begin
          report($sformatf("latency %0d over %0d", latency_max, LATENCY_LIMIT));
        end
      end
    end
  end

endmodule

module align_taps_bench (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int TAPS = 17;
  localparam int TAPS_W = TAPS * 32;
  localparam int CHAINS = 4;  // consecutive sets share all settings but the phase
  localparam int MAX_SETS = 512;
  localparam int TOLERANCE = 1;  // LSB of 2^-12 against the model's rounded taps
  localparam int TIMEOUT = 2000;
  localparam int REPORT_LIMIT = 10;

  logic  [           31:0] count_mem[       1];
  logic  [           39:0] set_mem  [MAX_SETS];
  logic  [`AGC_FOLD_W-1:0] fold_mem [MAX_SETS];
  logic  [     TAPS_W-1:0] taps1_mem[MAX_SETS];
  logic  [     TAPS_W-1:0] taps2_mem[MAX_SETS];
  string                   dir;

  logic                    start;
  logic  [            3:0] cef_log2;
  logic  [    CHAINS*16-1:0] phase;
  logic  [           15:0] rate;
  logic  [`AGC_FOLD_W-1:0] fold;
  logic                    ready;
  logic  [CHAINS*TAPS_W-1:0] taps1;
  logic  [CHAINS*TAPS_W-1:0] taps2;

  agc_chan_est_taps #(
      .NUM_CHAINS(CHAINS),
      .TAPS      (TAPS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (start),
      .s_cef_log2(cef_log2),
      .s_phase   (phase),
      .s_rate    (rate),
      .fold_table(fold),
      .m_valid   (ready),
      .m_taps1   (taps1),
      .m_taps2   (taps2)
  );

  function automatic int compare(input logic [TAPS_W-1:0] got, input logic [TAPS_W-1:0] want,
                                 input int set, input int copy);
    int worst;
    int diff;
    worst = 0;
    for (int part = 0; part < 2 * TAPS; part++) begin
      diff = int'($signed(got[part*16+:16])) - int'($signed(want[part*16+:16]));
      if (diff < 0) diff = -diff;
      if (diff > worst) worst = diff;
      if (diff > TOLERANCE && errors < REPORT_LIMIT) begin
        $display("[align] set %0d copy %0d tap %0d %s: %0d, model %0d", set, copy, part / 2 - 8,
                 part % 2 ? "Q" : "I", $signed(got[part*16+:16]), $signed(want[part*16+:16]));
      end
    end
    return worst;
  endfunction

  initial begin
    int worst;
    int diff;
    int cycles;
    int latency_max;
    errors = 0;
    done = 1'b0;
    start = 1'b0;
    worst = 0;
    latency_max = 0;
    if (!$value$plusargs("vec_dir=%s", dir)) begin
      dir = ".";
    end
    $readmemh({dir, "/align_count.hex"}, count_mem);
    $readmemh({dir, "/align_set.hex"}, set_mem);
    $readmemh({dir, "/align_fold.hex"}, fold_mem);
    $readmemh({dir, "/align_taps1.hex"}, taps1_mem);
    $readmemh({dir, "/align_taps2.hex"}, taps2_mem);
    @(posedge rst_n);
    repeat (2) @(posedge clk);
    for (int group = 0; group < int'(count_mem[0]) / CHAINS; group++) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        phase[chain*16+:16] <= set_mem[CHAINS*group+chain][15:0];
        if (set_mem[CHAINS*group+chain][39:16] !== set_mem[CHAINS*group][39:16] ||
            fold_mem[CHAINS*group+chain] !== fold_mem[CHAINS*group]) begin
          errors++;
          $display("[align] set %0d: settings differ from its group", CHAINS * group + chain);
        end
      end
      rate <= set_mem[CHAINS*group][31:16];
      cef_log2 <= set_mem[CHAINS*group][35:32];
      fold <= fold_mem[CHAINS*group];
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      cycles = 0;
      @(posedge clk);
      while (!ready && cycles < TIMEOUT) begin
        @(posedge clk);
        cycles++;
      end
      if (cycles > latency_max) latency_max = cycles;
      if (!ready) begin
        errors++;
        $display("[align] sets %0d to %0d: no taps after %0d cycles", CHAINS * group,
                 CHAINS * group + CHAINS - 1, TIMEOUT);
      end else begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          diff = compare(taps1[chain*TAPS_W+:TAPS_W], taps1_mem[CHAINS*group+chain],
                         CHAINS * group + chain, 1);
          if (diff > TOLERANCE) errors++;
          if (diff > worst) worst = diff;
          diff = compare(taps2[chain*TAPS_W+:TAPS_W], taps2_mem[CHAINS*group+chain],
                         CHAINS * group + chain, 2);
          if (diff > TOLERANCE) errors++;
          if (diff > worst) worst = diff;
        end
      end
    end
    $display(
        "[align] %0d tap sets checked, worst tap %0d LSB from the model (limit %0d), %0d cycles at most",
        count_mem[0], worst, TOLERANCE, latency_max);
    if (count_mem[0] == 0 || count_mem[0] % CHAINS != 0) begin
      errors++;
      $display("[align] %0d tap sets, not a whole number of groups of %0d", count_mem[0], CHAINS);
    end
    done = 1'b1;
  end

endmodule

module tb_chan_est;

  localparam int WATCHDOG_CYCLES = 80000;

  logic clk;
  logic rst_n;
  logic small_done;
  logic large_done;
  logic align_done;
  int   small_errors;
  int   large_errors;
  int   align_errors;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  chan_est_bench #(
      .NUM_CHAINS (2),
      .NUM_STREAMS(2),
      .NAME       ("small")
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (small_done),
      .errors(small_errors)
  );

  chan_est_bench #(
      .NUM_CHAINS (4),
      .NUM_STREAMS(4),
      .NAME       ("large")
  ) u_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (large_done),
      .errors(large_errors)
  );

  align_taps_bench u_align (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (align_done),
      .errors(align_errors)
  );

  // WATCHDOG AND VERDICT
  initial begin
    cycles = 0;
    @(posedge rst_n);
    while (!(small_done && large_done && align_done) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG_CYCLES) begin
      $error("watchdog: no verdict after %0d cycles", WATCHDOG_CYCLES);
      $display("tb_chan_est FAIL");
    end else if (small_errors != 0 || large_errors != 0 || align_errors != 0) begin
      $error("%0d mismatches in the small build, %0d in the large build, %0d in the alignment taps",
             small_errors, large_errors, align_errors);
      $display("tb_chan_est FAIL");
    end else begin
      $display("tb_chan_est PASS");
    end
    $finish;
  end

endmodule

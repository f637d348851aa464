`include "agc_defs.vh"

module denoise_bench #(
    parameter int    NUM_CHAINS  = 2,
    parameter int    NUM_STREAMS = 2,
    parameter int    BYPASS      = 0,
    parameter string NAME        = "small"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int NC = NUM_CHAINS;
  localparam int NS = NUM_STREAMS;
  localparam int CIRS = NC * NS;
  localparam int TAPS_W = CIRS * 8 * `AGC_CIR_TAP_W;
  localparam int NVAR_W = NC * `AGC_NVAR_W;
  localparam int MAX_CYCLES = 4096;
  localparam int MAX_BEATS = 1024;
  localparam int MAX_RANKS = 2048;
  localparam int LATENCY = 14;
  localparam int REPORT_LIMIT = 10;

  // VECTORS
  logic [          31:0] count_mem   [         3];
  logic [          31:0] in_ctl_mem  [MAX_CYCLES];
  logic [    TAPS_W-1:0] in_taps_mem [MAX_CYCLES];
  logic [    NVAR_W-1:0] in_nvar_mem [MAX_CYCLES];
  logic [`AGC_CTX_W-1:0] in_ctx_mem  [MAX_CYCLES];
  logic [          31:0] exp_ctl_mem [ MAX_BEATS];
  logic [    TAPS_W-1:0] exp_taps_mem[ MAX_BEATS];
  logic [    NVAR_W-1:0] exp_nvar_mem[ MAX_BEATS];
  logic [`AGC_CTX_W-1:0] exp_ctx_mem [ MAX_BEATS];
  logic [          95:0] exp_rank_mem[ MAX_RANKS];
  int                    cycle_count;
  int                    beat_count;
  int                    burst_count;

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) begin
      dir = "build/dn/vec";
    end
    $readmemh({dir, "/", NAME, "_count.hex"}, count_mem);
    $readmemh({dir, "/", NAME, "_in_ctl.hex"}, in_ctl_mem);
    $readmemh({dir, "/", NAME, "_in_taps.hex"}, in_taps_mem);
    $readmemh({dir, "/", NAME, "_in_nvar.hex"}, in_nvar_mem);
    $readmemh({dir, "/", NAME, "_in_ctx.hex"}, in_ctx_mem);
    $readmemh({dir, "/", NAME, "_exp_ctl.hex"}, exp_ctl_mem);
    $readmemh({dir, "/", NAME, "_exp_taps.hex"}, exp_taps_mem);
    $readmemh({dir, "/", NAME, "_exp_nvar.hex"}, exp_nvar_mem);
    $readmemh({dir, "/", NAME, "_exp_ctx.hex"}, exp_ctx_mem);
    $readmemh({dir, "/", NAME, "_exp_rank.hex"}, exp_rank_mem);
    cycle_count = int'(count_mem[0]);
    beat_count  = int'(count_mem[1]);
    burst_count = int'(count_mem[2]) / CIRS;
  end

  // DUT
  logic [`AGC_CFG_W-1:0] frame_cfg;
  logic                  s_cir_valid;
  logic                  s_cir_first;
  logic                  s_cir_last;
  logic [    TAPS_W-1:0] s_cir_taps;
  logic [    NVAR_W-1:0] s_cir_nvar;
  logic [`AGC_CTX_W-1:0] s_cir_ctx;
  logic                  m_cir_valid;
  logic                  m_cir_first;
  logic                  m_cir_last;
  logic [    TAPS_W-1:0] m_cir_taps;
  logic [    NVAR_W-1:0] m_cir_nvar;
  logic [`AGC_CTX_W-1:0] m_cir_ctx;

  agc_denoise #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS),
      .BYPASS     (BYPASS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_cfg  (frame_cfg),
      .s_cir_valid(s_cir_valid),
      .s_cir_first(s_cir_first),
      .s_cir_last (s_cir_last),
      .s_cir_taps (s_cir_taps),
      .s_cir_nvar (s_cir_nvar),
      .s_cir_ctx  (s_cir_ctx),
      .m_cir_valid(m_cir_valid),
      .m_cir_first(m_cir_first),
      .m_cir_last (m_cir_last),
      .m_cir_taps (m_cir_taps),
      .m_cir_nvar (m_cir_nvar),
      .m_cir_ctx  (m_cir_ctx)
  );

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("[%s] %s", NAME, text);
    end
  endtask

  // DRIVER
  // Only the first beat of a burst may use L_CIR, so every other cycle drives a random
  // length in FRAME2 and random bits in the rest of the configuration.
  longint cycle;
  int     line;
  longint last_cycle_q[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      line <= 0;
      s_cir_valid <= 1'b0;
      s_cir_first <= 1'b0;
      s_cir_last <= 1'b0;
      s_cir_taps <= '0;
      s_cir_nvar <= '0;
      s_cir_ctx <= '0;
      frame_cfg <= '0;
    end else begin
      cycle <= cycle + 1;
      if (line < cycle_count) begin
        s_cir_valid <= in_ctl_mem[line][0];
        s_cir_first <= in_ctl_mem[line][1];
        s_cir_last  <= in_ctl_mem[line][2];
        s_cir_taps  <= in_taps_mem[line];
        s_cir_nvar  <= in_nvar_mem[line];
        s_cir_ctx   <= in_ctx_mem[line];
        for (int word = 0; word < `AGC_CFG_WORDS; word++) begin
          frame_cfg[32*word+:32] <= $urandom;
        end
        `AGC_CFG(frame_cfg, `AGC_CW_FRAME2, 22, 16) <= in_ctl_mem[line][9:3];
        line <= line + 1;
      end else begin
        s_cir_valid <= 1'b0;
        s_cir_first <= 1'b0;
        s_cir_last  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && s_cir_valid && s_cir_last && s_cir_ctx_good()) begin
      last_cycle_q.push_back(cycle);
    end
  end

  // Good-burst flag of the beat on the input, held from its first beat.
  logic input_good_reg;
  always @(posedge clk) begin
    if (s_cir_valid && s_cir_first) begin
      input_good_reg <= (s_cir_ctx[`AGC_REC_ERROR] == `AGC_ERR_NONE);
    end
  end

  function automatic logic s_cir_ctx_good();
    return s_cir_first ? (s_cir_ctx[`AGC_REC_ERROR] == `AGC_ERR_NONE) : input_good_reg;
  endfunction

  // OUTPUT CHECK
  int     beat;
  longint latency;
  longint first_latency_min;
  longint first_latency_max;

  initial begin
    errors = 0;
    beat = 0;
    first_latency_min = 1 << 30;
    first_latency_max = 0;
  end

  always @(posedge clk) begin
    if (rst_n && m_cir_valid) begin
      if (beat >= beat_count) begin
        report($sformatf("extra output beat at cycle %0d", cycle));
      end else begin
        if (m_cir_first !== exp_ctl_mem[beat][0] || m_cir_last !== exp_ctl_mem[beat][1]) begin
          report($sformatf(
                 "beat %0d first/last %b%b, expected %b%b",
                 beat,
                 m_cir_first,
                 m_cir_last,
                 exp_ctl_mem[beat][0],
                 exp_ctl_mem[beat][1]
                 ));
        end
        if (m_cir_taps !== exp_taps_mem[beat]) begin
          for (int slot = 0; slot < CIRS * 8; slot++) begin
            if (m_cir_taps[32*slot+:32] !== exp_taps_mem[beat][32*slot+:32]) begin
              report($sformatf(
                     "beat %0d CIR %0d lane %0d tap %h, expected %h",
                     beat,
                     slot / 8,
                     slot % 8,
                     m_cir_taps[32*slot+:32],
                     exp_taps_mem[beat][32*slot+:32]
                     ));
              break;
            end
          end
        end
        if (m_cir_first && (m_cir_nvar !== exp_nvar_mem[beat] || m_cir_ctx !== exp_ctx_mem[beat]))
        begin
          report($sformatf("beat %0d descriptor or noise variance differs", beat));
        end
        if (m_cir_first && m_cir_ctx[`AGC_REC_ERROR] == `AGC_ERR_NONE) begin
          if (last_cycle_q.size() == 0) begin
            report($sformatf("good burst at beat %0d without an input burst", beat));
          end else begin
            latency = cycle - last_cycle_q.pop_front();
            if (exp_ctl_mem[beat][2]) begin
              if (latency != longint'(LATENCY)) begin
                report($sformatf("beat %0d latency %0d, expected %0d", beat, latency, LATENCY));
              end
              if (latency < first_latency_min) first_latency_min = latency;
              if (latency > first_latency_max) first_latency_max = latency;
            end
          end
        end
      end
      beat <= beat + 1;
    end
  end

  // RANK CHECK
  // The counted bins of every CIR are compared with the sorted-rank bins of the model.
  // Each register is captured in the cycle after its own step, because with the
  // shortest burst spacing the next burst reloads the early ones before step 8.
  int burst;

  initial burst = 0;

  for (genvar cir = 0; cir < CIRS; cir++) begin : g_rank
    logic [95:0] expected;
    logic [95:0] seen;
    assign expected = exp_rank_mem[burst*CIRS+cir];

    always @(posedge clk) begin
      if (dut.step_reg[3]) seen[5:0] <= dut.g_cir[cir].u_cir.median1_reg;
      if (dut.step_reg[4]) seen[63:32] <= dut.g_cir[cir].u_cir.lambda1_reg;
      if (dut.step_reg[5]) seen[15:8] <= {2'd0, dut.g_cir[cir].u_cir.edge1_reg};
      if (dut.step_reg[6]) seen[23:16] <= {1'b0, dut.g_cir[cir].u_cir.noise_count_reg};
      if (dut.step_reg[7]) seen[31:24] <= {2'd0, dut.g_cir[cir].u_cir.median2_reg};
    end

    always @(posedge clk) begin
      if (rst_n && dut.step_reg[8]) begin
        if (seen[5:0] !== expected[5:0] || seen[13:8] !== expected[13:8] ||
            seen[22:16] !== expected[22:16] || seen[29:24] !== expected[29:24] ||
            seen[63:32] !== expected[63:32] ||
            dut.g_cir[cir].u_cir.lambda_reg !== expected[95:64]) begin
          report($sformatf(
                 "burst %0d CIR %0d bins %0d %0d %0d %0d lambda %0d %0d, expected %0d %0d %0d %0d %0d %0d",
                 burst,
                 cir,
                 seen[5:0],
                 seen[13:8],
                 seen[22:16],
                 seen[29:24],
                 seen[63:32],
                 dut.g_cir[cir].u_cir.lambda_reg,
                 expected[5:0],
                 expected[13:8],
                 expected[22:16],
                 expected[29:24],
                 expected[63:32],
                 expected[95:64]
                 ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.step_reg[8]) begin
      burst <= burst + 1;
    end
  end

  // END OF RUN
  assign done = (line >= cycle_count) && (beat >= beat_count) && (burst >= burst_count);

  final begin
    if (beat != beat_count || burst != burst_count) begin
      $display("[%s] %0d of %0d beats, %0d of %0d bursts", NAME, beat, beat_count, burst,
               burst_count);
    end
    $display("[%s] %0d beats, %0d bursts, checked latency %0d to %0d cycles, %0d errors", NAME,
             beat, burst, first_latency_min, first_latency_max, errors);
  end

endmodule

module tb_denoise;

  localparam int WATCHDOG = 20000;
  localparam int DRAIN_CYCLES = 40;

  logic clk;
  logic rst_n;
  logic done_small;
  logic done_large;
  logic done_bypass;
  int   errors_small;
  int   errors_large;
  int   errors_bypass;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  denoise_bench #(
      .NUM_CHAINS (2),
      .NUM_STREAMS(2),
      .NAME       ("small")
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_small),
      .errors(errors_small)
  );

  denoise_bench #(
      .NUM_CHAINS (4),
      .NUM_STREAMS(4),
      .NAME       ("large")
  ) u_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_large),
      .errors(errors_large)
  );

  denoise_bench #(
      .NUM_CHAINS (2),
      .NUM_STREAMS(2),
      .BYPASS     (1),
      .NAME       ("bypass")
  ) u_bypass (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_bypass),
      .errors(errors_bypass)
  );

  initial begin
    int cycles;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    cycles = 0;
    while (!(done_small && done_large && done_bypass) && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
    end
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (cycles < WATCHDOG && errors_small + errors_large + errors_bypass == 0) begin
      $display("PASS tb_denoise");
    end else begin
      $display("FAIL tb_denoise (%0d errors)", errors_small + errors_large + errors_bypass);
    end
    $finish;
  end

endmodule

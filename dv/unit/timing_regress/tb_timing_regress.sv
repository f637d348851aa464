`include "agc_defs.vh"

module tb_timing_regress;

  localparam int CHAINS = 4;
  localparam int SMALL = 2;
  localparam int XC3_W = `AGC_TR_XC3_W;
  localparam int FRAC_W = `AGC_TR_FRAC_W;
  localparam int IDX_W = `AGC_IDX_W;
  localparam int IDX_AT = 32 + 2 * CHAINS * XC3_W;
  localparam int PB_AT = IDX_AT + CHAINS * IDX_W;
  localparam int LINE_W = PB_AT + IDX_W;
  localparam int MAX_LINES = 65536;
  localparam int MAX_RESULTS = 1024;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // VECTORS
  logic [       LINE_W-1:0] line_mem    [  MAX_LINES];
  logic [            131:0] expect_mem  [MAX_RESULTS];
  logic [             31:0] count_mem   [          2];

  // STIMULUS
  logic                     clear;
  logic [             15:0] cfg_w;
  logic                     short_lstf;
  logic [       CHAINS-1:0] s1_valid;
  logic [ CHAINS*IDX_W-1:0] s1_idx;
  logic [ CHAINS*XC3_W-1:0] s1_xc3;
  logic                     s1_close;
  logic [        IDX_W-1:0] s1_pb;
  logic [       CHAINS-1:0] s2_valid;
  logic [ CHAINS*XC3_W-1:0] s2_xc3;
  logic                     s2_close;

  // DEVICES
  logic                     large_valid;
  logic                     large_stage;
  logic [CHAINS*FRAC_W-1:0] large_frac;
  logic                     small_valid;
  logic                     small_stage;
  logic [ SMALL*FRAC_W-1:0] small_frac;

  agc_timing_regress #(
      .NUM_CHAINS(CHAINS)
  ) dut_large (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .cfg_w     (cfg_w),
      .short_lstf(short_lstf),
      .s1_valid  (s1_valid),
      .s1_idx    (s1_idx),
      .s1_xc3    (s1_xc3),
      .s1_close  (s1_close),
      .s1_pb     (s1_pb),
      .s2_valid  (s2_valid),
      .s2_xc3    (s2_xc3),
      .s2_close  (s2_close),
      .frac_valid(large_valid),
      .frac_stage(large_stage),
      .frac      (large_frac)
  );

  agc_timing_regress #(
      .NUM_CHAINS(SMALL)
  ) dut_small (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .cfg_w     (cfg_w),
      .short_lstf(short_lstf),
      .s1_valid  (s1_valid[SMALL-1:0]),
      .s1_idx    (s1_idx[SMALL*IDX_W-1:0]),
      .s1_xc3    (s1_xc3[SMALL*XC3_W-1:0]),
      .s1_close  (s1_close),
      .s1_pb     (s1_pb),
      .s2_valid  (s2_valid[SMALL-1:0]),
      .s2_xc3    (s2_xc3[SMALL*XC3_W-1:0]),
      .s2_close  (s2_close),
      .frac_valid(small_valid),
      .frac_stage(small_stage),
      .frac      (small_frac)
  );

  // SCOREBOARD
  int cycle = 0;  // the cycle that ends at this edge
  int errors = 0;
  int large_seen = 0;
  int small_seen = 0;
  int results;

  // The two sizes have their own result cycles, since stage 1 waits for its own chains.
  task automatic check(input string name, input int index, input int chains, input logic stage,
                       input logic [CHAINS*FRAC_W-1:0] frac);
    logic [131:0] want;
    int           when;
    if (index >= results) begin
      errors++;
      $error("%s: result %0d in cycle %0d, only %0d expected", name, index, cycle, results);
      return;
    end
    want = expect_mem[index];
    when = (chains == CHAINS) ? int'(want[131:100]) : int'(want[99:68]);
    if (cycle != when || stage != want[64]) begin
      errors++;
      $error("%s: result %0d in cycle %0d stage %0d, expected cycle %0d stage %0d", name, index,
             cycle, stage, when, want[64]);
    end
    for (int chain = 0; chain < chains; chain++) begin
      if (frac[chain*FRAC_W+:FRAC_W] !== want[chain*FRAC_W+:FRAC_W]) begin
        errors++;
        $error("%s: result %0d chain %0d: %0d, expected %0d", name, index, chain,
               $signed(frac[chain*FRAC_W+:FRAC_W]), $signed(want[chain*FRAC_W+:FRAC_W]));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (large_valid) begin
        check("4 chains", large_seen, CHAINS, large_stage, large_frac);
        large_seen++;
      end
      if (small_valid) begin
        check("2 chains", small_seen, SMALL, small_stage, {
              {(CHAINS - SMALL) * FRAC_W{1'b0}}, small_frac});
        small_seen++;
      end
    end
  end

  // DRIVER
  initial begin
    string dir;
    int lines;
    if (!$value$plusargs("vec_dir=%s", dir)) dir = "build/small/tests/timing_regress";
    $readmemh({dir, "/count.hex"}, count_mem);
    $readmemh({dir, "/stim.hex"}, line_mem);
    $readmemh({dir, "/expect.hex"}, expect_mem);
    lines   = int'(count_mem[0]);
    results = int'(count_mem[1]);
    if (lines <= 0 || lines > MAX_LINES || results <= 0 || results > MAX_RESULTS) begin
      $display("FAIL timing_regress: vector counts %0d and %0d", lines, results);
      $finish;
    end

    clear      <= 1'b0;
    cfg_w      <= '0;
    short_lstf <= 1'b0;
    s1_valid   <= '0;
    s1_idx     <= '0;
    s1_xc3     <= '0;
    s1_close   <= 1'b0;
    s1_pb      <= '0;
    s2_valid   <= '0;
    s2_xc3     <= '0;
    s2_close   <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Line k is presented in cycle k, counted from the first cycle after reset.
    for (int line = 0; line < lines; line++) begin
      cfg_w      <= line_mem[line][15:0];
      clear      <= line_mem[line][16];
      s1_close   <= line_mem[line][17];
      s2_close   <= line_mem[line][18];
      short_lstf <= line_mem[line][19];
      s1_valid   <= line_mem[line][23:20];
      s2_valid   <= line_mem[line][27:24];
      s1_xc3     <= line_mem[line][32+:CHAINS*XC3_W];
      s2_xc3     <= line_mem[line][32+CHAINS*XC3_W+:CHAINS*XC3_W];
      s1_idx     <= line_mem[line][IDX_AT+:CHAINS*IDX_W];
      s1_pb      <= line_mem[line][PB_AT+:IDX_W];
      @(posedge clk);
    end
    clear    <= 1'b0;
    s1_close <= 1'b0;
    s2_close <= 1'b0;
    s1_valid <= '0;
    s2_valid <= '0;
    repeat (40) @(posedge clk);

    if (large_seen != results || small_seen != results) begin
      errors++;
      $error("%0d and %0d results from the two devices, %0d expected", large_seen, small_seen,
             results);
    end
    if (errors == 0)
      $display("PASS timing_regress: %0d results in %0d cycles, both sizes", results, lines);
    else $display("FAIL timing_regress: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $error("watchdog");
    $display("FAIL timing_regress: watchdog");
    $finish;
  end

endmodule

`include "agc_defs.vh"
`include "agc_fold_ratio.vh"

module track_bench #(
    parameter int    NUM_CHAINS = 2,
    parameter string NAME       = "small"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int NC = NUM_CHAINS;
  localparam int Q_W = `AGC_TRACK_Q_W;
  localparam int START_W = 48 + 16 * NC;
  localparam int EXPECT_W = 128 * NC + 2;
  localparam int BOUND_W = 64 * NC;
  localparam int MAX_BLOCKS = 64;
  localparam int WORDS = 64;
  localparam int LATENCY = 17;
  localparam int REPORT_LIMIT = 10;

  // VECTORS
  logic [ START_W-1:0] start_mem   [      MAX_BLOCKS];
  logic [EXPECT_W-1:0] expect_mem  [MAX_BLOCKS*WORDS];
  logic [ BOUND_W-1:0] bound_mem   [MAX_BLOCKS*WORDS];
  logic [        31:0] count_mem   [               1];
  int                  block_count;

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) begin
      dir = "build/track";
    end
    $readmemh({dir, "/", NAME, "_start.hex"}, start_mem);
    $readmemh({dir, "/", NAME, "_expect.hex"}, expect_mem);
    $readmemh({dir, "/", NAME, "_bound.hex"}, bound_mem);
    $readmemh({dir, "/", NAME, "_count.hex"}, count_mem);
    block_count = int'(count_mem[0]);
    if (block_count > MAX_BLOCKS)
      $fatal(1, "%s: %0d blocks exceed the memories", NAME, block_count);
  end

  // DUT
  logic                  start;
  logic [          15:0] start_delay;
  logic [     NC*16-1:0] start_phase;
  logic                  m_valid;
  logic                  m_first;
  logic                  m_last;
  logic [           5:0] m_word;
  logic [           1:0] m_edge;
  logic [NC*2*2*Q_W-1:0] m_factor;
  logic                  ahead_valid;
  logic [           5:0] ahead_word;
  logic [   NC*2*17-1:0] m_scale;

  agc_fw_track_factor #(
      .NUM_CHAINS(NC)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_delay(start_delay),
      .start_phase(start_phase),
      .fold_table (`AGC_DEF_FOLD_TABLE),
      .ahead_valid(ahead_valid),
      .ahead_word (ahead_word),
      .drift_level('0),
      .m_scale    (m_scale),
      .m_valid    (m_valid),
      .m_first    (m_first),
      .m_last     (m_last),
      .m_word     (m_word),
      .m_edge     (m_edge),
      .m_factor   (m_factor)
  );

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("[%s] %s", NAME, text);
    end
  endtask

  // DRIVER
  // Between starts the block inputs carry random values, which the unit must not take.
  longint cycle;
  int     next_block;
  longint start_cycle_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      next_block <= 0;
      start <= 1'b0;
      start_delay <= '0;
      start_phase <= '0;
    end else begin
      cycle <= cycle + 1;
      start <= 1'b0;
      start_delay <= 16'($urandom);
      for (int chain = 0; chain < NC; chain++) begin
        start_phase[16*chain+:16] <= 16'($urandom);
      end
      if (next_block < block_count && longint'(start_mem[next_block][31:0]) == cycle) begin
        start <= 1'b1;
        start_delay <= start_mem[next_block][47:32];
        start_phase <= start_mem[next_block][START_W-1:48];
        start_cycle_q.push_back(cycle + 1);
        next_block <= next_block + 1;
      end
    end
  end

  // CHECKER
  int     line;
  longint error_sq;
  longint bound_sq;
  longint worst_ratio;
  int     exact_lanes;

  initial begin
    errors = 0;
    line = 0;
    worst_ratio = 0;
    exact_lanes = 0;
  end

  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      if (line >= block_count * WORDS) begin
        report($sformatf("extra factor beat at cycle %0d", cycle));
      end else begin
        if (m_word != 6'(line % WORDS) || m_first != (line % WORDS == 0) ||
            m_last != (line % WORDS == WORDS - 1)) begin
          report($sformatf("line %0d: word %0d first %b last %b", line, m_word, m_first, m_last));
        end
        if (m_edge != expect_mem[line][EXPECT_W-1-:2]) begin
          report(
              $sformatf(
              "line %0d: edge lanes %b, expected %b", line, m_edge, expect_mem[line][EXPECT_W-1-:2]
              ));
        end
        if (m_first) begin
          if (start_cycle_q.size() == 0) begin
            report($sformatf("line %0d: block without a start", line));
          end else begin
            longint latency;
            latency = cycle - start_cycle_q.pop_front();
            if (latency != longint'(LATENCY)) begin
              report($sformatf("line %0d: latency %0d, expected %0d", line, latency, LATENCY));
            end
          end
        end
        for (int slot = 0; slot < 2 * NC; slot++) begin
          longint got_re;
          longint got_im;
          longint want_re;
          longint want_im;
          longint bound;
          got_re = longint'($signed(m_factor[(2*slot)*Q_W+:Q_W])) * 256;
          got_im = longint'($signed(m_factor[(2*slot+1)*Q_W+:Q_W])) * 256;
          want_re = longint'($signed(expect_mem[line][64*slot+:32]));
          want_im = longint'($signed(expect_mem[line][64*slot+32+:32]));
          bound = longint'(bound_mem[line][32*slot+:32]);
          error_sq = (got_re - want_re) * (got_re - want_re) + (got_im - want_im) * (got_im - want_im);
          bound_sq = bound * bound;
          if (bound == 0) begin
            exact_lanes++;
          end
          if (error_sq > bound_sq) begin
            report($sformatf(
                   "line %0d chain %0d lane %0d: q %0d %0d (2^-12), expected %0d %0d (2^-20) within %0d",
                   line,
                   slot / 2,
                   (slot % 2 == 0) ? 1 : 6,
                   got_re / 256,
                   got_im / 256,
                   want_re,
                   want_im,
                   bound
                   ));
          end else if (bound != 0 && error_sq * 1000 / bound_sq > worst_ratio) begin
            worst_ratio = error_sq * 1000 / bound_sq;
          end
        end
      end
      line <= line + 1;
    end
  end

  // DRIFT-NOISE SCALE
  // A zero drift level must give a scale of exactly one one cycle after every factor beat,
  // and the level of a word is asked for ten cycles ahead of its beat.
  logic       scale_due;
  logic [5:0] ahead_line [10];
  logic [9:0] ahead_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_due  <= 1'b0;
      ahead_seen <= '0;
    end else begin
      scale_due  <= m_valid;
      ahead_seen <= {ahead_seen[8:0], ahead_valid};
      ahead_line[0] <= ahead_word;
      for (int step = 1; step < 10; step++) ahead_line[step] <= ahead_line[step-1];
      if (scale_due && m_scale != {(2 * NC) {17'h10000}}) begin
        report($sformatf("cycle %0d: scale %h with a zero drift level", cycle, m_scale));
      end
      if (m_valid && (!ahead_seen[9] || ahead_line[9] != m_word)) begin
        report($sformatf("cycle %0d: word %0d was not asked for ten cycles ahead", cycle, m_word));
      end
    end
  end

  assign done = (next_block >= block_count) && (line >= block_count * WORDS);

  final begin
    $display(
        "[%s] %0d blocks, %0d factor beats, %0d exact lanes, worst squared error %0d/1000 of its bound, %0d errors",
        NAME, next_block, line, exact_lanes, worst_ratio, errors);
  end

endmodule

module tb_track;

  localparam int WATCHDOG = 20000;
  localparam int DRAIN_CYCLES = 40;

  logic clk;
  logic rst_n;
  logic done_small;
  logic done_large;
  logic done_edge_small;
  logic done_edge_large;
  int   errors_small;
  int   errors_large;
  int   errors_edge_small;
  int   errors_edge_large;
  logic done_start_small;
  logic done_start_large;
  int   errors_start_small;
  int   errors_start_large;
  logic done_update_small;
  logic done_update_large;
  int   errors_update_small;
  int   errors_update_large;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  track_bench #(
      .NUM_CHAINS(2),
      .NAME      ("small")
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_small),
      .errors(errors_small)
  );

  track_bench #(
      .NUM_CHAINS(4),
      .NAME      ("large")
  ) u_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_large),
      .errors(errors_large)
  );

  track_edge_bench #(
      .NUM_CHAINS(2),
      .NAME      ("small")
  ) u_edge_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_edge_small),
      .errors(errors_edge_small)
  );

  track_edge_bench #(
      .NUM_CHAINS(4),
      .NAME      ("large")
  ) u_edge_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_edge_large),
      .errors(errors_edge_large)
  );

  track_start_bench #(
      .NUM_CHAINS(2),
      .NAME      ("small")
  ) u_start_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_start_small),
      .errors(errors_start_small)
  );

  track_start_bench #(
      .NUM_CHAINS(4),
      .NAME      ("large")
  ) u_start_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_start_large),
      .errors(errors_start_large)
  );

  track_update_bench #(
      .NUM_CHAINS(2),
      .NAME      ("small")
  ) u_update_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_update_small),
      .errors(errors_update_small)
  );

  track_update_bench #(
      .NUM_CHAINS(4),
      .NAME      ("large")
  ) u_update_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_update_large),
      .errors(errors_update_large)
  );

  initial begin
    int cycles;
    int total;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    cycles = 0;
    while (!(done_small && done_large && done_edge_small && done_edge_large &&
             done_start_small && done_start_large && done_update_small && done_update_large) &&
           cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
    end
    repeat (DRAIN_CYCLES) @(posedge clk);
    total = errors_small + errors_large + errors_edge_small + errors_edge_large + errors_start_small +
        errors_start_large + errors_update_small + errors_update_large;
    if (cycles < WATCHDOG && total == 0) begin
      $display("PASS tb_track");
    end else begin
      $display("FAIL tb_track (%0d errors)", total);
    end
    $finish;
  end

endmodule

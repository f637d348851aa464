`include "agc_defs.vh"

module golay_corr_bench #(
    parameter int MAX_LOG2 = 8
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int LATENCY = 9;
  localparam int LANES = 8;
  localparam int MAX_CASES = 256;
  localparam int MAX_CYCLES = 1 << 16;
  localparam int MAX_BEATS = 1 << 15;
  localparam int MAX_CHECKS = 1 << 15;
  localparam int MAX_SAMPLES = 1 << 13;
  localparam int REPORT_LIMIT = 10;

  // VECTORS
  logic [            31:0] count_mem [         1];
  logic [           127:0] case_mem  [ MAX_CASES];
  logic [           195:0] stim_mem  [MAX_CYCLES];
  logic [           639:0] expect_mem[ MAX_BEATS];
  logic [           223:0] check_mem [MAX_CHECKS];

  // DUT
  logic                    load;
  logic [`AGC_GOLAY_W-1:0] load_word;
  logic [             3:0] load_log2;
  logic                    s_valid;
  logic [  `AGC_IDX_W-1:0] s_tag;
  logic [ `AGC_BEAT_W-1:0] s_data;
  logic                    m_valid;
  logic [  `AGC_IDX_W-1:0] m_tag;
  logic [`AGC_XBEAT_W-1:0] m_xc;
  logic [ `AGC_BEAT_W-1:0] m_data;

  agc_golay_corr #(
      .MAX_LOG2(MAX_LOG2)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .load_word(load_word),
      .load_log2(load_log2),
      .s_valid  (s_valid),
      .s_tag    (s_tag),
      .s_data   (s_data),
      .m_valid  (m_valid),
      .m_tag    (m_tag),
      .m_xc     (m_xc),
      .m_data   (m_data)
  );

  // SCOREBOARD
  typedef struct {
    int           beat;
    int           expect_index;
    int           log2;
    logic [31:0]  tag;
    logic [191:0] data;
    longint       cycle;
  } beat_t;

  beat_t pending[$];
  longint cycle_count;
  int latency_seen;
  int compared;
  logic signed [19:0] capture_xa_i[MAX_SAMPLES];
  logic signed [19:0] capture_xa_q[MAX_SAMPLES];
  logic signed [19:0] capture_xb_i[MAX_SAMPLES];
  logic signed [19:0] capture_xb_q[MAX_SAMPLES];

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("[MAX_LOG2=%0d] %s", MAX_LOG2, text);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= 0;
    end else begin
      cycle_count <= cycle_count + 1;
    end
  end

  always @(posedge clk) begin
    beat_t entry;
    int offset;
    if (rst_n && m_valid) begin
      if (pending.size() == 0) begin
        report("output beat with no input beat");
      end else begin
        entry = pending.pop_front();
        if (latency_seen < 0) begin
          latency_seen = int'(cycle_count - entry.cycle);
        end
        if (cycle_count - entry.cycle != longint'(LATENCY)) begin
          report($sformatf("latency %0d", cycle_count - entry.cycle));
        end
        if (m_tag !== entry.tag) begin
          report($sformatf("tag %h expected %h", m_tag, entry.tag));
        end
        if (m_data !== entry.data) begin
          report($sformatf("data mismatch at tag %h", entry.tag));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          offset = entry.beat * LANES + lane;
          capture_xa_i[offset] = m_xc[80*lane+:20];
          capture_xa_q[offset] = m_xc[80*lane+20+:20];
          capture_xb_i[offset] = m_xc[80*lane+40+:20];
          capture_xb_q[offset] = m_xc[80*lane+60+:20];
          if (offset >= (1 << entry.log2) - 1) begin
            compared++;
            if (m_xc[80*lane+:80] !== expect_mem[entry.expect_index][80*lane+:80]) begin
              report($sformatf(
                     "N=%0d sample %0d: got %h expected %h",
                     1 << entry.log2,
                     offset,
                     m_xc[80*lane+:80],
                     expect_mem[entry.expect_index][80*lane+:80]
                     ));
            end
          end
        end
      end
    end
  end

  // INVARIANT ROWS
  function automatic logic signed [31:0] pick(input logic [19:0] term, input bit quadrature);
    logic signed [31:0] value;
    int offset = int'(term[16:0]);
    case ({
      term[17], quadrature
    })
      2'b00:   value = 32'(capture_xa_i[offset]);
      2'b01:   value = 32'(capture_xa_q[offset]);
      2'b10:   value = 32'(capture_xb_i[offset]);
      default: value = 32'(capture_xb_q[offset]);
    endcase
    return term[18] ? -value : value;
  endfunction

  task automatic run_checks(input int first, input int rows, input int log2);
    logic [223:0] row;
    logic signed [31:0] sum_i;
    logic signed [31:0] sum_q;
    for (int index = first; index < first + rows; index++) begin
      row   = check_mem[index];
      sum_i = 0;
      sum_q = 0;
      for (int term = 0; term < 8; term++) begin
        if (row[20*term+19]) begin
          sum_i += pick(row[20*term+:20], 1'b0);
          sum_q += pick(row[20*term+:20], 1'b1);
        end
      end
      if (sum_i !== $signed(row[191:160]) || sum_q !== $signed(row[223:192])) begin
        report($sformatf(
               "N=%0d invariant row %0d: got (%0d, %0d) expected (%0d, %0d)",
               1 << log2,
               index - first,
               sum_i,
               sum_q,
               $signed(
                   row[191:160]
               ),
               $signed(
                   row[223:192]
               )
               ));
      end
    end
  endtask

  // STIMULUS
  string vec_dir;

  initial begin
    int cases;
    int stim_index;
    int expect_index;
    int check_index;
    int checked_rows;
    int skipped;
    errors       = 0;
    latency_seen = -1;
    compared     = 0;
    done         = 1'b0;
    load         = 1'b0;
    load_word    = '0;
    load_log2    = '0;
    s_valid      = 1'b0;
    s_tag        = '0;
    s_data       = '0;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      vec_dir = "build/h1/golay_corr";
    end
    $readmemh({vec_dir, "/count.hex"}, count_mem);
    $readmemh({vec_dir, "/cases.hex"}, case_mem);
    $readmemh({vec_dir, "/stim.hex"}, stim_mem);
    $readmemh({vec_dir, "/expect.hex"}, expect_mem);
    $readmemh({vec_dir, "/checks.hex"}, check_mem);
    cases = int'(count_mem[0]);
    stim_index = 0;
    expect_index = 0;
    check_index = 0;
    checked_rows = 0;
    skipped = 0;
    wait (rst_n === 1'b1);

    for (int index = 0; index < cases; index++) begin
      logic [127:0] info;
      int log2;
      int cycles;
      int beats;
      int rows;
      logic [31:0] tag;
      int beat;
      info   = case_mem[index];
      log2   = int'(info[35:32]);
      cycles = int'(info[63:48]);
      beats  = int'(info[79:64]);
      tag    = info[111:80];
      rows   = int'(info[127:112]);
      if (log2 > MAX_LOG2) begin
        skipped++;
      end else begin
        @(posedge clk);
        load      <= 1'b1;
        load_word <= info[31:0];
        load_log2 <= info[35:32];
        @(posedge clk);
        load <= 1'b0;
        beat = 0;
        for (int cycle = 0; cycle < cycles; cycle++) begin
          logic [195:0] stim;
          beat_t entry;
          stim = stim_mem[stim_index+cycle];
          @(posedge clk);
          s_valid <= stim[192];
          s_data  <= stim[191:0];
          s_tag   <= tag;
          if (stim[192]) begin
            entry.beat = beat;
            entry.expect_index = expect_index + beat;
            entry.log2 = log2;
            entry.tag = tag;
            entry.data = stim[191:0];
            entry.cycle = cycle_count + 1;
            pending.push_back(entry);
            tag = tag + LANES;
            beat++;
          end
        end
        @(posedge clk);
        s_valid <= 1'b0;
        repeat (LATENCY + 2) @(posedge clk);
        if (beat != beats) begin
          report("stimulus and expected beat counts differ");
        end
        run_checks(check_index, rows, log2);
        checked_rows += rows;
      end
      stim_index += cycles;
      expect_index += beats;
      check_index += rows;
    end

    if (pending.size() != 0) begin
      report("input beats with no output");
    end
    $display(
        "[MAX_LOG2=%0d] %0d cases (%0d skipped), %0d samples compared, %0d invariant rows, latency %0d cycles",
        MAX_LOG2, cases - skipped, skipped, compared, checked_rows, latency_seen);
    done = 1'b1;
  end

endmodule

module tb_golay_corr;

  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic done_large;
  logic done_small;
  int   errors_large;
  int   errors_small;

  always #2 clk = ~clk;

  golay_corr_bench #(
      .MAX_LOG2(8)
  ) bench_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_large),
      .errors(errors_large)
  );

  golay_corr_bench #(
      .MAX_LOG2(6)
  ) bench_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_small),
      .errors(errors_small)
  );

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL golay_corr: watchdog");
  end

  initial begin
    wait (done_large === 1'b1 && done_small === 1'b1);
    if (errors_large == 0 && errors_small == 0) begin
      $display("PASS golay_corr");
    end else begin
      $display("FAIL golay_corr: %0d errors", errors_large + errors_small);
      $fatal(1, "golay_corr mismatches");
    end
    $finish;
  end

endmodule

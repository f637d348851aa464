`include "agc_defs.vh"

module tb_derot;

  localparam int LATENCY = 6;
  localparam int LANES = 8;
  localparam int MAX_CYCLES = 1 << 14;
  localparam int WATCHDOG_CYCLES = 50000;
  localparam int REPORT_LIMIT = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = ~clk;

  // VECTORS
  logic  [           31:0] count_mem   [         3];
  logic  [          223:0] stim_mem    [MAX_CYCLES];
  logic  [          231:0] expect_mem  [MAX_CYCLES];
  string                   vec_dir;

  // DUT
  logic                    s_valid;
  logic  [ `AGC_IDX_W-1:0] s_tag;
  logic  [`AGC_BEAT_W-1:0] s_data;
  logic                    freq_load;
  logic  [           23:0] freq;
  logic                    phase_clear;
  logic                    align_load;
  logic  [            2:0] align_phase;
  logic                    m_valid;
  logic  [ `AGC_IDX_W-1:0] m_tag;
  logic  [`AGC_BEAT_W-1:0] m_data;

  agc_derot_resamp dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_tag      (s_tag),
      .s_data     (s_data),
      .freq_load  (freq_load),
      .freq       (freq),
      .phase_clear(phase_clear),
      .align_load (align_load),
      .align_phase(align_phase),
      .m_valid    (m_valid),
      .m_tag      (m_tag),
      .m_data     (m_data)
  );

  // SCOREBOARD
  int errors = 0;
  int expected_beats;
  int output_beats = 0;
  int compared_lanes = 0;
  longint cycle_count = 0;
  longint input_cycle[$];

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("%s", text);
    end
  endtask

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
  end

  always @(posedge clk) begin
    logic [231:0] expected;
    longint start;
    if (rst_n && m_valid) begin
      if (output_beats >= expected_beats || input_cycle.size() == 0) begin
        report("unexpected output beat");
      end else begin
        expected = expect_mem[output_beats];
        start = input_cycle.pop_front();
        if (cycle_count - start != longint'(LATENCY)) begin
          report($sformatf("beat %0d latency %0d", output_beats, cycle_count - start));
        end
        if (m_tag !== expected[223:192]) begin
          report($sformatf("beat %0d tag %h expected %h", output_beats, m_tag, expected[223:192]));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (expected[224+lane]) begin
            compared_lanes++;
            if (m_data[24*lane+:24] !== expected[24*lane+:24]) begin
              report($sformatf(
                     "beat %0d lane %0d: got %h expected %h",
                     output_beats,
                     lane,
                     m_data[24*lane+:24],
                     expected[24*lane+:24]
                     ));
            end
          end
        end
      end
      output_beats++;
    end
  end

  // STIMULUS
  initial begin
    int cycles;
    logic [31:0] tag;
    s_valid = 1'b0;
    s_tag = '0;
    s_data = '0;
    freq_load = 1'b0;
    freq = '0;
    phase_clear = 1'b0;
    align_load = 1'b0;
    align_phase = '0;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      vec_dir = "build/h1/derot";
    end
    $readmemh({vec_dir, "/count.hex"}, count_mem);
    $readmemh({vec_dir, "/stim.hex"}, stim_mem);
    $readmemh({vec_dir, "/expect.hex"}, expect_mem);
    cycles = int'(count_mem[0]);
    expected_beats = int'(count_mem[1]);
    tag = count_mem[2];

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int cycle = 0; cycle < cycles; cycle++) begin
      logic [223:0] stim;
      stim = stim_mem[cycle];
      @(posedge clk);
      s_valid     <= stim[220];
      freq_load   <= stim[221];
      phase_clear <= stim[222];
      align_load  <= stim[223];
      align_phase <= stim[218:216];
      freq        <= stim[215:192];
      s_data      <= stim[191:0];
      s_tag       <= tag;
      if (stim[220]) begin
        input_cycle.push_back(cycle_count + 1);
        tag = tag + LANES;
      end
    end
    @(posedge clk);
    s_valid     <= 1'b0;
    freq_load   <= 1'b0;
    phase_clear <= 1'b0;
    align_load  <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);

    if (output_beats != expected_beats) begin
      report($sformatf("%0d output beats, expected %0d", output_beats, expected_beats));
    end
    $display("derot: %0d beats, %0d lanes compared, latency %0d cycles", output_beats,
             compared_lanes, LATENCY);
    if (errors == 0) begin
      $display("PASS derot");
    end else begin
      $display("FAIL derot: %0d errors", errors);
      $fatal(1, "derot mismatches");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL derot: watchdog");
  end

endmodule

`include "agc_defs.vh"

module tb_derot;

  localparam int LANES = 8;
  localparam int MAX_CYCLES = 1 << 15;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int REPORT_LIMIT = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = ~clk;

  // VECTORS
  logic  [           31:0] count_mem   [         3];
  logic  [          267:0] stim_mem    [MAX_CYCLES];
  logic  [           93:0] held_mem    [MAX_CYCLES];
  logic  [          227:0] expect_mem  [MAX_CYCLES];
  logic  [           15:0] drift_mem   [MAX_CYCLES];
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
  logic                    rate_load;
  logic  [           23:0] rate;
  logic                    frac_load;
  logic  [           15:0] frac;
  logic                    hold_load;
  logic  [           29:0] hold_drift;
  logic                    load_at;
  logic  [ `AGC_IDX_W-1:0] load_chip;
  logic                    grid_load;
  logic  [ `AGC_IDX_W-1:0] grid_chip;
  logic                    m_valid;
  logic  [ `AGC_IDX_W-1:0] m_tag;
  logic  [`AGC_BEAT_W-1:0] m_data;
  logic                    m_ins;
  logic                    m_del;
  logic  [           15:0] m_drift;
  logic                    overflow;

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
      .rate_load  (rate_load),
      .rate       (rate),
      .frac_load  (frac_load),
      .frac       (frac),
      .hold_load  (hold_load),
      .hold_drift (hold_drift),
      .load_at    (load_at),
      .load_chip  (load_chip),
      .grid_load  (grid_load),
      .grid_chip  (grid_chip),
      .m_valid    (m_valid),
      .m_tag      (m_tag),
      .m_data     (m_data),
      .m_ins      (m_ins),
      .m_del      (m_del),
      .m_drift    (m_drift),
      .overflow   (overflow)
  );

  // SCOREBOARD
  // Every cycle from the first stimulus on is compared with the model: output valid,
  // slip flags, tag, residual delay, data and the overflow pulse.
  int errors = 0;
  int expected_beats;
  int output_beats = 0;
  int slips = 0;
  int held_beats = 0;
  int overflows = 0;
  int checked_cycles = 0;
  bit checking = 1'b0;

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("%s", text);
    end
  endtask

  always @(posedge clk) begin
    logic [227:0] expected;
    logic [ 15:0] expected_drift;
    if (checking) begin
      expected = expect_mem[checked_cycles];
      expected_drift = drift_mem[checked_cycles];
      if (m_valid !== expected[226] || overflow !== expected[227]) begin
        report($sformatf(
               "cycle %0d: valid %b overflow %b, expected %b %b",
               checked_cycles,
               m_valid,
               overflow,
               expected[226],
               expected[227]
               ));
      end else if (m_valid) begin
        if (m_tag !== expected[223:192] || m_ins !== expected[225] || m_del !== expected[224] ||
            m_drift !== expected_drift) begin
          report($sformatf(
                 "cycle %0d: tag %h ins %b del %b drift %h, expected %h %b %b %h",
                 checked_cycles,
                 m_tag,
                 m_ins,
                 m_del,
                 m_drift,
                 expected[223:192],
                 expected[225],
                 expected[224],
                 expected_drift
                 ));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (m_data[24*lane+:24] !== expected[24*lane+:24]) begin
            report($sformatf(
                   "cycle %0d lane %0d: got %h expected %h",
                   checked_cycles,
                   lane,
                   m_data[24*lane+:24],
                   expected[24*lane+:24]
                   ));
          end
        end
      end
      if (m_valid === 1'b1) output_beats++;
      if (m_valid === 1'b1 && (m_ins || m_del)) slips++;
      if (m_valid === 1'b1 && m_drift !== 16'd0) held_beats++;
      if (overflow === 1'b1) overflows++;
      checked_cycles++;
    end
  end

  task automatic check_quiet(input string when);
    if (m_valid !== 1'b0 || overflow !== 1'b0) begin
      report($sformatf("valid %b overflow %b %s, expected 0 0", m_valid, overflow, when));
    end
  endtask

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
    rate_load = 1'b0;
    rate = '0;
    frac_load = 1'b0;
    frac = '0;
    hold_load = 1'b0;
    hold_drift = '0;
    load_at = 1'b0;
    load_chip = '0;
    grid_load = 1'b0;
    grid_chip = '0;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      vec_dir = "build/small/tests/derot";
    end
    $readmemh({vec_dir, "/count.hex"}, count_mem);
    $readmemh({vec_dir, "/stim.hex"}, stim_mem);
    $readmemh({vec_dir, "/stim_held.hex"}, held_mem);
    $readmemh({vec_dir, "/expect.hex"}, expect_mem);
    $readmemh({vec_dir, "/expect_drift.hex"}, drift_mem);
    cycles = int'(count_mem[0]);
    expected_beats = int'(count_mem[1]);
    tag = count_mem[2];

    // RESET WINDOW
    // Outputs must be low from the second reset edge through the first cycle after reset.
    repeat (2) @(posedge clk);
    for (int edge_count = 2; edge_count < 5; edge_count++) begin
      @(negedge clk);
      check_quiet("in reset");
      @(posedge clk);
    end
    rst_n <= 1'b1;
    @(negedge clk);
    check_quiet("in the first cycle after reset");
    @(posedge clk);

    for (int cycle = 0; cycle < cycles; cycle++) begin
      logic [267:0] stim;
      logic [ 93:0] held;
      stim = stim_mem[cycle];
      held = held_mem[cycle];
      s_valid     <= stim[259];
      freq_load   <= stim[260];
      phase_clear <= stim[261];
      align_load  <= stim[262];
      rate_load   <= stim[263];
      frac_load   <= stim[264];
      hold_load   <= stim[265];
      load_at     <= stim[266];
      grid_load   <= stim[267];
      hold_drift  <= held[29:0];
      load_chip   <= held[61:30];
      grid_chip   <= held[93:62];
      align_phase <= stim[258:256];
      frac        <= stim[255:240];
      rate        <= stim[239:216];
      freq        <= stim[215:192];
      s_data      <= stim[191:0];
      s_tag       <= tag;
      checking    <= 1'b1;
      if (stim[259]) begin
        tag = tag + LANES;
      end
      @(posedge clk);
      if (cycle == cycles - 1) checking <= 1'b0;
    end
    s_valid     <= 1'b0;
    freq_load   <= 1'b0;
    phase_clear <= 1'b0;
    align_load  <= 1'b0;
    rate_load   <= 1'b0;
    frac_load   <= 1'b0;
    hold_load   <= 1'b0;
    load_at     <= 1'b0;
    grid_load   <= 1'b0;
    repeat (4) @(posedge clk);

    if (checked_cycles != cycles) begin
      report($sformatf("%0d cycles checked, expected %0d", checked_cycles, cycles));
    end
    if (output_beats != expected_beats) begin
      report($sformatf("%0d output beats, expected %0d", output_beats, expected_beats));
    end
    $display(
        "derot: %0d cycles, %0d beats, %0d slips, %0d beats with a residual delay, %0d overflows",
        checked_cycles, output_beats, slips, held_beats, overflows);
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

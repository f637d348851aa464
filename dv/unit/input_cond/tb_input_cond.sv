`include "agc_defs.vh"

module tb_input_cond;

  localparam int BEAT_LATENCY = 4;
  localparam int MAX_CYCLES = 1 << 13;
  localparam int COUNTS = 6;
  localparam int WATCHDOG_CYCLES = 50000;
  localparam int REPORT_LIMIT = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = ~clk;

  // VECTORS
  logic  [               31:0] count_mem      [    COUNTS];
  logic  [              227:0] stim_mem       [MAX_CYCLES];
  logic  [              223:0] beat_mem       [MAX_CYCLES];
  logic  [               11:0] event_mem      [MAX_CYCLES];
  string                       vec_dir;

  // DUT
  logic  [`AGC_ADC_BEAT_W-1:0] s_adc_data;
  logic                        all_valid;
  logic  [     `AGC_CFG_W-1:0] cfg;
  logic                        frame_active;
  logic                        dc_hold;
  logic                        m_valid;
  logic  [     `AGC_IDX_W-1:0] m_tag;
  logic  [    `AGC_BEAT_W-1:0] m_data;
  logic                        gain_req_valid;
  logic  [                4:0] gain_req_step;
  logic                        in_abort;
  logic                        ev_clip;
  logic                        ev_dropout;

  agc_input_cond dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_adc_data    (s_adc_data),
      .all_valid     (all_valid),
      .cfg           (cfg),
      .frame_active  (frame_active),
      .dc_hold       (dc_hold),
      .m_valid       (m_valid),
      .m_tag         (m_tag),
      .m_data        (m_data),
      .gain_req_valid(gain_req_valid),
      .gain_req_step (gain_req_step),
      .in_abort      (in_abort),
      .ev_clip       (ev_clip),
      .ev_dropout    (ev_dropout)
  );

  // SCOREBOARD
  int errors = 0;
  int cycle = -1;  // stimulus index applied in the current cycle
  int beats_seen = 0;
  int expected_beats;
  int seen[4] = '{0, 0, 0, 0};
  longint input_cycle[$];

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("%s", text);
    end
  endtask

  always @(posedge clk) begin
    logic [11:0] expected;
    logic [3:0] pulses;
    int start;
    if (rst_n && cycle >= 0) begin
      expected = event_mem[cycle];
      pulses   = {gain_req_valid, in_abort, ev_dropout, ev_clip};
      if (pulses !== expected[3:0]) begin
        report($sformatf("cycle %0d: pulses %b expected %b", cycle, pulses, expected[3:0]));
      end
      if (gain_req_valid && gain_req_step !== expected[8:4]) begin
        report($sformatf(
               "cycle %0d: gain step %0d expected %0d",
               cycle,
               $signed(
                   gain_req_step
               ),
               $signed(
                   expected[8:4]
               )
               ));
      end
      for (int index = 0; index < 4; index++) begin
        seen[index] += int'(pulses[index]);
      end
      if (m_valid) begin
        if (beats_seen >= expected_beats || input_cycle.size() == 0) begin
          report("unexpected conditioned beat");
        end else begin
          start = int'(input_cycle.pop_front());
          if (cycle - start != BEAT_LATENCY) begin
            report($sformatf("beat %0d latency %0d", beats_seen, cycle - start));
          end
          if ({m_tag, m_data} !== beat_mem[beats_seen]) begin
            report(
                $sformatf(
                "beat %0d: got %h %h expected %h", beats_seen, m_tag, m_data, beat_mem[beats_seen]
                ));
          end
        end
        beats_seen++;
      end
    end
  end

  // STIMULUS
  initial begin
    int cycles;
    s_adc_data = '0;
    all_valid = 1'b0;
    cfg = '0;
    frame_active = 1'b0;
    dc_hold = 1'b0;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      vec_dir = "build/h1/input_cond";
    end
    $readmemh({vec_dir, "/count.hex"}, count_mem);
    $readmemh({vec_dir, "/stim.hex"}, stim_mem);
    $readmemh({vec_dir, "/beats.hex"}, beat_mem);
    $readmemh({vec_dir, "/events.hex"}, event_mem);
    cycles = int'(count_mem[0]);
    expected_beats = int'(count_mem[1]);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int index = 0; index < cycles; index++) begin
      logic [227:0] stim;
      stim = stim_mem[index];
      @(posedge clk);
      cycle <= index;
      all_valid <= stim[224];
      frame_active <= stim[225];
      dc_hold <= stim[226];
      cfg[32*`AGC_CW_IN1+:32] <= stim[223:192];
      cfg[32*`AGC_CW_IN0+:32] <= stim[191:160];
      s_adc_data <= stim[159:0];
      if (stim[224]) begin
        input_cycle.push_back(longint'(index));
      end
    end
    @(posedge clk);
    all_valid <= 1'b0;
    cycle <= -1;
    @(posedge clk);

    if (beats_seen != expected_beats) begin
      report($sformatf("%0d beats, expected %0d", beats_seen, expected_beats));
    end
    for (int index = 0; index < 4; index++) begin
      if (seen[index] != int'(count_mem[2+index])) begin
        report($sformatf(
               "pulse %0d seen %0d times, expected %0d", index, seen[index], count_mem[2+index]));
      end
    end
    $display("input_cond: %0d beats, %0d saturation, %0d dropout, %0d abort, %0d gain requests",
             beats_seen, seen[0], seen[1], seen[2], seen[3]);
    if (errors == 0) begin
      $display("PASS input_cond");
    end else begin
      $display("FAIL input_cond: %0d errors", errors);
      $fatal(1, "input_cond mismatches");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL input_cond: watchdog");
  end

endmodule

module tb_cordic;

  localparam int IN_W = 20;
  localparam int LATENCY = 11;
  localparam int MAX_VECTORS = 4096;
  localparam int TOLERANCE = 16;  // 2^-24 cycle, about 1e-6 cycle
  localparam int WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [    31:0] count_mem [          1];
  logic [    63:0] vector_mem[MAX_VECTORS];

  logic            s_valid;
  logic [IN_W-1:0] s_x;
  logic [IN_W-1:0] s_y;
  logic            m_valid;
  logic [    23:0] m_angle;

  agc_cordic #(
      .IN_W(IN_W)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_x    (s_x),
      .s_y    (s_y),
      .m_valid(m_valid),
      .m_angle(m_angle)
  );

  int sent = 0;
  int received = 0;
  int errors = 0;
  int cycle = 0;
  int sent_cycle[$];
  int worst = 0;

  // SCOREBOARD
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && m_valid) begin
      int expect_angle;
      int diff;
      int launched;
      expect_angle = int'(vector_mem[received][23:0]);
      diff = int'(m_angle) - expect_angle;
      if (diff > (1 << 23)) diff -= (1 << 24);
      if (diff < -(1 << 23)) diff += (1 << 24);
      if (diff < 0) diff = -diff;
      if (diff > worst) worst = diff;
      launched = sent_cycle.pop_front();
      if (diff > TOLERANCE) begin
        errors++;
        $error("vector %0d: angle %06h, expected %06h", received, m_angle, expect_angle);
      end
      if (cycle - launched != LATENCY) begin
        errors++;
        $error("vector %0d: latency %0d cycles", received, cycle - launched);
      end
      received++;
    end
  end

  // STIMULUS
  logic driving = 1'b0;
  int   total = 0;

  always @(posedge clk) begin
    if (driving) begin
      int next;
      next = sent;
      if (s_valid) begin
        sent_cycle.push_back(cycle);
        next = sent + 1;
        sent <= next;
      end
      if (next < total) begin
        s_valid <= ($urandom_range(0, 3) != 0);
        s_x <= vector_mem[next][63:44];
        s_y <= vector_mem[next][43:24];
      end else begin
        s_valid <= 1'b0;
      end
    end
  end

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) dir = "build/h2/unit/cordic";
    $readmemh({dir, "/count.hex"}, count_mem);
    $readmemh({dir, "/vectors.hex"}, vector_mem);
    total = int'(count_mem[0]);
    s_valid = 1'b0;
    s_x = '0;
    s_y = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    driving = 1'b1;
    wait (sent == total);
    s_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    if (received != total) begin
      errors++;
      $error("received %0d of %0d results", received, total);
    end
    if (errors == 0) $display("PASS cordic: %0d vectors, worst error %0d", total, worst);
    else $display("FAIL cordic: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $error("watchdog");
    $display("FAIL cordic: watchdog");
    $finish;
  end

endmodule

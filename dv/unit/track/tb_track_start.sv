`include "agc_defs.vh"

module track_start_bench #(
    parameter int    NUM_CHAINS = 2,
    parameter string NAME       = "small"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int NC = NUM_CHAINS;
  localparam int VECTOR_W = 74 + 36 * NC;
  localparam int VECTORS = 256;
  localparam int LATENCY = 2;
  localparam int BOUND = 11 * 16;  // 2^-20 sample
  localparam int REPORT_LIMIT = 10;

  logic [VECTOR_W-1:0] vector_mem[VECTORS];

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) begin
      dir = "build/track";
    end
    $readmemh({dir, "/", NAME, "_start_phase.hex"}, vector_mem);
  end

  // DUT
  logic             s_valid;
  logic [     27:0] s_read_phase;
  logic [NC*16-1:0] s_frac;
  logic [     29:0] s_drift;
  logic [     15:0] s_rate;
  logic             m_valid;
  logic [NC*16-1:0] m_phase;

  agc_fw_track_start #(
      .NUM_CHAINS(NC)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_read_phase(s_read_phase),
      .s_frac      (s_frac),
      .s_drift     (s_drift),
      .s_rate      (s_rate),
      .m_valid     (m_valid),
      .m_phase     (m_phase)
  );

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("[%s start] %s", NAME, text);
    end
  endtask

  // DRIVER
  // Every third cycle carries no vector, and its inputs are random.
  int sent;
  int cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent <= 0;
      cycle <= 0;
      s_valid <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      s_valid <= 1'b0;
      s_read_phase <= 28'($urandom);
      s_drift <= 30'($urandom);
      s_rate <= 16'($urandom);
      for (int chain = 0; chain < NC; chain++) begin
        s_frac[16*chain+:16] <= 16'($urandom);
      end
      if (sent < VECTORS && cycle % 3 != 2) begin
        s_valid <= 1'b1;
        s_read_phase <= vector_mem[sent][27:0];
        s_drift <= vector_mem[sent][57:28];
        s_rate <= vector_mem[sent][73:58];
        s_frac <= vector_mem[sent][74+:16*NC];
        sent <= sent + 1;
      end
    end
  end

  // CHECKER
  int received;
  int worst;
  int valid_line[$];

  initial begin
    errors = 0;
    received = 0;
    worst = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      valid_line.push_back(s_valid ? sent - 1 : -1);
      if (valid_line.size() > LATENCY) begin
        int index;
        index = valid_line.pop_front();
        if (m_valid != (index >= 0)) begin
          report($sformatf("cycle %0d: m_valid %b, expected %b", cycle, m_valid, index >= 0));
        end else if (m_valid) begin
          for (int chain = 0; chain < NC; chain++) begin
            int want;
            int got;
            int miss;
            want = int'(vector_mem[index][74+16*NC+20*chain+:20]);
            got  = int'(m_phase[16*chain+:16]) * 16;
            miss = (got - want) & 20'hFFFFF;
            if (miss >= (1 << 19)) miss = (1 << 20) - miss;
            if (miss > BOUND) begin
              report($sformatf(
                     "vector %0d chain %0d: psi %0d (2^-16), expected %0d (2^-20) within %0d",
                     index,
                     chain,
                     got / 16,
                     want,
                     BOUND
                     ));
            end else if (miss > worst) begin
              worst = miss;
            end
          end
          received++;
        end
      end
    end
  end

  assign done = received >= VECTORS;

  final begin
    $display("[%s start] %0d starting phases, worst error %0d of %0d (2^-20 sample), %0d errors",
             NAME, received, worst, BOUND, errors);
  end

endmodule

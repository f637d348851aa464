`include "agc_defs.vh"
`include "agc_cfg_defaults.vh"

module tb_detector;

  localparam int CASES = 14;
  localparam int MAX_BEATS = 2048;
  localparam int K_REPORTS = 20;  // locked reports of an L-STF of 32 periods
  localparam int WATCHDOG = 24000;
  localparam logic [31:0] DET0 = `AGC_DEF_DET0;
  localparam logic [31:0] DET1 = `AGC_DEF_DET1;
  localparam logic [31:0] GOLAY_L = `AGC_DEF_GOLAY_L;
  localparam logic [31:0] GOLAY_L32 = 32'h1200_2303;  // S_L of 32 chips

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // VECTORS
  logic [            91:0] case_mem         [      CASES];
  logic [             3:0] case_log2 = 4'd6;
  logic [           191:0] beat_mem         [  MAX_BEATS];
  logic [            35:0] xa_mem           [8*MAX_BEATS];

  // SEARCH CORRELATOR AND DETECTOR
  logic                    load;
  logic                    s_valid;
  logic [  `AGC_IDX_W-1:0] s_tag;
  logic [ `AGC_BEAT_W-1:0] s_data;
  logic                    c_valid;
  logic [  `AGC_IDX_W-1:0] c_tag;
  logic [`AGC_XBEAT_W-1:0] c_xc;
  logic [ `AGC_BEAT_W-1:0] c_data;
  logic                    busy;
  logic [            29:0] pwr;
  logic                    ver_valid;
  logic                    pk_valid;
  logic [  `AGC_IDX_W-1:0] pk_idx;
  logic [            35:0] pk_xc;
  logic [            35:0] pk_xc_prev;
  logic [            35:0] pk_xc_next;
  logic                    pk_hit;
  logic                    pre_valid;
  logic [  `AGC_IDX_W-1:0] pre_idx;
  logic                    ev_false_start;

  agc_golay_corr #(
      .MAX_LOG2(6)
  ) u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .load_word(case_log2 == 4'd5 ? GOLAY_L32 : GOLAY_L),
      .load_log2(case_log2),
      .s_valid  (s_valid),
      .s_tag    (s_tag),
      .s_data   (s_data),
      .m_valid  (c_valid),
      .m_tag    (c_tag),
      .m_xc     (c_xc),
      .m_data   (c_data)
  );

  agc_detector dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_low_th    (DET0[15:0]),
      .cfg_ver_th    (DET0[31:16]),
      .cfg_ptm_floor (DET1[31:16]),
      .cfg_kv        (DET1[3:0]),
      .cfg_kp        (DET1[9:4]),
      .short_lstf    (case_log2 == 4'd5),
      .flush         (load),
      .c_valid       (c_valid),
      .c_tag         (c_tag),
      .c_xc          (c_xc),
      .c_data        (c_data),
      .hold          (1'b0),
      .drop          (1'b0),
      .take          (1'b0),
      .busy          (busy),
      .pwr           (pwr),
      .ver_valid     (ver_valid),
      .pk_valid      (pk_valid),
      .pk_idx        (pk_idx),
      .pk_xc         (pk_xc),
      .pk_xc_prev    (pk_xc_prev),
      .pk_xc_next    (pk_xc_next),
      .pk_hit        (pk_hit),
      .pre_valid     (pre_valid),
      .pre_idx       (pre_idx),
      .ev_false_start(ev_false_start)
  );

  // MONITOR
  int verified;
  int first_idx;
  int pre_count;
  int pre_first;  // first preemption candidate of the case
  int pre_off;  // candidates off the phase of the case's mode 3 peak
  int pre_phase = -1;  // that peak, -1 outside mode 3
  int false_starts;
  int reports;
  int xc_errors = 0;

  // Every report carries XA of its sample and both neighbours, as the model computes them.
  always @(posedge clk) begin
    if (rst_n) begin
      if (pk_valid) begin
        reports++;
        if (pk_idx < 1 || pk_idx + 1 >= 8 * MAX_BEATS) begin
          xc_errors++;
          $error("report at sample %0d outside the vectors", pk_idx);
        end else if (pk_xc !== xa_mem[pk_idx] || pk_xc_prev !== xa_mem[pk_idx-1] ||
                     pk_xc_next !== xa_mem[pk_idx+1]) begin
          xc_errors++;
          $error("report at sample %0d: XA %09h %09h %09h, expected %09h %09h %09h", pk_idx,
                 pk_xc_prev, pk_xc, pk_xc_next, xa_mem[pk_idx-1], xa_mem[pk_idx], xa_mem[pk_idx+1]);
        end
      end
      if (ver_valid) begin
        if (verified == 0) first_idx = int'(pk_idx);
        verified++;
      end
      if (pre_valid) begin
        if (pre_count == 0) pre_first = int'(pre_idx);
        pre_count++;
        if (pre_phase >= 0 && ((int'(pre_idx) - pre_phase) & ((1 << case_log2) - 1)) != 0) begin
          pre_off++;
          $error("preemption candidate at sample %0d, off the peak phase of sample %0d", pre_idx,
                 pre_phase);
        end
      end
      if (ev_false_start) false_starts++;
    end
  end

  // CASES
  int errors = 0;

  // A missing vector file is only a warning of the memory load, so it is counted here.
  task automatic need_file(input string name);
    int handle;
    handle = $fopen(name, "r");
    if (handle == 0) begin
      errors++;
      $error("cannot open %s", name);
    end else begin
      $fclose(handle);
    end
  endtask

  task automatic run_case(input int index, input string dir);
    int beats;
    int mode;
    int low;
    int high;
    int offset;
    int period;
    string name;
    {beats, mode, low, high} = {
      int'(case_mem[index][87:72]),
      int'(case_mem[index][71:64]),
      int'(case_mem[index][63:32]),
      int'(case_mem[index][31:0])
    };
    case_log2 = case_mem[index][91:88];
    period = 1 << case_log2;
    name = $sformatf("%s/case%0d.hex", dir, index);
    need_file(name);
    need_file($sformatf("%s/xa%0d.hex", dir, index));
    $readmemh(name, beat_mem);
    $readmemh($sformatf("%s/xa%0d.hex", dir, index), xa_mem);
    rst_n   <= 1'b0;
    load    <= 1'b0;
    s_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load <= 1'b1;
    @(posedge clk);
    load <= 1'b0;
    verified     = 0;
    pre_count    = 0;
    pre_off      = 0;
    pre_phase    = (mode == 3) ? low : -1;
    false_starts = 0;
    reports      = 0;
    for (int beat = 0; beat < beats; beat++) begin
      s_valid <= 1'b1;
      s_tag   <= 32'(8 * beat);
      s_data  <= beat_mem[beat];
      @(posedge clk);
    end
    s_valid <= 1'b0;
    repeat (30) @(posedge clk);

    case (mode)
      0: begin
        if (verified != 0 || pre_count != 0) begin
          errors++;
          $error("case %0d: %0d verifications, %0d preemption candidates, none expected", index,
                 verified, pre_count);
        end
      end
      1: begin
        if (verified == 0 || first_idx != low) begin
          errors++;
          $error("case %0d: verified %0d times at %0d, expected at %0d", index, verified,
                 first_idx, low);
        end
      end
      3: begin
        // every candidate on the peak's phase, the first from the counter that leads
        if (pre_count == 0 || pre_off != 0 || pre_first != high) begin
          errors++;
          $error("case %0d: %0d preemption candidates, %0d off the peak, first at %0d, expected %0d",
                 index, pre_count, pre_off, pre_first, high);
        end
      end
      default: begin
        offset = (first_idx - (low + 1)) & (period - 1);
        if (verified == 0 || first_idx < low || first_idx > high ||
            !(offset == 0 || offset == 1 || offset == period - 1)) begin
          errors++;
          $error("case %0d: verified %0d times at %0d, expected %0d..%0d within one sample", index,
                 verified, first_idx, low, high);
        end
      end
    endcase
    if (mode != 0 && reports < K_REPORTS) begin
      errors++;
      $error("case %0d: %0d reports, at least %0d expected", index, reports, K_REPORTS);
    end
    $display("case %0d (N_L = %0d): %0d verifications (first at %0d), %0d false starts", index,
             period, verified, first_idx, false_starts);
    $display("case %0d: %0d preemption reports", index, pre_count);
    $display("case %0d: %0d reports with XA and neighbours checked", index, reports);
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) dir = "build/h2/unit/detector";
    need_file({dir, "/cases.hex"});
    $readmemh({dir, "/cases.hex"}, case_mem);
    load    = 1'b0;
    s_valid = 1'b0;
    s_tag   = '0;
    s_data  = '0;
    for (int index = 0; index < CASES; index++) run_case(index, dir);
    errors += xc_errors;
    if (errors == 0) $display("PASS detector: %0d cases", CASES);
    else $display("FAIL detector: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $error("watchdog");
    $display("FAIL detector: watchdog");
    $finish;
  end

endmodule

`include "agc_defs.vh"

module agc_timing_regress_chk #(
    parameter int NUM_CHAINS = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 clear,
    input logic                                 short_lstf,
    input logic [               NUM_CHAINS-1:0] s1_valid,
    input logic [    NUM_CHAINS*`AGC_IDX_W-1:0] s1_idx,
    input logic                                 s1_close,
    input logic [               `AGC_IDX_W-1:0] s1_pb,
    input logic [               NUM_CHAINS-1:0] s2_valid,
    input logic                                 s2_close,
    input logic                                 frac_valid,
    input logic                                 frac_stage,
    input logic [NUM_CHAINS*`AGC_TR_FRAC_W-1:0] frac,
    input logic [               NUM_CHAINS-1:0] s1_picked,
    input logic [    NUM_CHAINS*`AGC_IDX_W-1:0] s1_picked_idx
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int STAGE2_LATENCY = 15;
  localparam int STAGE1_FIRST = 1;
  localparam int STAGE1_LAST = 14;
  localparam int LOG_DEPTH = 32;
  localparam int STAGE_LIMIT = 2048;
  localparam int TOTAL_LIMIT = 4096;
  localparam int IDX_W = `AGC_IDX_W;

  // STAGE-2 RESULTS
  // A clear from the close's own cycle up to the cycle before the result cancels it.
  logic [STAGE2_LATENCY-1:0] close_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) close_pipe <= '0;
    else close_pipe <= {close_pipe[STAGE2_LATENCY-2:0], s2_close};
  end

  wire stage2_due = close_pipe[STAGE2_LATENCY-1];

  a_stage2_result :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (frac_valid && frac_stage) == stage2_due);

  // STAGE-1 RESULTS
  // The first close after a clear gives one result, from the next cycle on and no later than
  // the newest report in the divider. Later closes and reports are ignored.
  logic             s1_open;
  logic             s1_pending;
  int               s1_age;
  logic [IDX_W-1:0] close_pb;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_open    <= 1'b1;
      s1_pending <= 1'b0;
      s1_age     <= 0;
    end else begin
      if (s1_close) s1_open <= 1'b0;
      if (s1_close && s1_open) begin
        s1_pending <= 1'b1;
        s1_age     <= 1;
        close_pb   <= s1_pb;
      end else if (frac_valid && !frac_stage) begin
        s1_pending <= 1'b0;
      end else if (s1_pending) begin
        s1_age <= s1_age + 1;
      end
    end
  end

  a_stage1_result_when :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) frac_valid && !frac_stage |->
      s1_pending && s1_age >= STAGE1_FIRST);
  a_stage1_result_late :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s1_pending |-> s1_age <= STAGE1_LAST);

  // STAGE-1 REPORT SET
  // Every report the unit takes is logged here, deeper than the unit's own history. At the
  // result each chain must have picked its newest report lying less than N_L/2 after p_b,
  // or nothing if it has none.
  logic [IDX_W-1:0] report_log[NUM_CHAINS][LOG_DEPTH];
  int report_count[NUM_CHAINS];
  logic [NUM_CHAINS-1:0] want_any;
  logic [NUM_CHAINS*IDX_W-1:0] want_idx;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int c = 0; c < NUM_CHAINS; c++) report_count[c] <= 0;
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s1_valid[c] && s1_open && !s1_close && !s2_valid[c] && !s2_close) begin
          report_log[c][report_count[c]%LOG_DEPTH] <= s1_idx[c*IDX_W+:IDX_W];
          report_count[c] <= report_count[c] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      want_any[c] = 1'b0;
      want_idx[c*IDX_W+:IDX_W] = '0;
      for (int k = 0; k < LOG_DEPTH && k < report_count[c]; k++) begin
        logic [IDX_W-1:0] index;
        logic [IDX_W-1:0] after;
        index = report_log[c][(report_count[c]-1-k)%LOG_DEPTH];
        after = index - close_pb;
        if (!want_any[c] && (after[IDX_W-1] || after < (short_lstf ? 16 : 32))) begin
          want_any[c] = 1'b1;
          want_idx[c*IDX_W+:IDX_W] = index;
        end
      end
    end
  end

  a_stage1_report_set :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) frac_valid && !frac_stage |->
      s1_picked == want_any && s1_picked_idx == want_idx);

  // a chain whose whole log lies after the window may have older reports inside it
  logic [NUM_CHAINS-1:0] log_short;

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) log_short[c] = !want_any[c] && report_count[c] > LOG_DEPTH;
  end

  a_stage1_log :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) frac_valid && !frac_stage |-> log_short == '0);

  // INPUT RULES
  a_one_close :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(s1_close && s2_close));
  a_stage2_after_stage1 :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s2_close |-> !s1_pending);
  a_no_report_at_stage2_close :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s2_close |-> s1_valid == '0);

  // RESULT RANGE
  logic signed [`AGC_TR_FRAC_W-1:0] stage1_frac[NUM_CHAINS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int chain = 0; chain < NUM_CHAINS; chain++) stage1_frac[chain] <= '0;
    end else if (frac_valid && !frac_stage) begin
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        stage1_frac[chain] <= frac[chain*`AGC_TR_FRAC_W+:`AGC_TR_FRAC_W];
      end
    end
  end

  // Previous values are kept in registers of their own, because Verilator 5.052 gives every
  // turn of a generate loop the $past register of the first turn. A reset counts as a
  // clear, so that no comparison reaches back across it.
  logic clear_last;

  always_ff @(posedge clk) clear_last <= clear || !rst_n;

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_chain
    wire signed  [`AGC_TR_FRAC_W-1:0] total = frac[chain*`AGC_TR_FRAC_W+:`AGC_TR_FRAC_W];
    wire signed  [  `AGC_TR_FRAC_W:0] residual = total - stage1_frac[chain];
    logic signed [`AGC_TR_FRAC_W-1:0] total_last;

    always_ff @(posedge clk) total_last <= total;

    a_no_collision :
    assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(s1_valid[chain] && s2_valid[chain]));
    a_stage1_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || in_reset) s1_valid[chain] |=> !s1_valid[chain] [* 3]);
    a_stage2_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || in_reset) s2_valid[chain] |=> !s2_valid[chain] [* 3]);

    a_stage1_range :
    assert property (@(posedge clk) disable iff (!rst_n || in_reset) frac_valid && !frac_stage |->
        int'(total) >= -STAGE_LIMIT && int'(total) <= STAGE_LIMIT);
    a_stage2_range :
    assert property (@(posedge clk) disable iff (!rst_n || in_reset) frac_valid && frac_stage |->
        int'(residual) >= -STAGE_LIMIT && int'(residual) <= STAGE_LIMIT &&
        int'(total) >= -TOTAL_LIMIT && int'(total) <= TOTAL_LIMIT);
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n || in_reset) !frac_valid && !clear_last |->
        total == total_last);
    a_cleared :
    assert property (@(posedge clk) disable iff (!rst_n || in_reset) clear_last |-> total == 0);
  end

  c_stage2 :
  cover property (@(posedge clk) frac_valid && frac_stage);
  c_cancelled :
  cover property (@(posedge clk) clear && (close_pipe != '0 || s1_pending));
  c_stage1_waits :
  cover property (@(posedge clk) frac_valid && !frac_stage && s1_age > STAGE1_FIRST);

endmodule

bind agc_timing_regress agc_timing_regress_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_agc_timing_regress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .short_lstf   (short_lstf),
    .s1_valid     (s1_valid),
    .s1_idx       (s1_idx),
    .s1_close     (s1_close),
    .s1_pb        (s1_pb),
    .s2_valid     (s2_valid),
    .s2_close     (s2_close),
    .frac_valid   (frac_valid),
    .frac_stage   (frac_stage),
    .frac         (frac),
    .s1_picked    (s1_picked),
    .s1_picked_idx(s1_picked_idx)
);

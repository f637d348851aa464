`include "agc_defs.vh"

module agc_timing_regress_chk #(
    parameter int NUM_CHAINS = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 clear,
    input logic [               NUM_CHAINS-1:0] s1_valid,
    input logic                                 s1_close,
    input logic [               NUM_CHAINS-1:0] s2_valid,
    input logic                                 s2_close,
    input logic                                 frac_valid,
    input logic                                 frac_stage,
    input logic [NUM_CHAINS*`AGC_TR_FRAC_W-1:0] frac
);

  localparam int LATENCY = 17;
  localparam int STAGE_LIMIT = 2048;
  localparam int TOTAL_LIMIT = 4096;

  // EXPECTED RESULTS
  // A clear from the close's own cycle up to the cycle before the result cancels it.
  logic [LATENCY-1:0] close_pipe;
  logic [LATENCY-1:0] stage_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      close_pipe <= '0;
      stage_pipe <= '0;
    end else begin
      close_pipe <= {close_pipe[LATENCY-2:0], s1_close || s2_close};
      stage_pipe <= {stage_pipe[LATENCY-2:0], s2_close};
    end
  end

  wire expect_valid = close_pipe[LATENCY-1];
  wire expect_stage = stage_pipe[LATENCY-1];

  a_one_result_per_close :
  assert property (@(posedge clk) disable iff (!rst_n) frac_valid == expect_valid);
  a_result_stage :
  assert property (@(posedge clk) disable iff (!rst_n) frac_valid |-> frac_stage == expect_stage);

  // INPUT RULES
  a_one_close :
  assert property (@(posedge clk) disable iff (!rst_n) !(s1_close && s2_close));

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

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_chain
    wire signed [`AGC_TR_FRAC_W-1:0] total = frac[chain*`AGC_TR_FRAC_W+:`AGC_TR_FRAC_W];
    wire signed [  `AGC_TR_FRAC_W:0] residual = total - stage1_frac[chain];

    a_no_collision :
    assert property (@(posedge clk) disable iff (!rst_n) !(s1_valid[chain] && s2_valid[chain]));
    a_stage1_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) s1_valid[chain] |=> !s1_valid[chain] [* 3]);
    a_stage2_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) s2_valid[chain] |=> !s2_valid[chain] [* 3]);

    a_stage1_range :
    assert property (@(posedge clk) disable iff (!rst_n) frac_valid && !frac_stage |->
        int'(total) >= -STAGE_LIMIT && int'(total) <= STAGE_LIMIT);
    a_stage2_range :
    assert property (@(posedge clk) disable iff (!rst_n) frac_valid && frac_stage |->
        int'(residual) >= -STAGE_LIMIT && int'(residual) <= STAGE_LIMIT &&
        int'(total) >= -TOTAL_LIMIT && int'(total) <= TOTAL_LIMIT);
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n) !frac_valid && !$past(
        clear
    ) |-> $stable(
        total
    ));
    a_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) $past(clear) |-> total == 0);
  end

  c_stage2 :
  cover property (@(posedge clk) frac_valid && frac_stage);
  c_cancelled :
  cover property (@(posedge clk) clear && close_pipe != '0);

endmodule

bind agc_timing_regress agc_timing_regress_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_agc_timing_regress_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .s1_valid  (s1_valid),
    .s1_close  (s1_close),
    .s2_valid  (s2_valid),
    .s2_close  (s2_close),
    .frac_valid(frac_valid),
    .frac_stage(frac_stage),
    .frac      (frac)
);

`include "agc_defs.vh"

module agc_golay_corr_chk #(
    parameter int MAX_LOG2 = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    load,
    input logic [`AGC_GOLAY_W-1:0] load_word,
    input logic [             3:0] load_log2,
    input logic                    s_valid,
    input logic [  `AGC_IDX_W-1:0] s_tag,
    input logic                    m_valid,
    input logic [  `AGC_IDX_W-1:0] m_tag,
    input logic [`AGC_XBEAT_W-1:0] m_xc
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int LATENCY = `AGC_GOLAY_STAGES + 1;
  localparam int MIN_LOG2 = 5;

  // history depth since reset
  int settled;
  always @(posedge clk) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled < LATENCY) begin
      settled <= settled + 1;
    end
  end

  function automatic bit is_permutation(input logic [`AGC_GOLAY_W-1:0] word, input int log2);
    logic [7:0] seen = '0;
    for (int stage = 0; stage < log2; stage++) begin
      int exponent = int'(word[3*stage+:3]);
      if (exponent >= log2 || seen[exponent]) begin
        return 1'b0;
      end
      seen[exponent] = 1'b1;
    end
    return 1'b1;
  endfunction

  // LOAD
  a_load_length :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      load |-> (int'(load_log2) >= MIN_LOG2 && int'(load_log2) <= MAX_LOG2));

  a_load_permutation :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) load |-> is_permutation(
      load_word, int'(load_log2)
  ));

  // FIXED LATENCY
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) settled >= LATENCY |-> m_valid == $past(
      s_valid, LATENCY
  ));

  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (settled >= LATENCY && m_valid) |-> m_tag == $past(
      s_tag, LATENCY
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(m_valid));

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) m_valid |-> !$isunknown(m_tag));

  c_output_beat :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) m_valid);

endmodule

bind agc_golay_corr agc_golay_corr_chk #(
    .MAX_LOG2(MAX_LOG2)
) u_agc_golay_corr_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .load     (load),
    .load_word(load_word),
    .load_log2(load_log2),
    .s_valid  (s_valid),
    .s_tag    (s_tag),
    .m_valid  (m_valid),
    .m_tag    (m_tag),
    .m_xc     (m_xc)
);

// Assertions on the FFT engines' block framing and latency.
module agc_fft_chk #(
    parameter LATENCY = 85
) (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    input wire s_first,
    input wire m_valid,
    input wire m_first
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // INPUT FRAMING
  property block_of_64(valid, first);
    @(posedge clk) disable iff (!rst_n || in_reset) valid && first |=> valid [* 63];
  endproperty

  a_input_block :
  assert property (block_of_64(s_valid, s_first))
  else $error("input block shorter than 64 beats");

  // OUTPUT FRAMING AND LATENCY
  a_output_block :
  assert property (block_of_64(m_valid, m_first))
  else $error("output block shorter than 64 beats");

  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) m_first |-> m_valid)
  else $error("first flag without valid");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      s_valid && s_first |-> ##LATENCY m_valid && m_first)
  else $error("block left the engine with the wrong latency");

endmodule

bind agc_fft512 agc_fft_chk u_fft_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_first(s_first),
    .m_valid(m_valid),
    .m_first(m_first)
);

bind agc_ifft512 agc_fft_chk u_fft_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_first(s_first),
    .m_valid(m_valid),
    .m_first(m_first)
);

bind agc_cir_fft agc_fft_chk #(
    .LATENCY(24)
) u_fft_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_first(s_first),
    .m_valid(m_valid),
    .m_first(m_first)
);

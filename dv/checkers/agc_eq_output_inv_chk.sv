`include "agc_defs.vh"

module agc_eq_output_inv_chk #(
    parameter NUM_STREAMS = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fifo_write,
    input logic                   tlast_write,
    input logic [NUM_STREAMS-1:0] fifo_ready,
    input logic                   tok_take,
    input logic                   rec_req,
    input logic                   ended,
    input logic                   term_pending
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // TLASTS AND RECORDS PER TOKEN
  // Every stream gets one TLAST word per frame, written either with the frame's last
  // block or as a terminator, and every token taken requests one record.
  int tlast_words;
  int tokens_taken;
  int records;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tlast_words  <= 0;
      tokens_taken <= 0;
      records      <= 0;
    end else begin
      if (fifo_write && tlast_write) tlast_words <= tlast_words + 1;
      if (tok_take) tokens_taken <= tokens_taken + 1;
      if (rec_req) records <= records + 1;
    end
  end

  a_tlast_per_token :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      tlast_words == tokens_taken + int'(ended && !term_pending));
  a_record_per_token :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) records + int'(rec_req) == tokens_taken);
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fifo_write |-> (&fifo_ready));

endmodule

bind agc_eq_output agc_eq_output_inv_chk #(
    .NUM_STREAMS(NUM_STREAMS)
) u_agc_eq_output_inv_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fifo_write  (fifo_write),
    .tlast_write (tlast_write),
    .fifo_ready  (fifo_ready),
    .tok_take    (tok_take),
    .rec_req     (rec_req),
    .ended       (ended_reg),
    .term_pending(term_pending_reg)
);

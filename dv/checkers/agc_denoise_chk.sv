`include "agc_defs.vh"

module agc_denoise_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           6:0] cfg_len,
    input logic                  s_cir_valid,
    input logic                  s_cir_first,
    input logic                  s_cir_last,
    input logic [`AGC_CTX_W-1:0] s_cir_ctx,
    input logic                  m_cir_valid,
    input logic                  m_cir_first,
    input logic                  m_cir_last,
    input logic [`AGC_CTX_W-1:0] m_cir_ctx,
    input logic                  beat_good,
    input logic [           4:0] wr_ptr_reg,
    input logic [           4:0] rd_ptr_reg,
    input logic                  write,
    input logic [           1:0] lambda_count_reg,
    input logic                  lambda_push,
    input logic                  lambda_pop
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int DEPTH = 16;
  localparam int MIN_LAST_GAP = 5;

  wire in_error = s_cir_ctx[`AGC_REC_ERROR] != `AGC_ERR_NONE;
  wire out_error = m_cir_ctx[`AGC_REC_ERROR] != `AGC_ERR_NONE;
  wire good_last = s_cir_valid && s_cir_last && beat_good;

  // BEATS LEFT AND SPACING
  logic [3:0] beats_left_reg;
  logic [7:0] since_good_last_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left_reg <= 4'd0;
      since_good_last_reg <= 8'hFF;
    end else begin
      if (s_cir_valid) begin
        beats_left_reg <= s_cir_first ? 4'((cfg_len + 7'd7) >> 3) - 4'd1 : beats_left_reg - 4'd1;
      end
      if (good_last) begin
        since_good_last_reg <= 8'd1;
      end else if (since_good_last_reg != 8'hFF) begin
        since_good_last_reg <= since_good_last_reg + 8'd1;
      end
    end
  end

  // INPUT BURSTS
  a_in_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_cir_first |-> s_cir_valid);
  a_in_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_cir_last |-> s_cir_valid);
  a_in_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (s_cir_valid && !s_cir_last) |=> (s_cir_valid && !s_cir_first));
  a_in_starts_first :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (s_cir_valid && s_cir_last) |=> (!s_cir_valid || s_cir_first));
  a_in_error_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (s_cir_valid && s_cir_first && in_error) |-> s_cir_last);
  a_len_range :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (s_cir_valid && s_cir_first && !in_error) |-> (cfg_len >= 7'd1 && cfg_len <= 7'd64));
  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (s_cir_valid && s_cir_first && !in_error) |-> (s_cir_last == (cfg_len <= 7'd8)));
  a_burst_end :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (s_cir_valid && !s_cir_first && beat_good) |-> (s_cir_last == (beats_left_reg == 4'd1)));
  a_good_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      good_last |-> (since_good_last_reg >= 8'(MIN_LAST_GAP)));

  // BUFFERS
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      write |-> (5'(wr_ptr_reg - rd_ptr_reg) < 5'(DEPTH)));
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      lambda_push |-> (lambda_count_reg != 2'd2 || lambda_pop));
  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) lambda_pop |-> (lambda_count_reg != 2'd0));

  // OUTPUT BURSTS
  a_out_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) m_cir_first |-> m_cir_valid);
  a_out_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) m_cir_last |-> m_cir_valid);
  a_out_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (m_cir_valid && !m_cir_last) |=> (m_cir_valid && !m_cir_first));
  a_out_error_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (m_cir_valid && m_cir_first && out_error) |-> m_cir_last);
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(
      {m_cir_valid, m_cir_first, m_cir_last}
  ));

  // BEAT ORDER
  // Every input beat leaves once, in order, with its first and last flags and its frame.
  logic [33:0] beats[$];  // first, last, frame number
  logic        out_burst;
  logic        order_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats.delete();
      out_burst <= 1'b0;
    end else begin
      if (m_cir_valid && beats.size() > 0) void'(beats.pop_front());
      if (s_cir_valid) beats.push_back({s_cir_first, s_cir_last, s_cir_ctx[`AGC_REC_FRAME_NUM]});
      if (m_cir_valid) out_burst <= !m_cir_last;
    end
  end

  always_comb begin
    order_match = 1'b1;
    if (m_cir_valid) begin
      if (beats.size() == 0) begin
        order_match = 1'b0;
      end else if (beats[0] != {m_cir_first, m_cir_last, m_cir_ctx[`AGC_REC_FRAME_NUM]}) begin
        order_match = 1'b0;
      end
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) order_match);
  a_out_first_once :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) m_cir_valid |-> (m_cir_first == !out_burst));

  c_queue_full :
  cover property (@(posedge clk) lambda_count_reg == 2'd2);
  c_error_behind_burst :
  cover property (@(posedge clk)
      $past(rst_n) && m_cir_valid && m_cir_first && out_error && !$past(m_cir_last));

endmodule

bind agc_denoise agc_denoise_chk u_agc_denoise_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_len         (cfg_len),
    .s_cir_valid     (s_cir_valid),
    .s_cir_first     (s_cir_first),
    .s_cir_last      (s_cir_last),
    .s_cir_ctx       (s_cir_ctx),
    .m_cir_valid     (m_cir_valid),
    .m_cir_first     (m_cir_first),
    .m_cir_last      (m_cir_last),
    .m_cir_ctx       (m_cir_ctx),
    .beat_good       (beat_good),
    .wr_ptr_reg      (wr_ptr_reg),
    .rd_ptr_reg      (rd_ptr_reg),
    .write           (p_valid_reg),
    .lambda_count_reg(lambda_count_reg),
    .lambda_push     (lambda_push),
    .lambda_pop      (lambda_pop)
);

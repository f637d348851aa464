// Assertions on the back end's queues, admission and output framing.
module agc_fft_weights_chk #(
    parameter BUF_BEATS = 256,
    parameter SLOTS     = 8
) (
    input wire       clk,
    input wire       rst_n,
    input wire       eqb_valid,
    input wire       eqb_first,
    input wire       eqb_last,
    input wire       term_valid,
    input wire       blk_admit,
    input wire [5:0] blk_admit_beats,
    input wire [9:0] eq_room_beats,
    input wire       fe_ctx_valid,
    input wire [3:0] tab_count,
    input wire       desc_push,
    input wire       desc_ready,
    input wire       token_push,
    input wire       token_ready,
    input wire       wr_commit,
    input wire [9:0] occupancy,
    input wire       out_block0,
    input wire       beta_ready
);

  // OUTPUT FRAMING
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(eqb_valid && term_valid))
  else $error("bins and terminator in one cycle");

  a_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      eqb_valid && eqb_first |=> eqb_valid [* 62] ##1 eqb_valid && eqb_last)
  else $error("equalized block not 64 consecutive beats");

  // ADMISSION
  a_admit_room :
  assert property (@(posedge clk) disable iff (!rst_n) blk_admit |-> $past(
      eq_room_beats
  ) >= {4'd0, blk_admit_beats})
  else $error("block admitted without room");

  a_admit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) blk_admit |=> !blk_admit [* 63])
  else $error("blocks admitted closer than a block apart");

  // QUEUES
  a_table :
  assert property (@(posedge clk) disable iff (!rst_n) fe_ctx_valid |-> tab_count < SLOTS)
  else $error("frame table full at a descriptor");

  a_desc_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_ready)
  else $error("descriptor queue overflow");

  a_token_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) token_push |-> token_ready)
  else $error("token queue overflow");

  a_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) wr_commit |-> occupancy < BUF_BEATS)
  else $error("block buffer written past its depth");

  // BIAS READY FOR BLOCK 0
  reg block0_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      block0_reg <= 1'b0;
    end else if (eqb_valid && eqb_first) begin
      block0_reg <= out_block0;
    end
  end

  a_beta :
  assert property (@(posedge clk) disable iff (!rst_n)
      eqb_valid && eqb_last && block0_reg |-> beta_ready)
  else $error("bias reciprocal not ready at the end of block 0");

endmodule

bind agc_fft_weights agc_fft_weights_chk #(
    .BUF_BEATS(64 * BUF_BLOCKS)
) u_fft_weights_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .eqb_valid      (eqb_valid),
    .eqb_first      (eqb_first),
    .eqb_last       (eqb_last),
    .term_valid     (term_valid),
    .blk_admit      (blk_admit),
    .blk_admit_beats(blk_admit_beats),
    .eq_room_beats  (eq_room_beats),
    .fe_ctx_valid   (fe_ctx_valid),
    .tab_count      (u_control.tab_count_reg),
    .desc_push      (u_control.desc_push),
    .desc_ready     (u_control.desc_ready),
    .token_push     (u_control.token_push),
    .token_ready    (u_control.token_ready),
    .wr_commit      (u_control.wr_commit),
    .occupancy      (10'(u_control.occupancy)),
    .out_block0     (out_block0),
    .beta_ready     (beta_ready)
);

// Assertions on the back end's queues, admission and output framing.
module agc_fft_weights_chk #(
    parameter BUF_BEATS = 256,
    parameter SLOTS     = 8
) (
    input wire         clk,
    input wire         rst_n,
    input wire         eqb_valid,
    input wire         eqb_first,
    input wire         eqb_last,
    input wire         term_valid,
    input wire         blk_admit,
    input wire [  5:0] blk_admit_beats,
    input wire [  9:0] eq_room_beats,
    input wire         fe_ctx_valid,
    input wire [  3:0] tab_count,
    input wire         desc_push,
    input wire         desc_ready,
    input wire [  3:0] desc_count,
    input wire         cir_valid,
    input wire [127:0] cir_fill,
    input wire         token_push,
    input wire         token_ready,
    input wire         wr_commit,
    input wire [  9:0] occupancy,
    input wire         out_block0,
    input wire         beta_ready,
    input wire         blk_rd_start,
    input wire         edge_wr_en,
    input wire [  5:0] edge_wr_addr,
    input wire         w_rd_en,
    input wire [  5:0] w_rd_addr
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // OUTPUT FRAMING
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(eqb_valid && term_valid))
  else $error("bins and terminator in one cycle");

  a_block :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      eqb_valid && eqb_first |=> eqb_valid [* 62] ##1 eqb_valid && eqb_last)
  else $error("equalized block not 64 consecutive beats");

  // ADMISSION
  a_admit_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && blk_admit |-> $past(
      eq_room_beats
  ) >= {4'd0, blk_admit_beats})
  else $error("block admitted without room");

  a_admit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) blk_admit |=> !blk_admit [* 63])
  else $error("blocks admitted closer than a block apart");

  // QUEUES
  a_table :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fe_ctx_valid |-> tab_count < SLOTS)
  else $error("frame table full at a descriptor");

  a_desc_fifo :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) desc_push |-> desc_ready)
  else $error("descriptor queue overflow");

  a_desc_table :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= tab_count)
  else $error("more descriptors queued than frame table entries");

  // The queue does not keep the record fields that the equalizer fills.
  a_desc_unfilled :
  assert property (@(posedge clk) disable iff (!rst_n) cir_valid |-> cir_fill == 128'd0)
  else $error("CIR burst with equalizer record fields set");

  a_token_fifo :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) token_push |-> token_ready)
  else $error("token queue overflow");

  a_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) wr_commit |-> occupancy < BUF_BEATS)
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
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      eqb_valid && eqb_last && block0_reg |-> beta_ready)
  else $error("bias reciprocal not ready at the end of block 0");

  // BAND-EDGE W MEMORY ORDER
  // Passes and block reads are counted from word 0. A word must hold the pass of the block
  // that reads it, so a late write or an early overwrite by the next block's pass fails.
  // A pass's first word follows its issue by 52 or 83 cycles, so the next block may
  // already be issued.
  reg [15:0] issue_count_reg;
  reg [15:0] write_pass_reg;
  reg [15:0] read_pass_reg;
  reg [15:0] word_pass_reg[0:63];
  wire [15:0] write_pass_now = write_pass_reg + {15'd0, edge_wr_en && (edge_wr_addr == 6'd0)};
  wire [15:0] read_pass_now = read_pass_reg + {15'd0, w_rd_en && (w_rd_addr == 6'd0)};

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_count_reg <= 16'd0;
      write_pass_reg  <= 16'd0;
      read_pass_reg   <= 16'd0;
    end else begin
      issue_count_reg <= issue_count_reg + {15'd0, blk_rd_start};
      write_pass_reg  <= write_pass_now;
      read_pass_reg   <= read_pass_now;
    end
  end

  always @(posedge clk) begin
    if (edge_wr_en) begin
      word_pass_reg[edge_wr_addr] <= write_pass_now;
    end
  end

  a_edge_written :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      w_rd_en |-> word_pass_reg[w_rd_addr] == read_pass_now)
  else $error("band-edge word %0d read with the weights of another block", w_rd_addr);

  a_edge_collision :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      !(edge_wr_en && w_rd_en && (edge_wr_addr == w_rd_addr)))
  else $error("band-edge word written and read in one cycle");

  a_edge_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      edge_wr_en && (edge_wr_addr == 6'd0) |->
      (write_pass_now == issue_count_reg) || (write_pass_now + 16'd1 == issue_count_reg))
  else $error("band-edge pass without its block's issue");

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
    .desc_count     (u_control.desc_count),
    .cir_valid      (cir_valid),
    .cir_fill       (cir_ctx[447:320]),
    .token_push     (u_control.token_push),
    .token_ready    (u_control.token_ready),
    .wr_commit      (u_control.wr_commit),
    .occupancy      (10'(u_control.occupancy)),
    .out_block0     (out_block0),
    .beta_ready     (beta_ready),
    .blk_rd_start   (blk_rd_start),
    .edge_wr_en     (edge_wr_en),
    .edge_wr_addr   (edge_wr_addr),
    .w_rd_en        (w_rd_en),
    .w_rd_addr      (w_rd_addr)
);

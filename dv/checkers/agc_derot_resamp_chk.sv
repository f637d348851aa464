`include "agc_defs.vh"

module agc_derot_resamp_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_valid,
    input logic [`AGC_IDX_W-1:0] s_tag,
    input logic                  m_valid,
    input logic [`AGC_IDX_W-1:0] m_tag,
    input logic                  m_ins,
    input logic                  m_del,
    input logic                  buf_valid,
    input logic                  buf_restart,
    input logic                  buf_push,
    input logic                  buf_dropped,
    input logic                  emit,
    input logic                  skip,
    input logic [           5:0] shift,
    input logic                  ins,
    input logic                  del,
    input logic [           5:0] fill,
    input logic [           5:0] fifo_count,
    input logic                  rate_load,
    input logic                  frac_load,
    input logic                  hold_load,
    input logic                  load_at,
    input logic [`AGC_IDX_W-1:0] load_chip,
    input logic                  grid_load,
    input logic [`AGC_IDX_W-1:0] grid_chip,
    input logic [`AGC_IDX_W-1:0] chip,
    input logic                  held,
    input logic                  emit_held,
    input logic                  due,
    input logic [          27:0] mu,
    input logic [          15:0] emit_drift
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int LANES = `AGC_LANES;
  localparam int NEED = 13;
  localparam int NEED_HELD = 14;
  localparam int WINDOW = 32;
  localparam int FARROW_LATENCY = 4;

  // SAMPLE ACCOUNTS SINCE THE LAST RESTART
  longint written;
  longint consumed;
  longint skipped;
  longint dropped;
  longint produced;
  longint insertions;
  longint deletions;
  logic have_output;
  logic realigned;
  logic [31:0] last_output_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      written    <= 0;
      consumed   <= 0;
      skipped    <= 0;
      dropped    <= 0;
      produced   <= 0;
      insertions <= 0;
      deletions  <= 0;
    end else if (buf_valid && buf_restart) begin
      written    <= LANES;
      consumed   <= 0;
      skipped    <= 0;
      dropped    <= 0;
      produced   <= 0;
      insertions <= 0;
      deletions  <= 0;
    end else begin
      written    <= written + (buf_valid ? LANES : 0);
      consumed   <= consumed + (emit ? shift : 0);
      skipped    <= skipped + (skip ? shift : 0);
      dropped    <= dropped + (buf_dropped ? LANES : 0);
      produced   <= produced + (emit ? LANES : 0);
      insertions <= insertions + (emit && ins ? 1 : 0);
      deletions  <= deletions + (emit && del ? 1 : 0);
    end
  end

  // Output samples equal consumed input samples plus insertions minus deletions.
  a_slip_balance :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) produced == consumed + insertions - deletions);

  // Every sample written is consumed, skipped at a realignment, dropped at an overflow or held.
  a_buffer_balance :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      written == consumed + skipped + dropped + fill + LANES * fifo_count);

  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fill <= WINDOW);

  a_emit_needs_window :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) emit |-> fill >= NEED);

  a_take_range :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      emit |-> (shift == (ins ? 7 : (del ? 9 : 8)) && !(ins && del)));

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) buf_dropped |-> buf_push && fifo_count == 32);

  // HELD MODE
  // The checker keeps its own copy of the grid and of the staged chip, with the loads of a
  // cycle taken after its restart or emit.
  logic grid_set;
  logic [31:0] grid;
  logic staged;
  logic [31:0] staged_chip;
  logic restart;
  logic [31:0] grid_ahead;
  logic [31:0] grid_reached;
  logic [31:0] staged_reached;
  logic slip_beat;
  logic staged_due;

  assign restart = buf_valid && buf_restart;
  assign grid_ahead = grid - 32'd1 - chip;
  assign grid_reached = chip - (grid - 32'd8);
  assign slip_beat = grid_set && !grid_reached[31] && grid_ahead[8:0] < 9'd8;
  assign staged_reached = chip - staged_chip;
  assign staged_due = staged && !staged_reached[31];

  always @(posedge clk) begin
    if (!rst_n) begin
      grid_set <= 1'b0;
      staged   <= 1'b0;
    end else begin
      if (restart) grid_set <= 1'b0;
      if (grid_load) begin
        grid_set <= 1'b1;
        grid     <= grid_chip;
      end
      if (restart || (emit && due)) staged <= 1'b0;
      if (load_at && (rate_load || frac_load || hold_load)) begin
        staged      <= 1'b1;
        staged_chip <= load_chip;
      end
    end
  end

  // staged loads act at the first emit at or after their chip, and at no other
  a_staged_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) emit |-> due == staged_due);

  // a held emit slips only on the beat that holds the last chip before a grid point
  a_held_slip_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) emit && emit_held && (ins || del) |-> slip_beat);

  a_held_needs_window :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) emit && emit_held |-> fill >= NEED_HELD);

  // the Farrow phase stands still from the entry beat until the next restart
  a_held_phase_constant :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (held || (emit && emit_held)) && !restart |=>
      mu == $past(
      mu
  ));

  a_free_no_drift :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) emit && !emit_held |-> emit_drift == 16'd0);

  a_restart_leaves_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) restart && !(hold_load && !load_at) |=> !held);

  c_held_insertion :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) emit && emit_held && ins);

  c_held_deletion :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) emit && emit_held && del);

  c_staged_entry :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) emit && due && emit_held && !held);

  // INPUT CONTRACT
  logic        have_input;
  logic [31:0] last_input_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      have_input <= 1'b0;
    end else if (s_valid) begin
      have_input     <= 1'b1;
      last_input_tag <= s_tag;
    end
  end

  a_input_tags_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (s_valid && have_input) |-> s_tag == last_input_tag + LANES);

  // OUTPUT
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(m_valid));

  a_output_latency :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) emit |-> ##FARROW_LATENCY m_valid);

  // Tags step by one beat except after a realignment or a restart.
  always @(posedge clk) begin
    if (!rst_n) begin
      have_output <= 1'b0;
      realigned   <= 1'b0;
    end else begin
      if (skip || (buf_valid && buf_restart) || (buf_valid && fill == 0)) realigned <= 1'b1;
      else if (emit) realigned <= 1'b0;
      if (m_valid) begin
        have_output     <= 1'b1;
        last_output_tag <= m_tag;
      end
    end
  end

  a_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (emit && !realigned) ##FARROW_LATENCY m_valid |-> have_output && m_tag == last_output_tag + LANES);

  c_insertion :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) m_valid && m_ins);

  c_deletion :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) m_valid && m_del);

  c_bubble_after_deletion :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) emit && del ##1 !emit);

endmodule

bind agc_derot_resamp agc_derot_resamp_chk u_agc_derot_resamp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_tag      (s_tag),
    .m_valid    (m_valid),
    .m_tag      (m_tag),
    .m_ins      (m_ins),
    .m_del      (m_del),
    .buf_valid  (u_buffer.s_valid),
    .buf_restart(u_buffer.s_restart),
    .buf_push   (u_buffer.push),
    .buf_dropped(u_buffer.push && !u_buffer.fifo_s_ready),
    .emit       (u_buffer.emit_now),
    .skip       (u_buffer.skip_now),
    .shift      (u_buffer.shift),
    .ins        (u_buffer.ins_now),
    .del        (u_buffer.del_now),
    .fill       (u_buffer.fill_reg),
    .fifo_count (u_buffer.fifo_count),
    .rate_load  (rate_load),
    .frac_load  (frac_load),
    .hold_load  (hold_load),
    .load_at    (load_at),
    .load_chip  (load_chip),
    .grid_load  (grid_load),
    .grid_chip  (grid_chip),
    .chip       (u_buffer.chip_reg),
    .held       (u_buffer.held_reg),
    .emit_held  (u_buffer.emit_held_reg),
    .due        (u_buffer.due_reg),
    .mu         (u_buffer.mu_reg),
    .emit_drift (u_buffer.emit_drift)
);

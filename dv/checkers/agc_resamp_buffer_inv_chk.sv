`include "agc_defs.vh"

module agc_resamp_buffer_inv_chk (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_valid,
    input logic                          s_restart,
    input logic [`AGC_RESAMP_BEAT_W-1:0] s_data,
    input logic                          dropped,
    input logic                          emit,
    input logic                          skip,
    input logic [                   5:0] shift,
    input logic [                   5:0] take,
    input logic                          ins,
    input logic                          del,
    input logic                          emit_held,
    input logic [                   5:0] fill,
    input logic [                   5:0] fifo_count,
    input logic                          fifo_valid,
    input logic [`AGC_RESAMP_BEAT_W-1:0] fifo_data,
    input logic [       32*2*`AGC_RESAMP_GW-1:0] window,
    input logic [                   1:0] offset,
    input logic                          slip_shift,
    input logic [                   2:0] slip_lane,
    input logic [     `AGC_LANES*2*5-1:0] taps
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int GS = 2 * `AGC_RESAMP_GW;
  localparam int LANES = `AGC_LANES;

  wire restart = s_valid && s_restart;

  // REFERENCE SAMPLE QUEUE
  // Every sample accepted since the restart and not yet taken or skipped, oldest
  // first. The window holds its front and the FIFO the rest, in the same order.
  logic [GS-1:0] samples[$];

  // BALANCE PER RESTART
  int samples_in;
  int samples_taken;
  int samples_skipped;
  int chips_out;
  int insertions;
  int deletions;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples.delete();
      samples_in      <= 0;
      samples_taken   <= 0;
      samples_skipped <= 0;
      chips_out       <= 0;
      insertions      <= 0;
      deletions       <= 0;
    end else if (restart) begin
      samples.delete();
      for (int lane = 0; lane < LANES; lane++) samples.push_back(s_data[lane*GS+:GS]);
      samples_in      <= LANES;
      samples_taken   <= 0;
      samples_skipped <= 0;
      chips_out       <= 0;
      insertions      <= 0;
      deletions       <= 0;
    end else begin
      for (int n = 0; n < int'(shift) && samples.size() > 0; n++) void'(samples.pop_front());
      if (s_valid && !dropped) begin
        for (int lane = 0; lane < LANES; lane++) samples.push_back(s_data[lane*GS+:GS]);
        samples_in <= samples_in + LANES;
      end
      if (emit) begin
        samples_taken <= samples_taken + int'(take);
        chips_out     <= chips_out + LANES;
        insertions    <= insertions + int'(ins);
        deletions     <= deletions + int'(del);
      end
      if (skip) samples_skipped <= samples_skipped + int'(shift);
    end
  end

  // WINDOW AND FIFO AGAINST THE QUEUE
  logic          window_match;
  logic          fifo_match;
  logic [GS-1:0] expected;
  int            place;

  always_comb begin
    window_match = (samples.size() == int'(fill) + LANES * int'(fifo_count));
    for (int entry = 0; entry < 32; entry++) begin
      if (entry < int'(fill) && entry < samples.size()) begin
        expected = samples[entry];
        if (window[entry*GS+:GS] != expected) window_match = 1'b0;
      end
    end
    fifo_match = 1'b1;
    if (fifo_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        place = int'(fill) + lane;
        if (place >= samples.size()) begin
          fifo_match = 1'b0;
        end else begin
          expected = samples[place];
          if (fifo_data[lane*GS+:GS] != expected) fifo_match = 1'b0;
        end
      end
    end
  end

  a_chip_balance :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      chips_out == samples_taken + insertions - deletions);
  a_sample_balance :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      samples_in == samples_taken + samples_skipped + int'(fill) + LANES * int'(fifo_count));
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      emit |-> (take == (ins ? 6'd7 : (del ? 6'd9 : 6'd8))) && !(ins && del));
  a_emit_fill :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      emit |-> fill >= (emit_held ? 6'd14 : 6'd13));
  a_window_samples :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) window_match);
  a_fifo_samples :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fifo_match);

  // TAP SELECTS
  // The I and Q copies of a lane's select must agree, and both must be the one-hot
  // offset that the phase and the slip lane of the registered emit state give.
  localparam int TAPS = 5;

  logic copies_match;
  logic selects_match;
  int   lane_offset;

  always_comb begin
    copies_match  = 1'b1;
    selects_match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_offset = int'($signed(offset));
      if (slip_shift && int'(slip_lane) < lane) lane_offset += ins ? -1 : 1;
      if (taps[lane*2*TAPS+:TAPS] != taps[(lane*2+1)*TAPS+:TAPS]) copies_match = 1'b0;
      if (lane_offset < -2 || lane_offset > 2 ||
          taps[lane*2*TAPS+:TAPS] != TAPS'(1 << (lane_offset + 2))) begin
        selects_match = 1'b0;
      end
    end
  end

  a_tap_copies :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) copies_match);
  a_tap_select :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) selects_match);

endmodule

bind agc_resamp_buffer agc_resamp_buffer_inv_chk u_agc_resamp_buffer_inv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .s_restart (s_restart),
    .s_data    (s_data),
    .dropped   (push && !fifo_s_ready),
    .emit      (emit_now),
    .skip      (skip_now),
    .shift     (shift),
    .take      (take),
    .ins       (ins_now),
    .del       (del_now),
    .emit_held (emit_held_reg),
    .fill      (fill_reg),
    .fifo_count(fifo_count),
    .fifo_valid(fifo_m_valid),
    .fifo_data (fifo_m_data),
    .window    (window_reg),
    .offset    (emit_offset),
    .slip_shift(emit_shift),
    .slip_lane (emit_lane),
    .taps      (emit_taps)
);

// Sample balance and sample identity through the resampler's window and beat FIFO.
`include "agc_defs.vh"

module resamp_buffer_props #(
    parameter bit SAMPLES = 1,  // sample identity in the window and the FIFO
    parameter bit TRACK   = 0,  // identity of one sample picked by a free input
    parameter int LABEL_W = 10
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_valid,
    input logic [        `AGC_IDX_W-1:0] s_tag,
    input logic                          s_restart,
    input logic                          rate_load,
    input logic [                  23:0] rate,
    input logic                          frac_load,
    input logic [                  15:0] frac,
    input logic                          hold_load,
    input logic [                  29:0] hold_drift,
    input logic                          load_at,
    input logic [        `AGC_IDX_W-1:0] load_chip,
    input logic                          grid_load,
    input logic [        `AGC_IDX_W-1:0] grid_chip,
    input logic                          align_load,
    input logic [                   2:0] align_phase,
    input logic [`AGC_RESAMP_BEAT_W-1:0] s_free,     // sample bits above the label
    input logic                          pick,       // free choice of the tracked sample
    input logic [                   2:0] pick_lane
);

  localparam int GS = 2 * `AGC_RESAMP_GW;
  localparam int LANES = `AGC_LANES;
  localparam int WINDOW = 32;
  localparam int FIFO_DEPTH = 32;

  // LABELLED SAMPLES
  // The low bits of every sample carry its number in the input stream, so a window entry
  // names the sample it holds. Ten bits tell apart every sample that the window and the
  // FIFO can hold (at most 296), and the balance below counts them exactly.
  logic [`AGC_RESAMP_BEAT_W-1:0] s_data;
  logic [LABEL_W-1:0]            label_next = '0;

  always_comb begin
    s_data = s_free;
    for (int lane = 0; lane < LANES; lane++) begin
      s_data[lane*GS+:LABEL_W] = label_next + LABEL_W'(lane);
    end
  end

  always_ff @(posedge clk) begin
    if (s_valid) label_next <= label_next + LABEL_W'(LANES);
  end

  logic                           emit_valid;
  logic [         `AGC_IDX_W-1:0] emit_tag;
  logic [14*GS-1:0]               emit_window;
  logic [                    1:0] emit_offset;
  logic [                   11:0] emit_mu;
  logic                           emit_ins;
  logic                           emit_del;
  logic                           emit_shift;
  logic [                    2:0] emit_lane;
  logic [                   15:0] emit_drift;
  logic                           overflow;

  agc_resamp_buffer dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_tag      (s_tag),
      .s_restart  (s_restart),
      .s_data     (s_data),
      .rate_load  (rate_load),
      .rate       (rate),
      .frac_load  (frac_load),
      .frac       (frac),
      .hold_load  (hold_load),
      .hold_drift (hold_drift),
      .load_at    (load_at),
      .load_chip  (load_chip),
      .grid_load  (grid_load),
      .grid_chip  (grid_chip),
      .align_load (align_load),
      .align_phase(align_phase),
      .emit_valid (emit_valid),
      .emit_tag   (emit_tag),
      .emit_window(emit_window),
      .emit_offset(emit_offset),
      .emit_mu    (emit_mu),
      .emit_ins   (emit_ins),
      .emit_del   (emit_del),
      .emit_shift (emit_shift),
      .emit_lane  (emit_lane),
      .emit_drift (emit_drift),
      .overflow   (overflow)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // INPUT RULES
  // Tags step by 8 per valid beat. A beat is never offered to a full FIFO: such a beat
  // is dropped by design and flagged by overflow, which the last property covers.
  logic                  tag_known;
  logic [`AGC_IDX_W-1:0] tag_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_known <= 1'b0;
    end else if (s_valid) begin
      tag_known <= 1'b1;
      tag_next  <= s_tag + `AGC_IDX_W'(LANES);
    end
  end

  always_comb begin
    if (rst_n && s_valid && tag_known) begin
      assume (s_tag == tag_next);
    end
    if (rst_n) begin
      assume (!(dut.push && !dut.fifo_s_ready));
    end
  end

  // SHADOW COUNTS
  // Counted per restart, modulo 2^16.
  logic [15:0] samples_in;
  logic [15:0] samples_taken;  // left the window front by an emit
  logic [15:0] samples_skipped;
  logic [15:0] chips_out;
  logic [15:0] insertions;
  logic [15:0] deletions;

  wire restart = s_valid && s_restart;
  wire emit_now = dut.emit_now;
  wire skip_now = dut.skip_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples_in      <= 16'd0;
      samples_taken   <= 16'd0;
      samples_skipped <= 16'd0;
      chips_out       <= 16'd0;
      insertions      <= 16'd0;
      deletions       <= 16'd0;
    end else if (restart) begin
      samples_in      <= 16'(LANES);
      samples_taken   <= 16'd0;
      samples_skipped <= 16'd0;
      chips_out       <= 16'd0;
      insertions      <= 16'd0;
      deletions       <= 16'd0;
    end else begin
      if (s_valid) begin
        samples_in <= samples_in + 16'(LANES);
      end
      if (emit_now) begin
        samples_taken <= samples_taken + 16'(dut.take);
        chips_out     <= chips_out + 16'(LANES);
        insertions    <= insertions + 16'(emit_ins);
        deletions     <= deletions + 16'(emit_del);
      end
      if (skip_now) begin
        samples_skipped <= samples_skipped + 16'(dut.delta);
      end
    end
  end

  wire [15:0] fifo_samples = 16'(dut.fifo_count) * 16'(LANES);

  // Label of window entry 0, moved with every shift as base is
  logic [LABEL_W-1:0] label_base;

  always_ff @(posedge clk) begin
    if (restart || dut.first_beat) label_base <= label_next;
    else label_base <= label_base + LABEL_W'(dut.shift);
  end
  wire [`AGC_IDX_W-1:0] next_sample = dut.base_reg + `AGC_IDX_W'(dut.fill_reg);

  // PROPERTIES
  always_comb begin
    if (reset_seen && rst_n) begin
      // chips out equal samples taken plus insertions minus deletions
      assert (chips_out == samples_taken + insertions - deletions);
      assert (!emit_now || (emit_ins && !emit_del && dut.take == 6'd7) ||
              (emit_del && !emit_ins && dut.take == 6'd9) ||
              (!emit_ins && !emit_del && dut.take == 6'd8));

      // every sample in is taken, skipped, in the window or in the FIFO
      assert (samples_in == samples_taken + samples_skipped + 16'(dut.fill_reg) + fifo_samples);

      // the window holds consecutive samples from base, and the FIFO the ones after them
      for (int entry = 0; entry < WINDOW; entry++) begin
        if (SAMPLES && 6'(entry) < dut.fill_reg) begin
          assert (dut.window_reg[entry*GS+:LABEL_W] == label_base + LABEL_W'(entry));
        end
      end
      if (SAMPLES && tag_known) begin
        assert (label_next == label_base + LABEL_W'(dut.fill_reg) + LABEL_W'(fifo_samples));
      end
      if (tag_known) begin
        assert (tag_next == next_sample + `AGC_IDX_W'(fifo_samples));
      end else begin
        assert (dut.fill_reg == 6'd0 && dut.fifo_count == 6'd0 && samples_in == 16'd0);
        assert (samples_taken == 16'd0 && samples_skipped == 16'd0);
      end

      // an emit reads only valid entries
      assert (!emit_now || dut.fill_reg >= 6'd13);
      assert (!(emit_now && dut.emit_held_reg) || dut.fill_reg >= 6'd14);
      assert (dut.fill_reg <= 6'(WINDOW));
    end
  end

  // FIFO CONTENTS
  // Head register, skid register, the read in flight and the RAM, in that order, hold
  // consecutive beats that start at the sample after the window.
  wire       out_valid = dut.u_fifo.out_valid_reg;
  wire       skid_valid = dut.u_fifo.skid_valid_reg;
  wire       pending = dut.u_fifo.rd_pending_reg;
  wire [5:0] wr_ptr = dut.u_fifo.wr_ptr_reg;
  wire [5:0] rd_ptr = dut.u_fifo.rd_ptr_reg;
  wire [5:0] ram_beats = wr_ptr - rd_ptr;
  wire [1:0] stage_beats = 2'(out_valid) + 2'(skid_valid);

  // Labels are compared modulo 2^10, so the sums stay ten bits wide.
  wire [LABEL_W-1:0] next_label = label_base + LABEL_W'(dut.fill_reg);

  function automatic logic beat_is(input logic [`AGC_RESAMP_BEAT_W-1:0] beat,
                                   input logic [LABEL_W-1:0] first);
    beat_is = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat[lane*GS+:LABEL_W] != first + LABEL_W'(lane)) beat_is = 1'b0;
    end
  endfunction

  always_comb begin
    if (reset_seen && rst_n) begin
      assert (6'(dut.fifo_count) == 6'(stage_beats) + 6'(pending) + ram_beats);
      assert (dut.fifo_count <= 6'(FIFO_DEPTH));
      assert (ram_beats <= 6'(FIFO_DEPTH));
      assert (!(skid_valid && !out_valid));
      assert (3'(out_valid) + 3'(skid_valid) + 3'(pending) <= 3'd2);
      if (SAMPLES && out_valid) begin
        assert (beat_is(dut.u_fifo.out_data_reg, next_label));
      end
      if (SAMPLES && skid_valid) begin
        assert (beat_is(dut.u_fifo.skid_data_reg, next_label + LABEL_W'(LANES)));
      end
      if (SAMPLES && pending) begin
        assert (beat_is(dut.u_fifo.u_ram.rd_data, next_label + LABEL_W'({stage_beats, 3'd0})));
      end
    end
  end

  // Each RAM word is checked at its own address, so no word is selected by a pointer.
  for (genvar address = 0; address < FIFO_DEPTH; address++) begin : g_word
    wire [4:0] offset = 5'(address) - rd_ptr[4:0];
    wire [LABEL_W-1:0] first = next_label +
        LABEL_W'({6'(stage_beats) + 6'(pending) + 6'(offset), 3'd0});

    always_comb begin
      if (SAMPLES && reset_seen && rst_n && ({1'b0, offset} < ram_beats)) begin
        assert (beat_is(dut.u_fifo.u_ram.mem[address], first));
      end
    end
  end

  // TRACKED SAMPLE
  // One sample, picked by a free input at its beat, is followed by its index. While it is
  // in the window it must sit at entry index - base, and while it is in the FIFO in the
  // beat and lane that follow the window. Every sample can be picked, so no sample is
  // lost, duplicated or moved. The window and the FIFO move whole samples and never look
  // at their bits, so the lowest bit of the free sample data tells any two apart.
  logic                  tracking;
  logic [`AGC_IDX_W-1:0] tracked_index;
  logic                  tracked_value;

  wire [`AGC_IDX_W-1:0] place = tracked_index - dut.base_reg;
  wire                  in_window = place < `AGC_IDX_W'(dut.fill_reg);
  wire                  leaves = in_window && place < `AGC_IDX_W'(dut.shift);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if ((restart || !tracking) && s_valid) begin
      tracking      <= pick;
      tracked_index <= s_tag + `AGC_IDX_W'(pick_lane);
      tracked_value <= s_data[pick_lane*GS];
    end else if (restart || leaves) begin
      tracking <= 1'b0;
    end
  end

  wire [`AGC_IDX_W-1:0] fifo_place = place - `AGC_IDX_W'(dut.fill_reg);
  wire [`AGC_IDX_W-1:0] fifo_beat = fifo_place >> 3;
  wire [           2:0] fifo_lane = fifo_place[2:0];
  wire [           2:0] staged_beats = 3'(out_valid) + 3'(skid_valid) + 3'(pending);
  wire [           4:0] ram_address = rd_ptr[4:0] + 5'(fifo_beat) - 5'(staged_beats);

  always_comb begin
    if (TRACK && reset_seen && rst_n && tracking) begin
      assert (place < `AGC_IDX_W'(dut.fill_reg) + `AGC_IDX_W'({dut.fifo_count, 3'd0}));
      if (in_window) begin
        assert (dut.window_reg[place[4:0]*GS] == tracked_value);
      end else if (fifo_beat == 0 && out_valid) begin
        assert (dut.u_fifo.out_data_reg[fifo_lane*GS] == tracked_value);
      end else if (fifo_beat == `AGC_IDX_W'(out_valid) && skid_valid) begin
        assert (dut.u_fifo.skid_data_reg[fifo_lane*GS] == tracked_value);
      end else if (fifo_beat == `AGC_IDX_W'(stage_beats) && pending) begin
        assert (dut.u_fifo.u_ram.rd_data[fifo_lane*GS] == tracked_value);
      end else begin
        assert (fifo_beat >= `AGC_IDX_W'(staged_beats));
        assert (dut.u_fifo.u_ram.mem[ram_address][fifo_lane*GS] == tracked_value);
      end
    end
  end

endmodule

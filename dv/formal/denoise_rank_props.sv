// Counted median ranks of the denoiser's counter bank against the sorted ranks of small bursts.
`include "agc_defs.vh"

module denoise_rank_props #(
    parameter int MAX_LEN = 4,
    parameter bit STAGE1 = 1,
    parameter bit STAGE2 = 1,
    parameter bit SECOND = 0  // a second beat added to the bank
) (
    input logic                    clk,
    input logic [             3:0] len_in,      // taps of the first beat
    input logic [             3:0] len2_in,     // taps of the second beat
    input logic [`AGC_LANES*6-1:0] lane_index,  // free power indices
    input logic [            15:0] gain1
);

  localparam int LANES = `AGC_LANES;
  localparam int PHASE_END = 15;

  // BURST SCHEDULE
  // One beat in cycle 0 with lanes 0 .. L - 1 counted, as the denoiser sends a burst
  // of up to eight taps, or a second beat added in cycle 1, then the eight solve steps.
  logic [3:0] phase = 4'd0;
  logic [3:0] len_reg;
  wire  [3:0] last_beat = SECOND ? 4'd1 : 4'd0;

  always_ff @(posedge clk) begin
    if (phase != 4'(PHASE_END)) begin
      phase <= phase + 4'd1;
    end
    if (phase == 4'd0) begin
      len_reg <= len_in;
    end else if (phase == 4'd1 && SECOND) begin
      len_reg <= len_reg + len2_in;
    end
  end

  always_comb begin
    if (phase == 4'd0) begin
      assume (len_in >= 4'd1 && len_in <= 4'(MAX_LEN));
    end
    if (SECOND && phase == 4'd1) begin
      assume (len2_in >= 4'd1 && 5'(len_reg) + 5'(len2_in) <= 5'(MAX_LEN));
    end
  end

  wire count_en = (phase <= last_beat);
  wire count_clear = (phase == 4'd0);
  wire [3:0] beat_len = (phase == 4'd0) ? len_in : len2_in;
  logic [LANES-1:0] lane_ok;
  logic [7:0] step;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_ok[lane] = count_en && (4'(lane) < beat_len);
    end
    for (int s = 0; s < 8; s++) begin
      step[s] = (phase == last_beat + 4'd1 + 4'(s));
    end
  end

  // Lower median rank of the unit note, floor((L - 1) / 2)
  wire [5:0] rank1 = 6'((len_reg - 4'd1) >> 1);
  logic [31:0] lambda;

  agc_denoise_cir dut (
      .clk        (clk),
      .count_en   (count_en),
      .count_clear(count_clear),
      .lane_ok    (lane_ok),
      .lane_index (lane_index),
      .step       (step),
      .rank1      (rank1),
      .gain1      (gain1),
      .lambda_reg (lambda)
  );

  // RECORDED TAPS
  // Lanes that are not counted get 64, above every index, so they sort to the end.
  localparam int TAPS = SECOND ? 2 * LANES : LANES;
  logic [TAPS-1:0][6:0] tap_index;

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < TAPS; tap++) begin
      if (count_en && phase == 4'(tap / LANES)) begin
        tap_index[tap] <= lane_ok[tap%LANES] ? {1'b0, lane_index[(tap%LANES)*6+:6]} : 7'd64;
      end
    end
  end

  // ORDER STATISTIC REFERENCE
  // Index k sits at place r of the sorted taps exactly when fewer than r + 1 taps lie
  // below k and more than r lie at or below it. The counts are taken over the recorded
  // taps directly, so they share nothing with the bank, its prefix sums or the search.
  function automatic logic [4:0] count_below(input logic [6:0] limit);
    count_below = 5'd0;
    for (int i = 0; i < TAPS; i++) begin
      count_below = count_below + 5'(tap_index[i] < limit);
    end
  endfunction

  function automatic logic at_place(input logic [5:0] bin, input logic [6:0] place);
    at_place = (7'(count_below({1'b0, bin})) <= place) &&
        (7'(count_below({1'b0, bin} + 7'd1)) > place);
  endfunction

  wire [6:0] noise_count = dut.noise_count_reg;
  wire [6:0] rank2 = (noise_count == 7'd0) ? 7'd0 : ((noise_count - 7'd1) >> 1);

  // PROPERTIES
  // k1 is read in step 3, N2 in step 6 and k2 in step 7.
  always_comb begin
    if (STAGE1 && step[3]) begin
      assert (at_place(dut.median1_reg, {1'b0, rank1}));
    end
    // N2 is checked bin by bin, so every comparison sees a fixed q1.
    for (int bin = 0; bin < 64; bin++) begin
      if (STAGE2 && step[6] && dut.edge1_reg == 6'(bin)) begin
        assert (noise_count == 7'(count_below(7'(bin) + 7'd1)));
      end
    end
    if (STAGE2 && step[7] && noise_count != 7'd0) begin
      assert (at_place(dut.median2_reg, rank2));
    end
  end

endmodule

`include "agc_defs.vh"

module agc_denoise_rank_chk (
    input logic                    clk,
    input logic                    count_en,
    input logic                    count_clear,
    input logic [  `AGC_LANES-1:0] lane_ok,
    input logic [`AGC_LANES*6-1:0] lane_index,
    input logic [             7:0] step,
    input logic [             5:0] rank1,
    input logic [             5:0] median1_reg,
    input logic [             5:0] edge1_reg,
    input logic [             6:0] noise_count_reg,
    input logic [             5:0] median2_reg
);

  localparam int LANES = `AGC_LANES;
  localparam int MAX_TAPS = `AGC_CIR_MAX;
  localparam int SLOTS = 4;

  // TAPS OF THE BURST BEING COUNTED
  int taps[MAX_TAPS];
  int tap_count = 0;

  // SORTED SNAPSHOTS
  // A burst is sorted when its count is complete (step 0) and followed down the solve
  // steps by its slot number, because the next burst may start counting meanwhile.
  // slot_at[j] names the burst in step j.
  int sorted[SLOTS][MAX_TAPS];
  int sorted_len[SLOTS];
  int next_slot = 0;
  int slot_at[8];
  bit snapshot_ok = 1'b0;

  always_ff @(posedge clk) begin
    int value;
    int place;

    for (int s = 7; s > 1; s--) begin
      slot_at[s] <= slot_at[s-1];
    end

    if (step[0]) begin
      for (int i = 0; i < tap_count; i++) begin
        value = taps[i];
        place = i;
        while (place > 0 && sorted[next_slot][place-1] > value) begin
          sorted[next_slot][place] = sorted[next_slot][place-1];
          place--;
        end
        sorted[next_slot][place] = value;
      end
      sorted_len[next_slot] = tap_count;
      slot_at[1] <= next_slot;
      next_slot = (next_slot + 1) % SLOTS;
      snapshot_ok <= 1'b1;
    end

    if (count_en) begin
      if (count_clear) begin
        tap_count = 0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_ok[lane] && tap_count < MAX_TAPS) begin
          taps[tap_count] = int'(lane_index[lane*6+:6]);
          tap_count++;
        end
      end
    end
  end

  // EXPECTED VALUES
  // Ranks follow the unit note: r1 = floor((L - 1) / 2) over the counted taps, N2 the
  // taps at or below q1, and r2 = floor((N2 - 1) / 2) of those, read off the sorted list.
  int len1;
  int rank_expected;
  int median1_expected;
  int noise_expected;
  int median2_expected;

  always_comb begin
    len1 = sorted_len[slot_at[2]];
    rank_expected = (len1 > 0) ? (len1 - 1) / 2 : 0;
    median1_expected = (sorted_len[slot_at[3]] > 0) ?
        sorted[slot_at[3]][(sorted_len[slot_at[3]] - 1) / 2] : 0;
    noise_expected = 0;
    for (int i = 0; i < sorted_len[slot_at[6]]; i++) begin
      if (sorted[slot_at[6]][i] <= int'(edge1_reg)) noise_expected++;
    end
    median2_expected = (noise_count_reg != 7'd0) ?
        sorted[slot_at[7]][(int'(noise_count_reg) - 1) / 2] : 0;
  end

  a_rank1 :
  assert property (@(posedge clk) (step[2] && snapshot_ok) |-> int'(rank1) == rank_expected);
  a_median1 :
  assert property (@(posedge clk) (step[3] && snapshot_ok) |-> int'(median1_reg) == median1_expected);
  a_noise_count :
  assert property (@(posedge clk) (step[6] && snapshot_ok) |-> int'(noise_count_reg) == noise_expected);
  a_median2 :
  assert property (@(posedge clk) (step[7] && snapshot_ok && noise_count_reg != 7'd0) |->
      int'(median2_reg) == median2_expected);

endmodule

bind agc_denoise_cir agc_denoise_rank_chk u_agc_denoise_rank_chk (
    .clk            (clk),
    .count_en       (count_en),
    .count_clear    (count_clear),
    .lane_ok        (lane_ok),
    .lane_index     (lane_index),
    .step           (step),
    .rank1          (rank1),
    .median1_reg    (median1_reg),
    .edge1_reg      (edge1_reg),
    .noise_count_reg(noise_count_reg),
    .median2_reg    (median2_reg)
);

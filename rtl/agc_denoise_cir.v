// Counter bank, median search and two-stage threshold of one CIR.
`include "agc_defs.vh"

module agc_denoise_cir (
    input wire clk,

    // Counted beat
    input wire                    count_en,
    input wire                    count_clear,
    input wire [  `AGC_LANES-1:0] lane_ok,
    input wire [`AGC_LANES*6-1:0] lane_index,

    // Solve steps, one cycle apart
    input wire [ 7:0] step,
    input wire [ 5:0] rank1,
    input wire [15:0] gain1,

    output reg [31:0] lambda_reg
);

  localparam LANES = `AGC_LANES;
  localparam BINS = 64;
  localparam CNT_W = 7;
  localparam BANK_W = BINS * CNT_W;

  // COUNTER BANK
  reg     [BANK_W-1:0] count_reg;
  reg     [BANK_W-1:0] count_next;
  reg     [ CNT_W-1:0] hits;
  integer              bin;
  integer              lane;

  always @* begin
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      hits = {CNT_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane_ok[lane] && (lane_index[lane*6+:6] == bin[5:0])) begin
          hits = hits + 1'b1;
        end
      end
      if (count_clear) begin
        count_next[bin*CNT_W+:CNT_W] = hits;
      end else begin
        count_next[bin*CNT_W+:CNT_W] = count_reg[bin*CNT_W+:CNT_W] + hits;
      end
    end
  end

  always @(posedge clk) begin
    if (count_en) begin
      count_reg <= count_next;
    end
  end

  // PREFIX SUM
  // Kogge-Stone over the 64 counters, distances 1, 2 and 4 in the first cycle and 8,
  // 16 and 32 in the second.
  reg     [BANK_W-1:0] window_reg;
  reg     [BANK_W-1:0] sum_reg;
  reg     [BANK_W-1:0] near_sum;
  reg     [BANK_W-1:0] far_sum;
  reg     [BANK_W-1:0] level;
  integer              distance;

  always @* begin
    level = count_reg;
    for (distance = 1; distance < 8; distance = distance * 2) begin
      for (bin = BINS - 1; bin >= distance; bin = bin - 1) begin
        level[bin*CNT_W+:CNT_W] = level[bin*CNT_W+:CNT_W] + level[(bin-distance)*CNT_W+:CNT_W];
      end
    end
    near_sum = level;

    level = window_reg;
    for (distance = 8; distance < BINS; distance = distance * 2) begin
      for (bin = BINS - 1; bin >= distance; bin = bin - 1) begin
        level[bin*CNT_W+:CNT_W] = level[bin*CNT_W+:CNT_W] + level[(bin-distance)*CNT_W+:CNT_W];
      end
    end
    far_sum = level;
  end

  always @(posedge clk) begin
    if (step[0]) begin
      window_reg <= near_sum;
    end
    if (step[1]) begin
      sum_reg <= far_sum;
    end
  end

  // MEDIAN SEARCH
  // The cumulative counts rise with the bin, so the first bin whose count exceeds the
  // rank is found by a binary search on the comparison bits.
  function automatic [5:0] first_above;
    input [BANK_W-1:0] sums;
    input [CNT_W-1:0] rank;
    reg [BINS-1:0] above;
    reg [5:0] base;
    integer k;
    integer b;
    begin
      for (k = 0; k < BINS; k = k + 1) begin
        above[k] = sums[k*CNT_W+:CNT_W] > rank;
      end
      base = 6'd0;
      for (b = 5; b >= 0; b = b - 1) begin
        if (!above[base|((6'd1<<b)-6'd1)]) begin
          base = base | (6'd1 << b);
        end
      end
      first_above = base;
    end
  endfunction

  // STAGE 1
  reg  [ 5:0] median1_reg;
  reg  [31:0] lambda1_reg;
  reg  [ 5:0] edge1_reg;
  wire [31:0] lambda1;
  wire [ 5:0] edge1;

  agc_denoise_thresh u_thresh1 (
      .bin   (median1_reg),
      .gain  (gain1),
      .lambda(lambda1)
  );

  agc_denoise_index u_edge1 (
      .power(lambda1_reg),
      .index(edge1)
  );

  always @(posedge clk) begin
    if (step[2]) begin
      median1_reg <= first_above(sum_reg, {1'b0, rank1});
    end
    if (step[3]) begin
      lambda1_reg <= lambda1;
    end
    if (step[4]) begin
      edge1_reg <= edge1;
    end
  end

  // STAGE 2
  reg [CNT_W-1:0] noise_count_reg;
  reg [5:0] median2_reg;
  reg [15:0] gain2_reg;
  wire [15:0] gain2;
  wire [CNT_W-1:0] rank2 = (noise_count_reg == {CNT_W{1'b0}}) ? {CNT_W{1'b0}} :
      ((noise_count_reg - 1'b1) >> 1);
  wire [31:0] lambda2;

  agc_denoise_gain u_gain2 (
      .count(noise_count_reg),
      .gain (gain2)
  );

  agc_denoise_thresh u_thresh2 (
      .bin   (median2_reg),
      .gain  (gain2_reg),
      .lambda(lambda2)
  );

  always @(posedge clk) begin
    if (step[5]) begin
      noise_count_reg <= sum_reg[edge1_reg*CNT_W+:CNT_W];
    end
    if (step[6]) begin
      median2_reg <= first_above(sum_reg, rank2);
      gain2_reg   <= gain2;
    end
    if (step[7]) begin
      lambda_reg <= lambda2;
    end
  end

endmodule

// Tap powers, precursor search, noise sums and delay-spread check of the channel estimator.
`include "agc_defs.vh"

module agc_chan_est_stats #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire arm,
    input wire flush,

    // Frame settings
    input wire [               3:0] cef_log2,
    input wire [               5:0] pre_lags,
    input wire [NUM_STREAMS*10-1:0] own_lag,
    input wire [               6:0] lead_lags,
    input wire [               6:0] cir_len,
    input wire [              15:0] pre_ratio,
    input wire [              15:0] spread_ratio,
    input wire [NUM_STREAMS*48-1:0] cef_floor,
    input wire [              24:0] recip,
    input wire [               4:0] nvar_shift,
    input wire                      reread_started,

    // Tap stream
    input wire                                                  tap_valid,
    input wire [                                           1:0] tap_kind,
    input wire                                                  tap_last,
    input wire [                                           4:0] tap_word,
    input wire [                                           9:0] tap_lag0,
    input wire [                                           7:0] tap_final,
    input wire [   NUM_CHAINS*NUM_STREAMS*8*`AGC_CIR_TAP_W-1:0] tap_data,
    input wire [NUM_CHAINS*NUM_STREAMS*8*2*`AGC_CIR_FINE_W-1:0] tap_fine,

    // Results
    output reg  [                       9:0] timing,
    output reg  [                       9:0] cut_start,
    output reg                               spread,
    output reg                               early_known,
    output wire                              timing_new,
    output reg  [                       9:0] early_end,
    output reg                               cef_fail,
    output reg                               noise_done,
    output reg  [NUM_CHAINS*`AGC_NVAR_W-1:0] nvar
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;
  localparam LANES = `AGC_LANES;
  localparam TAP_W = `AGC_CIR_W;
  localparam POW_W = 32;
  localparam LAG_W = 10;
  localparam CHAIN_SUM_W = POW_W + 2;
  localparam BEAT_SUM_W = CHAIN_SUM_W + 3;
  localparam FINE_W = `AGC_CIR_FINE_W;
  localparam ERROR_W = FINE_W + 1;  // sum less the tap, in 2^-ERROR_W tap LSB
  localparam FINE_SHIFT = 2 * ERROR_W;  // fraction bits of a fine power
  localparam LANE_CROSS_W = 26;  // signed
  localparam LANE_SQUARE_W = 16;
  localparam BEAT_CROSS_W = LANE_CROSS_W + 3;
  localparam BEAT_SQUARE_W = LANE_SQUARE_W + 3;
  localparam NOISE_W = 56;
  localparam SLICE_W = 14;
  localparam SLICES = 4;
  localparam PART_W = SLICE_W + 25;
  localparam PRODUCT_W = NOISE_W + 25;
  localparam SCALED_W = 40;
  localparam NVAR_W = `AGC_NVAR_W;
  localparam HEAD_BEATS = 5;
  localparam HEAD_LANES = HEAD_BEATS * LANES;
  localparam [1:0] KIND_STREAM = 2'd0;
  localparam [1:0] KIND_REREAD = 2'd1;

  reg cut_known;
  reg [15:0] pre_ratio_reg;
  reg [15:0] spread_ratio_reg;
  reg [6:0] cir_len_reg;
  wire [8:0] cef_len = 9'd1 << cef_log2;
  wire [8:0] lag_mask = cef_len - 9'd1;
  wire signed [LAG_W-1:0] first_lag = -$signed({4'd0, pre_lags});
  wire signed [LAG_W-1:0] window_end = $signed({1'b0, cef_len}) - $signed({3'd0, lead_lags});
  wire signed [LAG_W-1:0] early_limit = early_known ? $signed(early_end) : window_end;
  wire signed [LAG_W-1:0] cut_end = $signed(cut_start) + $signed({3'd0, cir_len_reg});

  // SETTINGS REGISTER
  // The ratios and the cut length are copied at the port, because their products and the
  // cut compare cannot also carry the input delay. They are loaded at arm, long before the
  // first tap arrives.
  always @(posedge clk) begin
    pre_ratio_reg <= pre_ratio;
    spread_ratio_reg <= spread_ratio;
    cir_len_reg <= cir_len;
  end

  // OWN LAGS
  // The main tap of a diagonal CIR is the stronger of lag 0 and the lag of its chain's
  // own lock. The decision waits for the later of the two, unless that lag lies beyond
  // the window. n_r(s) never lies after the chain's own lag, clamped to -W_P .. 0.
  reg        [NS*LAG_W-1:0] own_lag_reg;
  reg        [NS*LAG_W-1:0] lag_floor;
  reg        [NS*LAG_W-1:0] floor_next;
  reg signed [   LAG_W-1:0] lag_last;
  reg signed [   LAG_W-1:0] own_max;
  reg signed [   LAG_W-1:0] own_now;
  integer                   s;

  always @* begin
    own_max = {LAG_W{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      own_now = own_lag[s*LAG_W+:LAG_W];
      if (own_now > own_max) begin
        own_max = own_now;
      end
      if (own_now > 0) begin
        floor_next[s*LAG_W+:LAG_W] = {LAG_W{1'b0}};
      end else if (own_now < first_lag) begin
        floor_next[s*LAG_W+:LAG_W] = first_lag;
      end else begin
        floor_next[s*LAG_W+:LAG_W] = own_now;
      end
    end
    if (own_max >= window_end) begin
      own_max = window_end - 10'sd1;
    end
  end

  always @(posedge clk) begin
    own_lag_reg <= own_lag;
    lag_last <= own_max;
    lag_floor <= floor_next;
  end

  // STAGE F: POWERS AND LANE LAGS
  // A tap h and the sum bits below it give the sum as q = 2^ERROR_W h + e, with e odd. The
  // noise sums need q^2 = 2^FINE_SHIFT h^2 + 2^(ERROR_W + 1) h e + e^2, so only the sums of
  // h e and e^2 over the streams of each chain and lane are formed here, and the squares of
  // the taps serve the precursor search as well. The two sums are kept apart and shifted
  // into place in the accumulators, which keeps their adders short.
  reg [NC*NS*LANES*POW_W-1:0] power;
  reg [NC*LANES*LANE_CROSS_W-1:0] lane_cross;
  reg [NC*LANES*LANE_SQUARE_W-1:0] lane_square;
  reg [FINE_W-1:0] below_i;
  reg [FINE_W-1:0] below_q;
  reg signed [ERROR_W-1:0] error_i;
  reg signed [ERROR_W-1:0] error_q;
  reg signed [LANE_CROSS_W-1:0] cross_sum;
  reg [LANE_SQUARE_W-1:0] square_sum;
  reg signed [2*ERROR_W-1:0] square_part_i;
  reg signed [2*ERROR_W-1:0] square_part_q;
  reg [LANES*LAG_W-1:0] lane_lag;
  reg [LANES-1:0] lane_ok;
  reg signed [TAP_W-1:0] tap_i;
  reg signed [TAP_W-1:0] tap_q;
  reg signed [POW_W-1:0] square_i;
  reg signed [POW_W-1:0] square_q;
  reg signed [LAG_W-1:0] lag_now;
  // Ring positions are taken modulo N_C, so bit 9 is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [9:0] ring_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  integer idx;
  integer j;
  integer chain;
  integer stream;

  always @* begin
    for (idx = 0; idx < NC * NS * LANES; idx = idx + 1) begin
      tap_i = tap_data[idx*2*TAP_W+:TAP_W];
      tap_q = tap_data[idx*2*TAP_W+TAP_W+:TAP_W];
      square_i = tap_i * tap_i;
      square_q = tap_q * tap_q;
      power[idx*POW_W+:POW_W] = $unsigned(square_i) + $unsigned(square_q);
    end
    for (chain = 0; chain < NC; chain = chain + 1) begin
      for (j = 0; j < LANES; j = j + 1) begin
        cross_sum  = {LANE_CROSS_W{1'b0}};
        square_sum = {LANE_SQUARE_W{1'b0}};
        for (stream = 0; stream < NS; stream = stream + 1) begin
          idx = (chain * NS + stream) * LANES + j;
          tap_i = tap_data[idx*2*TAP_W+:TAP_W];
          tap_q = tap_data[idx*2*TAP_W+TAP_W+:TAP_W];
          below_i = tap_fine[idx*2*FINE_W+:FINE_W];
          below_q = tap_fine[idx*2*FINE_W+FINE_W+:FINE_W];
          error_i = $signed({~below_i[FINE_W-1], below_i[FINE_W-2:0], 1'b1});
          error_q = $signed({~below_q[FINE_W-1], below_q[FINE_W-2:0], 1'b1});
          cross_sum = cross_sum + tap_i * error_i + tap_q * error_q;
          square_part_i = error_i * error_i;
          square_part_q = error_q * error_q;
          square_sum = square_sum + {2'd0, square_part_i} + {2'd0, square_part_q};
        end
        lane_cross[(chain*LANES+j)*LANE_CROSS_W+:LANE_CROSS_W] = cross_sum;
        lane_square[(chain*LANES+j)*LANE_SQUARE_W+:LANE_SQUARE_W] = square_sum;
      end
    end
    ring_pos = 10'd0;
    for (j = 0; j < LANES; j = j + 1) begin
      if (tap_kind == KIND_STREAM) begin
        lag_now = $signed(tap_lag0) + j[LAG_W-1:0];
        lane_ok[j] = tap_final[j];
      end else begin
        ring_pos = {2'd0, tap_word, 3'd0} + j[9:0] + 10'd1 + {3'd0, lead_lags};
        lag_now = $signed({1'b0, ring_pos[8:0] & lag_mask}) - $signed({3'd0, lead_lags});
        lane_ok[j] = (lag_now < early_limit);
      end
      lane_lag[j*LAG_W+:LAG_W] = lag_now;
    end
  end

  reg                               f_valid;
  reg  [                       1:0] f_kind;
  reg                               f_last;
  reg  [     NC*NS*LANES*POW_W-1:0] f_power;
  reg  [ NC*LANES*LANE_CROSS_W-1:0] f_cross;
  reg  [NC*LANES*LANE_SQUARE_W-1:0] f_square;
  reg  [           LANES*LAG_W-1:0] f_lag;
  reg  [                 LANES-1:0] f_ok;
  wire                              f_stream = f_valid && (f_kind == KIND_STREAM);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      f_valid <= 1'b0;
    end else begin
      f_valid <= tap_valid && (tap_kind == KIND_STREAM || tap_kind == KIND_REREAD);
    end
  end

  always @(posedge clk) begin
    f_kind <= tap_kind;
    f_last <= tap_last;
    f_power <= power;
    f_cross <= lane_cross;
    f_square <= lane_square;
    f_lag <= lane_lag;
    f_ok <= lane_ok;
  end

  // HEAD REGISTER
  // The five beats up to the one holding lag 0 keep the scaled precursor powers of the
  // diagonal CIRs, because the main tap that they are compared with arrives last.
  // A scaled power is kept as the product over 256 plus a sticky bit for the bits below,
  // and the compare with {main_power, 0} stands in for the round-up and saturation. This
  // keeps the product stage to the multiply alone. Powers are at most 2^31, so the product
  // fits 47 bits and the old saturation never acted.
  reg [NS*HEAD_LANES*SCALED_W-1:0] head_scaled;
  reg [HEAD_BEATS*LAG_W-1:0] head_lag0;
  reg [HEAD_BEATS-1:0] head_ok;
  reg head_frozen;
  reg [NS*POW_W-1:0] main_power;
  reg [NS*POW_W-1:0] main_best;
  reg main_done;
  reg main_new;
  reg [NS*LANES*SCALED_W-1:0] scaled;
  reg [46:0] scaled_full;
  wire signed [LAG_W-1:0] f_lag0 = f_lag[LAG_W-1:0];
  wire holds_main = (f_lag0 <= 0) && (f_lag0 > -10'sd8);
  wire [2:0] main_lane = 3'd0 - f_lag0[2:0];
  wire holds_last = (f_lag0 <= lag_last) && (f_lag0 > lag_last - 10'sd8);
  reg [LAG_W-1:0] own_lane;
  reg [POW_W-1:0] zero_pick;
  reg [POW_W-1:0] own_pick;
  reg [POW_W-1:0] best_now;

  always @* begin
    for (s = 0; s < NS; s = s + 1) begin
      own_lane = own_lag_reg[s*LAG_W+:LAG_W] - f_lag0;
      zero_pick = holds_main ?
          f_power[((s*NS+s)*LANES+{29'd0, main_lane})*POW_W+:POW_W] : {POW_W{1'b0}};
      own_pick = (own_lane[LAG_W-1:3] == {(LAG_W - 3) {1'b0}}) ?
          f_power[((s*NS+s)*LANES+{29'd0, own_lane[2:0]})*POW_W+:POW_W] : {POW_W{1'b0}};
      best_now = main_power[s*POW_W+:POW_W];
      if (zero_pick > best_now) begin
        best_now = zero_pick;
      end
      if (own_pick > best_now) begin
        best_now = own_pick;
      end
      main_best[s*POW_W+:POW_W] = best_now;
    end
  end

  always @* begin
    for (s = 0; s < NS; s = s + 1) begin
      for (j = 0; j < LANES; j = j + 1) begin
        scaled_full = f_power[((s*NS+s)*LANES+j)*POW_W+:POW_W] * pre_ratio_reg;
        scaled[(s*LANES+j)*SCALED_W+:SCALED_W] = {scaled_full[46:8], |scaled_full[7:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || arm) begin
      head_ok <= {HEAD_BEATS{1'b0}};
      head_frozen <= 1'b0;
      main_done <= 1'b0;
      main_new <= 1'b0;
    end else begin
      main_new <= 1'b0;
      if (f_stream && !head_frozen) begin
        head_ok <= {1'b1, head_ok[HEAD_BEATS-1:1]};
        if (holds_main) begin
          head_frozen <= 1'b1;
        end
      end
      if (f_stream && !main_done && holds_last) begin
        main_done <= 1'b1;
        main_new  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (arm) begin
      main_power <= {NS * POW_W{1'b0}};
    end else if (f_stream && !main_done) begin
      main_power <= main_best;
    end
  end

  always @(posedge clk) begin
    if (f_stream && !head_frozen) begin
      head_lag0 <= {f_lag0, head_lag0[HEAD_BEATS*LAG_W-1:LAG_W]};
      for (s = 0; s < NS; s = s + 1) begin
        head_scaled[s*HEAD_LANES*SCALED_W+:HEAD_LANES*SCALED_W] <= {
          scaled[s*LANES*SCALED_W+:LANES*SCALED_W],
          head_scaled[s*HEAD_LANES*SCALED_W+LANES*SCALED_W+:(HEAD_BEATS-1)*LANES*SCALED_W]
        };
      end
    end
  end

  // PRECURSOR FLAGS AND PRIORITY
  // Lag -1 is never flagged. The margin keeps it in the cut whatever n_t is.
  reg        [NS*LAG_W-1:0] first_precursor;
  reg signed [   LAG_W-1:0] entry_lag;
  reg        [SCALED_W-1:0] entry_power;
  integer                   entry;

  always @* begin
    for (s = 0; s < NS; s = s + 1) begin
      first_precursor[s*LAG_W+:LAG_W] = {LAG_W{1'b0}};
      for (entry = HEAD_LANES - 1; entry >= 0; entry = entry - 1) begin
        entry_lag   = $signed(head_lag0[(entry>>3)*LAG_W+:LAG_W]) + $signed({7'd0, entry[2:0]});
        entry_power = head_scaled[(s*HEAD_LANES+entry)*SCALED_W+:SCALED_W];
        if (head_ok[entry>>3] && entry_lag >= first_lag && entry_lag < -10'sd1 &&
            entry_power > {7'd0, main_power[s*POW_W+:POW_W], 1'b0}) begin
          first_precursor[s*LAG_W+:LAG_W] = entry_lag;
        end
      end
    end
  end

  reg [NS*LAG_W-1:0] precursor_reg;
  reg                precursor_new;
  reg [   NC*40-1:0] spread_floor;
  reg [   NC*32-1:0] spread_low;
  reg [   NC*32-1:0] spread_high;
  reg [   NC*48-1:0] spread_sum;
  reg [        47:0] main_scaled;
  reg                below_floor;

  always @* begin
    below_floor = 1'b0;
    for (s = 0; s < NS; s = s + 1) begin
      main_scaled = {8'd0, main_power[s*POW_W+:POW_W], 8'd0};
      if (main_scaled < cef_floor[s*48+:48]) begin
        below_floor = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || arm) begin
      precursor_new <= 1'b0;
      cef_fail <= 1'b0;
    end else begin
      precursor_new <= main_new;
      cef_fail <= main_new && below_floor;
    end
  end

  always @(posedge clk) begin
    if (main_new) begin
      precursor_reg <= first_precursor;
    end
  end

  assign timing_new = precursor_new;

  // SPREAD FLOOR
  // The 32 x 16 product is formed as two halves in the main_new cycle and summed in the
  // precursor_new cycle. The floor is loaded on the same edge as cut_known and is first
  // compared once cut_known is high, so the extra stage costs no latency.
  always @(posedge clk) begin
    if (main_new) begin
      for (s = 0; s < NC; s = s + 1) begin
        spread_low[s*32+:32]  <= main_power[s*POW_W+:16] * spread_ratio_reg;
        spread_high[s*32+:32] <= main_power[s*POW_W+16+:16] * spread_ratio_reg;
      end
    end
  end

  always @* begin
    for (s = 0; s < NC; s = s + 1) begin
      spread_sum[s*48+:48] = {spread_high[s*32+:32], 16'd0} + {16'd0, spread_low[s*32+:32]};
    end
  end

  always @(posedge clk) begin
    if (precursor_new) begin
      for (s = 0; s < NC; s = s + 1) begin
        spread_floor[s*40+:40] <= spread_sum[s*48+8+:40];
      end
    end
  end

  // JOINT TIMING
  // The cut starts the precursor margin ahead of n_t.
  reg signed [LAG_W-1:0] joint;

  always @* begin
    joint = {LAG_W{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      if ($signed(precursor_reg[s*LAG_W+:LAG_W]) < joint) begin
        joint = precursor_reg[s*LAG_W+:LAG_W];
      end
      if ($signed(lag_floor[s*LAG_W+:LAG_W]) < joint) begin
        joint = lag_floor[s*LAG_W+:LAG_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || arm) begin
      cut_known <= 1'b0;
      timing <= {LAG_W{1'b0}};
      cut_start <= {LAG_W{1'b0}};
    end else if (precursor_new) begin
      cut_known <= 1'b1;
      timing <= joint;
      cut_start <= joint - $signed({4'd0, `AGC_CIR_MARGIN});
    end
  end

  // STAGE G: CUT OR NOISE
  wire classify = f_valid && ((f_kind == KIND_REREAD) ||
      (cut_known && (early_known || !reread_started)));
  reg [NC*LANES*CHAIN_SUM_W-1:0] chain_sum;
  reg [NC*LANES*LANE_CROSS_W-1:0] chain_cross;
  reg [NC*LANES*LANE_SQUARE_W-1:0] chain_square;
  reg [LANES-1:0] outside;
  reg spread_hit;
  reg signed [LAG_W-1:0] lane_lag_now;
  reg [POW_W-1:0] lane_power;
  integer c;

  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      lane_lag_now = f_lag[j*LAG_W+:LAG_W];
      outside[j]   = f_ok[j] && !(lane_lag_now >= $signed(cut_start) && lane_lag_now < cut_end);
    end
    spread_hit = 1'b0;
    chain_sum = {NC * LANES * CHAIN_SUM_W{1'b0}};
    chain_cross = {NC * LANES * LANE_CROSS_W{1'b0}};
    chain_square = {NC * LANES * LANE_SQUARE_W{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      for (j = 0; j < LANES; j = j + 1) begin
        if (outside[j]) begin
          chain_cross[(c*LANES+j)*LANE_CROSS_W+:LANE_CROSS_W] =
              f_cross[(c*LANES+j)*LANE_CROSS_W+:LANE_CROSS_W];
          chain_square[(c*LANES+j)*LANE_SQUARE_W+:LANE_SQUARE_W] =
              f_square[(c*LANES+j)*LANE_SQUARE_W+:LANE_SQUARE_W];
        end
        for (s = 0; s < NS; s = s + 1) begin
          lane_power = f_power[((c*NS+s)*LANES+j)*POW_W+:POW_W];
          if (outside[j]) begin
            chain_sum[(c*LANES+j)*CHAIN_SUM_W+:CHAIN_SUM_W] =
                chain_sum[(c*LANES+j)*CHAIN_SUM_W+:CHAIN_SUM_W] + {2'd0, lane_power};
            if ({8'd0, lane_power} > spread_floor[c*40+:40]) begin
              spread_hit = 1'b1;
            end
          end
        end
      end
    end
  end

  reg                              g_valid;
  reg                              g_last;
  reg [  NC*LANES*CHAIN_SUM_W-1:0] g_sum;
  reg [ NC*LANES*LANE_CROSS_W-1:0] g_cross;
  reg [NC*LANES*LANE_SQUARE_W-1:0] g_square;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      g_valid <= 1'b0;
      g_last  <= 1'b0;
    end else begin
      g_valid <= classify;
      g_last  <= classify && f_last && (f_kind == KIND_REREAD);
    end
  end

  always @(posedge clk) begin
    g_sum <= chain_sum;
    g_cross <= chain_cross;
    g_square <= chain_square;
  end

  always @(posedge clk) begin
    if (!rst_n || arm) begin
      spread <= 1'b0;
      early_known <= 1'b0;
      early_end <= {LAG_W{1'b0}};
    end else if (classify) begin
      spread <= spread || spread_hit;
      if (f_kind == KIND_STREAM && !early_known) begin
        early_known <= 1'b1;
        early_end   <= f_lag0;
      end
    end
  end

  // STAGE H: LANE SUM
  reg [NC*BEAT_SUM_W-1:0] beat_sum;
  reg [NC*BEAT_CROSS_W-1:0] beat_cross;
  reg [NC*BEAT_SQUARE_W-1:0] beat_square;
  reg signed [BEAT_CROSS_W-1:0] cross_term;
  reg signed [BEAT_CROSS_W-1:0] cross_total;
  reg [BEAT_SQUARE_W-1:0] square_total;

  always @* begin
    beat_sum = {NC * BEAT_SUM_W{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      cross_total  = {BEAT_CROSS_W{1'b0}};
      square_total = {BEAT_SQUARE_W{1'b0}};
      for (j = 0; j < LANES; j = j + 1) begin
        beat_sum[c*BEAT_SUM_W+:BEAT_SUM_W] = beat_sum[c*BEAT_SUM_W+:BEAT_SUM_W] +
            {3'd0, g_sum[(c*LANES+j)*CHAIN_SUM_W+:CHAIN_SUM_W]};
        cross_term = {
          {(BEAT_CROSS_W - LANE_CROSS_W) {g_cross[(c*LANES+j)*LANE_CROSS_W+LANE_CROSS_W-1]}},
          g_cross[(c*LANES+j)*LANE_CROSS_W+:LANE_CROSS_W]
        };
        cross_total = cross_total + cross_term;
        square_total = square_total + {3'd0, g_square[(c*LANES+j)*LANE_SQUARE_W+:LANE_SQUARE_W]};
      end
      beat_cross[c*BEAT_CROSS_W+:BEAT_CROSS_W] = cross_total;
      beat_square[c*BEAT_SQUARE_W+:BEAT_SQUARE_W] = square_total;
    end
  end

  reg                        h_valid;
  reg                        h_last;
  reg [   NC*BEAT_SUM_W-1:0] h_sum;
  reg [ NC*BEAT_CROSS_W-1:0] h_cross;
  reg [NC*BEAT_SQUARE_W-1:0] h_square;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      h_valid <= 1'b0;
      h_last  <= 1'b0;
    end else begin
      h_valid <= g_valid;
      h_last  <= g_valid && g_last;
    end
  end

  always @(posedge clk) begin
    h_sum <= beat_sum;
    h_cross <= beat_cross;
    h_square <= beat_square;
  end

  // STAGE I: NOISE ACCUMULATORS
  // The sums hold the powers in 2^-FINE_SHIFT tap LSB squared.
  reg [NC*NOISE_W-1:0] noise;
  reg [NC*NOISE_W-1:0] beat_noise;

  always @* begin
    for (c = 0; c < NC; c = c + 1) begin
      beat_noise[c*NOISE_W+:NOISE_W] =
          {{(NOISE_W - BEAT_SUM_W - FINE_SHIFT) {1'b0}}, h_sum[c*BEAT_SUM_W+:BEAT_SUM_W],
           {FINE_SHIFT{1'b0}}} +
          {{(NOISE_W - BEAT_CROSS_W - ERROR_W - 1) {h_cross[c*BEAT_CROSS_W+BEAT_CROSS_W-1]}},
           h_cross[c*BEAT_CROSS_W+:BEAT_CROSS_W], {(ERROR_W + 1) {1'b0}}} +
          {{(NOISE_W - BEAT_SQUARE_W) {1'b0}}, h_square[c*BEAT_SQUARE_W+:BEAT_SQUARE_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || arm) begin
      noise <= {NC * NOISE_W{1'b0}};
      noise_done <= 1'b0;
    end else begin
      noise_done <= h_valid && h_last;
      if (h_valid) begin
        for (c = 0; c < NC; c = c + 1) begin
          noise[c*NOISE_W+:NOISE_W] <= noise[c*NOISE_W+:NOISE_W] + beat_noise[c*NOISE_W+:NOISE_W];
        end
      end
    end
  end

  // NOISE VARIANCE
  // The three stages below run every cycle. The output reads start with noise_done and
  // take four cycles to the first beat, so nvar is settled by then. The rounding half is
  // registered from the frame setting and added with the partial products, so that the
  // last stage holds only the shift.
  reg     [NC*SLICES*PART_W-1:0] partial;
  reg     [    NC*PRODUCT_W-1:0] product;
  reg     [       PRODUCT_W-1:0] rounded;
  reg     [       PRODUCT_W-1:0] round_half;
  integer                        k;

  always @(posedge clk) begin
    round_half <= ({{(PRODUCT_W - 1) {1'b0}}, 1'b1} << (nvar_shift - 5'd1)) << FINE_SHIFT;
  end

  always @(posedge clk) begin
    for (c = 0; c < NC; c = c + 1) begin
      for (k = 0; k < SLICES; k = k + 1) begin
        partial[(c*SLICES+k)*PART_W+:PART_W] <= noise[c*NOISE_W+k*SLICE_W+:SLICE_W] * recip;
      end
      product[c*PRODUCT_W+:PRODUCT_W] <=
          {{(PRODUCT_W - PART_W) {1'b0}}, partial[(c*SLICES)*PART_W+:PART_W]} +
          ({{(PRODUCT_W - PART_W) {1'b0}}, partial[(c*SLICES+1)*PART_W+:PART_W]} << SLICE_W) +
          ({{(PRODUCT_W - PART_W) {1'b0}}, partial[(c*SLICES+2)*PART_W+:PART_W]} << (2 * SLICE_W)) +
          ({{(PRODUCT_W - PART_W) {1'b0}}, partial[(c*SLICES+3)*PART_W+:PART_W]} << (3 * SLICE_W)) +
          round_half;
    end
  end

  reg [NC*NVAR_W-1:0] nvar_next;

  always @* begin
    for (c = 0; c < NC; c = c + 1) begin
      rounded = (product[c*PRODUCT_W+:PRODUCT_W] >> FINE_SHIFT) >> nvar_shift;
      nvar_next[c*NVAR_W+:NVAR_W] = (|rounded[PRODUCT_W-1:NVAR_W]) ? {NVAR_W{1'b1}} :
          rounded[NVAR_W-1:0];
    end
  end

  always @(posedge clk) begin
    nvar <= nvar_next;
  end

endmodule

// Input conditioner of one chain: DC removal, clip and dropout events, gain requests.
`include "agc_defs.vh"

module agc_input_cond (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [`AGC_ADC_BEAT_W-1:0] s_adc_data,
    input  wire                       all_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only words IN0 and IN1 of the configuration are used here.
    input  wire [     `AGC_CFG_W-1:0] cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       frame_active,
    input  wire                       dc_hold,
    output reg                        m_valid,
    output reg  [     `AGC_IDX_W-1:0] m_tag,
    output reg  [    `AGC_BEAT_W-1:0] m_data,
    output reg                        gain_req_valid,
    output reg  [                4:0] gain_req_step,
    output reg                        in_abort,
    output reg                        ev_clip,
    output reg                        ev_dropout
);

  localparam LANES = `AGC_LANES;
  localparam ADC_W = `AGC_ADC_W;
  localparam ADC_SAMPLE_W = 2 * ADC_W;
  localparam ADC_BEAT_W = `AGC_ADC_BEAT_W;
  localparam SW = `AGC_SW;
  localparam SAMPLE_W = `AGC_SAMPLE_W;
  localparam BEAT_W = `AGC_BEAT_W;
  localparam IDX_W = `AGC_IDX_W;
  localparam SUM_W = ADC_W + 3;  // eight raw samples
  localparam DC_FRAC = 16;
  localparam DC_W = ADC_W + DC_FRAC;
  localparam DC_DIFF_W = DC_W + 1;
  localparam SQUARE_W = 2 * SW - 1;
  localparam LANE_POWER_W = SQUARE_W + 1;
  localparam BEAT_POWER_W = LANE_POWER_W + 3;
  localparam WINDOW_LOG2_MAX = 15;
  localparam WINDOW_POWER_W = BEAT_POWER_W + WINDOW_LOG2_MAX;
  localparam CLIP_COUNT_W = WINDOW_LOG2_MAX + 4;
  localparam RUN_W = 9;
  localparam LOG_W = 8;  // quarter octaves of a 42-bit sum
  localparam STEP_CALC_W = 12;
  localparam signed [STEP_CALC_W-1:0] STEP_MAX = 15;
  localparam signed [STEP_CALC_W-1:0] STEP_MIN = -16;
  localparam [IDX_W-1:0] BEAT_STEP = LANES;

  // CONFIGURATION FIELDS
  wire [           3:0] dc_shift = `AGC_CFG(cfg, `AGC_CW_IN0, 3, 0);
  wire [           9:0] clip_level = `AGC_CFG(cfg, `AGC_CW_IN0, 13, 4);
  wire [           7:0] clip_count = `AGC_CFG(cfg, `AGC_CW_IN0, 23, 16);
  wire [           7:0] dropout_level = `AGC_CFG(cfg, `AGC_CW_IN0, 31, 24);
  wire [           3:0] window_log2 = `AGC_CFG(cfg, `AGC_CW_IN1, 3, 0);
  wire [          11:0] power_target = `AGC_CFG(cfg, `AGC_CW_IN1, 15, 4);
  wire [           7:0] dropout_count = `AGC_CFG(cfg, `AGC_CW_IN1, 23, 16);
  wire [           4:0] gain_hold = `AGC_CFG(cfg, `AGC_CW_IN1, 28, 24);

  // STAGE 1: ACCEPT AND TAG
  reg                   valid_1_reg;
  reg  [     IDX_W-1:0] tag_1_reg;
  reg  [ADC_BEAT_W-1:0] raw_1_reg;
  reg  [     IDX_W-1:0] tag_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_1_reg   <= 1'b0;
      tag_count_reg <= {IDX_W{1'b0}};
    end else begin
      valid_1_reg <= all_valid;
      if (all_valid) begin
        tag_count_reg <= tag_count_reg + BEAT_STEP;
      end
    end
  end

  always @(posedge clk) begin
    if (all_valid) begin
      tag_1_reg <= tag_count_reg;
      raw_1_reg <= s_adc_data;
    end
  end

  // STAGE 2: BEAT SUMS AND CLIPS
  function [SUM_W-1:0] extend;
    input [ADC_W-1:0] value;
    begin
      extend = {{(SUM_W - ADC_W) {value[ADC_W-1]}}, value};
    end
  endfunction

  function [SUM_W-1:0] sum_eight;
    input [LANES*ADC_W-1:0] values;
    begin
      sum_eight = ((extend(values[0+:ADC_W]) + extend(values[ADC_W+:ADC_W])) +
                   (extend(values[2*ADC_W+:ADC_W]) + extend(values[3*ADC_W+:ADC_W]))) +
          ((extend(values[4*ADC_W+:ADC_W]) + extend(values[5*ADC_W+:ADC_W])) +
           (extend(values[6*ADC_W+:ADC_W]) + extend(values[7*ADC_W+:ADC_W])));
    end
  endfunction

  reg     [LANES*ADC_W-1:0] raw_i_lanes;
  reg     [LANES*ADC_W-1:0] raw_q_lanes;
  reg     [        ADC_W:0] magnitude_i;
  reg     [        ADC_W:0] magnitude_q;
  reg     [            3:0] clips;
  integer                   lane;

  always @(*) begin
    clips = 4'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      raw_i_lanes[lane*ADC_W+:ADC_W] = raw_1_reg[lane*ADC_SAMPLE_W+:ADC_W];
      raw_q_lanes[lane*ADC_W+:ADC_W] = raw_1_reg[lane*ADC_SAMPLE_W+ADC_W+:ADC_W];
      magnitude_i = raw_1_reg[lane*ADC_SAMPLE_W+ADC_W-1] ?
          -{1'b1, raw_1_reg[lane*ADC_SAMPLE_W+:ADC_W]} : {1'b0, raw_1_reg[lane*ADC_SAMPLE_W+:ADC_W]};
      magnitude_q = raw_1_reg[lane*ADC_SAMPLE_W+ADC_SAMPLE_W-1] ?
          -{1'b1, raw_1_reg[lane*ADC_SAMPLE_W+ADC_W+:ADC_W]} :
          {1'b0, raw_1_reg[lane*ADC_SAMPLE_W+ADC_W+:ADC_W]};
      if (magnitude_i >= {1'b0, clip_level} || magnitude_q >= {1'b0, clip_level}) begin
        clips = clips + 4'd1;
      end
    end
  end

  wire [     SUM_W-1:0] sum_i = sum_eight(raw_i_lanes);
  wire [     SUM_W-1:0] sum_q = sum_eight(raw_q_lanes);

  reg                   valid_2_reg;
  reg  [     IDX_W-1:0] tag_2_reg;
  reg  [ADC_BEAT_W-1:0] raw_2_reg;
  reg  [     SUM_W-1:0] sum_i_reg;
  reg  [     SUM_W-1:0] sum_q_reg;
  reg  [           3:0] clips_2_reg;
  reg                   hold_2_reg;  // dc_hold one cycle after the input cycle

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_2_reg <= 1'b0;
    end else begin
      valid_2_reg <= valid_1_reg;
    end
  end

  always @(posedge clk) begin
    if (valid_1_reg) begin
      tag_2_reg   <= tag_1_reg;
      raw_2_reg   <= raw_1_reg;
      sum_i_reg   <= sum_i;
      sum_q_reg   <= sum_q;
      clips_2_reg <= clips;
      hold_2_reg  <= dc_hold;
    end
  end

  // STAGE 3: DC ESTIMATES
  // The output estimate holds during a frame. The tracking estimate never holds and
  // feeds only the beat power, so dropout and gain do not depend on the frame.
  reg signed  [DC_W-1:0] dc_i_reg;
  reg signed  [DC_W-1:0] dc_q_reg;
  reg signed  [DC_W-1:0] track_i_reg;
  reg signed  [DC_W-1:0] track_q_reg;
  wire signed [DC_W-1:0] target_i = {sum_i_reg, {(DC_FRAC - 3) {1'b0}}};
  wire signed [DC_W-1:0] target_q = {sum_q_reg, {(DC_FRAC - 3) {1'b0}}};

  function signed [DC_W-1:0] leak;
    input signed [DC_W-1:0] estimate;
    input signed [DC_W-1:0] target;
    input [3:0] shift;
    reg signed [DC_DIFF_W-1:0] error;
    // verilator lint_off UNUSEDSIGNAL
    // The estimate stays within the raw sample range, so the update's top bit
    // never reaches the sum.
    reg signed [DC_DIFF_W-1:0] update;
    // verilator lint_on UNUSEDSIGNAL
    begin
      error  = target - estimate;
      update = error >>> shift;
      leak   = estimate + update[DC_W-1:0];
    end
  endfunction

  function [SW-1:0] offset;
    input signed [DC_W-1:0] estimate;
    // verilator lint_off UNUSEDSIGNAL
    // Rounding drops the fraction bits.
    reg signed [DC_DIFF_W-1:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    begin
      rounded = (estimate + (1 << (DC_FRAC - 1))) >>> DC_FRAC;
      offset  = rounded[SW-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dc_i_reg    <= {DC_W{1'b0}};
      dc_q_reg    <= {DC_W{1'b0}};
      track_i_reg <= {DC_W{1'b0}};
      track_q_reg <= {DC_W{1'b0}};
    end else if (valid_2_reg) begin
      if (!hold_2_reg) begin
        dc_i_reg <= leak(dc_i_reg, target_i, dc_shift);
        dc_q_reg <= leak(dc_q_reg, target_q, dc_shift);
      end
      track_i_reg <= leak(track_i_reg, target_i, dc_shift);
      track_q_reg <= leak(track_q_reg, target_q, dc_shift);
    end
  end

  reg                  valid_3_reg;
  reg [     IDX_W-1:0] tag_3_reg;
  reg [ADC_BEAT_W-1:0] raw_3_reg;
  reg [        SW-1:0] dc_i_3_reg;
  reg [        SW-1:0] dc_q_3_reg;
  reg [        SW-1:0] track_i_3_reg;
  reg [        SW-1:0] track_q_3_reg;
  reg [           3:0] clips_3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_3_reg <= 1'b0;
    end else begin
      valid_3_reg <= valid_2_reg;
    end
  end

  always @(posedge clk) begin
    if (valid_2_reg) begin
      tag_3_reg     <= tag_2_reg;
      raw_3_reg     <= raw_2_reg;
      dc_i_3_reg    <= offset(dc_i_reg);
      dc_q_3_reg    <= offset(dc_q_reg);
      track_i_3_reg <= offset(track_i_reg);
      track_q_3_reg <= offset(track_q_reg);
      clips_3_reg   <= clips_2_reg;
    end
  end

  // STAGE 4: CONDITIONED OUTPUT
  reg [BEAT_W-1:0] conditioned;
  reg [BEAT_W-1:0] tracked;
  reg [    SW-1:0] wide_i;
  reg [    SW-1:0] wide_q;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      wide_i = {
        {(SW - ADC_W) {raw_3_reg[lane*ADC_SAMPLE_W+ADC_W-1]}}, raw_3_reg[lane*ADC_SAMPLE_W+:ADC_W]
      };
      wide_q = {
        {(SW - ADC_W) {raw_3_reg[lane*ADC_SAMPLE_W+ADC_SAMPLE_W-1]}},
        raw_3_reg[lane*ADC_SAMPLE_W+ADC_W+:ADC_W]
      };
      conditioned[lane*SAMPLE_W+:SW] = wide_i - dc_i_3_reg;
      conditioned[lane*SAMPLE_W+SW+:SW] = wide_q - dc_q_3_reg;
      tracked[lane*SAMPLE_W+:SW] = wide_i - track_i_3_reg;
      tracked[lane*SAMPLE_W+SW+:SW] = wide_q - track_q_3_reg;
    end
  end

  reg [       3:0] clips_4_reg;
  reg [BEAT_W-1:0] tracked_4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= valid_3_reg;
    end
  end

  always @(posedge clk) begin
    if (valid_3_reg) begin
      m_tag         <= tag_3_reg;
      m_data        <= conditioned;
      tracked_4_reg <= tracked;
      clips_4_reg   <= clips_3_reg;
    end
  end

  // STAGE 5: LANE POWERS
  reg                          valid_5_reg;
  reg [LANES*LANE_POWER_W-1:0] lane_power_reg;
  reg [                   3:0] clips_5_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_5_reg <= 1'b0;
    end else begin
      valid_5_reg <= m_valid;
    end
  end

  genvar power_lane;
  generate
    for (power_lane = 0; power_lane < LANES; power_lane = power_lane + 1) begin : g_square
      wire signed [          SW-1:0] value_i = tracked_4_reg[power_lane*SAMPLE_W+:SW];
      wire signed [          SW-1:0] value_q = tracked_4_reg[power_lane*SAMPLE_W+SW+:SW];
      wire        [    SQUARE_W-1:0] square_i = value_i * value_i;
      wire        [    SQUARE_W-1:0] square_q = value_q * value_q;
      wire        [LANE_POWER_W-1:0] lane_power = {1'b0, square_i} + {1'b0, square_q};

      always @(posedge clk) begin
        if (m_valid) begin
          lane_power_reg[power_lane*LANE_POWER_W+:LANE_POWER_W] <= lane_power;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (m_valid) begin
      clips_5_reg <= clips_4_reg;
    end
  end

  // STAGE 6: BEAT POWER
  wire [LANE_POWER_W:0] pair_power[0:LANES/2-1];
  wire [LANE_POWER_W+1:0] quad_power[0:LANES/4-1];
  wire [BEAT_POWER_W-1:0] beat_power = {1'b0, quad_power[0]} + {1'b0, quad_power[1]};

  genvar pair;
  generate
    for (pair = 0; pair < LANES / 2; pair = pair + 1) begin : g_pair
      assign pair_power[pair] = {1'b0, lane_power_reg[2*pair*LANE_POWER_W+:LANE_POWER_W]} +
          {1'b0, lane_power_reg[(2*pair+1)*LANE_POWER_W+:LANE_POWER_W]};
    end
    for (pair = 0; pair < LANES / 4; pair = pair + 1) begin : g_quad
      assign quad_power[pair] = {1'b0, pair_power[2*pair]} + {1'b0, pair_power[2*pair+1]};
    end
  endgenerate

  reg                    valid_6_reg;
  reg [BEAT_POWER_W-1:0] beat_power_reg;
  reg [             3:0] clips_6_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_6_reg <= 1'b0;
    end else begin
      valid_6_reg <= valid_5_reg;
    end
  end

  always @(posedge clk) begin
    if (valid_5_reg) begin
      beat_power_reg <= beat_power;
      clips_6_reg    <= clips_5_reg;
    end
  end

  // STAGE 7: WINDOWS AND EVENTS
  reg [WINDOW_LOG2_MAX-1:0] window_beat_reg;
  reg [WINDOW_POWER_W-1:0] window_power_reg;
  reg [CLIP_COUNT_W-1:0] window_clips_reg;
  reg saturated_reg;
  reg [RUN_W-1:0] low_run_reg;

  wire [WINDOW_LOG2_MAX-1:0] window_mask = ~({WINDOW_LOG2_MAX{1'b1}} << window_log2);
  wire window_end = (window_beat_reg & window_mask) == window_mask;
  wire [ WINDOW_POWER_W-1:0] power_total =
      window_power_reg + {{WINDOW_LOG2_MAX{1'b0}}, beat_power_reg};
  wire [   CLIP_COUNT_W-1:0] clips_total =
      window_clips_reg + {{(CLIP_COUNT_W - 4) {1'b0}}, clips_6_reg};
  wire                       saturation_event =
      !saturated_reg && (clips_total > {{(CLIP_COUNT_W - 8) {1'b0}}, clip_count});
  wire low_beat = beat_power_reg < {{(BEAT_POWER_W - 11) {1'b0}}, dropout_level, 3'b000};
  wire low_run_full = &low_run_reg;
  wire [RUN_W-1:0] low_run_next = low_run_full ? low_run_reg : low_run_reg + 1'b1;
  wire dropout_event = low_beat && (low_run_next == {1'b0, dropout_count} + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      window_beat_reg  <= {WINDOW_LOG2_MAX{1'b0}};
      window_power_reg <= {WINDOW_POWER_W{1'b0}};
      window_clips_reg <= {CLIP_COUNT_W{1'b0}};
      saturated_reg    <= 1'b0;
      low_run_reg      <= {RUN_W{1'b0}};
      ev_clip          <= 1'b0;
      ev_dropout       <= 1'b0;
      in_abort         <= 1'b0;
    end else begin
      ev_clip    <= valid_6_reg && saturation_event;
      ev_dropout <= valid_6_reg && dropout_event;
      in_abort   <= valid_6_reg && (saturation_event || dropout_event) && frame_active;
      if (valid_6_reg) begin
        if (window_end) begin
          window_beat_reg  <= {WINDOW_LOG2_MAX{1'b0}};
          window_power_reg <= {WINDOW_POWER_W{1'b0}};
          window_clips_reg <= {CLIP_COUNT_W{1'b0}};
          saturated_reg    <= 1'b0;
        end else begin
          window_beat_reg  <= window_beat_reg + 1'b1;
          window_power_reg <= power_total;
          window_clips_reg <= clips_total;
          saturated_reg    <= saturated_reg || saturation_event;
        end
        low_run_reg <= low_beat ? low_run_next : {RUN_W{1'b0}};
      end
    end
  end

  reg                      window_done_reg;
  reg [WINDOW_POWER_W-1:0] window_sum_reg;
  reg [               3:0] window_log2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_done_reg <= 1'b0;
    end else begin
      window_done_reg <= valid_6_reg && window_end;
    end
  end

  always @(posedge clk) begin
    if (valid_6_reg && window_end) begin
      window_sum_reg  <= power_total;
      window_log2_reg <= window_log2;
    end
  end

  // STAGE 8: COARSE LOGARITHM
  function [LOG_W-1:0] quarter_log2;
    input [WINDOW_POWER_W-1:0] value;
    integer bit_index;
    reg [5:0] lead;
    reg [1:0] below;
    begin
      lead  = 6'd0;
      below = 2'd0;
      for (bit_index = 0; bit_index < WINDOW_POWER_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead = bit_index[5:0];
          if (bit_index >= 2) begin
            below = value[bit_index-1-:2];
          end else if (bit_index == 1) begin
            below = {value[0], 1'b0};
          end else begin
            below = 2'd0;
          end
        end
      end
      quarter_log2 = {lead, below};
    end
  endfunction

  reg             log_done_reg;
  reg [LOG_W-1:0] log_power_reg;
  reg [LOG_W-1:0] log_target_reg;
  reg [      3:0] log_window_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      log_done_reg <= 1'b0;
    end else begin
      log_done_reg <= window_done_reg;
    end
  end

  always @(posedge clk) begin
    if (window_done_reg) begin
      log_power_reg  <= quarter_log2(window_sum_reg);
      log_target_reg <= quarter_log2({{(WINDOW_POWER_W - 12) {1'b0}}, power_target});
      log_window_reg <= window_log2_reg;
    end
  end

  // STAGE 9: GAIN REQUEST
  // The window after a request is skipped, because the gain change lands in it.
  wire signed [STEP_CALC_W-1:0] mean_offset = {
    {(STEP_CALC_W - 7) {1'b0}}, log_window_reg + 5'd3, 2'b00
  };
  wire signed [STEP_CALC_W-1:0] delta = $signed(
      {4'd0, log_target_reg}
  ) - $signed(
      {4'd0, log_power_reg}
  ) + mean_offset;
  wire signed [STEP_CALC_W-1:0] step_scaled = delta + (delta <<< 1) + 2;
  wire signed [STEP_CALC_W-1:0] step_raw = step_scaled >>> 2;
  wire signed [STEP_CALC_W-1:0] step_clamped =
      (step_raw > STEP_MAX) ? STEP_MAX : ((step_raw < STEP_MIN) ? STEP_MIN : step_raw);
  wire        [STEP_CALC_W-1:0] step_magnitude = step_clamped[STEP_CALC_W-1] ? -step_clamped :
      step_clamped;
  wire step_large = step_magnitude > {{(STEP_CALC_W - 5) {1'b0}}, gain_hold};
  reg holdoff_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gain_req_valid <= 1'b0;
      gain_req_step  <= 5'd0;
      holdoff_reg    <= 1'b0;
    end else begin
      gain_req_valid <= 1'b0;
      if (log_done_reg) begin
        if (holdoff_reg) begin
          holdoff_reg <= 1'b0;
        end else if (!frame_active && step_large) begin
          gain_req_valid <= 1'b1;
          gain_req_step  <= step_clamped[4:0];
          holdoff_reg    <= 1'b1;
        end
      end
    end
  end

endmodule

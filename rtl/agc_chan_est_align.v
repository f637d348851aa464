// Copy alignment of the large CEF over the search and cut window, and the replay of all lags.
`include "agc_defs.vh"

module agc_chan_est_align #(
    parameter NUM_CHAINS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Tap settings, at the first captured beat
    input wire                     taps_start,
    input wire [              3:0] cef_log2,
    input wire [NUM_CHAINS*16-1:0] phase,       // psi per chain, 2^-16 sample
    input wire [             15:0] rate,        // SCO, signed, 2^-28 sample per sample
    input wire [  `AGC_FOLD_W-1:0] fold_table,

    // Replay settings, at the end of the capture
    input wire       start,
    input wire [4:0] first_word,  // word and lane of the first captured lag
    input wire [2:0] first_lane,
    input wire [4:0] word_mask,
    input wire [6:0] window,      // aligned lags, W_P + M_P + L_CIR, or 0
    input wire [6:0] lead_lags,

    // Accumulator RAMs
    output reg                                     rd_en,
    output reg  [                             4:0] rd_addr,
    input  wire [NUM_CHAINS*4*8*2*(`AGC_XW+4)-1:0] rd_data,
    output reg                                     wr_en,
    output reg  [                             4:0] wr_addr,
    output reg  [NUM_CHAINS*4*8*2*(`AGC_XW+4)-1:0] wr_data,

    // Replayed words in lag order
    output reg                                    m_valid,
    output reg                                    m_last,
    output reg [                             9:0] m_lag0,
    output reg [                             7:0] m_final,
    output reg [NUM_CHAINS*4*8*2*(`AGC_XW+4)-1:0] m_data
);

  localparam NC = NUM_CHAINS;
  localparam NS = 4;
  localparam LANES = `AGC_LANES;
  localparam TAPS = 17;
  localparam HALF = 8;
  localparam ACC_W = `AGC_XW + 4;
  localparam ACC_C_W = 2 * ACC_W;
  localparam WORD_W = NS * LANES * ACC_C_W;
  localparam ALL_W = NC * WORD_W;
  localparam LANE_W = NC * NS * ACC_C_W;  // one lag of every chain and stream
  localparam TAP_W = 16;
  localparam PROD_W = TAP_W + ACC_W;
  localparam PAIR_W = PROD_W + 1;
  localparam GROUP_W = PAIR_W + 2;
  localparam SUM_W = PROD_W + 6;
  localparam ALT_W = ACC_W + 5;
  localparam ALT_PROD_W = ALT_W + TAP_W;
  localparam TAP_FRAC = 12;
  localparam PIPE = 7;
  localparam signed [SUM_W-1:0] ROUND_HALF = 46'sd2048;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_FETCH = 3'd1;
  localparam [2:0] STATE_ALIGN = 3'd2;
  localparam [2:0] STATE_DRAIN = 3'd3;
  localparam [2:0] STATE_PASS = 3'd4;

  integer c;
  integer s;
  integer i;
  genvar gc;
  genvar gp;
  genvar gi;

  // TAP GENERATORS
  // The taps are ready long before the capture ends, which the checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        NC-1:0] taps_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NC*TAPS*32-1:0] taps1;
  wire [NC*TAPS*32-1:0] taps2;

  for (gc = 0; gc < NC; gc = gc + 1) begin : g_taps
    agc_chan_est_taps #(
        .TAPS(TAPS)
    ) u_taps (
        .clk       (clk),
        .rst_n     (rst_n),
        .s_valid   (taps_start),
        .s_cef_log2(cef_log2),
        .s_phase   (phase[gc*16+:16]),
        .s_rate    (rate),
        .fold_table(fold_table),
        .m_valid   (taps_ready[gc]),
        .m_taps1   (taps1[gc*TAPS*32+:TAPS*32]),
        .m_taps2   (taps2[gc*TAPS*32+:TAPS*32])
    );
  end

  // SEQUENCE
  // Beat b holds the lags of word first_word + b, lane j at window position
  // 8 b + j - first_lane. The beats that hold window positions are aligned one lane a
  // cycle, the rest pass as read. The window and the filter span of 8 lags on either
  // side stay clear of the wrap, so every word read holds the capture where it is used.
  reg [2:0] state_reg;
  reg [5:0] beat_reg;
  reg [2:0] lane_reg;
  reg [1:0] fetch_reg;
  reg [3:0] drain_reg;
  reg [5:0] align_beats_reg;
  reg [5:0] last_beat_reg;
  reg [4:0] first_word_reg;
  reg [2:0] first_lane_reg;
  reg [4:0] word_mask_reg;
  reg [6:0] window_reg;
  reg [9:0] first_lag_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // a whole beat
  wire [7:0] window_span = {1'b0, window} + {5'd0, first_lane} + 8'd7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire issue = (state_reg == STATE_ALIGN);
  wire beat_end = issue && (lane_reg == 3'd7);
  wire pass_read = (state_reg == STATE_PASS);

  always @(posedge clk) begin
    if (start) begin
      first_word_reg <= first_word;
      first_lane_reg <= first_lane;
      word_mask_reg <= word_mask;
      window_reg <= window;
      first_lag_reg <= 10'd0 - {3'd0, lead_lags} - {7'd0, first_lane};
      align_beats_reg <= (window == 7'd0) ? 6'd0 : {1'b0, window_span[7:3]};
      last_beat_reg <= {1'b0, word_mask} + 6'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= (window == 7'd0) ? STATE_PASS : STATE_FETCH;
          end
        end
        STATE_FETCH: begin
          if (fetch_reg == 2'd3) begin
            state_reg <= STATE_ALIGN;
          end
        end
        STATE_ALIGN: begin
          if (beat_end && beat_reg == align_beats_reg - 6'd1) begin
            state_reg <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (drain_reg == 4'd0) begin
            state_reg <= STATE_PASS;
          end
        end
        STATE_PASS: begin
          if (beat_reg == last_beat_reg) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_IDLE) begin
      beat_reg  <= 6'd0;
      lane_reg  <= 3'd0;
      fetch_reg <= 2'd0;
      drain_reg <= PIPE[3:0];
    end else begin
      if (state_reg == STATE_FETCH) begin
        fetch_reg <= fetch_reg + 2'd1;
      end
      if (issue) begin
        lane_reg <= lane_reg + 3'd1;
      end
      if (beat_end || pass_read) begin
        beat_reg <= beat_reg + 6'd1;
      end
      if (state_reg == STATE_DRAIN) begin
        drain_reg <= drain_reg - 4'd1;
      end
    end
  end

  // RAM READS
  // The fetch reads the words before, at and after the first beat. Lane 6 of every aligned
  // beat reads the word two beats ahead, which arrives for the shift at lane 7.
  always @* begin
    rd_en   = 1'b0;
    rd_addr = first_word_reg + beat_reg[4:0];
    if (state_reg == STATE_FETCH && fetch_reg != 2'd3) begin
      rd_en   = 1'b1;
      rd_addr = first_word_reg + {3'd0, fetch_reg} - 5'd1;
    end else if (issue && lane_reg == 3'd6) begin
      rd_en   = 1'b1;
      rd_addr = first_word_reg + beat_reg[4:0] + 5'd2;
    end else if (pass_read) begin
      rd_en = 1'b1;
    end
    rd_addr = rd_addr & word_mask_reg;
  end

  // WORD BUFFER
  // Lanes 0 to 23 hold the beats before, at and after the one being aligned.
  reg  [3*ALL_W-1:0] buffer_reg;
  reg                fetch_data_reg;
  wire               shift_in = fetch_data_reg || beat_end;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_data_reg <= 1'b0;
    end else begin
      fetch_data_reg <= (state_reg == STATE_FETCH) && (fetch_reg != 2'd3);
    end
  end

  always @(posedge clk) begin
    if (shift_in) begin
      buffer_reg <= {rd_data, buffer_reg[ALL_W+:2*ALL_W]};
    end
  end

  // LANES OF THE BUFFER
  // Lane l of the 24 buffered lanes holds one lag of every chain and stream, wired at
  // constant positions, so that the window below needs only an 8-way select per lag.
  wire [24*LANE_W-1:0] buffer_lanes;

  for (gi = 0; gi < 24; gi = gi + 1) begin : g_lane
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_lane_chain
      for (gp = 0; gp < NS; gp = gp + 1) begin : g_lane_stream
        assign buffer_lanes[gi*LANE_W+(gc*NS+gp)*ACC_C_W+:ACC_C_W] =
            buffer_reg[(gi/LANES)*ALL_W+gc*WORD_W+(gp*LANES+gi%LANES)*ACC_C_W+:ACC_C_W];
      end
    end
  end

  // Lag i of the window for lane j is buffer lane i + j, one of the eight from lane i on.
  function [LANE_W-1:0] window_lag;
    input [8*LANE_W-1:0] lanes;
    input [2:0] lane;
    begin
      case (lane)
        3'd0: window_lag = lanes[0*LANE_W+:LANE_W];
        3'd1: window_lag = lanes[1*LANE_W+:LANE_W];
        3'd2: window_lag = lanes[2*LANE_W+:LANE_W];
        3'd3: window_lag = lanes[3*LANE_W+:LANE_W];
        3'd4: window_lag = lanes[4*LANE_W+:LANE_W];
        3'd5: window_lag = lanes[5*LANE_W+:LANE_W];
        3'd6: window_lag = lanes[6*LANE_W+:LANE_W];
        default: window_lag = lanes[7*LANE_W+:LANE_W];
      endcase
    end
  endfunction

  // ISSUE
  reg  [TAPS*LANE_W-1:0] window_lags_reg;
  reg  [       PIPE-1:0] lane_valid_reg;
  reg  [       PIPE-1:0] lane_aligned_reg;
  reg  [       PIPE-1:0] lane_beat_end_reg;
  reg  [     3*PIPE-1:0] lane_index_reg;
  reg  [     6*PIPE-1:0] lane_beat_reg;
  wire [            9:0] position = {1'b0, beat_reg, lane_reg} - {7'd0, first_lane_reg};
  wire                   in_window = ($signed(position) >= 0) && (position < {3'd0, window_reg});

  always @(posedge clk) begin
    if (issue) begin
      for (i = 0; i < TAPS; i = i + 1) begin
        window_lags_reg[i*LANE_W+:LANE_W] <= window_lag(buffer_lanes[i*LANE_W+:8*LANE_W], lane_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_valid_reg <= {PIPE{1'b0}};
    end else begin
      lane_valid_reg <= {lane_valid_reg[PIPE-2:0], issue};
    end
  end

  always @(posedge clk) begin
    lane_aligned_reg <= {lane_aligned_reg[PIPE-2:0], in_window};
    lane_beat_end_reg <= {lane_beat_end_reg[PIPE-2:0], beat_end};
    lane_index_reg <= {lane_index_reg[3*PIPE-4:0], lane_reg};
    lane_beat_reg <= {lane_beat_reg[6*PIPE-7:0], beat_reg};
  end

  // CENTRE LAG ALONG THE PIPELINE
  reg [LANE_W-1:0] centre_reg[0:PIPE-2];

  always @(posedge clk) begin
    centre_reg[0] <= window_lags_reg[HALF*LANE_W+:LANE_W];
    for (i = 1; i < PIPE - 1; i = i + 1) begin
      centre_reg[i] <= centre_reg[i-1];
    end
  end

  // Half the sum, or half the difference, of two captured sums
  function [ACC_W-1:0] sum_half;
    input [ACC_W-1:0] sum;
    input [ACC_W-1:0] diff;
    input subtract;
    /* verilator lint_off UNUSEDSIGNAL */  // the sum is even
    reg [ACC_W:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = subtract ? {sum[ACC_W-1], sum} - {diff[ACC_W-1], diff} :
          {sum[ACC_W-1], sum} + {diff[ACC_W-1], diff};
      sum_half = wide[ACC_W:1];
    end
  endfunction

  // Sign extensions of the adder tree
  function signed [ALT_W-1:0] alt_term;
    input [ACC_W-1:0] value;
    begin
      alt_term = {{(ALT_W - ACC_W) {value[ACC_W-1]}}, value};
    end
  endfunction

  function signed [GROUP_W-1:0] group_term;
    input [PAIR_W-1:0] value;
    begin
      group_term = {{(GROUP_W - PAIR_W) {value[PAIR_W-1]}}, value};
    end
  endfunction

  function signed [SUM_W-1:0] sum_term;
    input [GROUP_W-1:0] value;
    begin
      sum_term = {{(SUM_W - GROUP_W) {value[GROUP_W-1]}}, value};
    end
  endfunction

  // FILTERS
  // Copy 1 is (S + D) / 2 and copy 2 is (S - D) / 2 of stream pair p (streams p and p + 2).
  // The taps are real but for the Nyquist bin, whose part alternates in sign over k, so the
  // imaginary parts enter as one product with an alternating sum of the lags.
  wire [LANE_W-1:0] aligned_lane;

  function [ACC_W-1:0] saturate;
    input signed [ACC_W+2:0] value;
    begin
      if (value > $signed({4'd0, {(ACC_W - 1) {1'b1}}})) begin
        saturate = {1'b0, {(ACC_W - 1) {1'b1}}};
      end else if (value < -$signed({4'd0, {(ACC_W - 1) {1'b1}}}) - 1) begin
        saturate = {1'b1, {(ACC_W - 1) {1'b0}}};
      end else begin
        saturate = value[ACC_W-1:0];
      end
    end
  endfunction

  for (gc = 0; gc < NC; gc = gc + 1) begin : g_chain
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_pair
      localparam S_AT = (gc * NS + gp) * ACC_C_W;
      localparam D_AT = (gc * NS + gp + 2) * ACC_C_W;

      // STAGE 1, COPIES
      // S + D and S - D are even, so the halves are exact.
      reg signed [ACC_W-1:0] copy_re1_reg[0:2*TAPS-1];
      reg signed [ACC_W-1:0] copy_im1_reg[0:2*TAPS-1];
      integer                lag;

      always @(posedge clk) begin
        for (lag = 0; lag < TAPS; lag = lag + 1) begin
          copy_re1_reg[lag] <= sum_half(
              window_lags_reg[lag*LANE_W+S_AT+:ACC_W], window_lags_reg[lag*LANE_W+D_AT+:ACC_W], 1'b0
          );
          copy_im1_reg[lag] <= sum_half(
              window_lags_reg[lag*LANE_W+S_AT+ACC_W+:ACC_W],
              window_lags_reg[lag*LANE_W+D_AT+ACC_W+:ACC_W],
              1'b0
          );
          copy_re1_reg[TAPS+lag] <= sum_half(
              window_lags_reg[lag*LANE_W+S_AT+:ACC_W], window_lags_reg[lag*LANE_W+D_AT+:ACC_W], 1'b1
          );
          copy_im1_reg[TAPS+lag] <= sum_half(
              window_lags_reg[lag*LANE_W+S_AT+ACC_W+:ACC_W],
              window_lags_reg[lag*LANE_W+D_AT+ACC_W+:ACC_W],
              1'b1
          );
        end
      end

      wire signed [ACC_W+1:0] copy_re5[0:1];
      wire signed [ACC_W+1:0] copy_im5[0:1];

      for (gi = 0; gi < 2; gi = gi + 1) begin : g_copy
        wire [TAPS*32-1:0] taps = (gi == 0) ? taps1[gc*TAPS*32+:TAPS*32] :
            taps2[gc*TAPS*32+:TAPS*32];
        // Lag position i of the window meets tap k = 8 - i.
        wire signed [TAP_W-1:0] nyquist = taps[(HALF+1)*32+TAP_W+:TAP_W];

        // STAGE 2, PRODUCTS IN PAIRS AND ALTERNATING SUMS IN GROUPS
        reg signed [PAIR_W-1:0] pair_re[0:HALF];
        reg signed [PAIR_W-1:0] pair_im[0:HALF];
        reg signed [ALT_W-1:0] alt_re[0:4];
        reg signed [ALT_W-1:0] alt_im[0:4];
        reg signed [PAIR_W-1:0] pair_re2_reg[0:HALF];
        reg signed [PAIR_W-1:0] pair_im2_reg[0:HALF];
        reg signed [ALT_W-1:0] alt_re2_reg[0:4];
        reg signed [ALT_W-1:0] alt_im2_reg[0:4];
        integer t;
        integer g;

        always @* begin
          for (t = 0; t <= HALF; t = t + 1) begin
            pair_re[t] = $signed(taps[(TAPS-1-2*t)*32+:TAP_W]) * copy_re1_reg[gi*TAPS+2*t];
            pair_im[t] = $signed(taps[(TAPS-1-2*t)*32+:TAP_W]) * copy_im1_reg[gi*TAPS+2*t];
            if (t < HALF) begin
              pair_re[t] = pair_re[t] +
                  $signed(taps[(TAPS-2-2*t)*32+:TAP_W]) * copy_re1_reg[gi*TAPS+2*t+1];
              pair_im[t] = pair_im[t] +
                  $signed(taps[(TAPS-2-2*t)*32+:TAP_W]) * copy_im1_reg[gi*TAPS+2*t+1];
            end
          end
          for (g = 0; g < 5; g = g + 1) begin
            alt_re[g] = {ALT_W{1'b0}};
            alt_im[g] = {ALT_W{1'b0}};
            for (t = 4 * g; t < 4 * g + 4; t = t + 1) begin
              if (t < TAPS) begin
                if (t % 2 == 1) begin
                  alt_re[g] = alt_re[g] + alt_term(copy_re1_reg[gi*TAPS+t]);
                  alt_im[g] = alt_im[g] + alt_term(copy_im1_reg[gi*TAPS+t]);
                end else begin
                  alt_re[g] = alt_re[g] - alt_term(copy_re1_reg[gi*TAPS+t]);
                  alt_im[g] = alt_im[g] - alt_term(copy_im1_reg[gi*TAPS+t]);
                end
              end
            end
          end
        end

        always @(posedge clk) begin
          for (t = 0; t <= HALF; t = t + 1) begin
            pair_re2_reg[t] <= pair_re[t];
            pair_im2_reg[t] <= pair_im[t];
          end
          for (g = 0; g < 5; g = g + 1) begin
            alt_re2_reg[g] <= alt_re[g];
            alt_im2_reg[g] <= alt_im[g];
          end
        end

        // STAGE 3, GROUPS OF THREE AND THE WHOLE ALTERNATING SUM
        reg signed [GROUP_W-1:0] group_re3_reg[0:2];
        reg signed [GROUP_W-1:0] group_im3_reg[0:2];
        reg signed [  ALT_W-1:0] alt_re3_reg;
        reg signed [  ALT_W-1:0] alt_im3_reg;

        always @(posedge clk) begin
          for (g = 0; g < 3; g = g + 1) begin
            group_re3_reg[g] <= group_term(
                pair_re2_reg[3*g]
            ) + group_term(
                pair_re2_reg[3*g+1]
            ) + group_term(
                pair_re2_reg[3*g+2]
            );
            group_im3_reg[g] <= group_term(
                pair_im2_reg[3*g]
            ) + group_term(
                pair_im2_reg[3*g+1]
            ) + group_term(
                pair_im2_reg[3*g+2]
            );
          end
          alt_re3_reg <= alt_re2_reg[0] + alt_re2_reg[1] + alt_re2_reg[2] + alt_re2_reg[3] +
              alt_re2_reg[4];
          alt_im3_reg <= alt_im2_reg[0] + alt_im2_reg[1] + alt_im2_reg[2] + alt_im2_reg[3] +
              alt_im2_reg[4];
        end

        // STAGE 4, REAL-TAP SUM AND NYQUIST PRODUCT
        reg signed [     SUM_W-1:0] real_re4_reg;
        reg signed [     SUM_W-1:0] real_im4_reg;
        reg signed [ALT_PROD_W-1:0] nyquist_re4_reg;
        reg signed [ALT_PROD_W-1:0] nyquist_im4_reg;

        always @(posedge clk) begin
          real_re4_reg <= sum_term(
              group_re3_reg[0]
          ) + sum_term(
              group_re3_reg[1]
          ) + sum_term(
              group_re3_reg[2]
          );
          real_im4_reg <= sum_term(
              group_im3_reg[0]
          ) + sum_term(
              group_im3_reg[1]
          ) + sum_term(
              group_im3_reg[2]
          );
          nyquist_re4_reg <= nyquist * alt_im3_reg;
          nyquist_im4_reg <= nyquist * alt_re3_reg;
        end

        // STAGE 5, ALIGNED COPY ROUNDED TO THE ACCUMULATOR LSB
        /* verilator lint_off UNUSEDSIGNAL */  // bits below the accumulator LSB and above its range
        wire signed [SUM_W-1:0] total_re = real_re4_reg - nyquist_re4_reg + ROUND_HALF;
        wire signed [SUM_W-1:0] total_im = real_im4_reg + nyquist_im4_reg + ROUND_HALF;
        /* verilator lint_on UNUSEDSIGNAL */
        reg signed  [ACC_W+1:0] copy_re5_reg;
        reg signed  [ACC_W+1:0] copy_im5_reg;

        always @(posedge clk) begin
          copy_re5_reg <= total_re[TAP_FRAC+:ACC_W+2];
          copy_im5_reg <= total_im[TAP_FRAC+:ACC_W+2];
        end

        assign copy_re5[gi] = copy_re5_reg;
        assign copy_im5[gi] = copy_im5_reg;
      end

      // STAGE 6, SUM AND DIFFERENCE OF THE ALIGNED COPIES
      wire signed [ACC_W+2:0] sum_re = copy_re5[0] + copy_re5[1];
      wire signed [ACC_W+2:0] sum_im = copy_im5[0] + copy_im5[1];
      wire signed [ACC_W+2:0] diff_re = copy_re5[0] - copy_re5[1];
      wire signed [ACC_W+2:0] diff_im = copy_im5[0] - copy_im5[1];
      reg [ACC_C_W-1:0] sum6_reg;
      reg [ACC_C_W-1:0] diff6_reg;

      always @(posedge clk) begin
        sum6_reg  <= {saturate(sum_im), saturate(sum_re)};
        diff6_reg <= {saturate(diff_im), saturate(diff_re)};
      end

      assign aligned_lane[S_AT+:ACC_C_W] = sum6_reg;
      assign aligned_lane[D_AT+:ACC_C_W] = diff6_reg;
    end
  end

  // OUTPUT WORD
  // Lanes outside the window keep the captured lag.
  reg  [ ALL_W-1:0] word_reg;
  wire              lane_done = lane_valid_reg[PIPE-1];
  wire [       2:0] done_lane = lane_index_reg[3*(PIPE-1)+:3];
  wire [LANE_W-1:0] done_value = lane_aligned_reg[PIPE-1] ? aligned_lane : centre_reg[PIPE-2];
  reg  [ ALL_W-1:0] word_next;

  always @* begin
    word_next = word_reg;
    for (c = 0; c < NC; c = c + 1) begin
      for (s = 0; s < NS; s = s + 1) begin
        word_next[c*WORD_W+(s*LANES+{29'd0, done_lane})*ACC_C_W+:ACC_C_W] =
            done_value[(c*NS+s)*ACC_C_W+:ACC_C_W];
      end
    end
  end

  always @(posedge clk) begin
    if (lane_done) begin
      word_reg <= word_next;
    end
  end

  // WRITE-BACK AND REPLAY
  wire       aligned_out = lane_done && lane_beat_end_reg[PIPE-1];
  wire [5:0] aligned_beat = lane_beat_reg[6*(PIPE-1)+:6];
  reg        pass_data_reg;
  reg  [5:0] pass_beat_reg;
  reg        pass_last_reg;
  wire [5:0] out_beat = aligned_out ? aligned_beat : pass_beat_reg;
  wire [9:0] out_lag0 = first_lag_reg + {1'b0, out_beat, 3'd0};
  reg  [7:0] out_final;
  reg  [9:0] lane_position;
  wire [9:0] cef_len = {2'd0, word_mask_reg, 3'd7} + 10'd1;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_position = {1'b0, out_beat, 3'd0} + i[9:0] - {7'd0, first_lane_reg};
      out_final[i]  = ($signed(lane_position) >= 0) && ($signed(lane_position) < $signed(cef_len));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pass_data_reg <= 1'b0;
      pass_last_reg <= 1'b0;
      m_valid <= 1'b0;
      m_last <= 1'b0;
      wr_en <= 1'b0;
    end else begin
      pass_data_reg <= pass_read;
      pass_last_reg <= pass_read && (beat_reg == last_beat_reg);
      m_valid <= aligned_out || pass_data_reg;
      m_last <= pass_data_reg && pass_last_reg;
      wr_en <= aligned_out;
    end
  end

  always @(posedge clk) begin
    pass_beat_reg <= beat_reg;
    m_lag0 <= out_lag0;
    m_final <= out_final;
    m_data <= aligned_out ? word_next : rd_data;
    wr_addr <= (first_word_reg + aligned_beat[4:0]) & word_mask_reg;
    wr_data <= word_next;
  end

endmodule

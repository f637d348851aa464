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
    output wire [NUM_CHAINS*4*8*2*(`AGC_XW+4)-1:0] wr_data,

    // Replayed words in lag order
    output reg                                     m_valid,
    output reg                                     m_last,
    output reg  [                             9:0] m_lag0,
    output reg  [                             7:0] m_final,
    output wire [NUM_CHAINS*4*8*2*(`AGC_XW+4)-1:0] m_data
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
  localparam COPY_W = NC * 2 * 2 * ACC_C_W;  // one lag of both copies of every chain and pair
  localparam TAP_FRAC = 12;
  localparam CORR_W = 12;  // correction taps -1 and 1, 2^-12
  localparam NARROW_W = 10;  // the other correction taps
  localparam NYQ_W = 6;  // Nyquist part, 2^-12
  localparam SHIFT = 8;  // data LSBs below the products
  localparam DATA_W = ACC_W - SHIFT;
  localparam PROD_W = CORR_W + DATA_W;
  localparam ALT_W = DATA_W + 5;
  localparam TOTAL_W = PROD_W + 6;
  localparam SUM_W = TOTAL_W + 1;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (TAP_FRAC - SHIFT - 1);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_STREAM = 3'd1;
  localparam [2:0] STATE_WAIT = 3'd2;
  localparam [2:0] STATE_PASS = 3'd3;

  // The last aligned lane is written two cycles after the last lag enters the window.
  localparam [1:0] WAIT_CYCLES = 2'd2;

  integer i;
  genvar gc;
  genvar gp;
  genvar gi;
  genvar gk;
  genvar gr;

  // TAP GENERATOR
  // The taps are ready long before the capture ends, which the checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */  // imaginary parts of all taps but one
  wire                  taps_ready;
  wire [NC*TAPS*32-1:0] taps1;
  wire [NC*TAPS*32-1:0] taps2;
  /* verilator lint_on UNUSEDSIGNAL */

  agc_chan_est_taps #(
      .NUM_CHAINS(NC),
      .TAPS      (TAPS)
  ) u_taps (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (taps_start),
      .s_cef_log2(cef_log2),
      .s_phase   (phase),
      .s_rate    (rate),
      .fold_table(fold_table),
      .m_valid   (taps_ready),
      .m_taps1   (taps1),
      .m_taps2   (taps2)
  );

  // SEQUENCE
  // Words first_word - 1 .. first_word + align_beats stream through the filter one lag a
  // cycle. Input lag n sits at window position n - 16 - first_lane once it has passed eight
  // more lags, so the lags of the aligned beats leave in order, with the lanes outside the
  // window as captured. The window and the filter span of 8 lags on either side stay clear
  // of the wrap.
  reg  [2:0] state_reg;
  reg  [6:0] in_count_reg;
  reg  [5:0] beat_reg;
  reg  [1:0] wait_reg;
  reg  [6:0] in_last_reg;
  reg  [5:0] last_beat_reg;
  reg  [5:0] align_beats_reg;
  reg  [4:0] first_word_reg;
  reg  [2:0] first_lane_reg;
  reg  [4:0] word_mask_reg;
  reg  [6:0] window_reg;
  reg  [9:0] first_lag_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // a whole beat
  wire [7:0] window_span = {1'b0, window} + {5'd0, first_lane} + 8'd7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] span_beats = {1'b0, window_span[7:3]};
  wire       streaming = (state_reg == STATE_STREAM);
  wire       pass_read = (state_reg == STATE_PASS);

  always @(posedge clk) begin
    if (start) begin
      first_word_reg <= first_word;
      first_lane_reg <= first_lane;
      word_mask_reg <= word_mask;
      window_reg <= window;
      first_lag_reg <= 10'd0 - {3'd0, lead_lags} - {7'd0, first_lane};
      align_beats_reg <= (window == 7'd0) ? 6'd0 : span_beats;
      in_last_reg <= {span_beats[3:0], 3'd7} + 7'd8;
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
            state_reg <= (window == 7'd0) ? STATE_PASS : STATE_STREAM;
          end
        end
        STATE_STREAM: begin
          if (in_count_reg == in_last_reg) begin
            state_reg <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (wait_reg == 2'd0) begin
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
      in_count_reg <= 7'd0;
      wait_reg <= WAIT_CYCLES - 2'd1;
      beat_reg <= start ? 6'd0 : beat_reg;
    end else begin
      if (streaming) begin
        in_count_reg <= in_count_reg + 7'd1;
      end
      if (state_reg == STATE_WAIT) begin
        wait_reg <= wait_reg - 2'd1;
        beat_reg <= align_beats_reg;
      end
      if (pass_read) begin
        beat_reg <= beat_reg + 6'd1;
      end
    end
  end

  // RAM READS
  // A streamed word is read in each of its eight cycles and one lane taken each time.
  always @* begin
    rd_en = streaming || pass_read;
    rd_addr = streaming ? first_word_reg + {1'b0, in_count_reg[6:3]} - 5'd1 :
        first_word_reg + beat_reg[4:0];
    rd_addr = rd_addr & word_mask_reg;
  end

  // LANE OF THE READ WORD
  // Copy 1 is (S + D) / 2 and copy 2 is (S - D) / 2 of stream pair p (streams p and p + 2),
  // exact because S + D and S - D are even.
  reg              read_valid_reg;
  reg [       2:0] read_lane_reg;
  reg [       6:0] read_count_reg;
  reg [COPY_W-1:0] lane_copies;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= streaming;
    end
  end

  always @(posedge clk) begin
    read_lane_reg  <= in_count_reg[2:0];
    read_count_reg <= in_count_reg;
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

  // Copy value (chain c, pair p, copy i, part r) at ((c * 2 + p) * 2 + i) * 2 + r
  integer c;
  integer p;
  integer r;
  reg [ACC_W-1:0] sum_part;
  reg [ACC_W-1:0] diff_part;

  always @* begin
    lane_copies = {COPY_W{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      for (p = 0; p < 2; p = p + 1) begin
        for (r = 0; r < 2; r = r + 1) begin
          sum_part = rd_data[c*WORD_W+(p*LANES+{29'd0, read_lane_reg})*ACC_C_W+r*ACC_W+:ACC_W];
          diff_part = rd_data[c*WORD_W+((p+2)*LANES+{29'd0, read_lane_reg})*ACC_C_W+r*ACC_W+:ACC_W];
          lane_copies[(((c*2+p)*2+0)*2+r)*ACC_W+:ACC_W] = sum_half(sum_part, diff_part, 1'b0);
          lane_copies[(((c*2+p)*2+1)*2+r)*ACC_W+:ACC_W] = sum_half(sum_part, diff_part, 1'b1);
        end
      end
    end
  end

  // LAG WINDOW
  // Entry 0 holds the newest lag and entry 8 the lag being aligned, which moves on to entry 9
  // while its corrections are summed. The entries after 9 keep only the bits above SHIFT.
  localparam EXACT = HALF + 2;
  localparam COARSE_W = NC * 2 * 2 * 2 * DATA_W;
  reg  [         EXACT*COPY_W-1:0] lags_reg;
  reg  [(TAPS-EXACT)*COARSE_W-1:0] coarse_reg;
  reg                              lags_valid_reg;
  reg  [                      6:0] lags_count_reg;
  wire [        TAPS*COARSE_W-1:0] coarse_lags;
  wire                             lags_shift = read_valid_reg || lags_valid_reg;

  for (gk = 0; gk < EXACT; gk = gk + 1) begin : g_exact
    for (gi = 0; gi < NC * 2 * 2 * 2; gi = gi + 1) begin : g_value
      assign coarse_lags[gk*COARSE_W+gi*DATA_W+:DATA_W] =
          lags_reg[gk*COPY_W+gi*ACC_W+SHIFT+:DATA_W];
    end
  end

  assign coarse_lags[EXACT*COARSE_W+:(TAPS-EXACT)*COARSE_W] = coarse_reg;

  always @(posedge clk) begin
    if (lags_shift) begin
      lags_reg <= {lags_reg[0+:(EXACT-1)*COPY_W], lane_copies};
      coarse_reg <= {
        coarse_reg[0+:(TAPS-EXACT-1)*COARSE_W], coarse_lags[(EXACT-1)*COARSE_W+:COARSE_W]
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lags_valid_reg <= 1'b0;
    end else begin
      lags_valid_reg <= read_valid_reg;
    end
    lags_count_reg <= read_count_reg;
  end

  // Window position of the centre lag
  wire [9:0] centre_position = {3'd0, lags_count_reg} - 10'd16 - {7'd0, first_lane_reg};
  wire centre_out = lags_valid_reg && (lags_count_reg >= 7'd16);
  wire centre_aligned = !centre_position[9] && (centre_position[8:0] < {2'd0, window_reg});

  // Sign extension of the alternating sums
  function signed [ALT_W-1:0] alt_term;
    input [DATA_W-1:0] value;
    begin
      alt_term = {{(ALT_W - DATA_W) {value[DATA_W-1]}}, value};
    end
  endfunction

  // ALTERNATING SUMS
  // The sum over the window of (-1)^e times entry e follows the window as it shifts: the new
  // lag is added, the old sum subtracted and the lag that leaves added back. The first lag of
  // a stream starts the sum, and the lags that leave before the stream has filled the window
  // are not part of it.
  reg [NC*2*2*2*ALT_W-1:0] alt_reg;
  wire alt_first = (read_count_reg == 7'd0);
  wire alt_full = (read_count_reg >= 7'd17);

  for (gi = 0; gi < NC * 2 * 2 * 2; gi = gi + 1) begin : g_alt
    wire signed [ALT_W-1:0] entering = alt_term(lane_copies[gi*ACC_W+SHIFT+:DATA_W]);
    wire signed [ALT_W-1:0] leaving = alt_term(coarse_lags[(TAPS-1)*COARSE_W+gi*DATA_W+:DATA_W]);
    wire signed [ALT_W-1:0] previous = alt_reg[gi*ALT_W+:ALT_W];

    always @(posedge clk) begin
      if (read_valid_reg) begin
        alt_reg[gi*ALT_W+:ALT_W] <= entering - (alt_first ? {ALT_W{1'b0}} : previous) +
            (alt_full ? leaving : {ALT_W{1'b0}});
      end
    end
  end

  function signed [TOTAL_W-1:0] product_term;
    input [PROD_W-1:0] value;
    begin
      product_term = {{(TOTAL_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  // FILTERS
  // A'(p) = A(p) + sum_k c(k) A(p - k), with c the taps less the unit centre tap, taken on the
  // lags without their low SHIFT bits. The taps are real but for the Nyquist bin, whose part
  // alternates in sign over k, so the imaginary parts enter as one product with an
  // alternating sum of the lags.
  wire [NC*2*2*2*TOTAL_W-1:0] totals;  // corrections per chain, pair, copy and part

  for (gc = 0; gc < NC; gc = gc + 1) begin : g_chain
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_copy
      /* verilator lint_off UNUSEDSIGNAL */  // sign bits of the kept taps, imaginary parts but one
      wire [TAPS*32-1:0] taps = (gi == 0) ? taps1[gc*TAPS*32+:TAPS*32] : taps2[gc*TAPS*32+:TAPS*32];
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [NYQ_W-1:0] nyquist = taps[(HALF+1)*32+16+:NYQ_W];
      wire signed [PROD_W-1:0] products[0:1][0:1][0:TAPS-1];  // pair, part, tap

      for (gk = 0; gk < TAPS; gk = gk + 1) begin : g_tap
        // The generator keeps taps -1 and 1 in 12 bits and the others in 10, as differences
        // from the unit centre tap, so the low bits of every tap are its correction.
        localparam WIDTH = ((gk == HALF - 1) || (gk == HALF + 1)) ? CORR_W : NARROW_W;
        wire signed [WIDTH-1:0] corr = taps[gk*32+:WIDTH];

        // Lag (p - k) of the pair and part sits in window entry 8 + k.
        for (gp = 0; gp < 2; gp = gp + 1) begin : g_pair
          for (gr = 0; gr < 2; gr = gr + 1) begin : g_part
            localparam AT = ((gc * 2 + gp) * 2 + gi) * 2 + gr;
            wire signed [DATA_W-1:0] lag = coarse_lags[gk*COARSE_W+AT*DATA_W+:DATA_W];
            assign products[gp][gr][gk] = corr * lag;
          end
        end
      end

      for (gp = 0; gp < 2; gp = gp + 1) begin : g_pair
        reg signed [TOTAL_W-1:0] total    [0:1];
        reg signed [  ALT_W-1:0] alt      [0:1];
        reg signed [TOTAL_W-1:0] total_reg[0:1];
        integer                  k;
        integer                  part;

        always @* begin
          for (part = 0; part < 2; part = part + 1) begin
            total[part] = {TOTAL_W{1'b0}};
            alt[part]   = alt_reg[(((gc*2+gp)*2+gi)*2+part)*ALT_W+:ALT_W];
            for (k = 0; k < TAPS; k = k + 1) begin
              total[part] = total[part] + product_term(products[gp][part][k]);
            end
          end
          // Re += q alt(Im), Im -= q alt(Re)
          total[0] = total[0] + nyquist * alt[1];
          total[1] = total[1] - nyquist * alt[0];
        end

        always @(posedge clk) begin
          total_reg[0] <= total[0];
          total_reg[1] <= total[1];
        end

        assign totals[(((gc*2+gp)*2+gi)*2+0)*TOTAL_W+:TOTAL_W] = total_reg[0];
        assign totals[(((gc*2+gp)*2+gi)*2+1)*TOTAL_W+:TOTAL_W] = total_reg[1];
      end
    end
  end

  // FLAGS ALONG THE FILTER
  reg       out_valid_reg;
  reg       out_aligned_reg;
  reg [2:0] out_lane_reg;
  reg [6:0] out_count_reg;

  always @(posedge clk) begin
    out_aligned_reg <= centre_aligned;
    out_lane_reg    <= lags_count_reg[2:0];
    out_count_reg   <= lags_count_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= centre_out;
    end
  end

  // ALIGNED LANE
  // The copies of the centre lag give the captured S and D back exactly, and the rounded
  // sum or difference of the two corrections is added to them.
  function [ACC_W-1:0] saturate;
    input signed [ACC_W+1:0] value;
    begin
      if (value > $signed({3'd0, {(ACC_W - 1) {1'b1}}})) begin
        saturate = {1'b0, {(ACC_W - 1) {1'b1}}};
      end else if (value < -$signed({3'd0, {(ACC_W - 1) {1'b1}}}) - 1) begin
        saturate = {1'b1, {(ACC_W - 1) {1'b0}}};
      end else begin
        saturate = value[ACC_W-1:0];
      end
    end
  endfunction

  function signed [SUM_W-1:0] sum_term;
    input [TOTAL_W-1:0] value;
    begin
      sum_term = {{(SUM_W - TOTAL_W) {value[TOTAL_W-1]}}, value};
    end
  endfunction

  reg [NC*NS*ACC_C_W-1:0] lane_value;
  reg signed [ACC_W:0] copy1;
  reg signed [ACC_W:0] copy2;
  reg signed [ACC_W+1:0] exact;
  reg signed [SUM_W-1:0] correction;
  /* verilator lint_off UNUSEDSIGNAL */  // the correction stays within the accumulator range
  reg signed [SUM_W-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  integer stream;
  integer at;

  always @* begin
    for (c = 0; c < NC; c = c + 1) begin
      for (stream = 0; stream < NS; stream = stream + 1) begin
        for (r = 0; r < 2; r = r + 1) begin
          at = (((c * 2 + stream % 2) * 2) * 2 + r);
          copy1 = $signed(
              {
                lags_reg[(HALF+1)*COPY_W+at*ACC_W+ACC_W-1],
                lags_reg[(HALF+1)*COPY_W+at*ACC_W+:ACC_W]
              }
          );
          copy2 = $signed(
              {
                lags_reg[(HALF+1)*COPY_W+(at+2)*ACC_W+ACC_W-1],
                lags_reg[(HALF+1)*COPY_W+(at+2)*ACC_W+:ACC_W]
              }
          );
          if (stream < 2) begin
            exact = copy1 + copy2;
            correction = sum_term(totals[at*TOTAL_W+:TOTAL_W]) +
                sum_term(totals[(at+2)*TOTAL_W+:TOTAL_W]);
          end else begin
            exact = copy1 - copy2;
            correction = sum_term(totals[at*TOTAL_W+:TOTAL_W]) -
                sum_term(totals[(at+2)*TOTAL_W+:TOTAL_W]);
          end
          rounded = (correction + ROUND_HALF) >>> (TAP_FRAC - SHIFT);
          lane_value[(c*NS+stream)*ACC_C_W+r*ACC_W+:ACC_W] = out_aligned_reg ?
              saturate(exact + rounded[ACC_W+1:0]) : exact[ACC_W-1:0];
        end
      end
    end
  end

  // OUTPUT WORD
  // The word is built lane by lane, or loaded whole from the RAM for a passed beat, and is
  // written back and streamed in the cycle after its last lane.
  reg  [ALL_W-1:0] word_reg;
  wire [      2:0] done_lane = out_lane_reg;
  wire             lane_done = out_valid_reg;
  wire             aligned_done = lane_done && (done_lane == 3'd7);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      6:0] done_count = out_count_reg - 7'd16;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      5:0] aligned_beat = {2'd0, done_count[6:3]};
  reg              pass_data_reg;
  reg  [      5:0] pass_beat_reg;
  reg              pass_last_reg;

  always @(posedge clk) begin
    if (lane_done) begin
      for (c = 0; c < NC; c = c + 1) begin
        for (stream = 0; stream < NS; stream = stream + 1) begin
          word_reg[c*WORD_W+(stream*LANES+{29'd0, done_lane})*ACC_C_W+:ACC_C_W] <=
              lane_value[(c*NS+stream)*ACC_C_W+:ACC_C_W];
        end
      end
    end else if (pass_data_reg) begin
      word_reg <= rd_data;
    end
  end

  assign m_data  = word_reg;
  assign wr_data = word_reg;

  // WRITE-BACK AND REPLAY
  wire [5:0] out_beat = aligned_done ? aligned_beat : pass_beat_reg;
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
      m_valid <= aligned_done || pass_data_reg;
      m_last <= pass_data_reg && pass_last_reg;
      wr_en <= aligned_done;
    end
  end

  always @(posedge clk) begin
    pass_beat_reg <= beat_reg;
    m_lag0 <= out_lag0;
    m_final <= out_final;
    wr_addr <= (first_word_reg + aligned_beat[4:0]) & word_mask_reg;
  end

endmodule

// CEF capture into the accumulator RAMs, with tap rounding on the way out.
`include "agc_defs.vh"

module agc_chan_est_acc #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input wire clk,
    input wire rst_n,

    // Capture control
    input  wire                  cap_arm,
    input  wire                  cap_flush,
    input  wire [`AGC_IDX_W-1:0] cef_idx,
    input  wire [           3:0] cef_log2,
    input  wire [           6:0] lead_lags,
    input  wire                  large_cef,
    output reg                   cap_late,
    output reg                   cap_begin,
    output reg                   cap_done,

    // Copy alignment of the large capture
    input wire                     align_taps_start,
    input wire [NUM_CHAINS*16-1:0] align_phase,
    input wire [             15:0] align_rate,
    input wire [  `AGC_FOLD_W-1:0] fold_table,
    input wire [              6:0] align_window,

    // Slot stream
    input wire                                 slot_valid,
    input wire [               `AGC_IDX_W-1:0] slot_tag,
    input wire [NUM_CHAINS*2*`AGC_XBEAT_W-1:0] slot_xc,

    // Read requests
    input wire       rd_req,
    input wire [1:0] rd_kind,
    input wire       rd_last,
    input wire [4:0] rd_word,

    // Tap stream
    output reg                                                  tap_valid,
    output reg [                                           1:0] tap_kind,
    output reg                                                  tap_last,
    output reg [                                           4:0] tap_word,
    output reg [                                           9:0] tap_lag0,
    output reg [                                           7:0] tap_final,
    output reg [   NUM_CHAINS*NUM_STREAMS*8*`AGC_CIR_TAP_W-1:0] tap_data,
    output reg [NUM_CHAINS*NUM_STREAMS*8*2*`AGC_CIR_FINE_W-1:0] tap_fine
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;
  localparam LANES = `AGC_LANES;
  localparam XW = `AGC_XW;
  localparam ACC_W = XW + 4;
  localparam ACC_C_W = 2 * ACC_W;
  localparam TAP_W = `AGC_CIR_W;
  localparam FINE_W = `AGC_CIR_FINE_W;
  localparam WORD_W = NS * LANES * ACC_C_W;
  localparam ADDR_W = 5;
  localparam POS_W = 16;
  localparam LAG_W = 10;
  localparam POS_MAX = 16383;
  localparam POS_MIN = -16384;
  localparam [1:0] KIND_STREAM = 2'd0;

  // Segment terms: XB on even segments, negated on all but 2 and 5
  localparam [7:0] SEG_NEG = 8'b1101_1011;

  // FRAME GEOMETRY
  reg  [`AGC_IDX_W-1:0] start_idx_reg;
  reg  [     POS_W-1:0] window_len_reg;
  reg  [     POS_W-1:0] copy2_end_reg;
  reg  [     POS_W-1:0] lag_base_reg;
  reg  [    ADDR_W-1:0] word_mask_reg;
  reg                   window_open_reg;
  reg                   copy2_open_reg;
  reg  [       POS_W:0] copy2_from_reg;
  reg  [       POS_W:0] last_from_reg;
  wire [     POS_W-1:0] cef_len = {{(POS_W - 1) {1'b0}}, 1'b1} << cef_log2;
  wire [     POS_W-1:0] final_start = large_cef ? 16'd17 * cef_len : 16'd7 * cef_len;
  wire [     POS_W-1:0] window_len = 16'd8 * cef_len;
  wire [     POS_W-1:0] copy2_start = 16'd10 * cef_len;
  wire [     POS_W-1:0] copy2_end = 16'd18 * cef_len;
  wire [     POS_W-1:0] capture_end = (large_cef ? 16'd18 * cef_len : 16'd8 * cef_len) - 16'd1;
  // Only the low bits of these values are needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     POS_W-1:0] cef_words = cef_len >> 3;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    start_idx_reg <= cef_idx + {15'd0, cef_len, 1'b0} - 32'd1 - {25'd0, lead_lags};
    window_len_reg <= window_len;
    copy2_end_reg <= copy2_end;
    lag_base_reg <= final_start + {9'd0, lead_lags};
    word_mask_reg <= cef_words[ADDR_W-1:0] - 5'd1;
    window_open_reg <= $signed(window_len) > 0;
    copy2_open_reg <= $signed(copy2_end) > $signed(copy2_start);
    copy2_from_reg <= $signed({copy2_start[POS_W-1], copy2_start}) - 17'sd7;
    last_from_reg <= $signed({capture_end[POS_W-1], capture_end}) - 17'sd7;
  end

  // LANE BOUNDS
  // Each bound is registered less the lane number, one bit wider, so that every lane
  // compares pos itself instead of pos + j. This is exact because pos is clamped to
  // 15 bits and pos + j never wraps.
  localparam BOUND_W = POS_W + 1;
  reg [LANES*BOUND_W-1:0] copy1_end_lane_reg;
  reg [LANES*BOUND_W-1:0] copy2_start_lane_reg;
  reg [LANES*BOUND_W-1:0] copy2_end_lane_reg;
  reg [LANES*BOUND_W-1:0] init_end_lane_reg;
  reg [LANES*BOUND_W-1:0] final_start_lane_reg;
  reg [LANES*BOUND_W-1:0] final_end_lane_reg;
  reg [LANES*POS_W-1:0] copy2_offset_lane_reg;  // j - copy2_start
  integer lane;

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      copy1_end_lane_reg[lane*BOUND_W+:BOUND_W] <=
          {window_len[POS_W-1], window_len} - lane[BOUND_W-1:0];
      copy2_start_lane_reg[lane*BOUND_W+:BOUND_W] <=
          {copy2_start[POS_W-1], copy2_start} - lane[BOUND_W-1:0];
      copy2_end_lane_reg[lane*BOUND_W+:BOUND_W] <=
          {copy2_end[POS_W-1], copy2_end} - lane[BOUND_W-1:0];
      init_end_lane_reg[lane*BOUND_W+:BOUND_W] <= {cef_len[POS_W-1], cef_len} - lane[BOUND_W-1:0];
      final_start_lane_reg[lane*BOUND_W+:BOUND_W] <=
          {final_start[POS_W-1], final_start} - lane[BOUND_W-1:0];
      final_end_lane_reg[lane*BOUND_W+:BOUND_W] <=
          {capture_end[POS_W-1], capture_end} - lane[BOUND_W-1:0];
      copy2_offset_lane_reg[lane*POS_W+:POS_W] <= lane[POS_W-1:0] - copy2_start;
    end
  end

  // LANE CONTROL
  wire signed [`AGC_IDX_W-1:0] pos_wide = $signed(slot_tag - start_idx_reg);
  wire signed [     POS_W-1:0] pos = (pos_wide > POS_MAX) ? POS_MAX[POS_W-1:0] :
      (pos_wide < POS_MIN) ? POS_MIN[POS_W-1:0] : pos_wide[POS_W-1:0];
  wire signed [POS_W:0] pos_ext = {pos[POS_W-1], pos};
  wire [ADDR_W-1:0] cap_addr = (slot_tag[ADDR_W+2:3] - cef_idx[ADDR_W+2:3]) & word_mask_reg;

  // SEGMENT
  // The segment is bits k + 2 to k of pos + offset modulo 2^POS_W, with k = cef_log2 and
  // an offset of j, or j - copy2_start in copy 2. These are the low bits of (pos >> k) +
  // (offset >> k) and the carry out of the k low bits. That carry is a compare, which
  // keeps a wide adder off the path from pos.
  wire [POS_W-1:0] low_mask = ~({POS_W{1'b1}} << cef_log2);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] pos_high = pos >> cef_log2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POS_W-1:0] pos_low = pos & low_mask;

  function [2:0] lane_segment;
    input [POS_W-1:0] offset;
    input [POS_W-1:0] negated;  // -offset
    input [2:0] pos_part;
    input [POS_W-1:0] pos_part_low;
    input [POS_W-1:0] mask;
    input [3:0] shift;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [POS_W-1:0] offset_high;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [POS_W-1:0] negated_low;
    reg carry;
    reg [2:0] sum;
    begin
      offset_high = offset >> shift;
      negated_low = negated & mask;
      carry = (negated_low != {POS_W{1'b0}}) && (pos_part_low >= negated_low);
      sum = pos_part + offset_high[2:0] + {2'd0, carry};

      // Above bit POS_W - 1 the shift repeats the sign bit
      if (shift == 4'd15) begin
        lane_segment = {3{sum[0]}};
      end else if (shift == 4'd14) begin
        lane_segment = {sum[1], sum[1:0]};
      end else begin
        lane_segment = sum;
      end
    end
  endfunction

  reg [LANES-1:0] lane_in;
  reg [LANES-1:0] lane_init;
  reg [LANES-1:0] lane_final;
  reg [LANES-1:0] lane_neg;
  reg [LANES-1:0] lane_xb;
  reg [LANES-1:0] lane_copy2;
  reg [2:0] seg;
  reg [2:0] seg1;
  reg [2:0] seg2;
  reg in_copy1;
  reg in_copy2;
  integer j;

  always @* begin
    lane_in = {LANES{1'b0}};
    lane_init = {LANES{1'b0}};
    lane_final = {LANES{1'b0}};
    lane_neg = {LANES{1'b0}};
    lane_xb = {LANES{1'b0}};
    lane_copy2 = {LANES{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      in_copy1 = (pos_ext >= -$signed(j[BOUND_W-1:0])) &&
          (pos_ext < $signed(copy1_end_lane_reg[j*BOUND_W+:BOUND_W]));
      in_copy2 = large_cef && (pos_ext >= $signed(copy2_start_lane_reg[j*BOUND_W+:BOUND_W])) &&
          (pos_ext < $signed(copy2_end_lane_reg[j*BOUND_W+:BOUND_W]));
      seg1 = lane_segment(j[POS_W-1:0], -j[POS_W-1:0], pos_high[2:0], pos_low, low_mask, cef_log2);
      seg2 = lane_segment(
        copy2_offset_lane_reg[j*POS_W+:POS_W],
        copy2_start_lane_reg[j*BOUND_W+:POS_W],
        pos_high[2:0],
        pos_low,
        low_mask,
        cef_log2
      );
      seg = in_copy2 ? seg2 : seg1;
      lane_in[j] = in_copy1 || in_copy2;
      lane_init[j] = in_copy1 && (pos_ext < $signed(init_end_lane_reg[j*BOUND_W+:BOUND_W]));
      lane_final[j] = (pos_ext >= $signed(final_start_lane_reg[j*BOUND_W+:BOUND_W])) &&
          (pos_ext <= $signed(final_end_lane_reg[j*BOUND_W+:BOUND_W])) && (in_copy1 || in_copy2);
      lane_neg[j] = SEG_NEG[seg];
      lane_xb[j] = ~seg[0];
      lane_copy2[j] = in_copy2;
    end
  end

  // CAPTURE STATE
  reg  cap_active_reg;
  reg  cap_started_reg;
  reg  cap_pending_reg;  // armed, window bounds not yet loaded

  // The beat tests compare pos with bounds moved by the seven lanes. This equals testing
  // every lane but keeps the lane adders off the path to the capture state.
  wire copy1_low = pos >= -16'sd7;
  wire copy1_high = pos < $signed(window_len_reg);
  wire copy2_low = pos_ext >= $signed(copy2_from_reg);
  wire copy2_high = pos < $signed(copy2_end_reg);
  wire touches_copy1 = window_open_reg && copy1_low && copy1_high;
  wire touches_copy2 = large_cef && copy2_open_reg && copy2_low && copy2_high;
  wire touches = touches_copy1 || touches_copy2;
  wire accept = cap_active_reg && slot_valid && touches;
  wire late = accept && !cap_started_reg && (pos > 0);
  wire last_beat = accept && (pos_ext >= $signed(last_from_reg));

  always @(posedge clk) begin
    if (!rst_n || cap_flush || cap_arm) begin
      cap_started_reg <= 1'b0;
      cap_active_reg  <= 1'b0;
      cap_pending_reg <= rst_n && !cap_flush;
    end else if (cap_pending_reg) begin
      // The window bounds reach start_idx_reg two cycles after the arm, so the capture
      // opens one cycle late. Opening at once would test that cycle's beat against the
      // previous frame's window and could flag it as late.
      cap_pending_reg <= 1'b0;
      cap_active_reg  <= 1'b1;
    end else if (accept) begin
      cap_started_reg <= 1'b1;
      if (last_beat || late) begin
        cap_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || cap_flush) begin
      cap_late <= 1'b0;
    end else begin
      cap_late <= late;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || cap_flush) begin
      cap_begin <= 1'b0;
    end else begin
      cap_begin <= accept && !late && !cap_started_reg;
    end
  end

  // STAGE A
  reg                                 a_valid;
  reg                                 a_last;
  reg                                 a_stream;
  reg         [           ADDR_W-1:0] a_addr;
  reg         [            LAG_W-1:0] a_lag0;
  reg         [            LANES-1:0] a_in;
  reg         [            LANES-1:0] a_init;
  reg         [            LANES-1:0] a_final;
  reg         [            LANES-1:0] a_neg;
  reg         [            LANES-1:0] a_xb;
  reg         [            LANES-1:0] a_copy2;
  reg         [NC*2*`AGC_XBEAT_W-1:0] a_xc;
  reg                                 r_valid;
  reg         [                  1:0] r_kind;
  reg                                 r_last;
  reg         [           ADDR_W-1:0] r_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [            POS_W-1:0] lag0_full = pos - $signed(lag_base_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || cap_flush) begin
      a_valid <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      a_valid <= accept && !late;
      r_valid <= rd_req;
    end
  end

  always @(posedge clk) begin
    a_last <= last_beat;
    a_stream <= |lane_final;
    a_addr <= cap_addr;
    a_lag0 <= lag0_full[LAG_W-1:0];
    a_in <= lane_in;
    a_init <= lane_init;
    a_final <= lane_final;
    a_neg <= lane_neg;
    a_xb <= lane_xb;
    a_copy2 <= lane_copy2;
    a_xc <= slot_xc;
    r_kind <= rd_kind;
    r_last <= rd_last;
    r_word <= rd_word;
  end

  // COPY ALIGNMENT
  // In the large capture the last segment is not streamed. The alignment replays every lag
  // from the RAMs once the capture is written, with the window aligned in place.
  wire                 replay = (NS > 2) && large_cef;
  wire                 align_rd_en;
  wire [   ADDR_W-1:0] align_rd_addr;
  wire                 align_wr_en;
  wire [   ADDR_W-1:0] align_wr_addr;
  wire [NC*WORD_W-1:0] align_wr_data;
  wire                 align_valid;
  wire                 align_last;
  wire [    LAG_W-1:0] align_lag0;
  wire [    LANES-1:0] align_final;
  wire [NC*WORD_W-1:0] align_data;
  wire [NC*WORD_W-1:0] ram_rd_data;
  reg                  replay_start_reg;
  reg                  d_valid;
  reg                  d_last;
  reg                  d_stream;
  reg  [   ADDR_W-1:0] d_addr;
  reg  [    LAG_W-1:0] d_lag0;
  reg  [    LANES-1:0] d_final;
  reg  [NC*WORD_W-1:0] d_acc;

  always @(posedge clk) begin
    if (!rst_n || cap_flush) begin
      replay_start_reg <= 1'b0;
    end else begin
      replay_start_reg <= replay && d_valid && d_last;
    end
  end

  generate
    if (NS > 2) begin : g_align
      /* verilator lint_off UNUSEDSIGNAL */  // lags are taken modulo N_C
      wire [POS_W-1:0] first_pos = 16'd0 - {9'd0, lead_lags} - 16'd1;
      /* verilator lint_on UNUSEDSIGNAL */

      agc_chan_est_align #(
          .NUM_CHAINS(NC)
      ) u_align (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (cap_flush),
          .taps_start(align_taps_start),
          .cef_log2  (cef_log2),
          .phase     (align_phase),
          .rate      (align_rate),
          .fold_table(fold_table),
          .start     (replay_start_reg),
          .first_word(first_pos[7:3] & word_mask_reg),
          .first_lane(first_pos[2:0]),
          .word_mask (word_mask_reg),
          .window    (align_window),
          .lead_lags (lead_lags),
          .rd_en     (align_rd_en),
          .rd_addr   (align_rd_addr),
          .rd_data   (ram_rd_data),
          .wr_en     (align_wr_en),
          .wr_addr   (align_wr_addr),
          .wr_data   (align_wr_data),
          .m_valid   (align_valid),
          .m_last    (align_last),
          .m_lag0    (align_lag0),
          .m_final   (align_final),
          .m_data    (align_data)
      );
    end else begin : g_no_align
      // The small build has no alignment, and its settings are unused.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused = align_taps_start ^ (^align_phase) ^ (^align_rate) ^ (^fold_table) ^
          (^align_window) ^ replay_start_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      assign align_rd_en   = 1'b0;
      assign align_rd_addr = {ADDR_W{1'b0}};
      assign align_wr_en   = 1'b0;
      assign align_wr_addr = {ADDR_W{1'b0}};
      assign align_wr_data = {NC * WORD_W{1'b0}};
      assign align_valid   = 1'b0;
      assign align_last    = 1'b0;
      assign align_lag0    = {LAG_W{1'b0}};
      assign align_final   = {LANES{1'b0}};
      assign align_data    = {NC * WORD_W{1'b0}};
    end
  endgenerate

  // ACCUMULATOR RAMS
  // The read select uses the capture flag, not the lane decode, to keep the tag-to-address
  // path short. A capture beat outside the window reads a word and leaves it unwritten.
  wire ram_rd_en = (cap_active_reg && slot_valid) || rd_req || align_rd_en;
  wire [ADDR_W-1:0] ram_rd_addr = cap_active_reg ? cap_addr : align_rd_en ? align_rd_addr : rd_word;
  wire ram_wr_en = d_valid || align_wr_en;
  wire [ADDR_W-1:0] ram_wr_addr = align_wr_en ? align_wr_addr : d_addr;
  wire [NC*WORD_W-1:0] ram_wr_data = align_wr_en ? align_wr_data : d_acc;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_ram
      agc_ram_1r1w #(
          .DATA_W(WORD_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_wr_en),
          .wr_addr(ram_wr_addr),
          .wr_data(ram_wr_data[c*WORD_W+:WORD_W]),
          .rd_en  (ram_rd_en),
          .rd_addr(ram_rd_addr),
          .rd_data(ram_rd_data[c*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // STAGE B: ADD
  wire [NC*WORD_W-1:0] sum;
  genvar st;
  genvar ln;
  genvar part;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_chain
      for (st = 0; st < NS; st = st + 1) begin : g_stream
        for (ln = 0; ln < LANES; ln = ln + 1) begin : g_lane
          for (part = 0; part < 2; part = part + 1) begin : g_part
            localparam AT = ((c * NS + st) * LANES + ln) * ACC_C_W + part * ACC_W;
            localparam XA_AT = (2 * c + st % 2) * `AGC_XBEAT_W + ln * 2 * `AGC_XC_W + part * XW;
            localparam XB_AT = XA_AT + `AGC_XC_W;
            wire signed [ACC_W-1:0] base = a_init[ln] ? {ACC_W{1'b0}} : ram_rd_data[AT+:ACC_W];
            wire signed [   XW-1:0] term = a_xb[ln] ? a_xc[XB_AT+:XW] : a_xc[XA_AT+:XW];
            wire negate = a_neg[ln] ^ (a_copy2[ln] && (st >= 2));
            wire signed [ACC_W-1:0] term_wide = {{(ACC_W - XW) {term[XW-1]}}, term};
            assign sum[AT+:ACC_W] = !a_in[ln] ? base : negate ? base - term_wide : base + term_wide;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || cap_flush) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= a_valid;
    end
  end

  always @(posedge clk) begin
    d_last <= a_last;
    d_stream <= a_stream;
    d_addr <= a_addr;
    d_lag0 <= a_lag0;
    d_final <= a_final;
    d_acc <= sum;
  end

  always @(posedge clk) begin
    if (!rst_n || cap_flush) begin
      cap_done <= 1'b0;
    end else begin
      cap_done <= replay ? align_valid && align_last : d_valid && d_last;
    end
  end

  // STAGE E: ROUND TO TAPS
  // The bits of the sum just below the tap LSB go along with every tap, so that the noise
  // sums need not square the rounded taps.
  wire from_capture = d_valid && d_stream && !replay;
  wire [NC*WORD_W-1:0] round_src = from_capture ? d_acc : align_valid ? align_data : ram_rd_data;
  wire [3:0] round_shift = cef_log2 + {3'd0, large_cef};
  reg [NC*NS*LANES*`AGC_CIR_TAP_W-1:0] taps;
  reg [NC*NS*LANES*2*FINE_W-1:0] fines;
  reg signed [ACC_W:0] biased;
  reg signed [ACC_W:0] shifted;
  /* verilator lint_off UNUSEDSIGNAL */  // bits of the tap itself
  reg [ACC_W:0] below;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ACC_W:0] half;
  integer idx;

  always @* begin
    half = {{ACC_W{1'b0}}, 1'b1} << (round_shift - 4'd1);
    taps = {NC * NS * LANES * `AGC_CIR_TAP_W{1'b0}};
    for (idx = 0; idx < NC * NS * LANES * 2; idx = idx + 1) begin
      biased = $signed({round_src[idx*ACC_W+ACC_W-1], round_src[idx*ACC_W+:ACC_W]}) + $signed(half);
      shifted = biased >>> round_shift;
      below = biased >> (round_shift - FINE_W[3:0]);
      fines[idx*FINE_W+:FINE_W] = below[FINE_W-1:0];
      if (shifted > 32767) begin
        taps[idx*TAP_W+:TAP_W] = 16'h7fff;
      end else if (shifted < -32768) begin
        taps[idx*TAP_W+:TAP_W] = 16'h8000;
      end else begin
        taps[idx*TAP_W+:TAP_W] = shifted[TAP_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || cap_flush) begin
      tap_valid <= 1'b0;
    end else begin
      tap_valid <= from_capture || r_valid || align_valid;
    end
  end

  always @(posedge clk) begin
    tap_kind  <= (from_capture || align_valid) ? KIND_STREAM : r_kind;
    tap_last  <= from_capture ? d_last : align_valid ? align_last : r_last;
    tap_word  <= from_capture ? d_addr : r_word;
    tap_lag0  <= align_valid ? align_lag0 : d_lag0;
    tap_final <= from_capture ? d_final : align_valid ? align_final : {LANES{1'b1}};
    tap_data  <= taps;
    tap_fine  <= fines;
  end

endmodule

// Per-chain L-STF detector on the search correlator output.
`include "agc_defs.vh"

module agc_detector (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [            15:0] cfg_low_th,
    input  wire [            15:0] cfg_ver_th,
    input  wire [            15:0] cfg_ptm_floor,
    input  wire [             3:0] cfg_kv,
    input  wire [             5:0] cfg_kp,
    input  wire                    short_lstf,
    input  wire                    flush,
    input  wire                    c_valid,
    input  wire [  `AGC_IDX_W-1:0] c_tag,
    input  wire [`AGC_XBEAT_W-1:0] c_xc,
    input  wire [ `AGC_BEAT_W-1:0] c_data,
    input  wire                    hold,
    input  wire                    drop,
    input  wire                    take,
    output wire                    busy,
    output wire                    locked,
    output wire [            29:0] pwr,
    output wire                    ver_valid,
    output wire                    pk_valid,
    output wire [  `AGC_IDX_W-1:0] pk_idx,
    output wire [            35:0] pk_xc,
    output wire [            35:0] pk_xc_prev,
    output wire [            35:0] pk_xc_next,
    output wire                    pk_hit,
    output wire                    pre_valid,
    output wire [  `AGC_IDX_W-1:0] pre_idx,
    output wire                    ev_false_start
);

  localparam LANES = `AGC_LANES;
  localparam PAIRS = 4;  // first level of the beat maximum tree
  localparam IDX_W = `AGC_IDX_W;
  localparam XW = `AGC_XW;
  localparam SW = `AGC_SW;
  localparam AW = 18;  // XA component after saturation
  localparam XA_W = 2 * AW;
  localparam MAG_W = 2 * AW;
  localparam P_W = MAG_W + 1;
  localparam SPOW_W = 2 * SW;
  localparam ESUM_W = SPOW_W + 3;
  localparam PWR_W = ESUM_W + 3;
  localparam PSUM_W = P_W + 3;
  localparam SP_W = PSUM_W + 3;
  localparam TH_W = 16;
  localparam HALF = 15;  // split point of the threshold products
  localparam THR_W = TH_W + PWR_W;
  localparam THPM_W = TH_W + HALF + 2 * HALF;
  localparam CMP_W = P_W + 11;
  localparam CNT_W = 6;
  localparam CNT_MAX = 63;
  localparam SETTLE_BEATS = 25;  // 24 input beats and the input register
  localparam SETTLE_W = 5;
  localparam SPREAD = 4;  // samples a peak's counts spread past its first one
  localparam WIN_N = 6;  // preemption window, n - 3 to n + 2
  localparam WIN_D = WIN_N - 1;
  localparam WIN_EXT = LANES + WIN_D;  // samples 8b - 3 to 8b + 9


  localparam [1:0] ST_SEARCH = 2'd0;
  localparam [1:0] ST_SCAN = 2'd1;
  localparam [1:0] ST_CAND = 2'd2;
  localparam [1:0] ST_LOCK = 2'd3;

  integer lane;
  integer win_a;
  integer win_b;

  // L-STF PERIOD
  // At N_L = 32 phase bit 5 is held at 0, so only counters 0 to 31 are used.
  wire [5:0] phase_mask = {!short_lstf, 5'h1F};
  wire [5:0] far_distance = short_lstf ? 6'd29 : 6'd61;
  wire [3:0] scan_beats = short_lstf ? 4'd4 : 4'd8;

  function [AW-1:0] sat18;
    input [XW-1:0] value;
    begin
      if (value[XW-1:AW-1] == {(XW - AW + 1) {1'b0}} || value[XW-1:AW-1] == {(XW - AW + 1) {1'b1}})
        sat18 = value[AW-1:0];
      else sat18 = {value[XW-1], {(AW - 1) {~value[XW-1]}}};
    end
  endfunction

  // tie order of the preemption window: n, n - 1, n + 1, n - 2, n + 2, n - 3
  function [2:0] tie_rank;
    input integer place;
    begin
      case (place)
        3: tie_rank = 3'd0;
        2: tie_rank = 3'd1;
        4: tie_rank = 3'd2;
        1: tie_rank = 3'd3;
        5: tie_rank = 3'd4;
        default: tie_rank = 3'd5;
      endcase
    end
  endfunction

  // STAGE 0: INPUT REGISTER
  reg                    valid0_reg;
  reg [       IDX_W-1:0] tag0_reg;
  reg [`AGC_XBEAT_W-1:0] xc0_reg;
  reg [ `AGC_BEAT_W-1:0] data0_reg;

  always @(posedge clk) begin
    if (!rst_n) valid0_reg <= 1'b0;
    else valid0_reg <= c_valid;
  end

  always @(posedge clk) begin
    if (c_valid) begin
      tag0_reg  <= c_tag;
      xc0_reg   <= c_xc;
      data0_reg <= c_data;
    end
  end

  // STAGE 1: SQUARES
  reg                    valid1_reg;
  reg [       IDX_W-1:0] tag1_reg;
  reg [  LANES*XA_W-1:0] xa1_reg;
  reg [ LANES*MAG_W-1:0] mag1_reg;
  reg [LANES*SPOW_W-1:0] spow1_reg;

  always @(posedge clk) begin
    if (!rst_n) valid1_reg <= 1'b0;
    else valid1_reg <= valid0_reg;
  end

  reg        [  LANES*XA_W-1:0] xa0;
  reg        [ LANES*MAG_W-1:0] mag0;
  reg        [LANES*SPOW_W-1:0] spow0;
  reg signed [          AW-1:0] xa_i;
  reg signed [          AW-1:0] xa_q;
  reg signed [          SW-1:0] r_i;
  reg signed [          SW-1:0] r_q;
  reg signed [       MAG_W-1:0] sq_i;
  reg signed [       MAG_W-1:0] sq_q;
  reg signed [      SPOW_W-1:0] rsq_i;
  reg signed [      SPOW_W-1:0] rsq_q;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      xa_i = sat18(xc0_reg[80*lane+:XW]);
      xa_q = sat18(xc0_reg[80*lane+XW+:XW]);
      r_i = data0_reg[24*lane+:SW];
      r_q = data0_reg[24*lane+SW+:SW];
      sq_i = xa_i * xa_i;
      sq_q = xa_q * xa_q;
      rsq_i = r_i * r_i;
      rsq_q = r_q * r_q;
      xa0[XA_W*lane+:XA_W] = {xa_q, xa_i};
      mag0[MAG_W*lane+:MAG_W] = $unsigned(sq_i) + $unsigned(sq_q);
      spow0[SPOW_W*lane+:SPOW_W] = $unsigned(rsq_i) + $unsigned(rsq_q);
    end
  end

  always @(posedge clk) begin
    if (valid0_reg) begin
      tag1_reg  <= tag0_reg;
      xa1_reg   <= xa0;
      mag1_reg  <= mag0;
      spow1_reg <= spow0;
    end
  end

  // STAGE 2: P AND BEAT ENERGY
  reg                   valid2_reg;
  reg [      IDX_W-1:0] tag2_reg;
  reg [ LANES*XA_W-1:0] xa2_reg;
  reg [LANES*MAG_W-1:0] mag2_reg;
  reg [LANES*MAG_W-1:0] magp2_reg;
  reg [  LANES*P_W-1:0] p2_reg;
  reg [     ESUM_W-1:0] esum2_reg;
  reg [      MAG_W-1:0] mag_last_reg;
  reg [LANES*MAG_W-1:0] magp1;
  reg [     ESUM_W-1:0] esum1;

  always @(*) begin
    magp1 = {mag1_reg[0+:(LANES-1)*MAG_W], mag_last_reg};
    esum1 = {ESUM_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1)
    esum1 = esum1 + {{(ESUM_W - SPOW_W) {1'b0}}, spow1_reg[SPOW_W*lane+:SPOW_W]};
  end

  always @(posedge clk) begin
    if (!rst_n) valid2_reg <= 1'b0;
    else valid2_reg <= valid1_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) mag_last_reg <= {MAG_W{1'b0}};
    else if (valid1_reg) mag_last_reg <= mag1_reg[(LANES-1)*MAG_W+:MAG_W];
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      tag2_reg  <= tag1_reg;
      xa2_reg   <= xa1_reg;
      mag2_reg  <= mag1_reg;
      magp2_reg <= magp1;
      esum2_reg <= esum1;
      for (lane = 0; lane < LANES; lane = lane + 1)
      p2_reg[P_W*lane+:P_W] <= {1'b0, mag1_reg[MAG_W*lane+:MAG_W]} +
            {1'b0, magp1[MAG_W*lane+:MAG_W]};
    end
  end

  // STAGE 3: 64-SAMPLE POWER
  reg                   valid3_reg;
  reg [      IDX_W-1:0] tag3_reg;
  reg [ LANES*XA_W-1:0] xa3_reg;
  reg [LANES*MAG_W-1:0] mag3_reg;
  reg [LANES*MAG_W-1:0] magp3_reg;
  reg [  LANES*P_W-1:0] p3_reg;
  reg [      PWR_W-1:0] pwr3_reg;
  reg [     PSUM_W-1:0] psum3_reg;
  reg [   7*ESUM_W-1:0] energy_ring_reg;  // seven previous beats, newest lowest
  reg [      PWR_W-1:0] pwr2;
  reg [     PSUM_W-1:0] psum2;

  always @(*) begin
    pwr2 = {{(PWR_W - ESUM_W) {1'b0}}, esum2_reg};
    for (lane = 0; lane < 7; lane = lane + 1)
    pwr2 = pwr2 + {{(PWR_W - ESUM_W) {1'b0}}, energy_ring_reg[ESUM_W*lane+:ESUM_W]};
    psum2 = {PSUM_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1)
    psum2 = psum2 + {{(PSUM_W - P_W) {1'b0}}, p2_reg[P_W*lane+:P_W]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid3_reg      <= 1'b0;
      energy_ring_reg <= {(7 * ESUM_W) {1'b0}};
    end else begin
      valid3_reg <= valid2_reg;
      if (valid2_reg) energy_ring_reg <= {energy_ring_reg[0+:6*ESUM_W], esum2_reg};
    end
  end

  always @(posedge clk) begin
    if (valid2_reg) begin
      tag3_reg  <= tag2_reg;
      xa3_reg   <= xa2_reg;
      mag3_reg  <= mag2_reg;
      magp3_reg <= magp2_reg;
      p3_reg    <= p2_reg;
      pwr3_reg  <= pwr2;
      psum3_reg <= psum2;
    end
  end

  // STAGE 4: P WINDOW AND THRESHOLD PRODUCTS
  reg                   valid4_reg;
  reg [      IDX_W-1:0] tag4_reg;
  reg [ LANES*XA_W-1:0] xa4_reg;
  reg [LANES*MAG_W-1:0] mag4_reg;
  reg [LANES*MAG_W-1:0] magp4_reg;
  reg [  LANES*P_W-1:0] p4_reg;
  reg [       SP_W-1:0] sp4_reg;
  reg [  TH_W+HALF-1:0] low_hi4_reg;
  reg [  TH_W+HALF-1:0] low_lo4_reg;
  reg [  TH_W+HALF-1:0] ver_hi4_reg;
  reg [  TH_W+HALF-1:0] ver_lo4_reg;
  reg [   7*PSUM_W-1:0] psum_ring_reg;
  reg [       SP_W-1:0] sp3;

  always @(*) begin
    sp3 = {{(SP_W - PSUM_W) {1'b0}}, psum3_reg};
    for (lane = 0; lane < 7; lane = lane + 1)
    sp3 = sp3 + {{(SP_W - PSUM_W) {1'b0}}, psum_ring_reg[PSUM_W*lane+:PSUM_W]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid4_reg    <= 1'b0;
      psum_ring_reg <= {(7 * PSUM_W) {1'b0}};
    end else begin
      valid4_reg <= valid3_reg;
      if (valid3_reg) psum_ring_reg <= {psum_ring_reg[0+:6*PSUM_W], psum3_reg};
    end
  end

  always @(posedge clk) begin
    if (valid3_reg) begin
      tag4_reg    <= tag3_reg;
      xa4_reg     <= xa3_reg;
      mag4_reg    <= mag3_reg;
      magp4_reg   <= magp3_reg;
      p4_reg      <= p3_reg;
      sp4_reg     <= sp3;
      low_hi4_reg <= cfg_low_th * pwr3_reg[PWR_W-1:HALF];
      low_lo4_reg <= cfg_low_th * pwr3_reg[HALF-1:0];
      ver_hi4_reg <= cfg_ver_th * pwr3_reg[PWR_W-1:HALF];
      ver_lo4_reg <= cfg_ver_th * pwr3_reg[HALF-1:0];
    end
  end

  // STAGE 5: THRESHOLDS
  reg                   valid5_reg;
  reg [      IDX_W-1:0] tag5_reg;
  reg [ LANES*XA_W-1:0] xa5_reg;
  reg [LANES*MAG_W-1:0] mag5_reg;
  reg [LANES*MAG_W-1:0] magp5_reg;
  reg [  LANES*P_W-1:0] p5_reg;
  reg [      THR_W-1:0] low_thr5_reg;
  reg [      THR_W-1:0] ver_thr5_reg;
  reg [  TH_W+HALF-1:0] ptm_a5_reg;  // bits 42:30 of the P window
  reg [  TH_W+HALF-1:0] ptm_b5_reg;  // bits 29:15
  reg [  TH_W+HALF-1:0] ptm_c5_reg;  // bits 14:0

  always @(posedge clk) begin
    if (!rst_n) valid5_reg <= 1'b0;
    else valid5_reg <= valid4_reg;
  end

  always @(posedge clk) begin
    if (valid4_reg) begin
      tag5_reg     <= tag4_reg;
      xa5_reg      <= xa4_reg;
      mag5_reg     <= mag4_reg;
      magp5_reg    <= magp4_reg;
      p5_reg       <= p4_reg;
      low_thr5_reg <= {low_hi4_reg, {HALF{1'b0}}} + {{HALF{1'b0}}, low_lo4_reg};
      ver_thr5_reg <= {ver_hi4_reg, {HALF{1'b0}}} + {{HALF{1'b0}}, ver_lo4_reg};
      ptm_a5_reg   <= cfg_ptm_floor * {{(3 * HALF - SP_W) {1'b0}}, sp4_reg[SP_W-1:2*HALF]};
      ptm_b5_reg   <= cfg_ptm_floor * sp4_reg[2*HALF-1:HALF];
      ptm_c5_reg   <= cfg_ptm_floor * sp4_reg[HALF-1:0];
    end
  end

  // STAGE 6: LOW AND VERIFY COMPARISONS
  reg                   valid6_reg;
  reg [      IDX_W-1:0] tag6_reg;
  reg [ LANES*XA_W-1:0] xa6_reg;
  reg [LANES*MAG_W-1:0] mag6_reg;
  reg [LANES*MAG_W-1:0] magp6_reg;
  reg [  LANES*P_W-1:0] p6_reg;
  reg [      LANES-1:0] low6_reg;
  reg [      LANES-1:0] ver6_reg;
  reg [     THPM_W-1:0] ptm_thr6_reg;
  reg [LANES*CMP_W-1:0] p_scaled5;

  // P is doubled at N_L = 32. Noise then gives the same metric at both lengths, so the
  // default thresholds keep their false-start rate.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (short_lstf) p_scaled5[CMP_W*lane+:CMP_W] = {p5_reg[P_W*lane+:P_W], 11'd0};
      else p_scaled5[CMP_W*lane+:CMP_W] = {1'b0, p5_reg[P_W*lane+:P_W], 10'd0};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) valid6_reg <= 1'b0;
    else valid6_reg <= valid5_reg;
  end

  always @(posedge clk) begin
    if (valid5_reg) begin
      tag6_reg <= tag5_reg;
      xa6_reg <= xa5_reg;
      mag6_reg <= mag5_reg;
      magp6_reg <= magp5_reg;
      p6_reg <= p5_reg;
      ptm_thr6_reg <= {ptm_a5_reg, {(2 * HALF) {1'b0}}} +
          {{HALF{1'b0}}, ptm_b5_reg, {HALF{1'b0}}} + {{(2 * HALF) {1'b0}}, ptm_c5_reg};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        low6_reg[lane] <= p_scaled5[CMP_W*lane+:CMP_W] > {{(CMP_W - THR_W) {1'b0}}, low_thr5_reg};
        ver6_reg[lane] <= p_scaled5[CMP_W*lane+:CMP_W] > {{(CMP_W - THR_W) {1'b0}}, ver_thr5_reg};
      end
    end
  end

  // STAGE 7: PEAK-TO-MEAN AND SETTLING
  reg                    valid7_reg;
  reg  [      IDX_W-1:0] tag7_reg;
  reg  [ LANES*XA_W-1:0] xa7_reg;
  reg  [LANES*MAG_W-1:0] mag7_reg;
  reg  [LANES*MAG_W-1:0] magp7_reg;
  reg  [  LANES*P_W-1:0] p7_reg;
  reg  [      LANES-1:0] low7_reg;
  reg  [      LANES-1:0] peak7_reg;
  reg  [   SETTLE_W-1:0] settle_reg;
  wire                   settled = (settle_reg == {SETTLE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      valid7_reg <= 1'b0;
      settle_reg <= SETTLE_BEATS[SETTLE_W-1:0];
    end else begin
      valid7_reg <= valid6_reg && !flush;
      if (flush) settle_reg <= SETTLE_BEATS[SETTLE_W-1:0];
      else if (valid6_reg && !settled) settle_reg <= settle_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (valid6_reg) begin
      tag7_reg  <= tag6_reg;
      xa7_reg   <= xa6_reg;
      mag7_reg  <= mag6_reg;
      magp7_reg <= magp6_reg;
      p7_reg    <= p6_reg;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        low7_reg[lane] <= low6_reg[lane] && settled;
        peak7_reg[lane] <= ver6_reg[lane] && settled &&
            ({{(THPM_W - CMP_W + 1) {1'b0}}, p6_reg[P_W*lane+:P_W], 10'd0} > ptm_thr6_reg);
      end
    end
  end

  // STAGE 8: RECURRENCE COUNTERS AND BEAT MAXIMUM
  reg                      valid8_reg;
  reg  [        IDX_W-1:0] tag8_reg;
  reg  [   LANES*XA_W-1:0] xa8_reg;
  reg  [  LANES*MAG_W-1:0] mag8_reg;
  reg  [  LANES*MAG_W-1:0] magp8_reg;
  reg  [    LANES*P_W-1:0] p8_reg;
  reg  [        LANES-1:0] low8_reg;
  reg  [        LANES-1:0] peak8_reg;
  reg  [        PAIRS-1:0] right8_reg;  // first tree level picks the odd lane
  reg  [        LANES-1:0] back8_reg;
  reg                      peak_last_reg;
  reg  [        CNT_W-1:0] count_reg                                            [0:63];
  reg  [              1:0] state_reg;
  reg  [              5:0] phase_reg;

  reg  [        LANES+1:0] peak_ext;
  reg  [        LANES-1:0] hit8;
  reg  [  LANES*CNT_W-1:0] count_new8;
  reg  [        LANES-1:0] reach8;
  reg  [      LANES*2-1:0] offset8;
  reg  [      LANES*3-1:0] pre_offset8;
  reg  [      2*MAG_W-1:0] mag_before8_reg;  // lanes 5 and 6 of the beat before
  reg  [WIN_EXT*MAG_W-1:0] mag_ext;
  reg  [WIN_EXT*WIN_D-1:0] ext_later;
  reg  [WIN_EXT*WIN_D-1:0] ext_same;
  reg  [        WIN_N-1:0] win_pick;
  reg                      a_above;
  reg                      a_equal;
  reg  [        MAG_W-1:0] mag_left;
  reg  [        MAG_W-1:0] mag_mid;
  reg  [        MAG_W-1:0] mag_right;
  reg  [        CNT_W-1:0] count_old;
  reg  [              5:0] distance;
  reg  [              5:0] count_index;
  reg  [              3:0] after_report;
  reg                      reach9_reg;
  reg  [              2:0] reach_lane9_reg;
  wire                     process8 = valid7_reg && valid8_reg;

  always @(*) begin
    peak_ext  = {peak7_reg[0], peak8_reg, peak_last_reg};
    mag_ext   = {mag7_reg[0+:2*MAG_W], mag8_reg, magp8_reg[0+:MAG_W], mag_before8_reg};

    // M comparisons of every pair of samples up to five apart, shared by the lanes
    ext_later = {(WIN_EXT * WIN_D) {1'b0}};
    ext_same  = {(WIN_EXT * WIN_D) {1'b0}};
    for (win_a = 0; win_a < WIN_EXT; win_a = win_a + 1) begin
      for (win_b = 1; win_b <= WIN_D; win_b = win_b + 1) begin
        if (win_a + win_b < WIN_EXT) begin
          ext_later[WIN_D*win_a+win_b-1] = mag_ext[MAG_W*(win_a+win_b)+:MAG_W] >
              mag_ext[MAG_W*win_a+:MAG_W];
          ext_same[WIN_D*win_a+win_b-1] = mag_ext[MAG_W*(win_a+win_b)+:MAG_W] ==
              mag_ext[MAG_W*win_a+:MAG_W];
        end
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      hit8[lane]  = peak_ext[lane] || peak_ext[lane+1] || peak_ext[lane+2];
      count_index = {tag8_reg[5:3], lane[2:0]} & phase_mask;
      count_old   = count_reg[count_index];
      if (!hit8[lane]) count_new8[CNT_W*lane+:CNT_W] = {CNT_W{1'b0}};
      else if (count_old == CNT_MAX[CNT_W-1:0]) count_new8[CNT_W*lane+:CNT_W] = count_old;
      else count_new8[CNT_W*lane+:CNT_W] = count_old + 1'b1;
      distance = ({tag8_reg[5:3], lane[2:0]} - phase_reg) & phase_mask;
      after_report = {1'b1, lane[2:0]} - {1'b0, reach_lane9_reg};
      reach8[lane] = (cfg_kp != {CNT_W{1'b0}}) && (count_new8[CNT_W*lane+:CNT_W] >= cfg_kp) &&
          !(state_reg == ST_LOCK && hold &&
            (distance <= 6'd3 || distance >= far_distance)) &&
          !(reach9_reg && after_report <= SPREAD[3:0]);

      // neighbour with the largest correlation power, -1, 0 or +1
      mag_mid = mag8_reg[MAG_W*lane+:MAG_W];
      mag_left = magp8_reg[MAG_W*lane+:MAG_W];
      mag_right = (lane == LANES - 1) ? mag7_reg[0+:MAG_W] : mag8_reg[MAG_W*(lane+1)+:MAG_W];
      if (mag_left > mag_mid && mag_left >= mag_right) offset8[2*lane+:2] = 2'b11;
      else if (mag_right > mag_mid) offset8[2*lane+:2] = 2'b01;
      else offset8[2*lane+:2] = 2'b00;

      // preemption candidate, the largest M among n - 3 to n + 2
      // Window place j is sample n + j - 3 and ext sample lane + j. A tie goes to the
      // sample nearest n, and between two equally near to the earlier one.
      for (win_a = 0; win_a < WIN_N; win_a = win_a + 1) begin
        win_pick[win_a] = 1'b1;
        for (win_b = 0; win_b < WIN_N; win_b = win_b + 1) begin
          if (win_b > win_a) begin
            a_above = !ext_later[WIN_D*(lane+win_a)+win_b-win_a-1] &&
                !ext_same[WIN_D*(lane+win_a)+win_b-win_a-1];
            a_equal = ext_same[WIN_D*(lane+win_a)+win_b-win_a-1];
          end else if (win_b < win_a) begin
            a_above = ext_later[WIN_D*(lane+win_b)+win_a-win_b-1];
            a_equal = ext_same[WIN_D*(lane+win_b)+win_a-win_b-1];
          end else begin
            a_above = 1'b1;
            a_equal = 1'b1;
          end
          if (tie_rank(win_a) < tie_rank(win_b))
            win_pick[win_a] = win_pick[win_a] && (a_above || a_equal);
          else win_pick[win_a] = win_pick[win_a] && a_above;
        end
      end
      pre_offset8[3*lane+:3] = 3'd0;
      for (win_a = 0; win_a < WIN_N; win_a = win_a + 1)
      if (win_pick[win_a]) pre_offset8[3*lane+:3] = win_a[2:0] - 3'd3;
    end
  end

  // beat maximum of P over lanes with a low-threshold crossing, as a three-level tree
  // The first level's choices and the backward comparisons are made in stage 7, so that
  // only two comparisons remain between p8_reg and the stage 9 maximum.
  reg [P_W-1:0] tree_p     [0:14];
  reg           tree_any   [0:14];
  reg [    2:0] tree_lane  [0:14];
  reg           tree_back  [0:14];  // M of the sample before is larger
  reg           pick_right;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      tree_p[lane]    = p8_reg[P_W*lane+:P_W];
      tree_any[lane]  = low8_reg[lane];
      tree_lane[lane] = lane[2:0];
      tree_back[lane] = back8_reg[lane];
    end
    for (lane = 0; lane < 7; lane = lane + 1) begin
      if (lane < PAIRS) pick_right = right8_reg[lane[1:0]];
      else
        pick_right = tree_any[2*lane+1] && (!tree_any[2*lane] || tree_p[2*lane+1] > tree_p[2*lane]);
      tree_p[LANES+lane] = pick_right ? tree_p[2*lane+1] : tree_p[2*lane];
      tree_lane[LANES+lane] = pick_right ? tree_lane[2*lane+1] : tree_lane[2*lane];
      tree_back[LANES+lane] = pick_right ? tree_back[2*lane+1] : tree_back[2*lane];
      tree_any[LANES+lane] = tree_any[2*lane] || tree_any[2*lane+1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid8_reg    <= 1'b0;
      peak_last_reg <= 1'b0;
      for (lane = 0; lane < 64; lane = lane + 1) count_reg[lane] <= {CNT_W{1'b0}};
    end else if (flush) begin
      valid8_reg    <= 1'b0;
      peak_last_reg <= 1'b0;
      for (lane = 0; lane < 64; lane = lane + 1) count_reg[lane] <= {CNT_W{1'b0}};
    end else if (valid7_reg) begin
      valid8_reg <= 1'b1;
      if (valid8_reg) begin
        peak_last_reg <= peak8_reg[LANES-1];
        for (lane = 0; lane < LANES; lane = lane + 1)
        count_reg[{tag8_reg[5:3], lane[2:0]}&phase_mask] <= count_new8[CNT_W*lane+:CNT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (valid7_reg) begin
      for (lane = 0; lane < PAIRS; lane = lane + 1) begin
        right8_reg[lane] <= low7_reg[2*lane+1] && (!low7_reg[2*lane] ||
            p7_reg[P_W*(2*lane+1)+:P_W] > p7_reg[P_W*(2*lane)+:P_W]);
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        back8_reg[lane] <= magp7_reg[MAG_W*lane+:MAG_W] > mag7_reg[MAG_W*lane+:MAG_W];
      end
      tag8_reg  <= tag7_reg;
      xa8_reg   <= xa7_reg;
      mag_before8_reg <= mag8_reg[MAG_W*(LANES-3)+:2*MAG_W];
      mag8_reg  <= mag7_reg;
      magp8_reg <= magp7_reg;
      p8_reg    <= p7_reg;
      low8_reg  <= low7_reg;
      peak8_reg <= peak7_reg;
    end
  end

  // STAGE 9: DECIDED BEAT
  reg                   valid9_reg;
  reg [      IDX_W-1:0] tag9_reg;
  reg [ LANES*XA_W-1:0] xa9_reg;
  reg [       XA_W-1:0] xa_prev9_reg;  // lane 7 of the beat before
  reg [       XA_W-1:0] xa_next9_reg;  // lane 0 of the beat after
  reg [LANES*CNT_W-1:0] count9_reg;
  reg [    LANES*2-1:0] offset9_reg;
  reg [        P_W-1:0] max_p9_reg;
  reg                   max_any9_reg;
  reg [            2:0] max_lane9_reg;
  reg                   max_back9_reg;
  reg [            2:0] reach_offset9_reg;
  reg [            2:0] first_reach;

  always @(*) begin
    first_reach = 3'd0;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) if (reach8[lane]) first_reach = lane[2:0];
  end

  always @(posedge clk) begin
    if (!rst_n) valid9_reg <= 1'b0;
    else valid9_reg <= process8 && !flush;
  end

  always @(posedge clk) begin
    if (process8) begin
      tag9_reg <= tag8_reg;
      xa9_reg <= xa8_reg;
      xa_prev9_reg <= xa9_reg[XA_W*(LANES-1)+:XA_W];
      xa_next9_reg <= xa7_reg[0+:XA_W];
      count9_reg <= count_new8;
      offset9_reg <= offset8;
      max_p9_reg <= tree_p[14];
      max_any9_reg <= tree_any[14];
      max_lane9_reg <= tree_lane[14];
      max_back9_reg <= tree_back[14];
      reach9_reg <= |reach8;
      reach_lane9_reg <= first_reach;
      reach_offset9_reg <= pre_offset8[3*first_reach+:3];
    end
  end

  // STATE MACHINE
  reg [P_W-1:0] scan_max_reg;
  reg [5:0] scan_phase_reg;
  reg [3:0] scan_left_reg;
  reg [P_W-1:0] best_max_reg;
  reg [5:0] best_phase_reg;
  reg best_any_reg;
  reg [5:0] take_phase_reg;
  reg ver_valid_reg;
  reg pk_valid_reg;
  reg [IDX_W-1:0] pk_idx_reg;
  reg [35:0] pk_xc_reg;
  reg [35:0] pk_xc_prev_reg;
  reg [35:0] pk_xc_next_reg;
  reg pk_hit_reg;
  reg pre_valid_reg;
  reg [IDX_W-1:0] pre_idx_reg;
  reg false_start_reg;
  reg recurred_reg;
  reg fresh_reg;  // the candidate has not been checked yet
  reg rescan_reg;  // the running scan was started by a check

  // lanes beside the peak
  wire [2:0] prev_lane = phase_reg[2:0] - 3'd1;
  wire [2:0] next_lane = phase_reg[2:0] + 3'd1;
  wire [XA_W-1:0] xa_prev_at = (phase_reg[2:0] == 3'd0) ? xa_prev9_reg :
      xa9_reg[XA_W*prev_lane+:XA_W];
  wire [XA_W-1:0] xa_next_at = (phase_reg[2:0] == 3'd7) ? xa_next9_reg :
      xa9_reg[XA_W*next_lane+:XA_W];
  wire [5:0] beat_phase = ({tag9_reg[5:3], max_lane9_reg} - {5'd0, max_back9_reg}) & phase_mask;
  wire row_match = valid9_reg && ((tag9_reg[5:3] & phase_mask[5:3]) == phase_reg[5:3]);
  wire [CNT_W-1:0] count_at = count9_reg[CNT_W*phase_reg[2:0]+:CNT_W];
  wire [1:0] offset_at = offset9_reg[2*phase_reg[2:0]+:2];
  wire [CNT_W-1:0] verify_count = {2'b00, cfg_kv} + 1'b1;
  wire beat_better = max_any9_reg && (!best_any_reg || max_p9_reg > best_max_reg);
  wire [IDX_W-1:0] pre_position = tag9_reg + {29'd0, reach_lane9_reg} +
      {{(IDX_W - 3) {reach_offset9_reg[2]}}, reach_offset9_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_SEARCH;
      phase_reg       <= 6'd0;
      scan_max_reg    <= {P_W{1'b0}};
      scan_phase_reg  <= 6'd0;
      scan_left_reg   <= 4'd0;
      best_max_reg    <= {P_W{1'b0}};
      best_phase_reg  <= 6'd0;
      best_any_reg    <= 1'b0;
      take_phase_reg  <= 6'd0;
      ver_valid_reg   <= 1'b0;
      pk_valid_reg    <= 1'b0;
      pk_idx_reg      <= {IDX_W{1'b0}};
      pk_xc_reg       <= 36'd0;
      pk_xc_prev_reg  <= 36'd0;
      pk_xc_next_reg  <= 36'd0;
      pk_hit_reg      <= 1'b0;
      pre_valid_reg   <= 1'b0;
      pre_idx_reg     <= {IDX_W{1'b0}};
      false_start_reg <= 1'b0;
      recurred_reg    <= 1'b0;
      fresh_reg       <= 1'b0;
      rescan_reg      <= 1'b0;
    end else begin
      ver_valid_reg   <= 1'b0;
      pk_valid_reg    <= 1'b0;
      pre_valid_reg   <= 1'b0;
      false_start_reg <= 1'b0;

      // preemption candidates
      if (valid9_reg && reach9_reg && !flush) begin
        pre_valid_reg  <= 1'b1;
        pre_idx_reg    <= pre_position;
        take_phase_reg <= pre_position[5:0] & phase_mask;
      end

      // period best for a re-arm
      if (valid9_reg && beat_better) begin
        best_max_reg   <= max_p9_reg;
        best_phase_reg <= beat_phase;
        best_any_reg   <= 1'b1;
      end

      if (flush || drop) begin
        state_reg <= ST_SEARCH;
      end else if (take) begin
        state_reg <= ST_LOCK;
        phase_reg <= take_phase_reg;
      end else if (valid9_reg) begin
        case (state_reg)
          ST_SEARCH: begin
            if (max_any9_reg) begin
              scan_max_reg   <= max_p9_reg;
              scan_phase_reg <= beat_phase;
              scan_left_reg  <= scan_beats;
              rescan_reg     <= 1'b0;
              state_reg      <= ST_SCAN;
            end
          end

          ST_SCAN: begin
            if (scan_left_reg == 4'd1) begin
              state_reg    <= ST_CAND;
              best_any_reg <= 1'b0;
              recurred_reg <= 1'b0;
              fresh_reg    <= !rescan_reg;
              if (max_any9_reg && max_p9_reg > scan_max_reg) phase_reg <= beat_phase;
              else phase_reg <= scan_phase_reg;
            end else if (max_any9_reg && max_p9_reg > scan_max_reg) begin
              scan_max_reg   <= max_p9_reg;
              scan_phase_reg <= beat_phase;
            end
            scan_left_reg <= scan_left_reg - 1'b1;
          end

          ST_CAND: begin
            if (row_match) begin
              best_any_reg <= 1'b0;
              fresh_reg    <= 1'b0;
              if (count_at >= 6'd2) recurred_reg <= 1'b1;

              // A first check with a count of 1, or of 2 with a larger neighbour, means the
              // candidate was set on noise next to the L-STF. Scan again from this beat.
              if (fresh_reg && count_at < verify_count &&
                  (count_at == 6'd1 || (count_at == 6'd2 && offset_at != 2'b00))) begin
                state_reg      <= ST_SCAN;
                scan_max_reg   <= max_any9_reg ? max_p9_reg : {P_W{1'b0}};
                scan_phase_reg <= max_any9_reg ? beat_phase : phase_reg;
                scan_left_reg  <= scan_beats;
                rescan_reg     <= 1'b1;
              end else if (count_at >= verify_count) begin
                state_reg      <= ST_LOCK;
                ver_valid_reg  <= 1'b1;
                pk_valid_reg   <= 1'b1;
                pk_hit_reg     <= 1'b1;
                pk_idx_reg     <= {tag9_reg[IDX_W-1:3], phase_reg[2:0]};
                pk_xc_reg      <= xa9_reg[XA_W*phase_reg[2:0]+:XA_W];
                pk_xc_prev_reg <= xa_prev_at;
                pk_xc_next_reg <= xa_next_at;
              end else if (count_at == {CNT_W{1'b0}}) begin
                false_start_reg <= recurred_reg;
                recurred_reg    <= 1'b0;
                fresh_reg       <= 1'b1;
                if (beat_better) phase_reg <= beat_phase;
                else if (best_any_reg) phase_reg <= best_phase_reg;
                else state_reg <= ST_SEARCH;
              end
            end
          end

          default: begin
            if (row_match) begin
              pk_valid_reg <= 1'b1;
              pk_hit_reg   <= (count_at != {CNT_W{1'b0}});
              pk_idx_reg   <= {tag9_reg[IDX_W-1:3], phase_reg[2:0]};
              pk_xc_reg    <= xa9_reg[XA_W*phase_reg[2:0]+:XA_W];
              pk_xc_prev_reg <= xa_prev_at;
              pk_xc_next_reg <= xa_next_at;
              if (!hold && count_at == {CNT_W{1'b0}}) state_reg <= ST_SEARCH;
            end
          end
        endcase
      end
    end
  end

  assign busy           = (state_reg != ST_SEARCH);
  assign locked         = (state_reg == ST_LOCK);
  assign pwr            = pwr3_reg;
  assign ver_valid      = ver_valid_reg;
  assign pk_valid       = pk_valid_reg;
  assign pk_idx         = pk_idx_reg;
  assign pk_xc          = pk_xc_reg;
  assign pk_xc_prev     = pk_xc_prev_reg;
  assign pk_xc_next     = pk_xc_next_reg;
  assign pk_hit         = pk_hit_reg;
  assign pre_valid      = pre_valid_reg;
  assign pre_idx        = pre_idx_reg;
  assign ev_false_start = false_start_reg;

endmodule

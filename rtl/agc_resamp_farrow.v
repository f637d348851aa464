// Cubic B-spline Farrow interpolator across the eight lanes of one output beat.
`include "agc_defs.vh"

module agc_resamp_farrow (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           s_valid,
    input  wire [         `AGC_IDX_W-1:0] s_tag,
    input  wire [14*2*`AGC_RESAMP_GW-1:0] s_window,
    input  wire [     `AGC_LANES*2*5-1:0] s_taps,
    input  wire [                   11:0] s_mu,
    input  wire                           s_ins,
    input  wire                           s_del,
    input  wire [                   15:0] s_drift,
    output reg                            m_valid,
    output reg  [         `AGC_IDX_W-1:0] m_tag,
    output reg  [        `AGC_BEAT_W-1:0] m_data,
    output reg                            m_ins,
    output reg                            m_del,
    output reg  [                   15:0] m_drift
);

  localparam LANES = `AGC_LANES;
  localparam IDX_W = `AGC_IDX_W;
  localparam GW = `AGC_RESAMP_GW;
  localparam GS = 2 * GW;
  localparam SW = `AGC_SW;
  localparam SAMPLE_W = `AGC_SAMPLE_W;
  localparam DW = 19;  // Farrow coefficients
  localparam EW = 20;  // Horner partial sums
  localparam MU_W = 12;
  localparam PRODUCT_W = EW + MU_W + 1;
  localparam OUT_SHIFT = 3;  // g carries three fraction bits
  localparam STAGES = 4;
  localparam LANE_DW = 2 * 4 * DW;
  localparam DRIFT_W = 16;
  localparam TAPS = 5;  // one-hot tap offsets -2 .. 2
  localparam signed [EW-1:0] OUT_MAX = (1 <<< (SW - 1 + OUT_SHIFT)) - 1;
  localparam signed [EW-1:0] OUT_MIN = -(1 <<< (SW - 1 + OUT_SHIFT));

  // SIDEBAND PIPELINE
  reg [STAGES-1:0] valid_pipe_reg;
  reg [STAGES*IDX_W-1:0] tag_pipe_reg;
  reg [STAGES-1:0] ins_pipe_reg;
  reg [STAGES-1:0] del_pipe_reg;
  reg [STAGES*DRIFT_W-1:0] drift_pipe_reg;
  // verilator lint_off UNUSEDSIGNAL
  // The phase is not needed in the output stage.
  reg [STAGES*MU_W-1:0] mu_pipe_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {STAGES{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[STAGES-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    tag_pipe_reg <= {tag_pipe_reg[(STAGES-1)*IDX_W-1:0], s_tag};
    ins_pipe_reg <= {ins_pipe_reg[STAGES-2:0], s_ins};
    del_pipe_reg <= {del_pipe_reg[STAGES-2:0], s_del};
    drift_pipe_reg <= {drift_pipe_reg[(STAGES-1)*DRIFT_W-1:0], s_drift};
    mu_pipe_reg <= {mu_pipe_reg[(STAGES-1)*MU_W-1:0], s_mu};
  end

  wire signed [MU_W:0] mu_1 = {1'b0, mu_pipe_reg[0+:MU_W]};
  wire signed [MU_W:0] mu_2 = {1'b0, mu_pipe_reg[MU_W+:MU_W]};
  wire signed [MU_W:0] mu_3 = {1'b0, mu_pipe_reg[2*MU_W+:MU_W]};

  // COEFFICIENTS, HORNER STEPS, OUTPUT
  reg [LANES*LANE_DW-1:0] coef_reg;
  reg [LANES*2*3*EW-1:0] step_2_reg;
  reg [LANES*2*2*EW-1:0] step_3_reg;

  genvar lane;
  genvar part;
  genvar tap;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam C = (lane * 2 + part) * 4 * DW;
        localparam S2 = (lane * 2 + part) * 3 * EW;
        localparam S3 = (lane * 2 + part) * 2 * EW;

        // taps at window entries lane + k + 1 .. lane + k + 4, the offset k coming one-hot
        // from the buffer with the slip lane's turn already applied
        localparam FIRST_M2 = (lane > 0) ? lane - 1 : 0;
        localparam FIRST_M1 = lane;
        localparam FIRST_0 = lane + 1;
        localparam FIRST_P1 = lane + 2;
        localparam FIRST_P2 = lane + 3;

        wire [TAPS-1:0] select = s_taps[(lane*2+part)*TAPS+:TAPS];
        wire [4*GW-1:0] taps_m2;
        wire [4*GW-1:0] taps_m1;
        wire [4*GW-1:0] taps_0;
        wire [4*GW-1:0] taps_p1;
        wire [4*GW-1:0] taps_p2;

        for (tap = 0; tap < 4; tap = tap + 1) begin : g_tap
          assign taps_m2[tap*GW+:GW] = s_window[(FIRST_M2+tap)*GS+part*GW+:GW];
          assign taps_m1[tap*GW+:GW] = s_window[(FIRST_M1+tap)*GS+part*GW+:GW];
          assign taps_0[tap*GW+:GW]  = s_window[(FIRST_0+tap)*GS+part*GW+:GW];
          assign taps_p1[tap*GW+:GW] = s_window[(FIRST_P1+tap)*GS+part*GW+:GW];
          assign taps_p2[tap*GW+:GW] = s_window[(FIRST_P2+tap)*GS+part*GW+:GW];
        end

        wire [4*GW-1:0] taps = ({4 * GW{select[0]}} & taps_m2) | ({4 * GW{select[1]}} & taps_m1) |
            ({4 * GW{select[2]}} & taps_0) | ({4 * GW{select[3]}} & taps_p1) |
            ({4 * GW{select[4]}} & taps_p2);
        wire signed [GW-1:0] tap_a = taps[0+:GW];
        wire signed [GW-1:0] tap_b = taps[GW+:GW];
        wire signed [GW-1:0] tap_c = taps[2*GW+:GW];
        wire signed [GW-1:0] tap_d = taps[3*GW+:GW];

        wire signed [DW-1:0] wa = {{(DW - GW) {tap_a[GW-1]}}, tap_a};
        wire signed [DW-1:0] wb = {{(DW - GW) {tap_b[GW-1]}}, tap_b};
        wire signed [DW-1:0] wc = {{(DW - GW) {tap_c[GW-1]}}, tap_c};
        wire signed [DW-1:0] wd = {{(DW - GW) {tap_d[GW-1]}}, tap_d};
        wire signed [DW-1:0] coef_0 = wa + (wb <<< 2) + wc + 19'sd4;
        wire signed [DW-1:0] coef_1 = 19'sd3 * (wc - wa);
        wire signed [DW-1:0] coef_2 = 19'sd3 * (wa - (wb <<< 1) + wc);
        wire signed [DW-1:0] coef_3 = (wb - wc) * 19'sd3 + wd - wa;

        always @(posedge clk) begin
          coef_reg[C+:DW]      <= coef_0;
          coef_reg[C+DW+:DW]   <= coef_1;
          coef_reg[C+2*DW+:DW] <= coef_2;
          coef_reg[C+3*DW+:DW] <= coef_3;
        end

        // e2 = d2 + d3 mu
        wire signed [DW-1:0] d_0 = coef_reg[C+:DW];
        wire signed [DW-1:0] d_1 = coef_reg[C+DW+:DW];
        wire signed [DW-1:0] d_2 = coef_reg[C+2*DW+:DW];
        wire signed [DW-1:0] d_3 = coef_reg[C+3*DW+:DW];
        wire signed [PRODUCT_W-1:0] product_2 = d_3 * mu_1;
        // verilator lint_off UNUSEDSIGNAL
        // Products keep one spare bit, and the fraction bits are dropped by the shift.
        wire signed [PRODUCT_W-1:0] shifted_2 = product_2 >>> MU_W;
        // verilator lint_on UNUSEDSIGNAL
        wire signed [EW-1:0] sum_2 = {{(EW - DW) {d_2[DW-1]}}, d_2} + shifted_2[EW-1:0];

        always @(posedge clk) begin
          step_2_reg[S2+:EW]      <= {{(EW - DW) {d_0[DW-1]}}, d_0};
          step_2_reg[S2+EW+:EW]   <= {{(EW - DW) {d_1[DW-1]}}, d_1};
          step_2_reg[S2+2*EW+:EW] <= sum_2;
        end

        // e1 = d1 + e2 mu
        wire signed [EW-1:0] h_0 = step_2_reg[S2+:EW];
        wire signed [EW-1:0] h_1 = step_2_reg[S2+EW+:EW];
        wire signed [EW-1:0] e_2 = step_2_reg[S2+2*EW+:EW];
        wire signed [PRODUCT_W-1:0] product_1 = e_2 * mu_2;
        // verilator lint_off UNUSEDSIGNAL
        wire signed [PRODUCT_W-1:0] shifted_1 = product_1 >>> MU_W;
        // verilator lint_on UNUSEDSIGNAL
        wire signed [EW-1:0] sum_1 = h_1 + shifted_1[EW-1:0];

        always @(posedge clk) begin
          step_3_reg[S3+:EW]    <= h_0;
          step_3_reg[S3+EW+:EW] <= sum_1;
        end

        // e0 = d0 + e1 mu, then drop the fraction bits and saturate
        wire signed [EW-1:0] k_0 = step_3_reg[S3+:EW];
        wire signed [EW-1:0] e_1 = step_3_reg[S3+EW+:EW];
        wire signed [PRODUCT_W-1:0] product_0 = e_1 * mu_3;
        // verilator lint_off UNUSEDSIGNAL
        wire signed [PRODUCT_W-1:0] shifted_0 = product_0 >>> MU_W;
        // verilator lint_on UNUSEDSIGNAL
        wire signed [EW-1:0] sum_0 = k_0 + shifted_0[EW-1:0];
        wire signed [EW-1:0] clipped = (sum_0 > OUT_MAX) ? OUT_MAX : ((sum_0 < OUT_MIN) ? OUT_MIN : sum_0);
        // verilator lint_off UNUSEDSIGNAL
        // The fraction bits and the sign copies above the output width are dropped.
        wire signed [EW-1:0] scaled = clipped >>> OUT_SHIFT;
        // verilator lint_on UNUSEDSIGNAL

        always @(posedge clk) begin
          m_data[lane*SAMPLE_W+part*SW+:SW] <= scaled[SW-1:0];
        end
      end
    end
  endgenerate

  // OUTPUT FLAGS
  always @(*) begin
    m_valid = valid_pipe_reg[STAGES-1];
    m_tag   = tag_pipe_reg[(STAGES-1)*IDX_W+:IDX_W];
    m_ins   = ins_pipe_reg[STAGES-1];
    m_del   = del_pipe_reg[STAGES-1];
    m_drift = drift_pipe_reg[(STAGES-1)*DRIFT_W+:DRIFT_W];
  end

endmodule

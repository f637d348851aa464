// One delay-adder stage of the Golay matched filter, eight lanes per beat.
`include "agc_defs.vh"

module agc_golay_stage #(
    parameter IN_W       = 12,
    parameter OUT_W      = 14,
    parameter LINE_BEATS = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          enable,    // low: pass a and b through
    input  wire [                   2:0] exponent,
    input  wire                          negate,
    input  wire                          s_valid,
    input  wire [ `AGC_LANES*2*IN_W-1:0] s_a,
    input  wire [ `AGC_LANES*2*IN_W-1:0] s_b,
    output reg                           m_valid,
    output reg  [`AGC_LANES*2*OUT_W-1:0] m_a,
    output reg  [`AGC_LANES*2*OUT_W-1:0] m_b
);

  localparam LANES = `AGC_LANES;
  localparam SAMPLE_W = 2 * IN_W;
  localparam BEAT_W = LANES * SAMPLE_W;
  localparam LINE_W = LINE_BEATS * BEAT_W;
  localparam EXPONENTS = 8;
  localparam CROSS_EXPONENTS = 3;  // delays 1, 2 and 4 cross lanes

  // DELAY LINE
  // Beat 0 is the previous valid a-input beat. The line is a flop shift register
  // rather than a RAM because every stage reads a different tap per beat.
  reg [LINE_W-1:0] line_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      line_reg <= {line_reg[LINE_W-BEAT_W-1:0], s_a};
    end
  end

  // TAP CANDIDATES
  localparam WINDOW_LSB = (LANES / 2) * SAMPLE_W;  // oldest lane a delay of 4 reaches
  wire [2*BEAT_W-SAMPLE_W-WINDOW_LSB-1:0] window = {
    s_a[BEAT_W-SAMPLE_W-1:0], line_reg[BEAT_W-1:WINDOW_LSB]
  };
  wire [EXPONENTS*BEAT_W-1:0] candidate;

  genvar e;
  genvar lane;
  generate
    for (e = 0; e < EXPONENTS; e = e + 1) begin : g_exponent
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (e < CROSS_EXPONENTS) begin : g_cross
          assign candidate[(e*LANES+lane)*SAMPLE_W+:SAMPLE_W] =
              window[(LANES/2+lane-(1<<e))*SAMPLE_W+:SAMPLE_W];
        end else begin : g_beat
          localparam TAP_FULL = (1 << (e - CROSS_EXPONENTS)) - 1;
          localparam TAP = (TAP_FULL > LINE_BEATS - 1) ? LINE_BEATS - 1 : TAP_FULL;
          assign candidate[(e*LANES+lane)*SAMPLE_W+:SAMPLE_W] =
              line_reg[(TAP*LANES+lane)*SAMPLE_W+:SAMPLE_W];
        end
      end
    end
  endgenerate

  wire [BEAT_W-1:0] delayed = candidate[exponent*BEAT_W+:BEAT_W];

  // SIGN EXTENSION
  localparam PARTS = 2 * LANES;
  wire [PARTS*OUT_W-1:0] a_wide;
  wire [PARTS*OUT_W-1:0] b_wide;
  wire [PARTS*OUT_W-1:0] delayed_wide;

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      if (OUT_W > IN_W) begin : g_extend
        assign a_wide[part*OUT_W+:OUT_W] = {
          {(OUT_W - IN_W) {s_a[part*IN_W+IN_W-1]}}, s_a[part*IN_W+:IN_W]
        };
        assign b_wide[part*OUT_W+:OUT_W] = {
          {(OUT_W - IN_W) {s_b[part*IN_W+IN_W-1]}}, s_b[part*IN_W+:IN_W]
        };
        assign delayed_wide[part*OUT_W+:OUT_W] = {
          {(OUT_W - IN_W) {delayed[part*IN_W+IN_W-1]}}, delayed[part*IN_W+:IN_W]
        };
      end else begin : g_same
        assign a_wide[part*OUT_W+:OUT_W] = s_a[part*IN_W+:IN_W];
        assign b_wide[part*OUT_W+:OUT_W] = s_b[part*IN_W+:IN_W];
        assign delayed_wide[part*OUT_W+:OUT_W] = delayed[part*IN_W+:IN_W];
      end
    end
  endgenerate

  // BUTTERFLY
  // Both outputs are kept modulo 2^OUT_W. Past 20 bits only the final sum is
  // guaranteed to fit, and wrapping the partial sums leaves it exact.
  reg     [PARTS*OUT_W-1:0] a_next;
  reg     [PARTS*OUT_W-1:0] b_next;
  reg     [      OUT_W-1:0] weighted;
  integer                   index;

  always @(*) begin
    for (index = 0; index < PARTS; index = index + 1) begin
      weighted = delayed_wide[index*OUT_W+:OUT_W];
      if (negate) begin
        weighted = -weighted;
      end
      if (enable) begin
        a_next[index*OUT_W+:OUT_W] = weighted + b_wide[index*OUT_W+:OUT_W];
        b_next[index*OUT_W+:OUT_W] = weighted - b_wide[index*OUT_W+:OUT_W];
      end else begin
        a_next[index*OUT_W+:OUT_W] = a_wide[index*OUT_W+:OUT_W];
        b_next[index*OUT_W+:OUT_W] = b_wide[index*OUT_W+:OUT_W];
      end
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      m_a <= a_next;
      m_b <= b_next;
    end
  end

endmodule

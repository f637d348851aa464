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
  localparam FLOP_LINE_MAX = 4096;  // longer delay lines go behind the RAM wrapper

  // Valid beats back to the tap of a delay of 2^exponent samples, at most the line.
  function integer back_beats;
    input integer exponent_value;
    begin
      back_beats = 1 << (exponent_value - CROSS_EXPONENTS);
      if (back_beats > LINE_BEATS) begin
        back_beats = LINE_BEATS;
      end
    end
  endfunction

  // DELAY LINE
  // Beat 0 is the previous valid a-input beat. Short lines are flop shift registers.
  // A longer line keeps beat 0 in flops and the older beats in a RAM, because the stage
  // reads only one of the older beats, the one that its delay selects.
  wire [BEAT_W-1:0] previous;
  wire [BEAT_W-1:0] line_tap [CROSS_EXPONENTS+1:EXPONENTS-1];

  genvar e;
  generate
    if (LINE_W > FLOP_LINE_MAX) begin : g_ram
      localparam SLOT_W = $clog2(LINE_BEATS);
      localparam BACK4 = back_beats(4);
      localparam BACK5 = back_beats(5);
      localparam BACK6 = back_beats(6);
      localparam BACK7 = back_beats(7);  // a whole line is slot 0 again, modulo LINE_BEATS
      reg  [BEAT_W-1:0] previous_reg;
      reg  [SLOT_W-1:0] slot_reg;
      reg  [SLOT_W-1:0] back;
      wire [SLOT_W-1:0] next_slot = s_valid ? slot_reg + 1'b1 : slot_reg;
      wire [SLOT_W-1:0] read_slot = next_slot - back;
      wire [BEAT_W-1:0] ram_beat;

      // The read is issued a cycle ahead for the next valid beat, at the slot written
      // 2^(exponent-3) valid beats before it. That is never the slot being written in the
      // same cycle, which the macro leaves undefined. A read made under the delay of the
      // previous load only reaches outputs that come before the first valid one.
      always @(*) begin
        case (exponent)
          3'd4: back = BACK4[SLOT_W-1:0];
          3'd5: back = BACK5[SLOT_W-1:0];
          3'd6: back = BACK6[SLOT_W-1:0];
          default: back = BACK7[SLOT_W-1:0];
        endcase
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_reg <= {SLOT_W{1'b0}};
        end else begin
          slot_reg <= next_slot;
        end
      end

      always @(posedge clk) begin
        if (s_valid) begin
          previous_reg <= s_a;
        end
      end

      agc_ram_1r1w #(
          .DATA_W(BEAT_W),
          .ADDR_W(SLOT_W)
      ) u_line (
          .clk    (clk),
          .wr_en  (s_valid),
          .wr_addr(slot_reg),
          .wr_data(s_a),
          .rd_en  (1'b1),
          .rd_addr(read_slot),
          .rd_data(ram_beat)
      );

      assign previous = previous_reg;
      for (e = CROSS_EXPONENTS + 1; e < EXPONENTS; e = e + 1) begin : g_tap
        assign line_tap[e] = ram_beat;
      end
    end else begin : g_flops
      reg [LINE_W-1:0] line_reg;

      always @(posedge clk) begin
        if (s_valid) begin
          line_reg <= {line_reg[LINE_W-BEAT_W-1:0], s_a};
        end
      end

      assign previous = line_reg[BEAT_W-1:0];
      for (e = CROSS_EXPONENTS + 1; e < EXPONENTS; e = e + 1) begin : g_tap
        assign line_tap[e] = line_reg[(back_beats(e)-1)*BEAT_W+:BEAT_W];
      end
    end
  endgenerate

  // TAP CANDIDATES
  localparam WINDOW_LSB = (LANES / 2) * SAMPLE_W;  // oldest lane a delay of 4 reaches
  wire [2*BEAT_W-SAMPLE_W-WINDOW_LSB-1:0] window = {
    s_a[BEAT_W-SAMPLE_W-1:0], previous[BEAT_W-1:WINDOW_LSB]
  };
  wire [EXPONENTS*BEAT_W-1:0] candidate;

  genvar lane;
  generate
    for (e = 0; e < EXPONENTS; e = e + 1) begin : g_exponent
      if (e < CROSS_EXPONENTS) begin : g_cross
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          assign candidate[(e*LANES+lane)*SAMPLE_W+:SAMPLE_W] =
              window[(LANES/2+lane-(1<<e))*SAMPLE_W+:SAMPLE_W];
        end
      end else if (e == CROSS_EXPONENTS) begin : g_previous
        assign candidate[e*BEAT_W+:BEAT_W] = previous;
      end else begin : g_beat
        assign candidate[e*BEAT_W+:BEAT_W] = line_tap[e];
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

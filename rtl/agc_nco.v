// Eight-lane NCO with a shared phase accumulator and per-lane sine and cosine.
`include "agc_defs.vh"

module agc_nco (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_valid,
    input  wire                     freq_load,
    input  wire [             23:0] freq,
    input  wire                     phase_clear,
    output reg  [`AGC_LANES*16-1:0] m_cos,
    output reg  [`AGC_LANES*16-1:0] m_sin
);

  localparam FREQ_W = 24;
  localparam TRIG_W = 16;
  localparam LANES = `AGC_LANES;
  localparam ROM_PHASE_W = 10;
  localparam LANE_MULT_W = 4;

  // LANE OFFSETS
  // Offsets j * freq and the beat step 8 * freq are formed when the frequency is
  // loaded, so the phase stage needs only one add per lane.
  reg     [LANES*FREQ_W-1:0] offset_reg;
  reg     [      FREQ_W-1:0] step_reg;
  reg     [LANES*FREQ_W-1:0] offset_next;
  reg     [      FREQ_W-1:0] step_next;
  reg     [ LANE_MULT_W-1:0] multiple;
  integer                    lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      multiple = lane[LANE_MULT_W-1:0];
      offset_next[lane*FREQ_W+:FREQ_W] = freq * multiple;
    end
    step_next = {freq[FREQ_W-4:0], 3'b000};
  end

  reg valid_1_reg;
  reg clear_1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_reg  <= {(LANES * FREQ_W) {1'b0}};
      step_reg    <= {FREQ_W{1'b0}};
      valid_1_reg <= 1'b0;
      clear_1_reg <= 1'b0;
    end else begin
      if (freq_load) begin
        offset_reg <= offset_next;
        step_reg   <= step_next;
      end
      valid_1_reg <= s_valid;
      clear_1_reg <= phase_clear;
    end
  end

  // PHASE ACCUMULATOR
  reg  [           FREQ_W-1:0] accum_reg;
  reg  [LANES*ROM_PHASE_W-1:0] phase_reg;
  reg                          valid_2_reg;
  wire [           FREQ_W-1:0] base = clear_1_reg ? {FREQ_W{1'b0}} : accum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      accum_reg   <= {FREQ_W{1'b0}};
      valid_2_reg <= 1'b0;
    end else begin
      if (valid_1_reg) begin
        accum_reg <= base + step_reg;
      end else if (clear_1_reg) begin
        accum_reg <= {FREQ_W{1'b0}};
      end
      valid_2_reg <= valid_1_reg;
    end
  end

  genvar phase_lane;
  generate
    for (phase_lane = 0; phase_lane < LANES; phase_lane = phase_lane + 1) begin : g_phase
      // verilator lint_off UNUSEDSIGNAL
      // The low phase bits only carry into the ROM address.
      wire [FREQ_W-1:0] lane_phase = base + offset_reg[phase_lane*FREQ_W+:FREQ_W];
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        if (valid_1_reg) begin
          phase_reg[phase_lane*ROM_PHASE_W+:ROM_PHASE_W] <= lane_phase[FREQ_W-1-:ROM_PHASE_W];
        end
      end
    end
  endgenerate

  // SINE AND COSINE
  wire [LANES*TRIG_W-1:0] rom_cos;
  wire [LANES*TRIG_W-1:0] rom_sin;

  genvar rom;
  generate
    for (rom = 0; rom < LANES; rom = rom + 1) begin : g_rom
      agc_sincos_rom u_rom (
          .phase (phase_reg[rom*ROM_PHASE_W+:ROM_PHASE_W]),
          .cosine(rom_cos[rom*TRIG_W+:TRIG_W]),
          .sine  (rom_sin[rom*TRIG_W+:TRIG_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_2_reg) begin
      m_cos <= rom_cos;
      m_sin <= rom_sin;
    end
  end

endmodule

// Pipelined reciprocal with a table seed and one Newton step.
`include "agc_defs.vh"

module agc_recip #(
    parameter IN_W  = 24,
    parameter OUT_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    input  wire [ IN_W-1:0] s_data,
    output wire             m_valid,
    output reg  [OUT_W-1:0] m_mant,
    output reg  [      5:0] m_exp
);

  localparam STAGES = 7;
  localparam Y_W = 18;  // normalized input, Q1.17
  localparam NORM_W = (IN_W > Y_W) ? IN_W : Y_W;
  localparam LEAD_W = 6;
  localparam [31:0] TOP_WIDE = NORM_W - 1;
  localparam [LEAD_W-1:0] TOP = TOP_WIDE[LEAD_W-1:0];
  localparam INDEX_W = 8;
  localparam SEED_W = 15;  // Q0.15
  localparam T_W = Y_W + SEED_W;  // Q1.32
  localparam C_W = 22;  // Q1.21
  localparam R_W = SEED_W + C_W;  // Q1.36
  localparam R_FRAC = R_W - 1;
  localparam DROP = R_FRAC - OUT_W;
  localparam [T_W:0] TWO = {1'b1, {T_W{1'b0}}};

  // VALID PIPELINE
  reg [STAGES-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], s_valid};
    end
  end

  assign m_valid = valid_reg[STAGES-1];

  // LEADING ONE
  reg     [LEAD_W-1:0] lead;
  integer              bit_index;

  always @(*) begin
    lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (s_data[bit_index]) begin
        lead = bit_index[LEAD_W-1:0];
      end
    end
  end

  reg [  IN_W-1:0] x_reg;
  reg [LEAD_W-1:0] lead1_reg;

  always @(posedge clk) begin
    x_reg     <= s_data;
    lead1_reg <= lead;
  end

  // NORMALIZE
  wire [NORM_W-1:0] x_wide = {{(NORM_W - IN_W) {1'b0}}, x_reg};
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the seed and Newton precision
  wire [NORM_W-1:0] x_norm = x_wide << (TOP - lead1_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   Y_W-1:0] y2_reg;
  reg  [LEAD_W-1:0] lead2_reg;

  always @(posedge clk) begin
    y2_reg    <= x_norm[NORM_W-1-:Y_W];
    lead2_reg <= lead1_reg;
  end

  // SEED
  wire [SEED_W-1:0] seed;
  reg  [   Y_W-1:0] y3_reg;
  reg  [SEED_W-1:0] seed3_reg;
  reg  [LEAD_W-1:0] lead3_reg;

  agc_recip_seed_rom u_seed (
      .addr(y2_reg[Y_W-2-:INDEX_W]),
      .seed(seed)
  );

  always @(posedge clk) begin
    y3_reg    <= y2_reg;
    seed3_reg <= seed;
    lead3_reg <= lead2_reg;
  end

  // NEWTON STEP, y r0
  reg [   T_W-1:0] t4_reg;
  reg [SEED_W-1:0] seed4_reg;
  reg [LEAD_W-1:0] lead4_reg;

  always @(posedge clk) begin
    t4_reg    <= {{SEED_W{1'b0}}, y3_reg} * {{Y_W{1'b0}}, seed3_reg};
    seed4_reg <= seed3_reg;
    lead4_reg <= lead3_reg;
  end

  // NEWTON STEP, 2 - y r0
  /* verilator lint_off UNUSEDSIGNAL */  // 2 - y r0 is within 2^-8 of one
  wire [     T_W:0] correction = TWO - {1'b0, t4_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   C_W-1:0] c5_reg;
  reg  [SEED_W-1:0] seed5_reg;
  reg  [LEAD_W-1:0] lead5_reg;

  always @(posedge clk) begin
    c5_reg    <= correction[T_W-1-:C_W];
    seed5_reg <= seed4_reg;
    lead5_reg <= lead4_reg;
  end

  // NEWTON STEP, r0 (2 - y r0)
  reg [   R_W-1:0] r6_reg;
  reg [LEAD_W-1:0] lead6_reg;

  always @(posedge clk) begin
    r6_reg    <= {{C_W{1'b0}}, seed5_reg} * {{SEED_W{1'b0}}, c5_reg};
    lead6_reg <= lead5_reg;
  end

  // ROUND TO THE MANTISSA
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the mantissa
  wire [R_W:0] r_rounded = {1'b0, r6_reg} + ({{R_W{1'b0}}, 1'b1} << (DROP - 1));
  /* verilator lint_on UNUSEDSIGNAL */
  wire [R_W-DROP:0] mantissa = r_rounded[R_W:DROP];

  always @(posedge clk) begin
    if (mantissa[OUT_W]) begin
      m_mant <= {1'b1, {(OUT_W - 1) {1'b0}}};
      m_exp  <= lead6_reg;
    end else begin
      m_mant <= mantissa[OUT_W-1:0];
      m_exp  <= lead6_reg + 1'b1;
    end
  end

endmodule

// Cosine and sine of a phase in 2^-20 turn, from the NCO table and a first-order step.
module agc_chan_est_sincos (
    input wire clk,

    input wire [19:0] s_phase,  // turns, 2^-20

    output reg signed [17:0] m_cosine,  // 2^-16, three cycles after s_phase
    output reg signed [17:0] m_sine
);

  // 2 pi in 2^-16 rad per turn
  localparam signed [19:0] TWO_PI = 20'sd411775;
  localparam STEP_W = 30;
  localparam ANGLE_W = 17;
  localparam TERM_W = 33;

  // STAGE 1, TABLE AND RESIDUAL ANGLE
  // Table entry p holds the phase (p + 0.5) / 1024, so the residual is the low ten bits
  // less half a step, between -512 and 511 in 2^-20 turn.
  wire signed [9:0] residual = {~s_phase[9], s_phase[8:0]};
  wire signed [15:0] table_cosine;
  wire signed [15:0] table_sine;
  /* verilator lint_off UNUSEDSIGNAL */  // the angle stays below 2^-8 rad
  wire signed [STEP_W-1:0] step = residual * TWO_PI + 30'sd2048;
  /* verilator lint_on UNUSEDSIGNAL */

  agc_sincos_rom u_table (
      .phase (s_phase[19:10]),
      .cosine(table_cosine),
      .sine  (table_sine)
  );

  reg signed [       15:0] cosine1_reg;
  reg signed [       15:0] sine1_reg;
  reg signed [ANGLE_W-1:0] angle1_reg;  // 2^-24 rad

  always @(posedge clk) begin
    cosine1_reg <= table_cosine;
    sine1_reg   <= table_sine;
    angle1_reg  <= step[12+:ANGLE_W];
  end

  // STAGE 2, PRODUCTS
  reg signed [      15:0] cosine2_reg;
  reg signed [      15:0] sine2_reg;
  reg signed [TERM_W-1:0] cosine_turn_reg;
  reg signed [TERM_W-1:0] sine_turn_reg;

  always @(posedge clk) begin
    cosine2_reg     <= cosine1_reg;
    sine2_reg       <= sine1_reg;
    cosine_turn_reg <= cosine1_reg * angle1_reg;
    sine_turn_reg   <= sine1_reg * angle1_reg;
  end

  // STAGE 3, ROTATED VALUE
  /* verilator lint_off UNUSEDSIGNAL */  // bits below 2^-16
  wire signed [TERM_W-1:0] sine_step = (sine_turn_reg + 33'sd4194304) >>> 23;
  wire signed [TERM_W-1:0] cosine_step = (cosine_turn_reg + 33'sd4194304) >>> 23;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    m_cosine <= {cosine2_reg[15], cosine2_reg, 1'b0} - sine_step[17:0];
    m_sine   <= {sine2_reg[15], sine2_reg, 1'b0} + cosine_step[17:0];
  end

endmodule

// Starting phase of the band-edge tracker per chain from the held interpolator phase.
`include "agc_defs.vh"

module agc_fw_track_start #(
    parameter NUM_CHAINS = 2
) (
    input wire clk,
    input wire rst_n,

    // Frame timing
    input wire                     s_valid,
    // Bits below 2^-17 sample and above one turn do not move the phase.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [             27:0] s_read_phase,  // held Farrow phase at T, 2^-28 sample
    input wire [NUM_CHAINS*16-1:0] s_frac,        // held fractional timing, signed, 2^-12 sample
    input wire [             29:0] s_drift,       // residual delay at T, signed, 2^-28 sample
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [             15:0] s_rate,        // fine SCO, signed, 2^-28 sample per sample

    // Starting phase
    output reg                     m_valid,
    output reg [NUM_CHAINS*16-1:0] m_phase   // psi per chain, 2^-16 sample
);

  localparam NC = NUM_CHAINS;
  localparam PHASE_W = 17;  // 2^-17 sample, one guard bit below the output
  // The fitted correction: 0.0037 sample, 0.0403 sample times the sine of the fractional
  // timing, and 205 chips of the SCO.
  localparam [PHASE_W-1:0] OFFSET = 17'd485;
  localparam signed [14:0] BIAS = 15'sd5282;
  localparam signed [8:0] RATE_CHIPS = 9'sd205;
  localparam BIAS_PROD_W = 31;
  localparam RATE_PROD_W = 25;

  integer chain;
  genvar c;

  // STAGE 1, COMMON TERMS AND SINE PRODUCTS
  reg stage_valid_reg;
  reg [PHASE_W-1:0] common_reg;
  reg [NC*16-1:0] frac_reg;
  reg signed [BIAS_PROD_W-1:0] bias_reg[0:NC-1];

  wire signed [RATE_PROD_W-1:0] rate_product = RATE_CHIPS * $signed(s_rate);
  /* verilator lint_off UNUSEDSIGNAL */  // bits above one turn wrap, bits below 2^-17 drop
  wire [PHASE_W-1:0] rate_part = {{3{rate_product[RATE_PROD_W-1]}}, rate_product[RATE_PROD_W-1:11]};
  wire [PHASE_W-1:0] common_next = s_read_phase[27:11] - s_drift[27:11] - rate_part + OFFSET;
  /* verilator lint_on UNUSEDSIGNAL */

  for (c = 0; c < NC; c = c + 1) begin : g_sine
    /* verilator lint_off UNUSEDSIGNAL */  // the cosine is not needed
    wire signed [15:0] cosine;
    /* verilator lint_on UNUSEDSIGNAL */
    wire signed [15:0] sine;

    agc_sincos_rom u_sine (
        .phase (s_frac[c*16+2+:10]),
        .cosine(cosine),
        .sine  (sine)
    );

    always @(posedge clk) begin
      bias_reg[c] <= BIAS * sine;
    end
  end

  always @(posedge clk) begin
    common_reg <= common_next;
    frac_reg   <= s_frac;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= s_valid;
    end
  end

  // STAGE 2, SUM PER CHAIN AND ROUNDING TO 2^-16
  reg  [  NC*16-1:0] phase_next;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 only carries the rounding
  reg  [PHASE_W-1:0] phase_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // the sign of the fractional timing wraps
  wire [  NC*16-1:0] frac_bits = frac_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (chain = 0; chain < NC; chain = chain + 1) begin
      phase_sum = common_reg + {frac_bits[chain*16+:12], 5'd0} +
          {{2{bias_reg[chain][BIAS_PROD_W-1]}}, bias_reg[chain][BIAS_PROD_W-2:15]} + 17'd1;
      phase_next[chain*16+:16] = phase_sum[PHASE_W-1:1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= stage_valid_reg;
    end
  end

  always @(posedge clk) begin
    m_phase <= phase_next;
  end

endmodule

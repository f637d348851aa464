// Per-block noise scale of one stream, d^2 LLR_SCALE / sigma^2 as mantissa and shift.
`include "agc_defs.vh"

module agc_eq_noise (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   block0,
    input  wire [`AGC_BETA_W-1:0] beta_inv,     // UQ2.14
    input  wire [           23:0] err_var,      // 2^-20, previous trailing GI
    input  wire [            1:0] modulation,
    input  wire [            7:0] llr_scale,
    output reg                    scale_ready,
    output reg  [           15:0] scale_mant,
    output reg  [            5:0] scale_shift
);

  localparam [15:0] UNIT_BETA = 16'd16384;
  localparam [23:0] VAR_MIN = 24'd16;
  localparam [15:0] GRID_QPSK = 16'd32768;  // d^2 x 2^16
  localparam [15:0] GRID_QAM16 = 16'd6554;
  localparam [15:0] GRID_QAM64 = 16'd1560;
  localparam [6:0] SHIFT_BASE = 7'd22;
  localparam PROD_W = 40;

  // VARIANCE CHOICE
  wire [15:0] beta_excess = beta_inv - UNIT_BETA;
  wire        beta_low = (beta_inv < UNIT_BETA) || (beta_excess < 16'd1);
  wire [23:0] first_var = beta_low ? VAR_MIN : {2'b00, beta_excess, 6'd0};
  wire [23:0] block_var = block0 ? first_var : err_var;

  reg  [15:0] grid;
  always @(*) begin
    case (modulation)
      `AGC_MOD_QPSK:  grid = GRID_QPSK;
      `AGC_MOD_QAM16: grid = GRID_QAM16;
      default:        grid = GRID_QAM64;
    endcase
  end

  reg        recip_in_valid_reg;
  reg [23:0] recip_in_reg;
  reg [23:0] grid_scale_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      recip_in_valid_reg <= 1'b0;
    end else begin
      recip_in_valid_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      recip_in_reg   <= (block_var < VAR_MIN) ? VAR_MIN : block_var;
      grid_scale_reg <= grid * llr_scale;
    end
  end

  // RECIPROCAL
  wire        recip_valid;
  wire [15:0] recip_mant;
  wire [ 5:0] recip_exp;

  agc_recip #(
      .IN_W (24),
      .OUT_W(16)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(recip_in_valid_reg),
      .s_data (recip_in_reg),
      .m_valid(recip_valid),
      .m_mant (recip_mant),
      .m_exp  (recip_exp)
  );

  // SCALE PRODUCT
  reg              prod_valid_reg;
  reg [PROD_W-1:0] prod_reg;
  reg [       5:0] prod_exp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= recip_valid;
    end
  end

  always @(posedge clk) begin
    if (recip_valid) begin
      prod_reg     <= grid_scale_reg * recip_mant;
      prod_exp_reg <= recip_exp;
    end
  end

  // LEADING ONE
  reg     [5:0] lead;
  integer       b;

  always @(*) begin
    lead = 6'd0;
    for (b = 0; b < PROD_W; b = b + 1) begin
      if (prod_reg[b]) begin
        lead = b[5:0];
      end
    end
  end

  reg              norm_valid_reg;
  reg [PROD_W-1:0] norm_prod_reg;
  reg [       5:0] norm_exp_reg;
  reg [       5:0] norm_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      norm_valid_reg <= 1'b0;
    end else begin
      norm_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (prod_valid_reg) begin
      norm_prod_reg <= prod_reg;
      norm_exp_reg  <= prod_exp_reg;
      norm_drop_reg <= (lead > 6'd15) ? (lead - 6'd15) : 6'd0;
    end
  end

  // MANTISSA AND SHIFT
  // The drop keeps the mantissa within 16 bits, so the upper bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] norm_shifted = norm_prod_reg >> norm_drop_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] norm_mant = norm_shifted[15:0];
  wire [7:0] shift_raw = {1'b0, SHIFT_BASE} + {2'b00, norm_exp_reg} - {2'b00, norm_drop_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_ready <= 1'b0;
    end else begin
      scale_ready <= norm_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (norm_valid_reg) begin
      scale_mant <= norm_mant;
      if (shift_raw[7] || (shift_raw == 8'd0)) begin
        scale_shift <= 6'd1;
      end else if (shift_raw > 8'd63) begin
        scale_shift <= 6'd63;
      end else begin
        scale_shift <= shift_raw[5:0];
      end
    end
  end

endmodule

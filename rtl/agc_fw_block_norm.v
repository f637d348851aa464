// Block floating-point normalization: one exponent for a group of signed values.
module agc_fw_block_norm #(
    parameter COUNT  = 4,
    parameter IN_W   = 40,
    parameter OUT_W  = 18,
    parameter EXP_W  = 10,
    parameter SIDE_W = 1
) (
    input wire clk,

    input wire        [COUNT*IN_W-1:0] in_values,
    input wire signed [     EXP_W-1:0] in_exp,
    input wire        [    SIDE_W-1:0] in_side,

    output reg [COUNT*OUT_W-1:0] out_values,  // largest magnitude in [2^(OUT_W-2), 2^(OUT_W-1))
    output reg signed [EXP_W-1:0] out_exp,
    output reg [SIDE_W-1:0] out_side
);

  localparam LEAD_W = 7;
  localparam WIDE_W = IN_W + OUT_W;
  localparam [LEAD_W-1:0] TOP = OUT_W - 2;
  localparam signed [WIDE_W-1:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [WIDE_W-1:0] OUT_MIN = -(1 <<< (OUT_W - 1));

  integer index;

  // STAGE 1, MAGNITUDE MASK
  reg [IN_W-2:0] mask;
  reg [IN_W-2:0] mask1_reg;
  reg [COUNT*IN_W-1:0] values1_reg;
  reg signed [EXP_W-1:0] exp1_reg;
  reg [SIDE_W-1:0] side1_reg;

  always @(*) begin
    mask = {(IN_W - 1) {1'b0}};
    for (index = 0; index < COUNT; index = index + 1) begin
      mask = mask | (in_values[index*IN_W+:IN_W-1] ^ {(IN_W - 1) {in_values[index*IN_W+IN_W-1]}});
    end
  end

  always @(posedge clk) begin
    mask1_reg   <= mask;
    values1_reg <= in_values;
    exp1_reg    <= in_exp;
    side1_reg   <= in_side;
  end

  // STAGE 2, LEADING ONE
  reg [LEAD_W-1:0] lead;
  reg signed [LEAD_W:0] shift2_reg;
  reg zero2_reg;
  reg [COUNT*IN_W-1:0] values2_reg;
  reg signed [EXP_W-1:0] exp2_reg;
  reg [SIDE_W-1:0] side2_reg;

  always @(*) begin
    lead = {LEAD_W{1'b0}};
    for (index = 0; index < IN_W - 1; index = index + 1) begin
      if (mask1_reg[index]) begin
        lead = index[LEAD_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    shift2_reg  <= $signed({1'b0, lead}) - $signed({1'b0, TOP});
    zero2_reg   <= (mask1_reg == {(IN_W - 1) {1'b0}});
    values2_reg <= values1_reg;
    exp2_reg    <= exp1_reg;
    side2_reg   <= side1_reg;
  end

  // STAGE 3, SHIFT AND ROUND
  // Every value is below 2^(lead + 1) in magnitude, so a right shift by one less than the
  // amount fits OUT_W + 1 bits. The shift comes first and the rounding adds one LSB of that
  // narrow value, which equals rounding the full value and keeps the adder short.
  localparam N_W = OUT_W + 2;
  localparam signed [N_W-1:0] N_ONE = 1;
  localparam signed [N_W-1:0] N_MAX = (1 <<< (OUT_W - 1)) - 1;

  function automatic [OUT_W-1:0] scale(input signed [IN_W-1:0] value,
                                       input signed [LEAD_W:0] amount);
    reg signed [WIDE_W-1:0] wide;
    /* verilator lint_off UNUSEDSIGNAL */  // the bits above N_W are sign copies
    reg signed [  IN_W-1:0] part;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [   N_W-1:0] narrow;
    begin
      wide = {{OUT_W{value[IN_W-1]}}, value};
      if (amount > 0) begin
        part   = value >>> (amount - 1);
        narrow = ($signed(part[N_W-1:0]) + N_ONE) >>> 1;
        if (narrow > N_MAX) begin
          wide = OUT_MAX;
        end else begin
          wide = {{(WIDE_W - N_W) {narrow[N_W-1]}}, narrow};
        end
      end else begin
        wide = wide <<< (-amount);
      end
      if (wide > OUT_MAX) begin
        wide = OUT_MAX;
      end else if (wide < OUT_MIN) begin
        wide = OUT_MIN;
      end
      scale = wide[OUT_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    for (index = 0; index < COUNT; index = index + 1) begin
      out_values[index*OUT_W+:OUT_W] <= zero2_reg ? {OUT_W{1'b0}} :
          scale(values2_reg[index*IN_W+:IN_W], shift2_reg);
    end
    out_exp <= zero2_reg ? exp2_reg :
        exp2_reg + {{(EXP_W - LEAD_W - 1) {shift2_reg[LEAD_W]}}, shift2_reg};
    out_side <= side2_reg;
  end

endmodule

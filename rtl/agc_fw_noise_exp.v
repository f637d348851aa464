// Noise exponent of the weight cells from a frame's noise level.
`include "agc_defs.vh"

module agc_fw_noise_exp (
    input  wire        [`AGC_NVAR_W-1:0] nvar,
    output wire signed [            6:0] k_noise
);

  integer bit_index;
  reg [4:0] lead_n;

  always @(*) begin
    lead_n = 5'd0;
    for (bit_index = 0; bit_index < `AGC_NVAR_W; bit_index = bit_index + 1) begin
      if (nvar[bit_index]) begin
        lead_n = bit_index[4:0];
      end
    end
  end

  // The noise term of the Gram matrix stays below 2^23 for any exponent at or above
  // -((32 - lead) / 2), so the cells never saturate it.
  /* verilator lint_off UNUSEDSIGNAL */  // halved below
  wire [5:0] noise_gap = 6'd32 - {1'b0, lead_n};
  /* verilator lint_on UNUSEDSIGNAL */

  assign k_noise = -$signed({2'b00, noise_gap[5:1]});

endmodule

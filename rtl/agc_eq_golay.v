// Guard-interval Golay sequence built from its vector word.
`include "agc_defs.vh"

module agc_eq_golay (
    input  wire [`AGC_GOLAY_W-1:0] word,
    output wire [ `AGC_GI_LEN-1:0] seq    // bit n set means chip n is -1
);

  localparam LEN = `AGC_GI_LEN;
  localparam STEPS = 6;

  reg     [LEN-1:0] sign_a       [0:STEPS];
  reg     [LEN-1:0] sign_b       [0:STEPS];
  reg     [LEN-1:0] mask         [0:STEPS];

  reg     [LEN-1:0] shifted_b;
  reg     [LEN-1:0] shifted_mask;
  reg     [LEN-1:0] kept_a;
  reg     [    2:0] delay_exp;
  reg               weight;
  integer           k;

  // RECURSION
  // Supports of a_k and the shifted b_k never overlap, so each step is a merge.
  always @(*) begin
    sign_a[0] = {LEN{1'b0}};
    sign_b[0] = {LEN{1'b0}};
    mask[0]   = {{(LEN - 1) {1'b0}}, 1'b1};
    for (k = 0; k < STEPS; k = k + 1) begin
      delay_exp = word[3*k+:3];
      weight = word[24+k];
      shifted_b = sign_b[k] << (1 << delay_exp);
      shifted_mask = mask[k] << (1 << delay_exp);
      kept_a = mask[k] & (sign_a[k] ^ {LEN{weight}});
      sign_a[k+1] = kept_a | (shifted_mask & shifted_b);
      sign_b[k+1] = kept_a | (shifted_mask & ~shifted_b);
      mask[k+1] = mask[k] | shifted_mask;
    end
  end

  assign seq = sign_a[STEPS];

endmodule

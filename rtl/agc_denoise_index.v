// Six-bit power index of the denoiser: leading one and the bit below it.
`include "agc_defs.vh"

module agc_denoise_index (
    input  wire [31:0] power,
    output reg  [ 5:0] index
);

  reg     [4:0] lead;
  reg           half;
  reg     [6:0] code;
  integer       bit_pos;

  always @* begin
    lead = 5'd0;
    for (bit_pos = 1; bit_pos < 32; bit_pos = bit_pos + 1) begin
      if (power[bit_pos]) begin
        lead = bit_pos[4:0];
      end
    end
    half = (lead != 5'd0) && power[lead-5'd1];
    code = {1'b0, lead, 1'b0} + {6'd0, half} + 7'd1;

    if (power == 32'd0) begin
      index = 6'd0;
    end else if (code[6]) begin
      index = 6'd63;
    end else begin
      index = code[5:0];
    end
  end

endmodule

// Hard decisions and GI chips of one stream beat, as unit-energy points times 2^10.
`include "agc_defs.vh"

module agc_eq_track_chips (
    input  wire         clk,
    input  wire [  1:0] modulation,
    input  wire         gi_beat,     // beat of the trailing GI, chips from gi_bits
    input  wire [  7:0] gi_bits,     // lane j is -1 when set
    input  wire [223:0] in_u,        // lane j {Q, I} at [28j +: 28], 8 fractional bits
    output wire [191:0] out_chips    // lane j {Q, I} at [24j +: 24]
);

  localparam LANES = `AGC_LANES;
  localparam U_W = 14;
  localparam CHIP_W = 12;
  localparam signed [U_W-1:0] TWO = 14'sd512;
  localparam signed [U_W-1:0] FOUR = 14'sd1024;
  localparam signed [U_W-1:0] SIX = 14'sd1536;
  localparam [CHIP_W-1:0] GI_ONE = 12'd1024;

  // round(2^10 a d) for the odd amplitudes a of each modulation
  localparam [CHIP_W-1:0] QPSK_1 = 12'd724;
  localparam [CHIP_W-1:0] QAM16_1 = 12'd324;
  localparam [CHIP_W-1:0] QAM16_3 = 12'd971;
  localparam [CHIP_W-1:0] QAM64_1 = 12'd158;
  localparam [CHIP_W-1:0] QAM64_3 = 12'd474;
  localparam [CHIP_W-1:0] QAM64_5 = 12'd790;
  localparam [CHIP_W-1:0] QAM64_7 = 12'd1106;

  // NEAREST POINT OF ONE AXIS
  // A value on an even integer takes the outer point, as the thresholds are inclusive.
  function [CHIP_W-1:0] axis_chip;
    input [1:0] mod;
    input [U_W-1:0] u;
    reg negative;
    reg [1:0] level;
    reg [CHIP_W-1:0] magnitude;
    begin
      negative = u[U_W-1];
      if (negative ? ($signed(u) <= -SIX) : ($signed(u) >= SIX)) begin
        level = 2'd3;
      end else if (negative ? ($signed(u) <= -FOUR) : ($signed(u) >= FOUR)) begin
        level = 2'd2;
      end else if (negative ? ($signed(u) <= -TWO) : ($signed(u) >= TWO)) begin
        level = 2'd1;
      end else begin
        level = 2'd0;
      end
      case (mod)
        `AGC_MOD_QPSK:  magnitude = QPSK_1;
        `AGC_MOD_QAM16: magnitude = (level == 2'd0) ? QAM16_1 : QAM16_3;
        default: begin
          case (level)
            2'd0: magnitude = QAM64_1;
            2'd1: magnitude = QAM64_3;
            2'd2: magnitude = QAM64_5;
            default: magnitude = QAM64_7;
          endcase
        end
      endcase
      axis_chip = negative ? (~magnitude + 1'b1) : magnitude;
    end
  endfunction

  // CHIPS
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [U_W-1:0] u_i = in_u[28*lane+:U_W];
      wire [U_W-1:0] u_q = in_u[28*lane+U_W+:U_W];
      wire [CHIP_W-1:0] gi_chip = gi_bits[lane] ? (~GI_ONE + 1'b1) : GI_ONE;
      reg [CHIP_W-1:0] chip_i_reg;
      reg [CHIP_W-1:0] chip_q_reg;

      always @(posedge clk) begin
        chip_i_reg <= gi_beat ? gi_chip : axis_chip(modulation, u_i);
        chip_q_reg <= gi_beat ? {CHIP_W{1'b0}} : axis_chip(modulation, u_q);
      end

      assign out_chips[24*lane+:24] = {chip_q_reg, chip_i_reg};
    end
  endgenerate

endmodule

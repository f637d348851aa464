// Sums of complex products, with every product taken in two halves of its second factor.
module agc_fw_cdot #(
    parameter             COUNT  = 1,
    parameter             TERMS  = 2,
    parameter             A_W    = 23,
    parameter             B_W    = 23,
    parameter             OUT_W  = 50,
    parameter [TERMS-1:0] NEGATE = 0    // term t is subtracted when bit t is set
) (
    input wire clk,

    input wire [COUNT*TERMS*A_W-1:0] a_re,  // term t of sum n at n TERMS + t
    input wire [COUNT*TERMS*A_W-1:0] a_im,
    input wire [COUNT*TERMS*B_W-1:0] b_re,
    input wire [COUNT*TERMS*B_W-1:0] b_im,

    output reg [COUNT*OUT_W-1:0] sum_re,  // one cycle after the inputs, not registered
    output reg [COUNT*OUT_W-1:0] sum_im
);

  localparam LOW_W = B_W - (B_W >> 1);
  localparam HIGH_W = B_W - LOW_W;
  localparam LP_W = A_W + LOW_W + 1;
  localparam HP_W = A_W + HIGH_W;
  localparam ALL = COUNT * TERMS;

  integer index;
  integer term;

  // STAGE 1, HALF PRODUCTS
  wire [ALL*OUT_W-1:0] part_re;
  wire [ALL*OUT_W-1:0] part_im;

  genvar slot;
  generate
    for (slot = 0; slot < ALL; slot = slot + 1) begin : g_term
      wire signed [A_W-1:0] x_re = a_re[slot*A_W+:A_W];
      wire signed [A_W-1:0] x_im = a_im[slot*A_W+:A_W];
      wire signed [LOW_W:0] y_re_low = {1'b0, b_re[slot*B_W+:LOW_W]};
      wire signed [LOW_W:0] y_im_low = {1'b0, b_im[slot*B_W+:LOW_W]};
      wire signed [HIGH_W-1:0] y_re_high = b_re[slot*B_W+LOW_W+:HIGH_W];
      wire signed [HIGH_W-1:0] y_im_high = b_im[slot*B_W+LOW_W+:HIGH_W];

      reg signed [LP_W-1:0] low_reg[0:3];  // re re, im im, re im, im re
      reg signed [HP_W-1:0] high_reg[0:3];

      always @(posedge clk) begin
        low_reg[0]  <= x_re * y_re_low;
        low_reg[1]  <= x_im * y_im_low;
        low_reg[2]  <= x_re * y_im_low;
        low_reg[3]  <= x_im * y_re_low;
        high_reg[0] <= x_re * y_re_high;
        high_reg[1] <= x_im * y_im_high;
        high_reg[2] <= x_re * y_im_high;
        high_reg[3] <= x_im * y_re_high;
      end

      wire signed [OUT_W-1:0] low_wide [0:3];
      wire signed [OUT_W-1:0] high_wide[0:3];
      genvar part;
      for (part = 0; part < 4; part = part + 1) begin : g_part
        assign low_wide[part] = {{(OUT_W - LP_W) {low_reg[part][LP_W-1]}}, low_reg[part]};
        assign high_wide[part] = {{(OUT_W - HP_W) {high_reg[part][HP_W-1]}}, high_reg[part]} <<< LOW_W;
      end

      assign part_re[slot*OUT_W+:OUT_W] = low_wide[0] + high_wide[0] - low_wide[1] - high_wide[1];
      assign part_im[slot*OUT_W+:OUT_W] = low_wide[2] + high_wide[2] + low_wide[3] + high_wide[3];
    end
  endgenerate

  // SUMS
  always @(*) begin
    sum_re = {(COUNT * OUT_W) {1'b0}};
    sum_im = {(COUNT * OUT_W) {1'b0}};
    for (index = 0; index < COUNT; index = index + 1) begin
      for (term = 0; term < TERMS; term = term + 1) begin
        if (NEGATE[term]) begin
          sum_re[index*OUT_W+:OUT_W] = sum_re[index*OUT_W+:OUT_W] -
              part_re[(index*TERMS+term)*OUT_W+:OUT_W];
          sum_im[index*OUT_W+:OUT_W] = sum_im[index*OUT_W+:OUT_W] -
              part_im[(index*TERMS+term)*OUT_W+:OUT_W];
        end else begin
          sum_re[index*OUT_W+:OUT_W] = sum_re[index*OUT_W+:OUT_W] +
              part_re[(index*TERMS+term)*OUT_W+:OUT_W];
          sum_im[index*OUT_W+:OUT_W] = sum_im[index*OUT_W+:OUT_W] +
              part_im[(index*TERMS+term)*OUT_W+:OUT_W];
        end
      end
    end
  end

endmodule

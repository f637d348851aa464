// Apply array: every stream's bin is the weighted sum of the chains' bins.
`include "agc_defs.vh"

module agc_fw_apply #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input wire clk,
    input wire rst_n,

    // Forward transforms
    input wire                                 y_valid,
    input wire                                 y_first,
    input wire [NUM_CHAINS*8*`AGC_BIN_C_W-1:0] y_data,

    // Weight memory read
    output wire                                                 w_rd_en,
    output wire [                                          5:0] w_rd_addr,
    input  wire [8*(NUM_CHAINS*NUM_STREAMS*`AGC_BIN_C_W+6)-1:0] w_rd_data,

    // Equalized bins
    output wire                                  eqb_valid,
    output wire                                  eqb_first,
    output wire                                  eqb_last,
    output reg  [NUM_STREAMS*8*`AGC_BIN_C_W-1:0] eqb_bins
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;
  localparam LANES = `AGC_LANES;
  localparam BIN_W = `AGC_BIN_W;
  localparam MATRIX_W = NC * NS * `AGC_BIN_C_W;
  localparam LANE_W = MATRIX_W + 6;
  localparam PROD_W = 2 * BIN_W;
  localparam TERM_W = PROD_W + 1;
  localparam ACC_W = TERM_W + $clog2(NC) + 1;
  localparam [31:0] MAX_SHIFT_WIDE = ACC_W - 2;
  localparam [5:0] MAX_SHIFT = MAX_SHIFT_WIDE[5:0];
  localparam LAT = 4;
  localparam signed [ACC_W-1:0] OUT_MAX = (1 <<< (BIN_W - 1)) - 1;
  localparam signed [ACC_W-1:0] OUT_MIN = -(1 <<< (BIN_W - 1));

  integer           chain;

  // BEAT COUNT AND FLAGS
  reg     [    5:0] beat_reg;
  wire    [    5:0] beat = y_first ? 6'd0 : beat_reg;
  reg     [LAT-1:0] valid_line_reg;
  reg     [LAT-1:0] first_line_reg;
  reg     [LAT-1:0] last_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg       <= 6'd0;
      valid_line_reg <= {LAT{1'b0}};
      first_line_reg <= {LAT{1'b0}};
      last_line_reg  <= {LAT{1'b0}};
    end else begin
      if (y_valid) begin
        beat_reg <= beat + 1'b1;
      end
      valid_line_reg <= {valid_line_reg[LAT-2:0], y_valid};
      first_line_reg <= {first_line_reg[LAT-2:0], y_valid && y_first};
      last_line_reg  <= {last_line_reg[LAT-2:0], y_valid && (beat == 6'd63)};
    end
  end

  assign w_rd_en   = y_valid;
  assign w_rd_addr = beat;
  assign eqb_valid = valid_line_reg[LAT-1];
  assign eqb_first = first_line_reg[LAT-1];
  assign eqb_last  = last_line_reg[LAT-1];

  // BINS ALIGNED WITH THE WEIGHT READ
  reg [NC*8*`AGC_BIN_C_W-1:0] y_reg;

  always @(posedge clk) begin
    y_reg <= y_data;
  end

  genvar lane;
  genvar stream;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [5:0] lane_shift = w_rd_data[lane*LANE_W+MATRIX_W+:6];
      reg  [5:0] shift2_reg;
      reg  [5:0] shift3_reg;

      always @(posedge clk) begin
        shift2_reg <= (lane_shift > MAX_SHIFT) ? MAX_SHIFT : lane_shift;
        shift3_reg <= shift2_reg;
      end

      for (stream = 0; stream < NS; stream = stream + 1) begin : g_stream
        reg signed [PROD_W-1:0] rr_reg[0:NC-1];
        reg signed [PROD_W-1:0] ii_reg[0:NC-1];
        reg signed [PROD_W-1:0] ri_reg[0:NC-1];
        reg signed [PROD_W-1:0] ir_reg[0:NC-1];
        reg signed [ACC_W-1:0] re_sum;
        reg signed [ACC_W-1:0] im_sum;
        reg signed [ACC_W-1:0] re_acc_reg;
        reg signed [ACC_W-1:0] im_acc_reg;

        // PRODUCTS
        always @(posedge clk) begin
          for (chain = 0; chain < NC; chain = chain + 1) begin
            rr_reg[chain] <= $signed(
                w_rd_data[lane*LANE_W+(stream*NC+chain)*`AGC_BIN_C_W+:BIN_W]
            ) * $signed(
                y_reg[(chain*LANES+lane)*`AGC_BIN_C_W+:BIN_W]
            );
            ii_reg[chain] <= $signed(
                w_rd_data[lane*LANE_W+(stream*NC+chain)*`AGC_BIN_C_W+BIN_W+:BIN_W]
            ) * $signed(
                y_reg[(chain*LANES+lane)*`AGC_BIN_C_W+BIN_W+:BIN_W]
            );
            ri_reg[chain] <= $signed(
                w_rd_data[lane*LANE_W+(stream*NC+chain)*`AGC_BIN_C_W+:BIN_W]
            ) * $signed(
                y_reg[(chain*LANES+lane)*`AGC_BIN_C_W+BIN_W+:BIN_W]
            );
            ir_reg[chain] <= $signed(
                w_rd_data[lane*LANE_W+(stream*NC+chain)*`AGC_BIN_C_W+BIN_W+:BIN_W]
            ) * $signed(
                y_reg[(chain*LANES+lane)*`AGC_BIN_C_W+:BIN_W]
            );
          end
        end

        // COMPLEX TERMS SUMMED OVER CHAINS
        // The products go into one sum with the rounding constant, which synthesis builds
        // as a single carry-save tree, so the terms need no stage of their own.
        always @(*) begin
          re_sum = (shift2_reg == 6'd0) ? {ACC_W{1'b0}} :
              ({{(ACC_W - 1) {1'b0}}, 1'b1} <<< (shift2_reg - 1'b1));
          im_sum = re_sum;
          for (chain = 0; chain < NC; chain = chain + 1) begin
            re_sum = re_sum + {{(ACC_W - PROD_W) {rr_reg[chain][PROD_W-1]}}, rr_reg[chain]} -
                {{(ACC_W - PROD_W) {ii_reg[chain][PROD_W-1]}}, ii_reg[chain]};
            im_sum = im_sum + {{(ACC_W - PROD_W) {ri_reg[chain][PROD_W-1]}}, ri_reg[chain]} +
                {{(ACC_W - PROD_W) {ir_reg[chain][PROD_W-1]}}, ir_reg[chain]};
          end
        end

        always @(posedge clk) begin
          re_acc_reg <= re_sum;
          im_acc_reg <= im_sum;
        end

        // SHIFT AND SATURATE
        wire signed [ACC_W-1:0] re_out = re_acc_reg >>> shift3_reg;
        wire signed [ACC_W-1:0] im_out = im_acc_reg >>> shift3_reg;
        localparam BASE = (stream * LANES + lane) * `AGC_BIN_C_W;

        always @(posedge clk) begin
          eqb_bins[BASE+:BIN_W] <= (re_out > OUT_MAX) ? OUT_MAX[BIN_W-1:0] :
              (re_out < OUT_MIN) ? OUT_MIN[BIN_W-1:0] : re_out[BIN_W-1:0];
          eqb_bins[BASE+BIN_W+:BIN_W] <= (im_out > OUT_MAX) ? OUT_MAX[BIN_W-1:0] :
              (im_out < OUT_MIN) ? OUT_MIN[BIN_W-1:0] : im_out[BIN_W-1:0];
        end
      end
    end
  endgenerate

endmodule

// Packs the LLRs of every stream into 64-slot beats in stream bit order.
`include "agc_defs.vh"

module agc_eq_packer #(
    parameter NUM_STREAMS = 2
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   in_valid,   // data beat
    input  wire                                   in_last,    // last data beat of a block
    input  wire [                            1:0] in_mod,
    input  wire [            NUM_STREAMS*288-1:0] in_llr,     // lane j slot k at [36j+6k+5:36j+6k]
    output reg                                    out_valid,
    output reg                                    out_last,   // last beat of a block
    output reg  [NUM_STREAMS*`AGC_LLR_BEAT_W-1:0] out_data,
    output wire                                   fill_empty
);

  localparam NS = NUM_STREAMS;
  localparam LW = `AGC_LLR_W;
  localparam LANES = `AGC_LANES;
  localparam BEAT_W = `AGC_LLR_BEAT_W;
  localparam NEW_W = 48 * LW;
  localparam CAT_W = 96 * LW;

  reg [1:0] fill_reg;  // slots held, in units of 16
  wire [    2:0] count_new = (in_mod == `AGC_MOD_QPSK) ? 3'd1 : ((in_mod == `AGC_MOD_QAM16) ? 3'd2 : 3'd3);
  wire [2:0] total = {1'b0, fill_reg} + count_new;
  wire emit = in_valid && total[2];

  assign fill_empty = (fill_reg == 2'd0);

  // FILL LEVEL
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= 2'd0;
    end else if (in_valid) begin
      fill_reg <= total[1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= emit;
      out_last  <= emit && in_last;
    end
  end

  // PER-STREAM SLOT ORDER AND SHIFT
  genvar st;
  generate
    for (st = 0; st < NS; st = st + 1) begin : g_stream
      reg [NEW_W-1:0] compact;
      reg [CAT_W-1:0] merged;
      reg [NEW_W-1:0] held_reg;
      reg [NEW_W-1:0] held;
      integer j, b;

      always @(*) begin
        compact = {NEW_W{1'b0}};
        for (j = 0; j < LANES; j = j + 1) begin
          case (in_mod)
            `AGC_MOD_QPSK: begin
              compact[LW*(2*j)+:LW]   = in_llr[288*st+36*j+LW*0+:LW];
              compact[LW*(2*j+1)+:LW] = in_llr[288*st+36*j+LW*3+:LW];
            end
            `AGC_MOD_QAM16: begin
              for (b = 0; b < 2; b = b + 1) begin
                compact[LW*(4*j+b)+:LW]   = in_llr[288*st+36*j+LW*b+:LW];
                compact[LW*(4*j+2+b)+:LW] = in_llr[288*st+36*j+LW*(3+b)+:LW];
              end
            end
            default: begin
              for (b = 0; b < 3; b = b + 1) begin
                compact[LW*(6*j+b)+:LW]   = in_llr[288*st+36*j+LW*b+:LW];
                compact[LW*(6*j+3+b)+:LW] = in_llr[288*st+36*j+LW*(3+b)+:LW];
              end
            end
          endcase
        end
        case (fill_reg)
          2'd0: held = {NEW_W{1'b0}};
          2'd1: held = {{(NEW_W - 16 * LW) {1'b0}}, held_reg[16*LW-1:0]};
          2'd2: held = {{(NEW_W - 32 * LW) {1'b0}}, held_reg[32*LW-1:0]};
          default: held = held_reg;
        endcase
        merged = {{(CAT_W - NEW_W) {1'b0}}, held} | ({{(CAT_W - NEW_W) {1'b0}}, compact} << (16 * LW * fill_reg));
      end

      always @(posedge clk) begin
        if (in_valid) begin
          if (total[2]) begin
            held_reg <= {{(NEW_W - (CAT_W - BEAT_W)) {1'b0}}, merged[CAT_W-1:BEAT_W]};
          end else begin
            held_reg <= merged[NEW_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        if (emit) begin
          out_data[BEAT_W*st+:BEAT_W] <= merged[BEAT_W-1:0];
        end
      end
    end
  endgenerate

endmodule

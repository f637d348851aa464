// Radix-2 delay-feedback butterfly across beats, eight lanes in parallel.
`include "agc_defs.vh"

module agc_fft_sdf #(
    parameter STRIDE_LOG2 = 5,   // butterfly span in beats
    parameter IN_DW       = 16,
    parameter OUT_DW      = 17,
    parameter HALVE       = 0,
    parameter ROT_BIT     = -1,  // rotate by -j where position bits ROT_BIT+1 and ROT_BIT are set
    parameter CONJ        = 0
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_valid,
    input  wire                  s_first,
    input  wire [ 8*2*IN_DW-1:0] s_data,
    output reg                   m_valid,
    output reg                   m_first,
    output reg  [8*2*OUT_DW-1:0] m_data
);

  localparam LANES = `AGC_LANES;
  localparam STRIDE = 1 << STRIDE_LOG2;
  localparam POS_W = 6;
  localparam SUM_W = OUT_DW + 1;
  localparam LINE_W = LANES * 2 * OUT_DW;
  localparam FLOP_LINE_MAX = 4096;  // longer delay lines go behind the RAM wrapper

  // POSITION
  reg  [POS_W-1:0] pos_reg;
  wire [POS_W-1:0] pos_in = (s_valid && s_first) ? {POS_W{1'b0}} : pos_reg;
  wire             upper = pos_in[STRIDE_LOG2];
  reg  [POS_W-1:0] out_pos_reg;
  wire [POS_W-1:0] pos_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg     <= {POS_W{1'b0}};
      out_pos_reg <= {POS_W{1'b0}};
    end else begin
      pos_reg     <= pos_in + 1'b1;
      out_pos_reg <= pos_out + 1'b1;
    end
  end

  // FLAG DELAY
  reg  [STRIDE-1:0] valid_dly_reg;
  reg  [STRIDE-1:0] first_dly_reg;
  wire [  STRIDE:0] valid_line = {valid_dly_reg, s_valid};
  wire [  STRIDE:0] first_line = {first_dly_reg, s_valid && s_first};

  // The output position restarts with the delayed first flag, because a new block may
  // restart the input position while the previous block's differences still drain.
  assign pos_out = first_line[STRIDE] ? {POS_W{1'b0}} : out_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_dly_reg <= {STRIDE{1'b0}};
      first_dly_reg <= {STRIDE{1'b0}};
      m_valid       <= 1'b0;
      m_first       <= 1'b0;
    end else begin
      valid_dly_reg <= valid_line[STRIDE-1:0];
      first_dly_reg <= first_line[STRIDE-1:0];
      m_valid       <= valid_line[STRIDE];
      m_first       <= first_line[STRIDE];
    end
  end

  // DELAY LINE
  wire [LINE_W-1:0] line_in;
  wire [LINE_W-1:0] line_out;
  wire [LINE_W-1:0] out_next;

  generate
    if (STRIDE * LINE_W > FLOP_LINE_MAX) begin : g_ram
      // A circular buffer of STRIDE words replaces the shift register. The write data
      // is registered first, so no path runs from the RAM output back into its input
      // within one cycle. Each cycle writes the slot at the pointer and reads the slot
      // two ahead, which holds the word of STRIDE - 1 cycles before. The registered read
      // adds the last cycle, so the delay stays STRIDE.
      localparam [STRIDE_LOG2-1:0] READ_AHEAD = 2;
      reg  [STRIDE_LOG2-1:0] slot_reg;
      reg  [     LINE_W-1:0] write_reg;
      wire [STRIDE_LOG2-1:0] read_slot = slot_reg + READ_AHEAD;

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_reg <= {STRIDE_LOG2{1'b0}};
        end else begin
          slot_reg <= slot_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        write_reg <= line_in;
      end

      agc_ram_1r1w #(
          .DATA_W(LINE_W),
          .ADDR_W(STRIDE_LOG2)
      ) u_line (
          .clk    (clk),
          .wr_en  (1'b1),
          .wr_addr(slot_reg),
          .wr_data(write_reg),
          .rd_en  (1'b1),
          .rd_addr(read_slot),
          .rd_data(line_out)
      );
    end else begin : g_flops
      reg     [LINE_W-1:0] line_reg[0:STRIDE-1];
      integer              tap;

      always @(posedge clk) begin
        line_reg[0] <= line_in;
        for (tap = 1; tap < STRIDE; tap = tap + 1) begin
          line_reg[tap] <= line_reg[tap-1];
        end
      end

      assign line_out = line_reg[STRIDE-1];
    end
  endgenerate

  // BUTTERFLIES
  genvar lane;
  genvar part;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [8:0] position = {pos_out, lane[2:0]};
      wire rotate = (ROT_BIT >= 0) && position[(ROT_BIT>=0?ROT_BIT:0)+1] &&
          position[(ROT_BIT>=0?ROT_BIT:0)];
      wire signed [OUT_DW-1:0] result[0:1];

      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire signed [ IN_DW-1:0] fresh = s_data[(2*lane+part)*IN_DW+:IN_DW];
        wire signed [OUT_DW-1:0] held = line_out[(2*lane+part)*OUT_DW+:OUT_DW];
        wire signed [OUT_DW-1:0] fresh_wide = {{(OUT_DW - IN_DW) {fresh[IN_DW-1]}}, fresh};
        wire signed [ SUM_W-1:0] sum = {held[OUT_DW-1], held} + {fresh_wide[OUT_DW-1], fresh_wide};
        wire signed [ SUM_W-1:0] dif = {held[OUT_DW-1], held} - {fresh_wide[OUT_DW-1], fresh_wide};
        /* verilator lint_off UNUSEDSIGNAL */  // the top bit is a copy of the sign once in range
        wire signed [ SUM_W-1:0] sum_scaled = (HALVE != 0) ? ((sum + 1'b1) >>> 1) : sum;
        wire signed [ SUM_W-1:0] dif_scaled = (HALVE != 0) ? ((dif + 1'b1) >>> 1) : dif;
        /* verilator lint_on UNUSEDSIGNAL */

        assign line_in[(2*lane+part)*OUT_DW+:OUT_DW] = upper ? dif_scaled[OUT_DW-1:0] : fresh_wide;
        assign result[part] = upper ? sum_scaled[OUT_DW-1:0] : held;
      end

      // Negating the most negative value wraps, which the headroom bit rules out.
      wire signed [OUT_DW-1:0] rot_re = (CONJ != 0) ? -result[1] : result[1];
      wire signed [OUT_DW-1:0] rot_im = (CONJ != 0) ? result[0] : -result[0];

      assign out_next[2*lane*OUT_DW+:2*OUT_DW] = rotate ? {rot_im, rot_re} : {result[1], result[0]};
    end
  endgenerate

  always @(posedge clk) begin
    m_data <= out_next;
  end

endmodule

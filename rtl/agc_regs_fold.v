// Pending and active fold-ratio tables of the band-edge tracker.
`include "agc_defs.vh"
`include "agc_fold_ratio.vh"

module agc_regs_fold #(
    parameter WORD_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Register writes
    input wire              wr_valid,
    input wire [WORD_W-1:0] wr_word,
    input wire [      31:0] wr_data,
    input wire [      31:0] wr_mask,
    input wire              copy,

    // Register reads
    input  wire [WORD_W-1:0] rd_word,
    output wire              rd_hit,
    output reg  [      31:0] rd_value,

    // Tables
    output wire                   differs,
    output wire [`AGC_FOLD_W-1:0] table_active
);

  localparam NWORDS = `AGC_FOLD_WORDS;
  localparam [`AGC_AXIL_AW-1:0] PENDING_ADDR = `AGC_REG_FOLD_BASE;
  localparam [`AGC_AXIL_AW-1:0] ACTIVE_ADDR = `AGC_REG_FOLD_ACT;
  localparam [WORD_W-1:0] PENDING_WORD = PENDING_ADDR[`AGC_AXIL_AW-1:2];
  localparam [WORD_W-1:0] ACTIVE_WORD = ACTIVE_ADDR[`AGC_AXIL_AW-1:2];
  localparam [WORD_W-1:0] NWORDS_W = NWORDS;
  localparam [`AGC_FOLD_W-1:0] TABLE_RESET = `AGC_DEF_FOLD_TABLE;

  // TABLES
  reg [`AGC_FOLD_W-1:0] pending_reg;
  reg [`AGC_FOLD_W-1:0] active_reg;
  reg [`AGC_FOLD_W-1:0] pending_next;
  integer w;

  always @(*) begin
    pending_next = pending_reg;
    for (w = 0; w < NWORDS; w = w + 1) begin
      if (wr_valid && (wr_word == PENDING_WORD + w[WORD_W-1:0])) begin
        pending_next[32*w+:32] = (pending_reg[32*w+:32] & ~wr_mask) | (wr_data & wr_mask);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= TABLE_RESET;
      active_reg  <= TABLE_RESET;
    end else begin
      pending_reg <= pending_next;
      if (copy) begin
        active_reg <= pending_reg;
      end
    end
  end

  assign differs = |(pending_reg ^ active_reg);
  assign table_active = active_reg;

  // READ
  wire [WORD_W-1:0] pending_offset = rd_word - PENDING_WORD;
  wire [WORD_W-1:0] active_offset = rd_word - ACTIVE_WORD;
  wire pending_hit = pending_offset < NWORDS_W;
  wire active_hit = active_offset < NWORDS_W;

  assign rd_hit = pending_hit | active_hit;

  always @(*) begin
    rd_value = 32'd0;
    for (w = 0; w < NWORDS; w = w + 1) begin
      if (pending_hit && (pending_offset[4:0] == w[4:0])) begin
        rd_value = pending_reg[32*w+:32];
      end
      if (active_hit && (active_offset[4:0] == w[4:0])) begin
        rd_value = active_reg[32*w+:32];
      end
    end
  end

endmodule

// One-read one-write RAM wrapper with a one-cycle registered read, built from register-file macros.
module agc_ram_1r1w #(
    parameter DATA_W = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

  // MACRO SHAPE
  // Up to 32 words take fakeregfile_32x46 and more fakeregfile_64x64, side by side
  // for the width and in banks of 64 words for the depth. A read of the address
  // written in the same cycle is undefined. Deep arrays avoid fakeregfile_128x64,
  // because its supply rails start 24 nm from its pins and the router leaves spacing
  // violations there.
  localparam MACRO_ADDR_W = (ADDR_W <= 5) ? 5 : 6;
  localparam MACRO_W = (ADDR_W <= 5) ? 46 : 64;
  localparam COLUMNS = (DATA_W + MACRO_W - 1) / MACRO_W;
  localparam ROW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;
  localparam BANK_W = ADDR_W - ROW_W;
  localparam BANKS = 1 << BANK_W;
  localparam WORD_W = COLUMNS * MACRO_W;

  wire [MACRO_ADDR_W-1:0] wr_row;
  wire [MACRO_ADDR_W-1:0] rd_row;
  wire [      WORD_W-1:0] wr_word;
  wire [      WORD_W-1:0] wr_mask = {WORD_W{1'b1}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*WORD_W-1:0] bank_data;  // columns past DATA_W are unused
  /* verilator lint_on UNUSEDSIGNAL */

  // PADDING
  genvar bank, column;
  generate
    if (ROW_W < MACRO_ADDR_W) begin : g_row_pad
      assign wr_row = {{(MACRO_ADDR_W - ROW_W) {1'b0}}, wr_addr[ROW_W-1:0]};
      assign rd_row = {{(MACRO_ADDR_W - ROW_W) {1'b0}}, rd_addr[ROW_W-1:0]};
    end else begin : g_row
      assign wr_row = wr_addr[ROW_W-1:0];
      assign rd_row = rd_addr[ROW_W-1:0];
    end

    if (WORD_W > DATA_W) begin : g_word_pad
      assign wr_word = {{(WORD_W - DATA_W) {1'b0}}, wr_data};
    end else begin : g_word
      assign wr_word = wr_data;
    end

    // BANKS
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_wr_en;
      wire bank_rd_en;

      if (BANK_W == 0) begin : g_one
        assign bank_wr_en = wr_en;
        assign bank_rd_en = rd_en;
      end else begin : g_many
        assign bank_wr_en = wr_en && (wr_addr[ADDR_W-1:ROW_W] == bank);
        assign bank_rd_en = rd_en && (rd_addr[ADDR_W-1:ROW_W] == bank);
      end

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam LOW = bank * WORD_W + column * MACRO_W;

        if (MACRO_ADDR_W == 5) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(bank_rd_en),
              .wen_in(bank_wr_en),
              .raddr_in(rd_row),
              .waddr_in(wr_row),
              .wdata_in(wr_word[column*MACRO_W+:MACRO_W]),
              .wmask_in(wr_mask[column*MACRO_W+:MACRO_W]),
              .rdata_out(bank_data[LOW+:MACRO_W])
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(bank_rd_en),
              .wen_in(bank_wr_en),
              .raddr_in(rd_row),
              .waddr_in(wr_row),
              .wdata_in(wr_word[column*MACRO_W+:MACRO_W]),
              .wmask_in(wr_mask[column*MACRO_W+:MACRO_W]),
              .rdata_out(bank_data[LOW+:MACRO_W])
          );
        end
      end
    end

    // READ SELECT
    // The bank of the last read is held, so the output keeps its value while rd_en is low.
    if (BANK_W == 0) begin : g_single
      assign rd_data = bank_data[DATA_W-1:0];
    end else begin : g_select
      reg [BANK_W-1:0] rd_bank;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_bank <= rd_addr[ADDR_W-1:ROW_W];
        end
      end

      assign rd_data = bank_data[rd_bank*WORD_W+:DATA_W];
    end
  endgenerate

endmodule

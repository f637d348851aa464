// Single-port RAM wrapper with a one-cycle registered read, built from SRAM macros.
module agc_ram_1rw #(
    parameter DATA_W = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wr_data,
    output wire [DATA_W-1:0] rd_data
);

  // MACRO SHAPE
  // Up to 64 words take fakeram7_64x28, 128 words fakeram7_128x64, 256 words
  // fakeram7_256x32 and more fakeram7_2048x39, side by side for the width and in
  // banks of 2048 words for the depth. A write cycle leaves rd_data unchanged.
  localparam MACRO_ADDR_W = (ADDR_W <= 6) ? 6 : (ADDR_W <= 8) ? ADDR_W : 11;
  localparam MACRO_W = (ADDR_W <= 6) ? 28 : (ADDR_W == 7) ? 64 : (ADDR_W == 8) ? 32 : 39;
  localparam COLUMNS = (DATA_W + MACRO_W - 1) / MACRO_W;
  localparam ROW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;
  localparam BANK_W = ADDR_W - ROW_W;
  localparam BANKS = 1 << BANK_W;
  localparam WORD_W = COLUMNS * MACRO_W;

  wire [MACRO_ADDR_W-1:0] row;
  wire [      WORD_W-1:0] wr_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*WORD_W-1:0] bank_data;  // columns past DATA_W are unused
  /* verilator lint_on UNUSEDSIGNAL */

  // PADDING
  genvar bank, column;
  generate
    if (ROW_W < MACRO_ADDR_W) begin : g_row_pad
      assign row = {{(MACRO_ADDR_W - ROW_W) {1'b0}}, addr[ROW_W-1:0]};
    end else begin : g_row
      assign row = addr[ROW_W-1:0];
    end

    if (WORD_W > DATA_W) begin : g_word_pad
      assign wr_word = {{(WORD_W - DATA_W) {1'b0}}, wr_data};
    end else begin : g_word
      assign wr_word = wr_data;
    end

    // BANKS
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_en;

      if (BANK_W == 0) begin : g_one
        assign bank_en = en;
      end else begin : g_many
        assign bank_en = en && (addr[ADDR_W-1:ROW_W] == bank);
      end

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam LOW = bank * WORD_W + column * MACRO_W;

        if (MACRO_ADDR_W == 6) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk(clk),
              .ce_in(bank_en),
              .we_in(we),
              .addr_in(row),
              .wd_in(wr_word[column*MACRO_W+:MACRO_W]),
              .rd_out(bank_data[LOW+:MACRO_W])
          );
        end else if (MACRO_ADDR_W == 7) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(bank_en),
              .we_in(we),
              .addr_in(row),
              .wd_in(wr_word[column*MACRO_W+:MACRO_W]),
              .rd_out(bank_data[LOW+:MACRO_W])
          );
        end else if (MACRO_ADDR_W == 8) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(bank_en),
              .we_in(we),
              .addr_in(row),
              .wd_in(wr_word[column*MACRO_W+:MACRO_W]),
              .rd_out(bank_data[LOW+:MACRO_W])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(bank_en),
              .we_in(we),
              .addr_in(row),
              .wd_in(wr_word[column*MACRO_W+:MACRO_W]),
              .rd_out(bank_data[LOW+:MACRO_W])
          );
        end
      end
    end

    // READ SELECT
    // The bank of the last read is held, so rd_data keeps its value through writes.
    if (BANK_W == 0) begin : g_single
      assign rd_data = bank_data[DATA_W-1:0];
    end else begin : g_select
      reg [BANK_W-1:0] rd_bank;

      always @(posedge clk) begin
        if (en && !we) begin
          rd_bank <= addr[ADDR_W-1:ROW_W];
        end
      end

      assign rd_data = bank_data[rd_bank*WORD_W+:DATA_W];
    end
  endgenerate

endmodule

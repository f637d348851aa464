// Time-domain block buffer with a two-beat read that rotates the FFT window into place.
`include "agc_defs.vh"

module agc_fw_buffer #(
    parameter NUM_CHAINS = 2,
    parameter BUF_BLOCKS = 4
) (
    input wire clk,
    input wire rst_n,

    // Writer
    input wire                              wr_en,
    /* verilator lint_off UNUSEDSIGNAL */  // the wrap bit is for the writer's occupancy
    input wire [   $clog2(64*BUF_BLOCKS):0] wr_ptr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_CHAINS*`AGC_BEAT_W-1:0] wr_data,

    // Reader
    input  wire                              rd_start,
    input  wire [   $clog2(64*BUF_BLOCKS):0] rd_beat,
    input  wire [                       2:0] rd_rot,
    output reg                               m_valid,
    output reg                               m_first,
    output reg  [NUM_CHAINS*`AGC_BEAT_W-1:0] m_data
);

  localparam NC = NUM_CHAINS;
  localparam PTR_W = $clog2(64 * BUF_BLOCKS) + 1;
  localparam BANK_W = PTR_W - 2;
  localparam DATA_W = NC * `AGC_BEAT_W;
  localparam SAMPLE_W = `AGC_SAMPLE_W;

  // READ SEQUENCE
  reg  [PTR_W-1:0] beat_reg;
  reg  [      6:0] left_reg;
  reg  [      2:0] rot_reg;
  wire             reading = (left_reg != 7'd0);
  wire [PTR_W-1:0] beat_next = beat_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      left_reg <= 7'd0;
    end else if (rd_start) begin
      left_reg <= 7'd64;
    end else if (reading) begin
      left_reg <= left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rd_start) begin
      beat_reg <= rd_beat;
      rot_reg  <= rd_rot;
    end else if (reading) begin
      beat_reg <= beat_next;
    end
  end

  // BANKS
  // Even beats sit in bank 0 and odd beats in bank 1, so a beat and its successor are
  // always in different banks. The successor is not read when the window is aligned,
  // because after the final GI it may not be written yet.
  wire              odd = beat_reg[0];
  wire              need_next = (rot_reg != 3'd0);
  wire [DATA_W-1:0] even_data;
  wire [DATA_W-1:0] odd_data;

  agc_ram_1r1w #(
      .DATA_W(DATA_W),
      .ADDR_W(BANK_W)
  ) u_even (
      .clk    (clk),
      .wr_en  (wr_en && !wr_ptr[0]),
      .wr_addr(wr_ptr[BANK_W:1]),
      .wr_data(wr_data),
      .rd_en  (reading && (!odd || need_next)),
      .rd_addr(beat_next[BANK_W:1] & {BANK_W{odd}} | beat_reg[BANK_W:1] & {BANK_W{!odd}}),
      .rd_data(even_data)
  );

  agc_ram_1r1w #(
      .DATA_W(DATA_W),
      .ADDR_W(BANK_W)
  ) u_odd (
      .clk    (clk),
      .wr_en  (wr_en && wr_ptr[0]),
      .wr_addr(wr_ptr[BANK_W:1]),
      .wr_data(wr_data),
      .rd_en  (reading && (odd || need_next)),
      .rd_addr(beat_reg[BANK_W:1]),
      .rd_data(odd_data)
  );

  // ROTATE
  reg       data_valid_reg;
  reg       data_first_reg;
  reg       data_odd_reg;
  reg [2:0] data_rot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
      data_first_reg <= 1'b0;
      m_valid        <= 1'b0;
      m_first        <= 1'b0;
    end else begin
      data_valid_reg <= reading;
      data_first_reg <= reading && (left_reg == 7'd64);
      m_valid        <= data_valid_reg;
      m_first        <= data_first_reg;
    end
  end

  always @(posedge clk) begin
    data_odd_reg <= odd;
    data_rot_reg <= rot_reg;
  end

  genvar chain;
  generate
    for (chain = 0; chain < NC; chain = chain + 1) begin : g_chain
      wire [`AGC_BEAT_W-1:0] low = data_odd_reg ? odd_data[chain*`AGC_BEAT_W+:`AGC_BEAT_W] :
          even_data[chain*`AGC_BEAT_W+:`AGC_BEAT_W];
      wire [`AGC_BEAT_W-1:0] high = data_odd_reg ? even_data[chain*`AGC_BEAT_W+:`AGC_BEAT_W] :
          odd_data[chain*`AGC_BEAT_W+:`AGC_BEAT_W];
      /* verilator lint_off UNUSEDSIGNAL */  // the upper beat only feeds the rotated window
      wire [2*`AGC_BEAT_W-1:0] pair = {high, low} >> (SAMPLE_W * data_rot_reg);
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        m_data[chain*`AGC_BEAT_W+:`AGC_BEAT_W] <= pair[`AGC_BEAT_W-1:0];
      end
    end
  endgenerate

endmodule

// Fold-ratio table snapshots of the frames between their start and the band-edge unit.
`include "agc_defs.vh"

module agc_fold_queue #(
    parameter DEPTH_LOG2 = 3
) (
    input wire clk,
    input wire rst_n,

    // Active table and frame start
    input wire [`AGC_FOLD_W-1:0] table_active,
    input wire                   frame_reserve,

    // Band-edge unit
    input wire edge_take,    // the unit starts a frame without an error
    input wire edge_release, // a frame leaves the unit

    // Tables of the frames
    output reg  [`AGC_FOLD_W-1:0] frame_table,
    output wire [`AGC_FOLD_W-1:0] edge_table
);

  localparam PW = DEPTH_LOG2;
  localparam CW = DEPTH_LOG2 + 1;

  // TABLE AT THE START CYCLE
  // frame_reserve follows the start by one cycle, and a copy made at the end of the start
  // cycle belongs to the frames after it, so the snapshot is taken from the table of the
  // cycle before.
  reg [`AGC_FOLD_W-1:0] table_before_reg;

  always @(posedge clk) begin
    table_before_reg <= table_active;
  end

  always @(posedge clk) begin
    if (frame_reserve) begin
      frame_table <= table_before_reg;
    end
  end

  // QUEUE POINTERS
  reg  [PW-1:0] wr_ptr_reg;
  reg  [PW-1:0] rd_ptr_reg;
  reg  [CW-1:0] count_reg;
  wire [PW-1:0] rd_next = rd_ptr_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PW{1'b0}};
      rd_ptr_reg <= {PW{1'b0}};
      count_reg  <= {CW{1'b0}};
    end else begin
      if (frame_reserve) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (edge_release) begin
        rd_ptr_reg <= rd_next;
      end
      count_reg <= count_reg + {{PW{1'b0}}, frame_reserve} - {{PW{1'b0}}, edge_release};
    end
  end

  // SNAPSHOTS
  // The read output holds between takes, so it serves as the band-edge unit's table.
  agc_ram_1r1w #(
      .DATA_W(`AGC_FOLD_W),
      .ADDR_W(PW)
  ) u_snapshots (
      .clk    (clk),
      .wr_en  (frame_reserve),
      .wr_addr(wr_ptr_reg),
      .wr_data(table_before_reg),
      .rd_en  (edge_take),
      .rd_addr(edge_release ? rd_next : rd_ptr_reg),
      .rd_data(edge_table)
  );

endmodule

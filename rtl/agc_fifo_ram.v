// First-word fall-through FIFO behind the one-read one-write RAM wrapper, with a flush.
module agc_fifo_ram #(
    parameter DATA_W     = 384,
    parameter DEPTH_LOG2 = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                s_valid,
    output wire                s_ready,
    input  wire [  DATA_W-1:0] s_data,
    output wire                m_valid,
    input  wire                m_ready,
    output wire [  DATA_W-1:0] m_data,
    output wire [DEPTH_LOG2:0] count
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam CW = DEPTH_LOG2 + 1;

  reg  [    CW-1:0] wr_ptr_reg;
  reg  [    CW-1:0] rd_ptr_reg;
  reg  [    CW-1:0] count_reg;
  reg               rd_pending_reg;
  reg               out_valid_reg;
  reg  [DATA_W-1:0] out_data_reg;
  reg               skid_valid_reg;
  reg  [DATA_W-1:0] skid_data_reg;
  wire [DATA_W-1:0] ram_rd_data;

  wire              push = s_valid && s_ready && !flush;
  wire              pop = out_valid_reg && m_ready && !flush;
  wire              ram_empty = (wr_ptr_reg == rd_ptr_reg);
  wire              out_kept = out_valid_reg && !pop;

  // A read is issued only if its data will find a free output register, so the
  // output stage never holds more than two entries.
  wire [       1:0] stage_fill = {1'b0, out_kept} + {1'b0, skid_valid_reg} + {1'b0, rd_pending_reg};
  wire              issue = !ram_empty && (stage_fill < 2'd2) && !flush;

  assign s_ready = (count_reg != DEPTH[CW-1:0]);
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;
  assign count   = count_reg;

  // STORAGE
  agc_ram_1r1w #(
      .DATA_W(DATA_W),
      .ADDR_W(DEPTH_LOG2)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg[DEPTH_LOG2-1:0]),
      .wr_data(s_data),
      .rd_en  (issue),
      .rd_addr(rd_ptr_reg[DEPTH_LOG2-1:0]),
      .rd_data(ram_rd_data)
  );

  // POINTERS AND COUNT
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg     <= {CW{1'b0}};
      rd_ptr_reg     <= {CW{1'b0}};
      count_reg      <= {CW{1'b0}};
      rd_pending_reg <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (issue) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      rd_pending_reg <= issue;
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // OUTPUT STAGE
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (!out_kept) begin
      if (skid_valid_reg) begin
        out_valid_reg  <= 1'b1;
        skid_valid_reg <= rd_pending_reg;
      end else begin
        out_valid_reg <= rd_pending_reg;
      end
    end else if (rd_pending_reg) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!out_kept) begin
      if (skid_valid_reg) begin
        out_data_reg  <= skid_data_reg;
        skid_data_reg <= ram_rd_data;
      end else begin
        out_data_reg <= ram_rd_data;
      end
    end else if (rd_pending_reg) begin
      skid_data_reg <= ram_rd_data;
    end
  end

endmodule

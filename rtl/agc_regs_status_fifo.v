// Status record FIFO with slot reservation and a 64-bit stream output.
`include "agc_defs.vh"

module agc_regs_status_fifo #(
    parameter DEPTH_LOG2 = 3
) (
    input wire clk,
    input wire rst_n,

    // Reservation and push
    input  wire                  frame_reserve,
    output wire                  rec_slot_free,
    input  wire                  rec_valid,
    input  wire [`AGC_REC_W-1:0] rec_data,
    output wire [  DEPTH_LOG2:0] rec_count,
    output wire [  DEPTH_LOG2:0] rec_reserved,

    // Record stream
    output wire [63:0] m_axis_tdata,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire        m_axis_tlast
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam PW = DEPTH_LOG2;
  localparam CW = DEPTH_LOG2 + 1;
  localparam BEATS = `AGC_REC_BEATS;
  localparam BEAT_W = 64;
  localparam BEAT_IDX_W = 3;
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = BEATS - 1;
  localparam [CW-1:0] FULL = DEPTH;
  localparam [CW-1:0] ONE = 1;

  // STORAGE
  reg [`AGC_REC_W-1:0] slot_reg[0:DEPTH-1];

  reg [PW-1:0] wr_ptr_reg;
  reg [PW-1:0] rd_ptr_reg;
  reg [BEAT_IDX_W-1:0] beat_reg;
  reg [CW-1:0] count_reg;  // records pushed and not yet sent to the end
  reg [CW-1:0] reserved_reg;
  reg slot_free_reg;

  reg out_valid_reg;
  reg out_last_reg;
  reg [BEAT_W-1:0] out_data_reg;

  // A push without a reservation into a full FIFO is refused rather than overwrite a slot.
  wire push = rec_valid & (count_reg != FULL);
  wire reserve = frame_reserve & slot_free_reg;
  wire release_slot = rec_valid & (reserved_reg != {CW{1'b0}});
  wire pop = out_valid_reg & m_axis_tready & out_last_reg;

  // BEAT FETCH
  // The record whose last beat waits in the output stage is still counted.
  wire tail_waiting = out_valid_reg & out_last_reg;
  wire fetch_avail = (count_reg != {CW{1'b0}}) & ~(tail_waiting & (count_reg == ONE));
  wire fetch = fetch_avail & (~out_valid_reg | m_axis_tready);

  wire [`AGC_REC_W-1:0] fetch_record = slot_reg[rd_ptr_reg];
  reg [BEAT_W-1:0] fetch_beat;
  integer b;
  always @(*) begin
    fetch_beat = fetch_record[BEAT_W-1:0];
    for (b = 1; b < BEATS; b = b + 1) begin
      if (beat_reg == b[BEAT_IDX_W-1:0]) begin
        fetch_beat = fetch_record[b*BEAT_W+:BEAT_W];
      end
    end
  end

  // OCCUPANCY
  wire [CW-1:0] count_next = count_reg + {{PW{1'b0}}, push} - {{PW{1'b0}}, pop};
  wire [CW-1:0] reserved_next = reserved_reg + {{PW{1'b0}}, reserve} - {{PW{1'b0}}, release_slot};
  wire [  CW:0] used_next = {1'b0, count_next} + {1'b0, reserved_next};

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= {PW{1'b0}};
      rd_ptr_reg    <= {PW{1'b0}};
      beat_reg      <= {BEAT_IDX_W{1'b0}};
      count_reg     <= {CW{1'b0}};
      reserved_reg  <= {CW{1'b0}};
      slot_free_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      out_data_reg  <= {BEAT_W{1'b0}};
    end else begin
      count_reg     <= count_next;
      reserved_reg  <= reserved_next;
      slot_free_reg <= used_next < {1'b0, FULL};

      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end

      if (fetch) begin
        out_valid_reg <= 1'b1;
        out_last_reg  <= beat_reg == LAST_BEAT;
        out_data_reg  <= fetch_beat;
        if (beat_reg == LAST_BEAT) begin
          beat_reg   <= {BEAT_IDX_W{1'b0}};
          rd_ptr_reg <= rd_ptr_reg + 1'b1;
        end else begin
          beat_reg <= beat_reg + 1'b1;
        end
      end else if (m_axis_tready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // Record slots hold data only and are not reset
  always @(posedge clk) begin
    if (rst_n && push) begin
      slot_reg[wr_ptr_reg] <= rec_data;
    end
  end

  assign rec_slot_free = slot_free_reg;
  assign rec_count     = count_reg;
  assign rec_reserved  = reserved_reg;
  assign m_axis_tdata  = out_data_reg;
  assign m_axis_tvalid = out_valid_reg;
  assign m_axis_tlast  = out_last_reg;

endmodule

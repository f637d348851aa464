// Reservation, overflow and record order proof of the status record FIFO at 4 slots.
`include "agc_defs.vh"

module status_fifo_props (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  frame_reserve,
    input logic                  rec_valid,
    input logic [`AGC_REC_W-1:0] rec_data,
    input logic                  m_axis_tready,
    input logic                  pick            // free choice of the tracked record
);

  localparam int DEPTH_LOG2 = 2;
  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int BEATS = `AGC_REC_BEATS;

  logic                rec_slot_free;
  logic [DEPTH_LOG2:0] rec_count;
  logic [DEPTH_LOG2:0] rec_reserved;
  logic [        63:0] m_axis_tdata;
  logic                m_axis_tvalid;
  logic                m_axis_tlast;

  agc_regs_status_fifo #(
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_reserve(frame_reserve),
      .rec_slot_free(rec_slot_free),
      .rec_valid    (rec_valid),
      .rec_data     (rec_data),
      .rec_count    (rec_count),
      .rec_reserved (rec_reserved),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

  wire grant = frame_reserve && rec_slot_free;
  wire beat_taken = m_axis_tvalid && m_axis_tready;
  wire record_taken = beat_taken && m_axis_tlast;

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // PRODUCER RULE
  // A record is pushed only against a reservation, as the register block checks in
  // simulation. Without this rule an unreserved push can take a reserved slot.
  always_comb begin
    if (reset_seen && rst_n) begin
      assume (!rec_valid || rec_reserved != 0);
    end
  end

  // SHADOW COUNTS
  logic [7:0] open_reservations;
  logic [7:0] stored;
  logic [2:0] beat;  // beats of the front record already taken
  logic       was_running;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
    if (!rst_n) begin
      open_reservations <= 8'd0;
      stored            <= 8'd0;
      beat              <= 3'd0;
    end else begin
      open_reservations <= open_reservations + 8'(grant) - 8'(rec_valid);
      stored            <= stored + 8'(rec_valid) - 8'(record_taken);
      if (beat_taken) begin
        beat <= m_axis_tlast ? 3'd0 : beat + 3'd1;
      end
    end
  end

  // TRACKED RECORD
  logic                  tracking;
  logic [`AGC_REC_W-1:0] tracked_data;
  logic [DEPTH_LOG2-1:0] tracked_slot;
  logic [           7:0] ahead;  // records still in front of it

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead    <= 8'd0;
    end else if (!tracking) begin
      if (pick && rec_valid) begin
        tracking     <= 1'b1;
        tracked_data <= rec_data;
        tracked_slot <= dut.wr_ptr_reg;
        ahead        <= 8'(rec_count) - 8'(record_taken);
      end
    end else if (record_taken) begin
      if (ahead == 8'd0) begin
        tracking <= 1'b0;
      end else begin
        ahead <= ahead - 8'd1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen) begin
      assert (8'(rec_reserved) == open_reservations);
      assert (8'(rec_count) == stored);
      assert (int'(rec_count) + int'(rec_reserved) <= DEPTH);
      assert (!m_axis_tvalid || rec_count != 0);
      assert (!m_axis_tvalid || m_axis_tlast == (beat == 3'(BEATS - 1)));
      assert (!tracking || ahead < 8'(rec_count));
      assert (!(tracking && ahead == 8'd0 && m_axis_tvalid) ||
              m_axis_tdata == tracked_data[64*beat+:64]);
    end
  end

  // Bus rules hold out of reset only, as in simulation.
  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!was_running || rec_slot_free == (int'(rec_count) + int'(rec_reserved) < DEPTH));
      assert (!rec_valid || rec_count < DEPTH);
    end
  end

  // INDUCTION HELPERS
  // The read pointer moves when the last beat is fetched, one stage before the record
  // leaves the count, so the pointer distance and the tracked slot allow for a tail in
  // the output stage.
  wire tail_waiting = dut.out_valid_reg && dut.out_last_reg;

  always_comb begin
    if (reset_seen) begin
      assert (beat < 3'(BEATS));
      assert (DEPTH_LOG2'(dut.wr_ptr_reg - dut.rd_ptr_reg) ==
              DEPTH_LOG2'(rec_count - (DEPTH_LOG2 + 1)'(tail_waiting)));
      assert (!tail_waiting || dut.beat_reg == 3'd0);
      assert (tail_waiting || !m_axis_tvalid || dut.beat_reg == beat + 3'd1);
      assert (m_axis_tvalid || dut.beat_reg == beat);
      assert (!tracking || tracked_slot ==
              DEPTH_LOG2'(dut.rd_ptr_reg + ahead[DEPTH_LOG2-1:0] - DEPTH_LOG2'(tail_waiting)));
      assert (!tracking || (tail_waiting && ahead == 8'd0) ||
              dut.slot_reg[tracked_slot] == tracked_data);
    end
  end

endmodule

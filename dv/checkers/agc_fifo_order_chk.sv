// Order and occupancy scoreboards of the common FIFO and the status record FIFO.
`include "agc_defs.vh"

module agc_fifo_order_chk #(
    parameter DATA_W         = 32,
    parameter DEPTH_LOG2     = 4,
    parameter STORED_VISIBLE = 1    // 0 where the RAM read latency hides stored words
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                s_valid,
    input logic                s_ready,
    input logic [  DATA_W-1:0] s_data,
    input logic                m_valid,
    input logic                m_ready,
    input logic [  DATA_W-1:0] m_data,
    input logic [DEPTH_LOG2:0] count
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // REFERENCE QUEUE
  logic [DATA_W-1:0] model[$];
  logic [DATA_W-1:0] front;
  int                level;

  always_comb begin
    level = model.size();
    front = (level != 0) ? model[0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      model.delete();
    end else begin
      if (m_valid && m_ready && model.size() != 0) begin
        void'(model.pop_front());
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
      end
    end
  end

  // NOTHING LOST, DUPLICATED OR REORDERED
  a_level : assert property (@(posedge clk) disable iff (!rst_n || in_reset) int'(count) == level);
  a_valid_stored : assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      STORED_VISIBLE != 0 && count != 0 |-> m_valid);
  a_order : assert property (@(posedge clk) disable iff (!rst_n || in_reset) m_valid |-> m_data === front);

endmodule

module agc_status_order_chk #(
    parameter DEPTH_LOG2 = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  frame_reserve,
    input logic                  rec_slot_free,
    input logic                  rec_valid,
    input logic [`AGC_REC_W-1:0] rec_data,
    input logic [  DEPTH_LOG2:0] rec_count,
    input logic [  DEPTH_LOG2:0] rec_reserved,
    input logic [          63:0] m_axis_tdata,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  m_axis_tlast
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int BEATS = `AGC_REC_BEATS;

  // REFERENCE QUEUE
  logic [`AGC_REC_W-1:0] model[$];
  logic [          63:0] front_beat;
  int                    level;
  int                    beat;  // beats of the front record already taken

  always_comb begin
    level      = model.size();
    front_beat = (level != 0) ? model[0][64*beat+:64] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      beat <= 0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tlast) begin
          beat <= 0;
          if (model.size() != 0) begin
            void'(model.pop_front());
          end
        end else begin
          beat <= beat + 1;
        end
      end
      if (rec_valid) begin
        model.push_back(rec_data);
      end
    end
  end

  // RESERVATIONS
  a_reserved_step : assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(rst_n) |-> rec_reserved == $past(rec_reserved)
      + ($past(frame_reserve && rec_slot_free) ? 1 : 0) - ($past(rec_valid) ? 1 : 0));

  // RECORDS IN ORDER
  a_level : assert property (@(posedge clk) disable iff (!rst_n || in_reset) int'(rec_count) == level);
  a_beat_range : assert property (@(posedge clk) disable iff (!rst_n || in_reset) beat < BEATS);
  a_order : assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      m_axis_tvalid |-> m_axis_tdata == front_beat);

endmodule

bind agc_fifo_flop agc_fifo_order_chk #(
    .DATA_W        (DATA_W),
    .DEPTH_LOG2    (DEPTH_LOG2),
    .STORED_VISIBLE(1)
) u_agc_fifo_order_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (1'b0),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind agc_fifo_ram agc_fifo_order_chk #(
    .DATA_W        (DATA_W),
    .DEPTH_LOG2    (DEPTH_LOG2),
    .STORED_VISIBLE(0)
) u_agc_fifo_order_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind agc_regs_status_fifo agc_status_order_chk #(
    .DEPTH_LOG2(DEPTH_LOG2)
) u_agc_status_order_chk (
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

// Output FIFOs, admission and terminator reservations, frame endings and record requests.
`include "agc_defs.vh"

module agc_eq_output #(
    parameter NUM_STREAMS = 2
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // packed LLR beats
    input  wire                                   pk_valid,
    input  wire                                   pk_last,
    input  wire [NUM_STREAMS*`AGC_LLR_BEAT_W-1:0] pk_data,
    // block fields, valid with pk_last
    input  wire                                   blk_frame_last,
    input  wire                                   blk_block0,
    input  wire [                           31:0] blk_frame_num,
    input  wire [    NUM_STREAMS*`AGC_BETA_W-1:0] blk_beta_inv,
    input  wire [                           15:0] blk_gi_ratio,
    input  wire [                            3:0] blk_kg,
    // trailing GI of the block
    input  wire                                   gi_missed,
    input  wire [             NUM_STREAMS*24-1:0] gi_err_var,
    // terminator tokens in input order
    input  wire                                   tok_valid,
    output wire                                   tok_ready,
    input  wire [                            7:0] tok_blocks,
    input  wire [                 `AGC_REC_W-1:0] tok_rec,
    // reservations
    input  wire                                   blk_admit,
    input  wire [                            5:0] blk_admit_beats,
    input  wire                                   frame_reserve,
    output reg  [                            9:0] eq_room_beats,
    output reg                                    term_slot_free,
    // GI abort
    output reg                                    eq_gi_abort,
    output reg  [                           31:0] eq_gi_abort_frame,
    // LLR streams
    output wire [NUM_STREAMS*`AGC_LLR_BEAT_W-1:0] m_axis_llr_tdata,
    output wire [                NUM_STREAMS-1:0] m_axis_llr_tvalid,
    input  wire [                NUM_STREAMS-1:0] m_axis_llr_tready,
    output wire [                NUM_STREAMS-1:0] m_axis_llr_tlast,
    output wire [                NUM_STREAMS-1:0] m_axis_llr_tuser,
    // record request
    output reg                                    rec_req,
    output reg  [                 `AGC_REC_W-1:0] rec_base,
    output reg                                    rec_aborted,
    output reg                                    rec_trunc,
    output reg  [                           12:0] rec_blocks,
    output reg  [                           12:0] rec_gi_blocks,
    output reg  [                            7:0] rec_missed,
    output reg  [             NUM_STREAMS*37-1:0] rec_err_sum,
    output reg  [             NUM_STREAMS*16-1:0] rec_excess,
    output reg  [                           15:0] rec_ratio,
    // block completion, kept when its LLRs are written
    output wire                                   blk_out_done,
    output wire                                   blk_out_keep
);

  localparam NS = NUM_STREAMS;
  localparam BEAT_W = `AGC_LLR_BEAT_W;
  localparam WORD_W = BEAT_W + 2;
  localparam DEPTH_LOG2 = 9;
  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam ROOM_W = 11;
  localparam [15:0] UNIT_BETA = 16'd16384;

  // FRAME STATE
  reg ended_reg;  // TLAST of the frame is written or committed
  reg discard_reg;
  reg aborted_reg;
  reg trunc_reg;
  reg term_pending_reg;
  reg [3:0] run_reg;
  reg [12:0] blocks_reg;
  reg [12:0] gi_blocks_reg;  // blocks whose trailing GI enters the SNR
  reg [7:0] missed_reg;
  reg [7:0] out_blocks_reg;
  reg [36:0] err_sum_reg[0:NS-1];
  reg [15:0] excess_reg[0:NS-1];
  reg [15:0] ratio_reg;

  // BLOCK COMPLETION
  wire blk_done = pk_valid && pk_last;
  wire keep_block = blk_done && !discard_reg;
  wire write_data = pk_valid && !discard_reg;
  wire discard_beat = pk_valid && discard_reg;
  wire [3:0] run_next = gi_missed ? ((run_reg == 4'hf) ? run_reg : run_reg + 4'd1) : 4'd0;
  wire       abort_now = keep_block && !blk_frame_last && gi_missed && (blk_kg != 4'd0) && (run_next >= blk_kg);
  wire data_tlast = keep_block && blk_frame_last;
  wire data_tuser = data_tlast && gi_missed;

  assign blk_out_done = blk_done;
  assign blk_out_keep = !discard_reg;

  // A missed final GI is left out of the SNR and the GI error test, because the
  // transmission may have ended inside it.
  wire count_gi = keep_block && !data_tuser;

  // TOKENS
  wire tok_code_zero = (tok_rec[`AGC_REC_ERROR] == `AGC_ERR_NONE);
  wire tok_take = tok_valid && (out_blocks_reg == tok_blocks) && !pk_valid && !term_pending_reg;
  wire tok_term = tok_take && !ended_reg;
  wire term_write = (term_pending_reg && !pk_valid) || tok_term;
  wire fifo_write = write_data || term_write;
  wire tlast_write = data_tlast || term_write;

  assign tok_ready = tok_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      ended_reg        <= 1'b0;
      discard_reg      <= 1'b0;
      aborted_reg      <= 1'b0;
      trunc_reg        <= 1'b0;
      term_pending_reg <= 1'b0;
      run_reg          <= 4'd0;
      blocks_reg       <= 13'd0;
      gi_blocks_reg    <= 13'd0;
      missed_reg       <= 8'd0;
      out_blocks_reg   <= 8'd0;
    end else begin
      if (blk_done) begin
        out_blocks_reg <= out_blocks_reg + 8'd1;
      end
      if (term_pending_reg && !pk_valid) begin
        term_pending_reg <= 1'b0;
      end
      if (keep_block) begin
        run_reg    <= run_next;
        blocks_reg <= blocks_reg + 13'd1;
        if (count_gi) begin
          gi_blocks_reg <= gi_blocks_reg + 13'd1;
        end
        if (gi_missed && (missed_reg != 8'hff)) begin
          missed_reg <= missed_reg + 8'd1;
        end
        if (blk_frame_last) begin
          ended_reg <= 1'b1;
          trunc_reg <= trunc_reg || gi_missed;
        end
        if (abort_now) begin
          ended_reg        <= 1'b1;
          discard_reg      <= 1'b1;
          aborted_reg      <= 1'b1;
          term_pending_reg <= 1'b1;
        end
      end
      if (tok_take) begin
        ended_reg     <= 1'b0;
        discard_reg   <= 1'b0;
        aborted_reg   <= 1'b0;
        trunc_reg     <= 1'b0;
        run_reg       <= 4'd0;
        blocks_reg    <= 13'd0;
        gi_blocks_reg <= 13'd0;
        missed_reg    <= 8'd0;
      end
    end
  end

  // PER-STREAM STATISTICS
  integer s;
  always @(posedge clk) begin
    for (s = 0; s < NS; s = s + 1) begin
      if (!rst_n || tok_take) begin
        err_sum_reg[s] <= 37'd0;
      end else if (count_gi) begin
        err_sum_reg[s] <= err_sum_reg[s] + {13'd0, gi_err_var[24*s+:24]};
      end
    end
  end

  always @(posedge clk) begin
    if (keep_block && blk_block0) begin
      for (s = 0; s < NS; s = s + 1) begin
        excess_reg[s] <= (blk_beta_inv[16*s+:16] > UNIT_BETA) ? (blk_beta_inv[16*s+:16] - UNIT_BETA) : 16'd0;
      end
      ratio_reg <= blk_gi_ratio;
    end
  end

  // GI ABORT PULSE
  always @(posedge clk) begin
    if (!rst_n) begin
      eq_gi_abort <= 1'b0;
    end else begin
      eq_gi_abort <= abort_now;
    end
  end

  always @(posedge clk) begin
    if (abort_now) begin
      eq_gi_abort_frame <= blk_frame_num;
    end
  end

  // RECORD REQUEST
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_req <= 1'b0;
    end else begin
      rec_req <= tok_take;
    end
  end

  always @(posedge clk) begin
    if (tok_take) begin
      rec_base    <= tok_rec;
      rec_aborted <= aborted_reg;
      rec_trunc   <= trunc_reg || (tok_code_zero && !ended_reg);
      rec_blocks  <= blocks_reg;
      rec_gi_blocks <= gi_blocks_reg;
      rec_missed  <= missed_reg;
      rec_ratio   <= ratio_reg;
      for (s = 0; s < NS; s = s + 1) begin
        rec_err_sum[37*s+:37] <= err_sum_reg[s];
        rec_excess[16*s+:16]  <= excess_reg[s];
      end
    end
  end

  // RESERVATIONS
  reg [ROOM_W-1:0] room_reg[0:NS-1];
  reg [ROOM_W-1:0] room_next[0:NS-1];
  reg [ROOM_W-1:0] room_min;
  reg [10:0] inflight_reg;
  reg [5:0] term_reserved_reg;

  wire [ROOM_W-1:0] admit_take = blk_admit ? {{(ROOM_W - 6) {1'b0}}, blk_admit_beats} : {ROOM_W{1'b0}};
  wire [ROOM_W-1:0] give_back = {{(ROOM_W - 1) {1'b0}}, data_tlast} + {{(ROOM_W - 1) {1'b0}}, discard_beat};

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      room_next[s] = room_reg[s] + {{(ROOM_W - 1) {1'b0}}, m_axis_llr_tvalid[s] && m_axis_llr_tready[s]}
          + give_back - admit_take - {{(ROOM_W - 1) {1'b0}}, frame_reserve};
    end
    room_min = room_next[0];
    for (s = 1; s < NS; s = s + 1) begin
      if ($signed(room_next[s]) < $signed(room_min)) begin
        room_min = room_next[s];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < NS; s = s + 1) begin
        room_reg[s] <= DEPTH[ROOM_W-1:0];
      end
      eq_room_beats     <= 10'd0;
      term_slot_free    <= 1'b0;
      inflight_reg      <= 11'd0;
      term_reserved_reg <= 6'd0;
    end else begin
      for (s = 0; s < NS; s = s + 1) begin
        room_reg[s] <= room_next[s];
      end
      // One beat is held back from admission for a reservation in the same cycle.
      if ($signed(room_min) <= 1) begin
        eq_room_beats <= 10'd0;
      end else begin
        eq_room_beats <= room_min[9:0] - 10'd1;
      end
      term_slot_free    <= ($signed(room_min) >= 1);
      inflight_reg      <= inflight_reg + {5'd0, admit_take[5:0]} - {10'd0, pk_valid};
      term_reserved_reg <= term_reserved_reg + {5'd0, frame_reserve} - {5'd0, tlast_write};
    end
  end

  // FIFOS
  // The FIFO ready and count outputs are observed by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NS-1:0] fifo_ready;
  wire [NS*(DEPTH_LOG2+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar st;
  generate
    for (st = 0; st < NS; st = st + 1) begin : g_fifo
      wire [WORD_W-1:0] word_in = term_write ? {1'b1, 1'b1, {BEAT_W{1'b0}}}
          : {data_tuser, data_tlast, pk_data[BEAT_W*st+:BEAT_W]};
      wire [WORD_W-1:0] word_out;

      agc_fifo #(
          .DATA_W    (WORD_W),
          .DEPTH_LOG2(DEPTH_LOG2)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(fifo_write),
          .s_ready(fifo_ready[st]),
          .s_data (word_in),
          .m_valid(m_axis_llr_tvalid[st]),
          .m_ready(m_axis_llr_tready[st]),
          .m_data (word_out),
          .count  (fifo_count[(DEPTH_LOG2+1)*st+:DEPTH_LOG2+1])
      );

      assign m_axis_llr_tdata[BEAT_W*st+:BEAT_W] = word_out[BEAT_W-1:0];
      assign m_axis_llr_tlast[st] = word_out[BEAT_W];
      assign m_axis_llr_tuser[st] = word_out[BEAT_W+1];
    end
  endgenerate

endmodule

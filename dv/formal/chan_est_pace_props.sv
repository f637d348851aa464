// CIR stream pacing of the channel estimator, the rules that denoise_room takes on its input.
`include "agc_defs.vh"

module chan_est_pace_props #(
    parameter int NC = 2,
    parameter int NS = 2,
    parameter int GAP = 12,
    parameter bit HELPERS = 1  // off for the BMC of a planted fault
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [       `AGC_CFG_W-1:0] frame_cfg,
    input logic                         frame_start,
    input logic                         fe_ctx_valid,
    input logic [       `AGC_CTX_W-1:0] fe_ctx,
    input logic                         fe_ce_abort,
    input logic [       `AGC_ERR_W-1:0] fe_ce_abort_code,
    input logic                         slot_valid,
    input logic [       `AGC_IDX_W-1:0] slot_tag,
    input logic [NC*2*`AGC_XBEAT_W-1:0] slot_xc
);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_OUTPUT = 3'd4;

  logic                              ce_fail;
  logic                              cir_valid;
  logic                              cir_first;
  logic                              cir_last;
  logic [NC*NS*8*`AGC_CIR_TAP_W-1:0] cir_taps;
  logic [        NC*`AGC_NVAR_W-1:0] cir_nvar;
  logic [            `AGC_CTX_W-1:0] cir_ctx;
  logic                              ce_slot_free;

  agc_chan_est #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_cfg       (frame_cfg),
      .fe_ctx_valid    (fe_ctx_valid),
      .fe_ctx          (fe_ctx),
      .fe_stf_power    ('0),
      .fe_ce_abort     (fe_ce_abort),
      .fe_ce_abort_code(fe_ce_abort_code),
      .ce_slot_free    (ce_slot_free),
      .slot_valid      (slot_valid),
      .slot_tag        (slot_tag),
      .slot_xc         (slot_xc),
      .ce_fail         (ce_fail),
      .cir_valid       (cir_valid),
      .cir_first       (cir_first),
      .cir_last        (cir_last),
      .cir_taps        (cir_taps),
      .cir_nvar        (cir_nvar),
      .cir_ctx         (cir_ctx)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // INPUT RULES
  // The ranges of chan_est_burst and the descriptor pacing that fs_progress proves:
  // never two descriptors in a row, no abort with one and a nonzero code with every abort.
  // A frame starts only with ce_slot_free high, and sends one descriptor after its start
  // and before the next start, which may fall in the cycle of that descriptor.
  wire  [3:0] kc = `AGC_CFG(frame_cfg, `AGC_CW_FRAME0, 11, 8);
  wire  [6:0] cir_len = `AGC_CFG(frame_cfg, `AGC_CW_FRAME2, 22, 16);
  wire  [5:0] search_lags = `AGC_CFG(frame_cfg, `AGC_CW_FRAME2, 29, 24);
  logic       pending;

  always_ff @(posedge clk) begin
    if (!rst_n) pending <= 1'b0;
    else pending <= frame_start || (pending && !fe_ctx_valid);
  end
  logic       ctx_before;

  always_ff @(posedge clk) ctx_before <= rst_n && fe_ctx_valid;

  always_comb begin
    assume (kc >= 4'd5 && kc <= 4'd8);
    assume (cir_len >= 7'd1 && cir_len <= 7'd64);
    assume (search_lags <= 6'd32);
    if (rst_n) begin
      assume (!fe_ctx_valid || !fe_ce_abort);
      assume (!fe_ctx_valid || !ctx_before);
      assume (!fe_ctx_valid || pending);
      assume (!frame_start || (ce_slot_free && (!pending || fe_ctx_valid)));
      assume (!fe_ce_abort || fe_ce_abort_code != `AGC_ERR_NONE);
    end
  end

  // SHADOW COUNTS
  // Descriptors accepted and bursts ended, counted modulo 8, beats of the open burst and
  // cycles since the last beat of a good burst
  logic [2:0] taken;
  logic [2:0] ended;
  logic       in_burst;
  logic       popped;
  logic       taken_before;
  logic [3:0] burst_beats;
  logic       good_burst;
  logic [4:0] since_good;
  logic [4:0] since_arm;

  wire        accepted = fe_ctx_valid && dut.queue_ready;
  wire        burst_end = cir_valid && cir_last;
  wire        good = cir_ctx[`AGC_REC_ERROR] == `AGC_ERR_NONE;
  wire        good_first = cir_valid && cir_first && good;
  wire        good_last = cir_valid && cir_last && (cir_first ? good : good_burst);
  wire  [2:0] owed = taken - ended;

  always_ff @(posedge clk) begin
    popped       <= rst_n && dut.pop;
    taken_before <= rst_n && accepted;
    if (!rst_n) begin
      taken       <= 3'd0;
      ended       <= 3'd0;
      in_burst    <= 1'b0;
      burst_beats <= 4'd0;
      good_burst  <= 1'b0;
      since_good  <= 5'd31;
      since_arm   <= 5'd31;
    end else begin
      if (dut.arm) since_arm <= 5'd1;
      else if (since_arm != 5'd31) since_arm <= since_arm + 5'd1;
      taken <= taken + 3'(accepted);
      ended <= ended + 3'(burst_end);
      if (cir_valid) begin
        in_burst    <= !cir_last;
        burst_beats <= cir_first ? 4'd1 : burst_beats + 4'd1;
        if (cir_first) good_burst <= good;
      end
      if (good_last) since_good <= 5'd1;
      else if (since_good != 5'd31) since_good <= since_good + 5'd1;
    end
  end

  // PROPERTIES
  // Every descriptor finds room in the queue. Bursts keep the stream rules, an error burst
  // is one beat and a good one at most 8. A burst ends only for a descriptor accepted two
  // cycles or more before. The queue holds at most 4, and at most 3 in the cycle of a
  // burst's last beat. A good burst starts at least GAP cycles after the last good one
  // ended.
  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!fe_ctx_valid || dut.queue_ready);
      assert (!cir_first || cir_valid);
      assert (!cir_last || cir_valid);
      assert (!cir_valid || (cir_first == !in_burst));
      assert (!in_burst || cir_valid);
      assert (!(cir_valid && cir_first && !good) || cir_last);
      assert (!(cir_valid && !cir_first) || burst_beats < 4'd8);
      assert (owed == 3'(dut.queue_count) + 3'(popped));
      assert (!burst_end || owed - 3'(taken_before) != 3'd0);
      assert (!burst_end || owed <= 3'd4);
      assert (owed - 3'(burst_end) <= 3'd4);
      assert (!accepted || owed - 3'(burst_end) < 3'd4);
      assert (!good_first || since_good >= 5'(GAP));
    end
  end

  // INDUCTION HELPERS
  // The capture pipeline is empty outside CAPTURE and behind its last beat. In OUTPUT
  // the reads issued are the reads and taps in flight, the first tap kept as the previous
  // one and the beats sent, and the last read carries the last flag. An open burst is an
  // OUTPUT with beats sent.
  localparam logic [2:0] STATE_CAPTURE = 3'd1;
  localparam logic [1:0] KIND_OUTPUT = 2'd2;

  wire       read_out = dut.u_acc.r_valid && dut.u_acc.r_kind == KIND_OUTPUT;
  wire       tap_out = dut.tap_valid && dut.tap_kind == KIND_OUTPUT;
  wire [5:0] issued = dut.cut_words + 6'd1 - dut.plan_left_reg;
  wire       burst_open = cir_valid ? !cir_last : in_burst;

  always_comb begin
    if (HELPERS && reset_seen && rst_n) begin
      assert (dut.queue_count <= 3'd4);
      if (pending) assert (dut.queue_count <= 3'd3);
      assert (2'(dut.u_queue.g_flop.u_fifo.wr_ptr_reg - dut.u_queue.g_flop.u_fifo.rd_ptr_reg) == dut.queue_count[1:0]);
      assert (dut.state_reg <= STATE_OUTPUT);
      if (dut.state_reg != STATE_IDLE) assert (dut.head_valid);
      assert (!(dut.u_acc.cap_active_reg && dut.u_acc.cap_pending_reg));
      if (dut.u_acc.a_valid && dut.u_acc.a_last) begin
        assert (!dut.u_acc.cap_active_reg && !dut.u_acc.cap_pending_reg);
      end
      if (dut.u_acc.d_valid && dut.u_acc.d_last) begin
        assert (!dut.u_acc.cap_active_reg && !dut.u_acc.cap_pending_reg && !dut.u_acc.a_valid);
      end
      if (dut.cap_done) begin
        assert (!dut.u_acc.cap_active_reg && !dut.u_acc.cap_pending_reg);
        assert (!dut.u_acc.a_valid && !dut.u_acc.d_valid);
      end
      if (dut.state_reg != STATE_CAPTURE) begin
        assert (!dut.u_acc.cap_active_reg && !dut.u_acc.cap_pending_reg);
        assert (!dut.u_acc.a_valid && !dut.u_acc.d_valid);
      end
      assert (dut.cir_len_reg >= 7'd1 && dut.cir_len_reg <= 7'd64);
      if (dut.busy) assert (!dut.have_previous_reg && dut.beat_reg == 4'd0);
      if (dut.state_reg == STATE_OUTPUT) begin
        assert (dut.plan_left_reg <= dut.cut_words + 6'd1);
        assert (issued == 6'(read_out) + 6'(tap_out) + 6'(dut.have_previous_reg) + 6'(dut.beat_reg));
        if (read_out) assert (dut.u_acc.r_last == (dut.plan_left_reg == 6'd0));
        if (tap_out) assert (dut.tap_last == (dut.plan_left_reg == 6'd0 && !read_out));
      end else begin
        assert (!read_out && !tap_out);
      end
      assert (burst_open == (dut.state_reg == STATE_OUTPUT && dut.beat_reg != 4'd0));
      if (in_burst) assert (burst_beats + 4'(cir_valid) == dut.beat_reg);
      if (dut.state_reg != STATE_IDLE) begin
        assert (since_arm != 5'd0 && since_good >= since_arm);
        assert (dut.head_code == `AGC_ERR_NONE);
      end
      if (in_burst) assert (good_burst);
    end
  end

endmodule

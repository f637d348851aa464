// CIR bursts of the channel estimator: exactly one burst per descriptor, in queue order.
`include "agc_defs.vh"

module chan_est_burst_props #(
    parameter int NC = 2,
    parameter int NS = 2,
    parameter bit HELPERS = 1  // off for the BMC of a planted fault
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [              `AGC_CFG_W-1:0] frame_cfg,
    input logic                                 fe_ctx_valid,
    input logic [              `AGC_CTX_W-1:0] fe_ctx,
    input logic                                 fe_ce_abort,
    input logic [              `AGC_ERR_W-1:0] fe_ce_abort_code,
    input logic                                 slot_valid,
    input logic [              `AGC_IDX_W-1:0] slot_tag,
    input logic [NC*2*`AGC_XBEAT_W-1:0]        slot_xc
);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_OUTPUT = 3'd4;

  logic                               ce_fail;
  logic                               cir_valid;
  logic                               cir_first;
  logic                               cir_last;
  logic [NC*NS*8*`AGC_CIR_TAP_W-1:0] cir_taps;
  logic [        NC*`AGC_NVAR_W-1:0] cir_nvar;
  logic [            `AGC_CTX_W-1:0] cir_ctx;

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
      .ce_slot_free    (),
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
  // N_C of 32 to 256 as the unit note allows, L_CIR of 1 to 64 and W_P up to 32. The
  // front end sends one descriptor per frame and no abort with it, and the queue is never
  // offered a descriptor while full, which a_queue_room checks in simulation.
  wire [3:0] kc = `AGC_CFG(frame_cfg, `AGC_CW_FRAME0, 11, 8);
  wire [6:0] cir_len = `AGC_CFG(frame_cfg, `AGC_CW_FRAME2, 22, 16);
  wire [5:0] search_lags = `AGC_CFG(frame_cfg, `AGC_CW_FRAME2, 29, 24);

  always_comb begin
    assume (kc >= 4'd5 && kc <= 4'd8);
    assume (cir_len >= 7'd1 && cir_len <= 7'd64);
    assume (search_lags <= 6'd32);
    if (rst_n) begin
      assume (!fe_ctx_valid || (dut.queue_ready && !fe_ce_abort));
    end
  end

  // SHADOW COUNTS
  // Descriptors taken and bursts ended, counted modulo 8
  logic [2:0] taken;
  logic [2:0] ended;
  logic       in_burst;
  logic       popped;

  wire burst_end = cir_valid && cir_last;

  always_ff @(posedge clk) begin
    popped <= rst_n && dut.pop;
    if (!rst_n) begin
      taken    <= 3'd0;
      ended    <= 3'd0;
      in_burst <= 1'b0;
    end else begin
      taken <= taken + 3'(fe_ctx_valid);
      ended <= ended + 3'(burst_end);
      if (cir_valid) in_burst <= !cir_last;
    end
  end

  // PROPERTIES
  // A burst starts only outside a burst, carries no beat outside one, has no gap and
  // ends in the cycle after its descriptor leaves the queue, so every descriptor taken
  // has exactly one burst. The first beat carries the descriptor at the head of the queue.
  logic [31:0] head_frame_before;

  always_ff @(posedge clk) head_frame_before <= dut.head_ctx[`AGC_REC_FRAME_NUM];

  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!cir_first || cir_valid);
      assert (!cir_last || cir_valid);
      assert (!cir_valid || (cir_first == !in_burst));
      assert (!in_burst || cir_valid);
      assert (burst_end == popped);
      assert (taken - ended == 3'(dut.queue_count) + 3'(popped));
      if (cir_valid && cir_first) assert (cir_ctx[`AGC_REC_FRAME_NUM] == head_frame_before);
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
    end
  end

endmodule

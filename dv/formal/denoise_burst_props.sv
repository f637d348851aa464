// CIR bursts through the denoiser: every beat leaves once, in order, with its first and last flags.
`include "agc_defs.vh"

module denoise_burst_props #(
    parameter int NC = 2,
    parameter int NS = 2,
    parameter bit HELPERS = 1  // off for the BMC of a planted fault
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [             `AGC_CFG_W-1:0] frame_cfg,
    input logic                               s_cir_valid,
    input logic                               s_cir_first,
    input logic                               s_cir_last,
    input logic [             `AGC_ERR_W-1:0] s_cir_error,
    input logic                               pick  // free choice of the tracked beat
);

  localparam int DEPTH = 16;

  logic [`AGC_CTX_W-1:0] s_cir_ctx;

  always_comb begin
    s_cir_ctx = '0;
    s_cir_ctx[`AGC_REC_ERROR] = s_cir_error;
  end

  logic                               m_cir_valid;
  logic                               m_cir_first;
  logic                               m_cir_last;
  logic [NC*NS*8*`AGC_CIR_TAP_W-1:0] m_cir_taps;
  logic [        NC*`AGC_NVAR_W-1:0] m_cir_nvar;
  logic [            `AGC_CTX_W-1:0] m_cir_ctx;

  agc_denoise #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_cfg  (frame_cfg),
      .s_cir_valid(s_cir_valid),
      .s_cir_first(s_cir_first),
      .s_cir_last (s_cir_last),
      .s_cir_taps ('0),
      .s_cir_nvar ('0),
      .s_cir_ctx  (s_cir_ctx),
      .m_cir_valid(m_cir_valid),
      .m_cir_first(m_cir_first),
      .m_cir_last (m_cir_last),
      .m_cir_taps (m_cir_taps),
      .m_cir_nvar (m_cir_nvar),
      .m_cir_ctx  (m_cir_ctx)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // INPUT RULES
  // Bursts as the channel estimator sends them (chan_est_burst): a first beat only
  // outside a burst, no beat outside one and no gap inside one. The buffer and the
  // threshold queue are never offered more than they hold, which denoise_room proves
  // and a_buffer_room and a_queue_room check in simulation.
  logic in_burst;
  wire  buffer_full = 5'(dut.wr_ptr_reg - dut.rd_ptr_reg) >= 5'(DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) in_burst <= 1'b0;
    else if (s_cir_valid) in_burst <= !s_cir_last;
  end

  always_comb begin
    if (rst_n) begin
      assume (!s_cir_first || s_cir_valid);
      assume (!s_cir_last || s_cir_valid);
      assume (!s_cir_valid || (s_cir_first == !in_burst));
      assume (!in_burst || s_cir_valid);
      assume (!dut.p_valid_reg || !buffer_full);
      assume (!dut.lambda_push || dut.lambda_count_reg != 2'd2 || dut.lambda_pop);
    end
  end

  // BEATS IN FLIGHT AND ONE TRACKED BEAT
  logic [5:0] in_flight;
  logic       out_burst;
  logic       tracking;
  logic       tracked_first;
  logic       tracked_last;
  logic [5:0] ahead;  // beats before the tracked one still to leave

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 6'd0;
      out_burst <= 1'b0;
      tracking  <= 1'b0;
    end else begin
      in_flight <= in_flight + 6'(s_cir_valid) - 6'(m_cir_valid);
      if (m_cir_valid) out_burst <= !m_cir_last;
      if (!tracking) begin
        if (pick && s_cir_valid) begin
          tracking      <= 1'b1;
          tracked_first <= s_cir_first;
          tracked_last  <= s_cir_last;
          ahead         <= in_flight - 6'(m_cir_valid);
        end
      end else if (m_cir_valid) begin
        if (ahead == 6'd0) tracking <= 1'b0;
        else ahead <= ahead - 6'd1;
      end
    end
  end

  // PROPERTIES
  // Output bursts keep the input rules, and the tracked beat leaves with its own flags,
  // so every burst leaves as one burst, in order.
  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!m_cir_first || m_cir_valid);
      assert (!m_cir_last || m_cir_valid);
      assert (!m_cir_valid || (m_cir_first == !out_burst));
      assert (!tracking || ahead < in_flight);
      if (tracking && ahead == 6'd0 && m_cir_valid) begin
        assert (m_cir_first == tracked_first && m_cir_last == tracked_last);
      end
    end
  end

  // INDUCTION HELPERS
  // The beats in flight sit, from the front, in the output register, the read stage, the
  // buffer from its read pointer and the power stage.
  wire [4:0] stored = 5'(dut.wr_ptr_reg - dut.rd_ptr_reg);
  wire [5:0] front = 6'(m_cir_valid) + 6'(dut.o_valid_reg);
  wire [3:0] slot = 4'(dut.rd_ptr_reg) + 4'(ahead - front);

  // The beats in flight form whole bursts: each beat's first flag is the last flag of the
  // beat before it, from the output side's state to the input side's.
  localparam int SLOTS = DEPTH + 3;

  logic [SLOTS-1:0] flight_first;
  logic [SLOTS-1:0] flight_last;

  always_comb begin
    for (int place = 0; place < SLOTS; place++) begin
      if (place < int'(front)) begin
        flight_first[place] = (place == 0 && m_cir_valid) ? m_cir_first : dut.o_first_reg;
        flight_last[place]  = (place == 0 && m_cir_valid) ? m_cir_last : dut.o_last_reg;
      end else if (place < int'(front) + int'(stored)) begin
        flight_first[place] = dut.flag_first_reg[4'(dut.rd_ptr_reg) + 4'(place - int'(front))];
        flight_last[place]  = dut.flag_last_reg[4'(dut.rd_ptr_reg) + 4'(place - int'(front))];
      end else begin
        flight_first[place] = dut.p_first_reg;
        flight_last[place]  = dut.p_last_reg;
      end
    end
  end

  always_comb begin
    if (HELPERS && reset_seen && rst_n) begin
      for (int place = 0; place < SLOTS; place++) begin
        if (place < int'(in_flight)) begin
          assert (flight_first[place] == ((place == 0) ? !out_burst : flight_last[place-1]));
        end
      end
      assert (in_burst == ((in_flight == 6'd0) ? out_burst : !flight_last[6'(in_flight-6'd1)]));
      assert (stored <= 5'(DEPTH));
      assert (in_flight == front + 6'(stored) + 6'(dut.p_valid_reg));
      if (tracking) begin
        if (ahead == 6'd0 && m_cir_valid) begin
          assert (m_cir_first == tracked_first && m_cir_last == tracked_last);
        end else if (ahead < front) begin
          assert (dut.o_first_reg == tracked_first && dut.o_last_reg == tracked_last);
        end else if (ahead < front + 6'(stored)) begin
          assert (dut.flag_first_reg[slot] == tracked_first);
          assert (dut.flag_last_reg[slot] == tracked_last);
        end else begin
          assert (dut.p_first_reg == tracked_first && dut.p_last_reg == tracked_last);
        end
      end
    end
  end

endmodule

// Room of the denoiser's beat buffer and threshold queue under the estimator's output rules.
`include "agc_defs.vh"

module denoise_room_props #(
    parameter int NC = 2,
    parameter int NS = 2,
    parameter int GAP = 12,
    parameter bit HELPERS = 1  // off for the BMC of a planted fault
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`AGC_CFG_W-1:0] frame_cfg,
    input logic                  desc,         // a descriptor enters the estimator's queue
    input logic                  s_cir_valid,
    input logic                  s_cir_first,
    input logic                  s_cir_last,
    input logic [`AGC_ERR_W-1:0] s_cir_error
);

  localparam int DEPTH = 16;

  logic [`AGC_CTX_W-1:0] s_cir_ctx;

  always_comb begin
    s_cir_ctx = '0;
    s_cir_ctx[`AGC_REC_ERROR] = s_cir_error;
  end

  logic                              m_cir_valid;
  logic                              m_cir_first;
  logic                              m_cir_last;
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
  // The CIR stream as chan_est_pace proves it of the estimator. A free input marks a
  // descriptor that the estimator's queue accepts, never in two cycles in a row. A burst
  // ends only for one accepted two cycles or more before, at most 4 are owed a burst and
  // at most 3 once a burst has ended. A good burst has at most 8 beats and starts GAP
  // cycles or more after the last good one ended.
  logic in_burst;
  logic [3:0] burst_beats;
  logic [2:0] owed;  // descriptors taken minus bursts ended
  logic desc_before;
  logic [4:0] since_good;
  logic good_burst;
  logic [3:0] good_beats;  // beats of the last good burst
  logic [4:0] after_good;  // beats since its last one
  logic [3:0] old_descs;  // descriptors accepted from that cycle on, less the newest

  wire good_first = s_cir_valid && s_cir_first && s_cir_error == `AGC_ERR_NONE;
  wire good_last = s_cir_valid && s_cir_last && (s_cir_first ? s_cir_error == `AGC_ERR_NONE : good_burst);
  wire burst_end = s_cir_valid && s_cir_last;

  always_ff @(posedge clk) begin
    desc_before <= rst_n && desc;
    if (!rst_n) begin
      in_burst    <= 1'b0;
      burst_beats <= 4'd0;
      owed        <= 3'd0;
      since_good  <= 5'd31;
      good_burst  <= 1'b0;
      good_beats  <= 4'd0;
      after_good  <= 5'd0;
      old_descs   <= 4'd0;
    end else begin
      if (s_cir_valid) begin
        in_burst    <= !s_cir_last;
        burst_beats <= s_cir_first ? 4'd1 : burst_beats + 4'd1;
        if (s_cir_first) good_burst <= s_cir_error == `AGC_ERR_NONE;
      end
      owed <= owed + 3'(desc) - 3'(burst_end);
      if (good_last) since_good <= 5'd1;
      else if (since_good != 5'd31) since_good <= since_good + 5'd1;
      if (good_last) begin
        good_beats <= s_cir_first ? 4'd1 : burst_beats + 4'd1;
        after_good <= 5'd0;
        old_descs  <= 4'd0;
      end else begin
        if (s_cir_valid && after_good != 5'd31) after_good <= after_good + 5'd1;
        if (desc_before && old_descs != 4'd15) old_descs <= old_descs + 4'd1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!s_cir_first || s_cir_valid);
      assume (!s_cir_last || s_cir_valid);
      assume (!s_cir_valid || (s_cir_first == !in_burst));
      assume (!in_burst || s_cir_valid);
      assume (!(s_cir_valid && s_cir_first && s_cir_error != `AGC_ERR_NONE) || s_cir_last);
      assume (!(s_cir_valid && !s_cir_first) || burst_beats < 4'd8);
      assume (!burst_end || owed - 3'(desc_before) != 3'd0);
      assume (!burst_end || owed <= 3'd4);
      assume (owed - 3'(burst_end) <= 3'd4);
      assume (!desc || owed - 3'(burst_end) < 3'd4);
      assume (!desc || !desc_before);
      assume (!good_first || since_good >= 5'(GAP));
    end
  end

  // PROPERTIES
  // No beat is written into a full buffer, and no threshold is pushed into a full queue
  // unless one leaves in the same cycle.
  wire [4:0] stored = 5'(dut.wr_ptr_reg - dut.rd_ptr_reg);

  always_comb begin
    if (reset_seen && rst_n) begin
      if (dut.p_valid_reg) assert (stored < 5'(DEPTH));
      if (dut.lambda_push) assert (dut.lambda_count_reg != 2'd2 || dut.lambda_pop);
    end
  end

  // INDUCTION HELPERS
  // The beats in flight sit, from the front, in the output register, the read stage, the
  // buffer from its read pointer and the power stage, and form whole bursts. The lambda
  // of the last good burst moves down the solve steps as the cycles since its last beat
  // count up, and no other good burst is on its way, because good bursts are GAP apart.
  localparam int SLOTS = DEPTH + 3;

  logic [5:0] in_flight;
  logic       out_burst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 6'd0;
      out_burst <= 1'b0;
    end else begin
      in_flight <= in_flight + 6'(s_cir_valid) - 6'(m_cir_valid);
      if (m_cir_valid) out_burst <= !m_cir_last;
    end
  end

  wire  [5:0] front = 6'(m_cir_valid) + 6'(dut.o_valid_reg);
  wire  [2:0] avail = owed - 3'(desc_before);
  wire        blocked = stored != 5'd0 && dut.head_waits && dut.lambda_count_reg == 2'd0;
  logic [4:0] good_first_held;
  logic [3:0] offset;

  // Place of the first beat of the last good burst, counted from the buffer's head
  wire  [5:0] held = 6'(stored) + 6'(dut.p_valid_reg);
  wire  [5:0] behind = in_burst ? 6'(burst_beats) : 6'(good_beats) + 6'(after_good);
  wire  [5:0] good_place = held - behind;
  wire        good_known = in_burst ? good_burst : (since_good != 5'd0 && since_good != 5'd31);
  wire        good_held = good_known && held >= behind;
  wire  [3:0] good_slot = 4'(dut.rd_ptr_reg) + 4'(good_place);

  logic       newer_good;  // a good first beat behind that of the last good burst
  logic [4:0] oldest_place;  // place of the oldest good first beat in the buffer

  always_comb begin
    good_first_held = 5'(dut.p_valid_reg && dut.p_first_reg && dut.p_good_reg);
    newer_good = 1'b0;
    oldest_place = 5'd31;
    for (int entry = 0; entry < DEPTH; entry++) begin
      offset = 4'(entry) - 4'(dut.rd_ptr_reg);
      if (5'(offset) < stored) begin
        good_first_held = good_first_held + 5'(dut.flag_first_reg[entry] && dut.flag_good_reg[entry]);
        if (dut.flag_first_reg[entry] && dut.flag_good_reg[entry] && 5'(offset) < oldest_place) begin
          oldest_place = 5'(offset);
        end
        if (good_held && 6'(offset) > good_place && dut.flag_first_reg[entry] && dut.flag_good_reg[entry]) begin
          newer_good = 1'b1;
        end
      end
    end
  end

  logic [SLOTS-1:0] flight_first;
  logic [SLOTS-1:0] flight_last;

  always_comb begin
    for (int place = 0; place < SLOTS; place++) begin
      if (place < int'(front)) begin
        flight_first[place] = (place == 0 && m_cir_valid) ? m_cir_first : dut.o_first_reg;
        flight_last[place]  = (place == 0 && m_cir_valid) ? m_cir_last : dut.o_last_reg;
      end else if (place < int'(front) + int'(stored)) begin
        flight_first[place] = dut.flag_first_reg[4'(dut.rd_ptr_reg)+4'(place-int'(front))];
        flight_last[place]  = dut.flag_last_reg[4'(dut.rd_ptr_reg)+4'(place-int'(front))];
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
      assert (dut.burst_good_reg == good_burst);
      assert (dut.lambda_count_reg <= 2'd1);
      assert ((dut.p_valid_reg && dut.p_last_reg && dut.p_good_reg) == (since_good == 5'd1));
      assert ((dut.i_valid_reg && dut.i_last_reg && dut.i_good_reg) == (since_good == 5'd2));
      for (int step = 0; step < 9; step++) begin
        assert (dut.step_reg[step] == (since_good == 5'(step + 3)));
      end
      assert (owed <= 3'd5);
      assert (5'(stored) + 5'(dut.p_valid_reg) <= 5'(DEPTH));
      assert (good_first_held == 5'(dut.lambda_count_reg) + 5'(since_good >= 5'd1 && since_good <= 5'd11) + 5'(in_burst && good_burst));
      if (in_burst) assert (burst_beats >= 4'd1 && burst_beats <= 4'd8);
      if (in_burst && good_burst) assert (since_good >= 5'(GAP));
      if (since_good != 5'd31) assert (good_beats >= 4'd1 && good_beats <= 4'd8);
      if (since_good <= 5'd12) begin
        assert (5'(avail) + after_good <= 5'd3 + 5'(old_descs));
        assert (5'(old_descs) * 2 <= since_good);
        assert (after_good <= 5'd12 && old_descs <= 4'd6);
      end
      if (in_burst) assert (good_held);
      if (!in_burst && since_good >= 5'd1 && since_good <= 5'd11) begin
        assert (good_held);
      end
      if (in_burst) assert (good_burst);
      if (!in_burst && good_held) assert (good_place + 6'(since_good) <= 6'(DEPTH));
      assert (!newer_good);
      if (!in_burst && !good_held) assert (dut.lambda_count_reg == 2'd0 && good_first_held == 5'd0);
      if (dut.lambda_count_reg != 2'd0) assert (since_good >= 5'd1 && since_good <= 5'(DEPTH));
      if (dut.lambda_count_reg != 2'd0 && in_burst)
        assert (6'(oldest_place) + 6'(since_good) <= 6'(DEPTH));
      if (dut.lambda_count_reg != 2'd0 && !in_burst && since_good <= 5'd11) begin
        assert (6'(oldest_place) + 6'(since_good) <= 6'd4);
      end
      if (good_held && good_place < 6'(stored)) begin
        assert (dut.flag_first_reg[good_slot] && dut.flag_good_reg[good_slot]);
      end
      if (good_held && good_place == 6'(stored)) begin
        assert (dut.p_valid_reg && dut.p_first_reg && dut.p_good_reg);
      end
      if (blocked && in_burst) assert (5'(stored) + 5'(dut.p_valid_reg) == 5'(burst_beats));
      if (blocked && !in_burst) begin
        assert (since_good >= 5'd1 && since_good <= 5'd11);
        assert (5'(stored) + 5'(dut.p_valid_reg) == 5'(good_beats) + after_good);
      end
    end
  end

endmodule

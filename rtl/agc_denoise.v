// Two-stage universal-threshold denoiser on the CIR stream.
`include "agc_defs.vh"

module agc_denoise #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2,
    parameter BYPASS      = 0
) (
    input wire clk,
    input wire rst_n,

    // Only FRAME2 [22:16] (L_CIR) is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`AGC_CFG_W-1:0] frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // CIR stream in
    input wire                                               s_cir_valid,
    input wire                                               s_cir_first,
    input wire                                               s_cir_last,
    input wire [NUM_CHAINS*NUM_STREAMS*8*`AGC_CIR_TAP_W-1:0] s_cir_taps,
    input wire [                 NUM_CHAINS*`AGC_NVAR_W-1:0] s_cir_nvar,
    input wire [                             `AGC_CTX_W-1:0] s_cir_ctx,

    // CIR stream out
    output reg                                               m_cir_valid,
    output reg                                               m_cir_first,
    output reg                                               m_cir_last,
    output reg [NUM_CHAINS*NUM_STREAMS*8*`AGC_CIR_TAP_W-1:0] m_cir_taps,
    output reg [                 NUM_CHAINS*`AGC_NVAR_W-1:0] m_cir_nvar,
    output reg [                             `AGC_CTX_W-1:0] m_cir_ctx
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;
  localparam CIRS = NC * NS;
  localparam LANES = `AGC_LANES;
  localparam TAP_W = `AGC_CIR_TAP_W;
  localparam HALF_W = `AGC_CIR_W;
  localparam POW_W = 32;
  localparam TAPS_W = CIRS * LANES * TAP_W;
  localparam POWS_W = CIRS * LANES * POW_W;
  localparam INDEX_W = CIRS * LANES * 6;
  localparam NVARS_W = NC * `AGC_NVAR_W;
  localparam CTX_W = `AGC_CTX_W;
  localparam DESC_W = CTX_W + NVARS_W;
  localparam LAMBDAS_W = CIRS * 32;
  localparam LEN_W = 7;
  localparam DEPTH_LOG2 = 4;
  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam STEPS = 9;

  // BURST TRACKING
  reg burst_good_reg;
  reg [LEN_W-1:0] burst_len_reg;
  reg [LEN_W-1:0] len_left_reg;
  wire [LEN_W-1:0] cfg_len = `AGC_CFG(frame_cfg, `AGC_CW_FRAME2, 22, 16);
  wire beat_good = s_cir_first ? (s_cir_ctx[`AGC_REC_ERROR] == `AGC_ERR_NONE) : burst_good_reg;
  wire [LEN_W-1:0] beat_len = s_cir_first ? cfg_len : burst_len_reg;
  wire [LEN_W-1:0] beat_left = s_cir_first ? cfg_len : len_left_reg;
  reg [LANES-1:0] beat_ok;
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      beat_ok[lane] = lane[LEN_W-1:0] < beat_left;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_good_reg <= 1'b0;
      burst_len_reg  <= {LEN_W{1'b0}};
      len_left_reg   <= {LEN_W{1'b0}};
    end else if (s_cir_valid) begin
      burst_good_reg <= beat_good;
      burst_len_reg <= beat_len;
      len_left_reg <= (beat_left > LANES[LEN_W-1:0]) ? beat_left - LANES[LEN_W-1:0] : {LEN_W{1'b0}};
    end
  end

  // STAGE P: TAP POWERS
  reg                      p_valid_reg;
  reg                      p_first_reg;
  reg                      p_last_reg;
  reg                      p_good_reg;
  reg        [  LEN_W-1:0] p_len_reg;
  reg        [  LANES-1:0] p_ok_reg;
  reg        [ TAPS_W-1:0] p_taps_reg;
  reg        [ POWS_W-1:0] p_power_reg;
  reg        [NVARS_W-1:0] p_nvar_reg;
  reg        [  CTX_W-1:0] p_ctx_reg;
  reg        [ POWS_W-1:0] power;
  reg signed [ HALF_W-1:0] tap_i;
  reg signed [ HALF_W-1:0] tap_q;
  reg signed [  POW_W-1:0] square_i;
  reg signed [  POW_W-1:0] square_q;
  integer                  tap;

  always @* begin
    for (tap = 0; tap < CIRS * LANES; tap = tap + 1) begin
      tap_i = s_cir_taps[tap*TAP_W+:HALF_W];
      tap_q = s_cir_taps[tap*TAP_W+HALF_W+:HALF_W];
      square_i = tap_i * tap_i;
      square_q = tap_q * tap_q;
      power[tap*POW_W+:POW_W] = $unsigned(square_i) + $unsigned(square_q);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid_reg <= 1'b0;
    end else begin
      p_valid_reg <= s_cir_valid;
    end
  end

  always @(posedge clk) begin
    p_first_reg <= s_cir_first;
    p_last_reg  <= s_cir_last;
    p_good_reg  <= beat_good;
    p_len_reg   <= beat_len;
    p_ok_reg    <= beat_ok;
    p_taps_reg  <= s_cir_taps;
    p_power_reg <= power;
    p_nvar_reg  <= s_cir_nvar;
    p_ctx_reg   <= s_cir_ctx;
  end

  // STAGE I: POWER INDICES
  reg                i_valid_reg;
  reg                i_first_reg;
  reg                i_last_reg;
  reg                i_good_reg;
  reg  [  LEN_W-1:0] i_len_reg;
  reg  [  LANES-1:0] i_ok_reg;
  reg  [INDEX_W-1:0] i_index_reg;
  wire [INDEX_W-1:0] index;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < CIRS * LANES; lane_index = lane_index + 1) begin : g_index
      agc_denoise_index u_index (
          .power(p_power_reg[lane_index*POW_W+:POW_W]),
          .index(index[lane_index*6+:6])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      i_valid_reg <= 1'b0;
    end else begin
      i_valid_reg <= p_valid_reg;
    end
  end

  always @(posedge clk) begin
    i_first_reg <= p_first_reg;
    i_last_reg  <= p_last_reg;
    i_good_reg  <= p_good_reg;
    i_len_reg   <= p_len_reg;
    i_ok_reg    <= p_ok_reg;
    i_index_reg <= index;
  end

  // SOLVE STEPS
  // Good bursts must end at least five cycles apart, because the prefix sums of one
  // burst are read until step 6 and are not copied down the pipeline.
  reg [STEPS-1:0] step_reg;
  reg [LEN_W-1:0] len_s0_reg;
  reg [LEN_W-1:0] len_s1_reg;
  reg [LEN_W-1:0] len_s2_reg;
  reg [15:0] gain1_reg;
  wire [15:0] gain1;
  wire [      5:0] rank1 = (len_s2_reg == {LEN_W{1'b0}}) ? 6'd0 :
      len_s2_reg[LEN_W-1:1] - {5'd0, !len_s2_reg[0]};
  wire count_en = i_valid_reg && i_good_reg;

  agc_denoise_gain u_gain1 (
      .count(len_s2_reg),
      .gain (gain1)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= {STEPS{1'b0}};
    end else begin
      step_reg <= {step_reg[STEPS-2:0], count_en && i_last_reg};
    end
  end

  always @(posedge clk) begin
    len_s0_reg <= i_len_reg;
    len_s1_reg <= len_s0_reg;
    len_s2_reg <= len_s1_reg;
    gain1_reg  <= gain1;
  end

  // COUNTER BANKS, ONE PER CIR
  wire [LAMBDAS_W-1:0] lambda;

  genvar cir;
  generate
    for (cir = 0; cir < CIRS; cir = cir + 1) begin : g_cir
      agc_denoise_cir u_cir (
          .clk        (clk),
          .count_en   (count_en),
          .count_clear(i_first_reg),
          .lane_ok    (i_ok_reg),
          .lane_index (i_index_reg[cir*LANES*6+:LANES*6]),
          .step       (step_reg[7:0]),
          .rank1      (rank1),
          .gain1      (gain1_reg),
          .lambda_reg (lambda[cir*32+:32])
      );
    end
  endgenerate

  // THRESHOLD QUEUE
  reg  [LAMBDAS_W-1:0] lambda_mem_reg            [0:1];
  reg                  lambda_wr_reg;
  reg                  lambda_rd_reg;
  reg  [          1:0] lambda_count_reg;
  wire                 lambda_push = step_reg[8];
  wire                 lambda_pop;

  always @(posedge clk) begin
    if (lambda_push) begin
      lambda_mem_reg[lambda_wr_reg] <= (BYPASS != 0) ? {LAMBDAS_W{1'b0}} : lambda;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lambda_wr_reg    <= 1'b0;
      lambda_rd_reg    <= 1'b0;
      lambda_count_reg <= 2'd0;
    end else begin
      if (lambda_push) begin
        lambda_wr_reg <= !lambda_wr_reg;
      end
      if (lambda_pop) begin
        lambda_rd_reg <= !lambda_rd_reg;
      end
      if (lambda_push && !lambda_pop) begin
        lambda_count_reg <= lambda_count_reg + 2'd1;
      end else if (lambda_pop && !lambda_push) begin
        lambda_count_reg <= lambda_count_reg - 2'd1;
      end
    end
  end

  // BEAT BUFFER
  reg  [  DEPTH_LOG2:0] wr_ptr_reg;
  reg  [  DEPTH_LOG2:0] rd_ptr_reg;
  reg  [     DEPTH-1:0] flag_first_reg;
  reg  [     DEPTH-1:0] flag_last_reg;
  reg  [     DEPTH-1:0] flag_good_reg;
  wire [DEPTH_LOG2-1:0] head = rd_ptr_reg[DEPTH_LOG2-1:0];
  wire                  buffer_empty = (wr_ptr_reg == rd_ptr_reg);
  wire                  head_waits = flag_first_reg[head] && flag_good_reg[head];
  wire                  pop = !buffer_empty && (!head_waits || (lambda_count_reg != 2'd0));
  wire [    TAPS_W-1:0] rd_taps;
  wire [    POWS_W-1:0] rd_power;
  wire [    DESC_W-1:0] rd_desc;

  assign lambda_pop = pop && head_waits;

  // Taps, powers and descriptors sit in three RAMs so that each stays within one
  // macro width in the large build.
  agc_ram_1r1w #(
      .DATA_W(TAPS_W),
      .ADDR_W(DEPTH_LOG2)
  ) u_tap_buffer (
      .clk    (clk),
      .wr_en  (p_valid_reg),
      .wr_addr(wr_ptr_reg[DEPTH_LOG2-1:0]),
      .wr_data(p_taps_reg),
      .rd_en  (pop),
      .rd_addr(head),
      .rd_data(rd_taps)
  );

  agc_ram_1r1w #(
      .DATA_W(POWS_W),
      .ADDR_W(DEPTH_LOG2)
  ) u_power_buffer (
      .clk    (clk),
      .wr_en  (p_valid_reg),
      .wr_addr(wr_ptr_reg[DEPTH_LOG2-1:0]),
      .wr_data(p_power_reg),
      .rd_en  (pop),
      .rd_addr(head),
      .rd_data(rd_power)
  );

  agc_ram_1r1w #(
      .DATA_W(DESC_W),
      .ADDR_W(DEPTH_LOG2)
  ) u_desc_buffer (
      .clk    (clk),
      .wr_en  (p_valid_reg),
      .wr_addr(wr_ptr_reg[DEPTH_LOG2-1:0]),
      .wr_data({p_ctx_reg, p_nvar_reg}),
      .rd_en  (pop),
      .rd_addr(head),
      .rd_data(rd_desc)
  );

  always @(posedge clk) begin
    if (p_valid_reg) begin
      flag_first_reg[wr_ptr_reg[DEPTH_LOG2-1:0]] <= p_first_reg;
      flag_last_reg[wr_ptr_reg[DEPTH_LOG2-1:0]]  <= p_last_reg;
      flag_good_reg[wr_ptr_reg[DEPTH_LOG2-1:0]]  <= p_good_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
      rd_ptr_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (p_valid_reg) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  // READ STAGE
  reg                 o_valid_reg;
  reg                 o_first_reg;
  reg                 o_last_reg;
  reg                 o_good_reg;
  reg [LAMBDAS_W-1:0] o_lambda_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      o_valid_reg <= 1'b0;
    end else begin
      o_valid_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      o_first_reg <= flag_first_reg[head];
      o_last_reg  <= flag_last_reg[head];
      o_good_reg  <= flag_good_reg[head];
    end
    if (lambda_pop) begin
      o_lambda_reg <= lambda_mem_reg[lambda_rd_reg];
    end
  end

  // MASK AND OUTPUT
  wire    [NVARS_W-1:0] rd_nvar = rd_desc[NVARS_W-1:0];
  wire    [  CTX_W-1:0] rd_ctx = rd_desc[NVARS_W+:CTX_W];
  reg     [ TAPS_W-1:0] kept_taps;
  integer               mask_cir;
  integer               mask_lane;
  integer               mask_slot;

  always @* begin
    for (mask_cir = 0; mask_cir < CIRS; mask_cir = mask_cir + 1) begin
      for (mask_lane = 0; mask_lane < LANES; mask_lane = mask_lane + 1) begin
        mask_slot = mask_cir * LANES + mask_lane;
        if (o_good_reg && (rd_power[mask_slot*POW_W+:POW_W] <= o_lambda_reg[mask_cir*32+:32])) begin
          kept_taps[mask_slot*TAP_W+:TAP_W] = {TAP_W{1'b0}};
        end else begin
          kept_taps[mask_slot*TAP_W+:TAP_W] = rd_taps[mask_slot*TAP_W+:TAP_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_cir_valid <= 1'b0;
      m_cir_first <= 1'b0;
      m_cir_last  <= 1'b0;
    end else begin
      m_cir_valid <= o_valid_reg;
      m_cir_first <= o_valid_reg && o_first_reg;
      m_cir_last  <= o_valid_reg && o_last_reg;
    end
  end

  always @(posedge clk) begin
    if (o_valid_reg) begin
      m_cir_taps <= kept_taps;
      m_cir_nvar <= rd_nvar;
      m_cir_ctx  <= rd_ctx;
    end
  end

endmodule

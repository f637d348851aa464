// Delay-adder Golay correlator giving XA and XB for eight lanes per beat.
`include "agc_defs.vh"

module agc_golay_corr #(
    parameter MAX_LOG2 = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    load,
    // verilator lint_off UNUSEDSIGNAL
    // Stages past MAX_LOG2 do not exist, so their exponents and weights are ignored.
    input  wire [`AGC_GOLAY_W-1:0] load_word,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [             3:0] load_log2,
    input  wire                    s_valid,
    input  wire [  `AGC_IDX_W-1:0] s_tag,
    input  wire [ `AGC_BEAT_W-1:0] s_data,
    output wire                    m_valid,
    output wire [  `AGC_IDX_W-1:0] m_tag,
    output wire [`AGC_XBEAT_W-1:0] m_xc,
    output wire [ `AGC_BEAT_W-1:0] m_data
);

  localparam LANES = `AGC_LANES;
  localparam SW = `AGC_SW;
  localparam XW = `AGC_XW;
  localparam IDX_W = `AGC_IDX_W;
  localparam BEAT_W = `AGC_BEAT_W;
  localparam STAGES = `AGC_GOLAY_STAGES;
  localparam EXP_W = 3;
  localparam WEIGHT_LSB = 24;
  localparam LATENCY = STAGES + 1;  // same for every MAX_LOG2
  localparam PAD = LATENCY - MAX_LOG2;
  localparam LINE_BEATS = (1 << (MAX_LOG2 - 1)) / LANES;
  localparam MIN_LOG2 = 5;

  // LOADED VECTOR
  reg     [MAX_LOG2*EXP_W-1:0] exponent_reg;
  reg     [      MAX_LOG2-1:0] negate_reg;
  reg     [      MAX_LOG2-1:0] enable_reg;
  reg     [      MAX_LOG2-1:0] enable_next;
  integer                      stage;

  always @(*) begin
    for (stage = 0; stage < MAX_LOG2; stage = stage + 1) begin
      enable_next[stage] = (stage < load_log2) || (stage < MIN_LOG2);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      exponent_reg <= {(MAX_LOG2 * EXP_W) {1'b0}};
      negate_reg   <= {MAX_LOG2{1'b0}};
      enable_reg   <= {MAX_LOG2{1'b0}};
    end else if (load) begin
      exponent_reg <= load_word[MAX_LOG2*EXP_W-1:0];
      negate_reg   <= load_word[WEIGHT_LSB+:MAX_LOG2];
      enable_reg   <= enable_next;
    end
  end

  // TAG AND DATA ALIGNMENT
  reg [       LATENCY-2:0] valid_pipe_reg;
  reg [ LATENCY*IDX_W-1:0] tag_pipe_reg;
  reg [LATENCY*BEAT_W-1:0] data_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {(LATENCY - 1) {1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-3:0], s_valid};
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      tag_pipe_reg[IDX_W-1:0]   <= s_tag;
      data_pipe_reg[BEAT_W-1:0] <= s_data;
    end
  end

  genvar slot;
  generate
    for (slot = 1; slot < LATENCY; slot = slot + 1) begin : g_pipe
      always @(posedge clk) begin
        if (valid_pipe_reg[slot-1]) begin
          tag_pipe_reg[slot*IDX_W+:IDX_W]    <= tag_pipe_reg[(slot-1)*IDX_W+:IDX_W];
          data_pipe_reg[slot*BEAT_W+:BEAT_W] <= data_pipe_reg[(slot-1)*BEAT_W+:BEAT_W];
        end
      end
    end
  endgenerate

  // MATCHED FILTER STAGES
  genvar k;
  generate
    for (k = 0; k < MAX_LOG2; k = k + 1) begin : g_stage
      localparam IN_W = (k == 0) ? SW : ((13 + k > XW) ? XW : 13 + k);
      localparam OUT_W = ((14 + k > XW) || (k == MAX_LOG2 - 1)) ? XW : 14 + k;
      wire                     valid_out;
      wire [LANES*2*OUT_W-1:0] a_out;
      wire [LANES*2*OUT_W-1:0] b_out;

      if (k == 0) begin : g_first
        wire [BEAT_W-1:0] first_data = data_pipe_reg[(PAD-1)*BEAT_W+:BEAT_W];
        agc_golay_stage #(
            .IN_W      (IN_W),
            .OUT_W     (OUT_W),
            .LINE_BEATS(LINE_BEATS)
        ) u_stage (
            .clk     (clk),
            .rst_n   (rst_n),
            .enable  (enable_reg[k]),
            .exponent(exponent_reg[k*EXP_W+:EXP_W]),
            .negate  (negate_reg[k]),
            .s_valid (valid_pipe_reg[PAD-1]),
            .s_a     (first_data),
            .s_b     (first_data),
            .m_valid (valid_out),
            .m_a     (a_out),
            .m_b     (b_out)
        );
      end else begin : g_next
        agc_golay_stage #(
            .IN_W      (IN_W),
            .OUT_W     (OUT_W),
            .LINE_BEATS(LINE_BEATS)
        ) u_stage (
            .clk     (clk),
            .rst_n   (rst_n),
            .enable  (enable_reg[k]),
            .exponent(exponent_reg[k*EXP_W+:EXP_W]),
            .negate  (negate_reg[k]),
            .s_valid (g_stage[k-1].valid_out),
            .s_a     (g_stage[k-1].a_out),
            .s_b     (g_stage[k-1].b_out),
            .m_valid (valid_out),
            .m_a     (a_out),
            .m_b     (b_out)
        );
      end
    end
  endgenerate

  // OUTPUT
  wire [LANES*2*XW-1:0] xa = g_stage[MAX_LOG2-1].a_out;
  wire [LANES*2*XW-1:0] xb = g_stage[MAX_LOG2-1].b_out;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign m_xc[lane*4*XW+:4*XW] = {xb[lane*2*XW+:2*XW], xa[lane*2*XW+:2*XW]};
    end
  endgenerate

  assign m_valid = g_stage[MAX_LOG2-1].valid_out;
  assign m_tag   = tag_pipe_reg[(LATENCY-1)*IDX_W+:IDX_W];
  assign m_data  = data_pipe_reg[(LATENCY-1)*BEAT_W+:BEAT_W];

endmodule

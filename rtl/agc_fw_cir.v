// Tap buffer and CIR transforms, one engine per chain and stream.
`include "agc_defs.vh"

module agc_fw_cir #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2,
    parameter ROUNDS      = 1   // transform rounds per frame, CIRs split evenly
) (
    input wire clk,
    input wire rst_n,

    // Tap buffer write
    input wire                                               tap_wr_en,
    input wire [                                        3:0] tap_wr_addr,
    input wire [NUM_CHAINS*NUM_STREAMS*8*`AGC_CIR_TAP_W-1:0] cir_taps,

    // Feed
    input wire       feed_valid,
    input wire       feed_first,
    input wire       feed_round,
    input wire       feed_rd_en,
    input wire [3:0] feed_rd_addr,

    // Transforms, bit-reversed order, round r carries CIRs r ENGINES to (r + 1) ENGINES - 1
    output wire                                                    h_valid,
    output wire                                                    h_first,
    output wire [NUM_CHAINS*NUM_STREAMS/ROUNDS*8*`AGC_BIN_C_W-1:0] h_data
);

  localparam CIRS = NUM_CHAINS * NUM_STREAMS;
  localparam ENGINES = CIRS / ROUNDS;
  localparam TAPS_W = CIRS * 8 * `AGC_CIR_TAP_W;
  localparam FEED_W = ENGINES * 8 * `AGC_CIR_TAP_W;
  localparam CIR_W = 8 * `AGC_CIR_TAP_W;
  localparam BINS_W = 8 * `AGC_BIN_C_W;

  // TAP BUFFER
  wire [TAPS_W-1:0] tap_data;

  agc_ram_1r1w #(
      .DATA_W(TAPS_W),
      .ADDR_W(4)
  ) u_taps (
      .clk    (clk),
      .wr_en  (tap_wr_en),
      .wr_addr(tap_wr_addr),
      .wr_data(cir_taps),
      .rd_en  (feed_rd_en),
      .rd_addr(feed_rd_addr),
      .rd_data(tap_data)
  );

  // ZERO PADDING
  reg              valid1_reg;
  reg              first1_reg;
  reg              taps1_reg;
  reg              round1_reg;
  reg              in_valid_reg;
  reg              in_first_reg;
  reg [FEED_W-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg   <= 1'b0;
      first1_reg   <= 1'b0;
      in_valid_reg <= 1'b0;
      in_first_reg <= 1'b0;
    end else begin
      valid1_reg   <= feed_valid;
      first1_reg   <= feed_first;
      in_valid_reg <= valid1_reg;
      in_first_reg <= first1_reg;
    end
  end

  wire [FEED_W-1:0] round_taps;

  generate
    if (ROUNDS > 1) begin : g_rounds
      assign round_taps = round1_reg ? tap_data[FEED_W+:FEED_W] : tap_data[0+:FEED_W];
    end else begin : g_one_round
      assign round_taps = tap_data;

      /* verilator lint_off UNUSEDSIGNAL */  // a single round feeds every engine at once
      wire unused_round = round1_reg;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  always @(posedge clk) begin
    taps1_reg   <= feed_rd_en;
    round1_reg  <= feed_round;
    in_data_reg <= taps1_reg ? round_taps : {FEED_W{1'b0}};
  end

  // ENGINES
  /* verilator lint_off UNUSEDSIGNAL */  // all engines run in lockstep with engine 0
  wire [ENGINES-1:0] engine_valid;
  wire [ENGINES-1:0] engine_first;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar cir;
  generate
    for (cir = 0; cir < ENGINES; cir = cir + 1) begin : g_cir
      agc_cir_fft #(
          .IN_W (`AGC_CIR_W),
          .OUT_W(`AGC_BIN_W)
      ) u_fft (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(in_valid_reg),
          .s_first(in_first_reg),
          .s_data (in_data_reg[cir*CIR_W+:CIR_W]),
          .m_valid(engine_valid[cir]),
          .m_first(engine_first[cir]),
          .m_data (h_data[cir*BINS_W+:BINS_W])
      );
    end
  endgenerate

  assign h_valid = engine_valid[0];
  assign h_first = engine_first[0];

endmodule

// Delay correction, which rotates every bin of a block by the linear phase of its residual delay.
`include "agc_defs.vh"

module agc_fw_delay_rot #(
    parameter NUM_STREAMS = 2,
    parameter LEAD        = 4   // cycles from an apply input beat to its bins
) (
    input wire clk,
    input wire rst_n,

    // Residual delay of every issued block
    input wire        drift_valid,
    input wire [15:0] drift,

    // Apply input beats
    input wire ahead_valid,
    input wire ahead_first,

    // Apply output
    input wire                                  s_valid,
    input wire                                  s_first,
    input wire                                  s_last,
    input wire [NUM_STREAMS*8*`AGC_BIN_C_W-1:0] s_bins,

    // Rotated bins
    output wire                                  m_valid,
    output wire                                  m_first,
    output wire                                  m_last,
    output reg  [NUM_STREAMS*8*`AGC_BIN_C_W-1:0] m_bins
);

  localparam NS = NUM_STREAMS;
  localparam LANES = `AGC_LANES;
  localparam BIN_W = `AGC_BIN_W;
  localparam TRIG_W = 16;
  localparam PHASE_W = 10;
  localparam DRIFT_W = 16;
  localparam TURN_W = 9 + DRIFT_W;
  localparam SUM_W = BIN_W + TRIG_W + 1;
  localparam OUT_W = SUM_W - 15;
  localparam PHASE_LAT = 2;
  localparam ROT_LAT = 2;
  localparam START_DELAY = LEAD - PHASE_LAT;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< 14;
  localparam signed [OUT_W-1:0] OUT_MAX = (1 <<< (BIN_W - 1)) - 1;
  localparam signed [OUT_W-1:0] OUT_MIN = -(1 <<< (BIN_W - 1));

  // PHASE PIPELINE START
  // The phase of a beat is ready in the cycle its bins arrive, so the pipeline starts
  // PHASE_LAT cycles ahead of them.
  reg [START_DELAY-1:0] start_valid_line_reg;
  reg [START_DELAY-1:0] start_first_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid_line_reg <= {START_DELAY{1'b0}};
      start_first_line_reg <= {START_DELAY{1'b0}};
    end else begin
      start_valid_line_reg <= {start_valid_line_reg[START_DELAY-2:0], ahead_valid};
      start_first_line_reg <= {start_first_line_reg[START_DELAY-2:0], ahead_valid && ahead_first};
    end
  end

  wire               start_valid = start_valid_line_reg[START_DELAY-1];
  wire               start_first = start_first_line_reg[START_DELAY-1];

  // BLOCK DELAY QUEUE
  // A block is issued 64 or more cycles after the one before and reaches the apply array
  // 88 cycles after its issue, so two entries are enough.
  /* verilator lint_off UNUSEDSIGNAL */  // queue status, unused by the logic
  wire               drift_ready;
  wire               drift_avail;
  wire [        1:0] drift_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DRIFT_W-1:0] drift_head;

  agc_fifo #(
      .DATA_W    (DRIFT_W),
      .DEPTH_LOG2(1)
  ) u_drift_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(drift_valid),
      .s_ready(drift_ready),
      .s_data (drift),
      .m_valid(drift_avail),
      .m_ready(start_first),
      .m_data (drift_head),
      .count  (drift_count)
  );

  // BEAT AND DELAY OF THE BLOCK
  reg [5:0] beat_reg;
  reg [DRIFT_W-1:0] delay_reg;
  reg phase_valid_reg;

  wire [5:0] beat = start_first ? 6'd0 : beat_reg;
  wire signed [DRIFT_W-1:0] delay = start_first ? drift_head : delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg        <= 6'd0;
      phase_valid_reg <= 1'b0;
    end else begin
      if (start_valid) begin
        beat_reg <= beat + 1'b1;
      end
      phase_valid_reg <= start_valid;
    end
  end

  always @(posedge clk) begin
    if (start_first) begin
      delay_reg <= drift_head;
    end
  end

  // FLAGS
  reg [ROT_LAT-1:0] valid_line_reg;
  reg [ROT_LAT-1:0] first_line_reg;
  reg [ROT_LAT-1:0] last_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_line_reg <= {ROT_LAT{1'b0}};
      first_line_reg <= {ROT_LAT{1'b0}};
      last_line_reg  <= {ROT_LAT{1'b0}};
    end else begin
      valid_line_reg <= {valid_line_reg[ROT_LAT-2:0], s_valid};
      first_line_reg <= {first_line_reg[ROT_LAT-2:0], s_valid && s_first};
      last_line_reg  <= {last_line_reg[ROT_LAT-2:0], s_valid && s_last};
    end
  end

  assign m_valid = valid_line_reg[ROT_LAT-1];
  assign m_first = first_line_reg[ROT_LAT-1];
  assign m_last  = last_line_reg[ROT_LAT-1];

  genvar lane;
  genvar stream;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [2:0] LANE_BITS = lane;

      // PHASE
      // Lane j of beat q holds subcarrier bitrev9(8 q + j), read as a signed index.
      wire signed [8:0] bin_index = {
        LANE_BITS[0],
        LANE_BITS[1],
        LANE_BITS[2],
        beat[0],
        beat[1],
        beat[2],
        beat[3],
        beat[4],
        beat[5]
      };
      /* verilator lint_off UNUSEDSIGNAL */  // the phase is taken modulo 1024
      wire signed [TURN_W-1:0] turn = bin_index * delay;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [PHASE_W-1:0] phase_reg;
      wire signed [TRIG_W-1:0] rom_cos;
      wire signed [TRIG_W-1:0] rom_sin;
      reg signed [TRIG_W-1:0] cos_reg;
      reg signed [TRIG_W-1:0] sin_reg;

      always @(posedge clk) begin
        if (start_valid) begin
          phase_reg <= turn[13+:PHASE_W];
        end
      end

      agc_sincos_rom u_rom (
          .phase (phase_reg),
          .cosine(rom_cos),
          .sine  (rom_sin)
      );

      always @(posedge clk) begin
        if (phase_valid_reg) begin
          cos_reg <= rom_cos;
          sin_reg <= rom_sin;
        end
      end

      for (stream = 0; stream < NS; stream = stream + 1) begin : g_stream
        localparam BASE = (stream * LANES + lane) * `AGC_BIN_C_W;

        // ROTATION
        wire signed [BIN_W-1:0] bin_re = s_bins[BASE+:BIN_W];
        wire signed [BIN_W-1:0] bin_im = s_bins[BASE+BIN_W+:BIN_W];
        /* verilator lint_off UNUSEDSIGNAL */  // the rounded-off bits
        reg signed  [SUM_W-1:0] re_reg;
        reg signed  [SUM_W-1:0] im_reg;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          re_reg <= bin_re * cos_reg - bin_im * sin_reg + ROUND;
          im_reg <= bin_im * cos_reg + bin_re * sin_reg + ROUND;
        end

        // SHIFT AND SATURATE
        wire signed [OUT_W-1:0] re_out = re_reg[SUM_W-1:15];
        wire signed [OUT_W-1:0] im_out = im_reg[SUM_W-1:15];

        always @(posedge clk) begin
          m_bins[BASE+:BIN_W] <= (re_out > OUT_MAX) ? OUT_MAX[BIN_W-1:0] :
              (re_out < OUT_MIN) ? OUT_MIN[BIN_W-1:0] : re_out[BIN_W-1:0];
          m_bins[BASE+BIN_W+:BIN_W] <= (im_out > OUT_MAX) ? OUT_MAX[BIN_W-1:0] :
              (im_out < OUT_MIN) ? OUT_MIN[BIN_W-1:0] : im_out[BIN_W-1:0];
        end
      end
    end
  endgenerate

endmodule

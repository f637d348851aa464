// Band-edge bins of every block's rebuilt chips, rotated by the trailing GI phase.
`include "agc_defs.vh"

module agc_eq_track #(
    parameter NUM_STREAMS = 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // phase-corrected symbols on the odd-integer grid, one beat per cycle
    input  wire                       in_valid,
    input  wire                       in_first,
    input  wire [                1:0] in_mod,
    input  wire [    `AGC_GI_LEN-1:0] in_gi_seq,       // with in_first
    input  wire [NUM_STREAMS*224-1:0] in_u,
    // trailing GI angle of every block, all streams in the same cycle
    input  wire                       gi_angle_valid,
    input  wire [ NUM_STREAMS*16-1:0] gi_angle,
    // demap outcome of every block
    input  wire                       blk_done,
    input  wire                       blk_keep,
    // band-edge bins
    output reg                        trk_valid,
    output reg                        trk_first,
    output reg                        trk_last,
    output reg                        trk_keep,
    output wire [ NUM_STREAMS*72-1:0] trk_bins
);

  localparam NS = NUM_STREAMS;
  localparam CHIP_W = 12;
  localparam BIN_W = 19;
  localparam SCALE_LOG2 = 2;  // 2^10 chips in, 2^8 bins out
  localparam LINE = 2;  // flag stages beside the rotation's three, with the output register
  localparam [5:0] GI_FIRST_BEAT = 6'd56;
  localparam [5:0] LAST_WORD = 6'd63;
  localparam [15:0] CORDIC_UNIT = 16'd9949;  // 2^14 over the CORDIC gain
  localparam EDGE_LANE_LOW = 1;
  localparam EDGE_LANE_HIGH = 6;

  // BEAT COUNT AND GI WORD
  reg  [            5:0] beat_reg;
  reg  [`AGC_GI_LEN-1:0] seq_reg;
  wire [            5:0] beat = in_first ? 6'd0 : beat_reg;
  wire                   gi_beat = (beat >= GI_FIRST_BEAT);
  wire [            7:0] gi_bits = seq_reg[8*beat[2:0]+:8];

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 6'd0;
    end else if (in_valid) begin
      beat_reg <= beat + 6'd1;
    end
  end

  always @(posedge clk) begin
    if (in_valid && in_first) begin
      seq_reg <= in_gi_seq;
    end
  end

  // CHIPS
  reg chip_valid_reg;
  reg chip_first_reg;
  wire [NS*8*2*CHIP_W-1:0] chips;

  always @(posedge clk) begin
    if (!rst_n) begin
      chip_valid_reg <= 1'b0;
      chip_first_reg <= 1'b0;
    end else begin
      chip_valid_reg <= in_valid;
      chip_first_reg <= in_valid && in_first;
    end
  end

  // TRANSFORMS
  // Every engine sees the same beat timing, so stream 0 paces the output.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NS-1:0] fft_valid_all;
  wire [NS-1:0] fft_first_all;
  wire [NS*8*2*BIN_W-1:0] fft_data;
  wire [NS-1:0] trig_valid_all;
  wire [NS*16-1:0] trig_z_unused;
  wire rot_push_ready;
  wire keep_push_ready;
  wire [2:0] rot_count;
  wire [2:0] keep_count;
  wire rot_valid;
  wire keep_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NS*16-1:0] trig_cos;
  wire [NS*16-1:0] trig_sin;

  genvar st;
  generate
    for (st = 0; st < NS; st = st + 1) begin : g_stream
      agc_eq_track_chips u_chips (
          .clk       (clk),
          .modulation(in_mod),
          .gi_beat   (gi_beat),
          .gi_bits   (gi_bits),
          .in_u      (in_u[224*st+:224]),
          .out_chips (chips[8*2*CHIP_W*st+:8*2*CHIP_W])
      );

      agc_fft512 #(
          .IN_W      (CHIP_W),
          .OUT_W     (BIN_W),
          .SCALE_LOG2(SCALE_LOG2)
      ) u_fft (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(chip_valid_reg),
          .s_first(chip_first_reg),
          .s_data (chips[8*2*CHIP_W*st+:8*2*CHIP_W]),
          .m_valid(fft_valid_all[st]),
          .m_first(fft_first_all[st]),
          .m_data (fft_data[8*2*BIN_W*st+:8*2*BIN_W])
      );

      agc_eq_cordic #(
          .VECTORING(0)
      ) u_trig (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (gi_angle_valid),
          .in_x     (CORDIC_UNIT),
          .in_y     (16'd0),
          .in_z     (gi_angle[16*st+:16]),
          .out_valid(trig_valid_all[st]),
          .out_x    (trig_cos[16*st+:16]),
          .out_y    (trig_sin[16*st+:16]),
          .out_z    (trig_z_unused[16*st+:16])
      );
    end
  endgenerate

  wire               fft_valid = fft_valid_all[0];
  wire               fft_first = fft_valid && fft_first_all[0];

  // PER-BLOCK ROTATION AND KEEP
  // The GI result of a block is ready before its bins leave the engine, and the next
  // block's can arrive while they leave, so both wait in short queues.
  wire [2*NS*16-1:0] rot_head;
  wire               keep_head;

  agc_fifo #(
      .DATA_W    (2 * NS * 16),
      .DEPTH_LOG2(2)
  ) u_rot_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(trig_valid_all[0]),
      .s_ready(rot_push_ready),
      .s_data ({trig_sin, trig_cos}),
      .m_valid(rot_valid),
      .m_ready(fft_first),
      .m_data (rot_head),
      .count  (rot_count)
  );

  agc_fifo #(
      .DATA_W    (1),
      .DEPTH_LOG2(2)
  ) u_keep_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(blk_done),
      .s_ready(keep_push_ready),
      .s_data (blk_keep),
      .m_valid(keep_valid),
      .m_ready(fft_first),
      .m_data (keep_head),
      .count  (keep_count)
  );

  reg  [2*NS*16-1:0] rot_hold_reg;
  wire [2*NS*16-1:0] rot_use = fft_first ? rot_head : rot_hold_reg;

  always @(posedge clk) begin
    rot_hold_reg <= rot_use;
  end

  // ROTATION OF LANES 1 AND 6
  generate
    for (st = 0; st < NS; st = st + 1) begin : g_rotate
      wire [15:0] use_cos = rot_use[16*st+:16];
      wire [15:0] use_sin = rot_use[NS*16+16*st+:16];

      agc_eq_track_rotate #(
          .IN_W(BIN_W)
      ) u_low (
          .clk    (clk),
          .in_bin (fft_data[8*2*BIN_W*st+2*BIN_W*EDGE_LANE_LOW+:2*BIN_W]),
          .rot_cos(use_cos),
          .rot_sin(use_sin),
          .out_bin(trk_bins[72*st+:36])
      );

      agc_eq_track_rotate #(
          .IN_W(BIN_W)
      ) u_high (
          .clk    (clk),
          .in_bin (fft_data[8*2*BIN_W*st+2*BIN_W*EDGE_LANE_HIGH+:2*BIN_W]),
          .rot_cos(use_cos),
          .rot_sin(use_sin),
          .out_bin(trk_bins[72*st+36+:36])
      );
    end
  endgenerate

  // OUTPUT FLAGS
  reg  [     5:0] word_reg;
  reg             keep_hold_reg;
  reg  [LINE-1:0] valid_line_reg;
  reg  [LINE-1:0] first_line_reg;
  reg  [LINE-1:0] last_line_reg;
  reg  [LINE-1:0] keep_line_reg;
  wire [     5:0] word = fft_first ? 6'd0 : word_reg;
  wire            keep_use = fft_first ? keep_head : keep_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg       <= 6'd0;
      valid_line_reg <= {LINE{1'b0}};
      first_line_reg <= {LINE{1'b0}};
      last_line_reg  <= {LINE{1'b0}};
      trk_valid      <= 1'b0;
      trk_first      <= 1'b0;
      trk_last       <= 1'b0;
    end else begin
      if (fft_valid) begin
        word_reg <= word + 6'd1;
      end
      valid_line_reg <= {valid_line_reg[LINE-2:0], fft_valid};
      first_line_reg <= {first_line_reg[LINE-2:0], fft_first};
      last_line_reg  <= {last_line_reg[LINE-2:0], fft_valid && (word == LAST_WORD)};
      trk_valid      <= valid_line_reg[LINE-1];
      trk_first      <= first_line_reg[LINE-1];
      trk_last       <= last_line_reg[LINE-1];
    end
  end

  always @(posedge clk) begin
    keep_hold_reg <= keep_use;
    keep_line_reg <= {keep_line_reg[LINE-2:0], keep_use};
    trk_keep      <= keep_line_reg[LINE-1];
  end

endmodule

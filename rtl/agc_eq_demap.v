// Inverse FFTs, GI tracking, LLR demapping, output FIFOs and records of every stream.
`include "agc_defs.vh"

// NUM_CHAINS is part of the common unit parameter set and is not needed here.
/* verilator lint_off UNUSEDPARAM */
module agc_eq_demap #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   eqb_valid,
    input  wire                                   eqb_first,
    input  wire                                   eqb_last,
    input  wire [ NUM_STREAMS*8*`AGC_BIN_C_W-1:0] eqb_bins,
    input  wire                                   eqb_frame_last,
    // Only the back-end fields of the descriptors are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 `AGC_CTX_W-1:0] eqb_ctx,
    input  wire [    NUM_STREAMS*`AGC_BETA_W-1:0] eqb_beta_inv,
    input  wire                                   term_valid,
    input  wire [                 `AGC_CTX_W-1:0] term_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                   blk_admit,
    input  wire [                            5:0] blk_admit_beats,
    output wire [                            9:0] eq_room_beats,
    input  wire                                   frame_reserve,
    output wire                                   term_slot_free,
    output wire                                   eq_gi_abort,
    output wire [                           31:0] eq_gi_abort_frame,
    output wire [NUM_STREAMS*`AGC_LLR_BEAT_W-1:0] m_axis_llr_tdata,
    output wire [                NUM_STREAMS-1:0] m_axis_llr_tvalid,
    input  wire [                NUM_STREAMS-1:0] m_axis_llr_tready,
    output wire [                NUM_STREAMS-1:0] m_axis_llr_tlast,
    output wire [                NUM_STREAMS-1:0] m_axis_llr_tuser,
    output wire                                   rec_valid,
    output wire [                 `AGC_REC_W-1:0] rec_data,
    output wire                                   trk_valid,
    output wire                                   trk_first,
    output wire                                   trk_last,
    output wire                                   trk_keep,
    output wire [             NUM_STREAMS*72-1:0] trk_bins
);
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = NUM_STREAMS;
  localparam BIN_W = `AGC_BIN_W;
  localparam SAMPLE_W = 16;
  localparam Y_W = 8 * 2 * SAMPLE_W;
  localparam BETA_W = `AGC_BETA_W;
  localparam LONG_DELAY = 28;  // GI of block b must set block b+1 before its data leaves
  localparam SHORT_DELAY = 2;  // block 0, no earlier GI to wait for
  localparam SHORT_MIN_AGE = LONG_DELAY - SHORT_DELAY;  // of the last long-delay beat
  localparam DELAY_ADDR_W = 5;
  localparam LLR_STAGES = 8;
  localparam U_STAGE = 4;  // the lanes' grid values leave with this sideband stage
  localparam [5:0] LAST_DATA_BEAT = 6'd55;
  localparam [5:0] NOISE_BEAT = 6'd8;

  // DESCRIPTOR FIELDS
  localparam F_BLOCK0 = 0;
  localparam F_FRAME_LAST = 1;
  localparam F_MOD = 2;
  localparam F_PG = 4;
  localparam F_KG = 8;
  localparam F_SCALE = 12;
  localparam F_SEQ = 20;
  localparam F_FRAME = 84;
  localparam F_RATIO = 116;
  localparam F_BETA = 132;
  localparam DESC_W = F_BETA + NS * BETA_W;
  localparam TOK_W = 8 + `AGC_REC_W;

  // FRAME TRACKING ON THE INPUT
  reg                    in_frame_reg;
  reg  [            7:0] in_blocks_reg;
  reg  [  NS*BETA_W-1:0] frame_beta_reg;
  reg  [     F_BETA-1:0] blk_desc_reg;
  wire [`AGC_GI_LEN-1:0] gi_seq;

  agc_eq_golay u_golay (
      .word(eqb_ctx[`AGC_CTX_GI_WORD]),
      .seq (gi_seq)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg  <= 1'b0;
      in_blocks_reg <= 8'd0;
    end else begin
      if (term_valid) begin
        in_frame_reg <= 1'b0;
      end else if (eqb_valid && eqb_first) begin
        in_frame_reg <= 1'b1;
      end
      if (eqb_valid && eqb_last) begin
        in_blocks_reg <= in_blocks_reg + 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (eqb_valid && eqb_first) begin
      blk_desc_reg[F_BLOCK0]     <= !in_frame_reg;
      blk_desc_reg[F_FRAME_LAST] <= eqb_frame_last;
      blk_desc_reg[F_MOD+:2]     <= eqb_ctx[`AGC_CTX_MOD];
      blk_desc_reg[F_PG+:4]      <= eqb_ctx[`AGC_CTX_PHASE_GAIN];
      blk_desc_reg[F_KG+:4]      <= eqb_ctx[`AGC_CTX_KG];
      blk_desc_reg[F_SCALE+:8]   <= eqb_ctx[`AGC_CTX_LLR_SCALE];
      blk_desc_reg[F_SEQ+:64]    <= gi_seq;
      blk_desc_reg[F_FRAME+:32]  <= eqb_ctx[`AGC_REC_FRAME_NUM];
      blk_desc_reg[F_RATIO+:16]  <= eqb_ctx[`AGC_CTX_GI_RATIO];
    end
    if (eqb_valid && eqb_last && blk_desc_reg[F_BLOCK0]) begin
      frame_beta_reg <= eqb_beta_inv;
    end
  end

  wire [NS*BETA_W-1:0] push_beta = blk_desc_reg[F_BLOCK0] ? eqb_beta_inv : frame_beta_reg;
  wire [   DESC_W-1:0] push_desc = {push_beta, blk_desc_reg};
  wire                 block0_push = eqb_valid && eqb_last && blk_desc_reg[F_BLOCK0];

  // BLOCK DESCRIPTORS TO THE TRANSFORM OUTPUT
  // The FIFO flags, the ready pulses and the other transforms' strobes are observed by
  // the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 desc_push_ready;
  wire                 desc_valid;
  wire [   DESC_W-1:0] desc_head;
  wire [          2:0] desc_count;
  wire                 ifft_valid;
  wire                 ifft_first;
  wire [       NS-1:0] gi_done;
  wire [       NS-1:0] rot_ready;
  wire [       NS-1:0] scale_ready;
  wire                 pk_fill_empty;

  agc_fifo #(
      .DATA_W    (DESC_W),
      .DEPTH_LOG2(2)
  ) u_desc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(eqb_valid && eqb_last),
      .s_ready(desc_push_ready),
      .s_data (push_desc),
      .m_valid(desc_valid),
      .m_ready(ifft_valid && ifft_first),
      .m_data (desc_head),
      .count  (desc_count)
  );

  // TERMINATOR TOKENS
  wire             tok_push_ready;
  wire             tok_valid;
  wire             tok_ready;
  wire [TOK_W-1:0] tok_head;
  wire [      3:0] tok_count;

  agc_fifo #(
      .DATA_W    (TOK_W),
      .DEPTH_LOG2(3)
  ) u_tok_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(term_valid),
      .s_ready(tok_push_ready),
      .s_data ({in_blocks_reg, term_ctx[`AGC_CTX_REC]}),
      .m_valid(tok_valid),
      .m_ready(tok_ready),
      .m_data (tok_head),
      .count  (tok_count)
  );

  // INVERSE TRANSFORMS
  wire [NS-1:0] ifft_valid_all;
  wire [NS-1:0] ifft_first_all;
  wire [NS*Y_W-1:0] ifft_data;
  wire [NS-1:0] gi_angle_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar st;
  generate
    for (st = 0; st < NS; st = st + 1) begin : g_ifft
      agc_ifft512 #(
          .IN_W (BIN_W),
          .OUT_W(SAMPLE_W)
      ) u_ifft (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(eqb_valid),
          .s_first(eqb_first),
          .s_data (eqb_bins[8*2*BIN_W*st+:8*2*BIN_W]),
          .m_valid(ifft_valid_all[st]),
          .m_first(ifft_first_all[st]),
          .m_data (ifft_data[Y_W*st+:Y_W])
      );
    end
  endgenerate

  // Every transform sees the same input, so stream 0 paces the whole pipeline.
  assign ifft_valid = ifft_valid_all[0];
  assign ifft_first = ifft_first_all[0];

  // UNBIASING
  // The transform output is already registered, so the product is formed on it directly
  // and the first beat takes its beta from the descriptor FIFO head.
  reg y_valid_reg;
  reg [5:0] y_beat_reg;
  reg [NS*Y_W-1:0] y_reg;
  reg [DESC_W-1:0] desc_ifft_reg;

  wire [NS*BETA_W-1:0] unbias_beta = (ifft_valid && ifft_first) ? desc_head[F_BETA+:NS*BETA_W]
      : desc_ifft_reg[F_BETA+:NS*BETA_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      y_valid_reg <= 1'b0;
      y_beat_reg  <= 6'd0;
    end else begin
      y_valid_reg <= ifft_valid;
      if (ifft_valid) begin
        y_beat_reg <= ifft_first ? 6'd0 : y_beat_reg + 6'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (ifft_valid && ifft_first) begin
      desc_ifft_reg <= desc_head;
    end
  end

  genvar ln;
  generate
    for (st = 0; st < NS; st = st + 1) begin : g_unbias
      wire signed [16:0] beta_s = {1'b0, unbias_beta[BETA_W*st+:BETA_W]};
      for (ln = 0; ln < 16; ln = ln + 1) begin : g_part
        wire signed [SAMPLE_W-1:0] raw = ifft_data[Y_W*st+SAMPLE_W*ln+:SAMPLE_W];
        wire signed [32:0] product = raw * beta_s;
        wire signed [32:0] rounded = (product + 33'sd8192) >>> 14;

        always @(posedge clk) begin
          if (rounded > 33'sd32767) begin
            y_reg[Y_W*st+SAMPLE_W*ln+:SAMPLE_W] <= 16'h7fff;
          end else if (rounded < -33'sd32768) begin
            y_reg[Y_W*st+SAMPLE_W*ln+:SAMPLE_W] <= 16'h8000;
          end else begin
            y_reg[Y_W*st+SAMPLE_W*ln+:SAMPLE_W] <= rounded[SAMPLE_W-1:0];
          end
        end
      end
    end
  endgenerate

  // GI TRACKING AND BLOCK SCALES
  wire [   NS-1:0] gi_missed;
  wire [NS*24-1:0] gi_err_var;
  wire [NS*16-1:0] rot_cos;
  wire [NS*16-1:0] rot_sin;
  wire [NS*16-1:0] scale_mant;
  wire [ NS*6-1:0] scale_shift;
  wire [NS*16-1:0] gi_angle;
  wire             block_noise = y_valid_reg && (y_beat_reg == NOISE_BEAT);
  wire             noise_start = (block_noise && !desc_ifft_reg[F_BLOCK0]) || block0_push;

  // Block 0 starts its rotation and noise scale when its descriptor is pushed, because
  // its data leave the short delay line long before beat NOISE_BEAT could be used.
  wire [      1:0] noise_mod = block0_push ? blk_desc_reg[F_MOD+:2] : desc_ifft_reg[F_MOD+:2];
  wire [      7:0] noise_scale = block0_push ? blk_desc_reg[F_SCALE+:8] : desc_ifft_reg[F_SCALE+:8];

  generate
    for (st = 0; st < NS; st = st + 1) begin : g_track
      agc_eq_gi_track u_gi (
          .clk           (clk),
          .rst_n         (rst_n),
          .in_valid      (y_valid_reg),
          .in_beat       (y_beat_reg),
          .in_y          (y_reg[Y_W*st+:Y_W]),
          .in_gi_seq     (desc_ifft_reg[F_SEQ+:64]),
          .in_phase_gain (desc_ifft_reg[F_PG+:4]),
          .in_block0     (desc_ifft_reg[F_BLOCK0]),
          .rot0_start    (block0_push),
          .gi_done       (gi_done[st]),
          .gi_missed     (gi_missed[st]),
          .gi_err_var    (gi_err_var[24*st+:24]),
          .rot_ready     (rot_ready[st]),
          .rot_cos       (rot_cos[16*st+:16]),
          .rot_sin       (rot_sin[16*st+:16]),
          .gi_angle_valid(gi_angle_valid[st]),
          .gi_angle      (gi_angle[16*st+:16])
      );

      agc_eq_noise u_noise (
          .clk        (clk),
          .rst_n      (rst_n),
          .start      (noise_start),
          .block0     (block0_push),
          .beta_inv   (push_beta[BETA_W*st+:BETA_W]),
          .err_var    (gi_err_var[24*st+:24]),
          .modulation (noise_mod),
          .llr_scale  (noise_scale),
          .scale_ready(scale_ready[st]),
          .scale_mant (scale_mant[16*st+:16]),
          .scale_shift(scale_shift[6*st+:6])
      );
    end
  endgenerate

  // DELAY LINE
  // Block 0 is read back after SHORT_DELAY cycles, the least that keeps its last LLR beat
  // from reaching the output before its own trailing GI result. It falls back to
  // LONG_DELAY when a beat of the block before it would still be in the line then.
  reg [DELAY_ADDR_W-1:0] delay_ptr_reg;
  reg [LONG_DELAY-1:0] long_valid_reg;
  reg [SHORT_DELAY-1:0] short_valid_reg;
  reg [5:0] delay_beat_reg[0:LONG_DELAY-1];
  reg [DELAY_ADDR_W-1:0] long_age_reg;  // cycles since the last long-delay beat
  reg short_block_reg;
  wire [NS*Y_W-1:0] d0_y;
  integer k;

  wire short_start = desc_ifft_reg[F_BLOCK0] && (long_age_reg > SHORT_MIN_AGE[DELAY_ADDR_W-1:0]);
  wire y_short = (y_beat_reg == 6'd0) ? short_start : short_block_reg;
  wire short_read = short_valid_reg[SHORT_DELAY-2];
  wire [DELAY_ADDR_W-1:0] read_lag = short_read ? SHORT_DELAY - 1 : LONG_DELAY - 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_ptr_reg   <= {DELAY_ADDR_W{1'b0}};
      long_valid_reg  <= {LONG_DELAY{1'b0}};
      short_valid_reg <= {SHORT_DELAY{1'b0}};
      long_age_reg    <= {DELAY_ADDR_W{1'b1}};
      short_block_reg <= 1'b0;
    end else begin
      delay_ptr_reg   <= delay_ptr_reg + 1'b1;
      long_valid_reg  <= {long_valid_reg[LONG_DELAY-2:0], y_valid_reg && !y_short};
      short_valid_reg <= {short_valid_reg[SHORT_DELAY-2:0], y_valid_reg && y_short};
      if (y_valid_reg && !y_short) begin
        long_age_reg <= {{(DELAY_ADDR_W - 1) {1'b0}}, 1'b1};
      end else if (long_age_reg != {DELAY_ADDR_W{1'b1}}) begin
        long_age_reg <= long_age_reg + 1'b1;
      end
      if (y_valid_reg && (y_beat_reg == 6'd0)) begin
        short_block_reg <= short_start;
      end
    end
  end

  always @(posedge clk) begin
    delay_beat_reg[0] <= y_beat_reg;
    for (k = 1; k < LONG_DELAY; k = k + 1) begin
      delay_beat_reg[k] <= delay_beat_reg[k-1];
    end
  end

  agc_ram_1r1w #(
      .DATA_W(NS * Y_W),
      .ADDR_W(DELAY_ADDR_W)
  ) u_delay (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(delay_ptr_reg),
      .wr_data(y_reg),
      .rd_en  (1'b1),
      .rd_addr(delay_ptr_reg - read_lag),
      .rd_data(d0_y)
  );

  // The RAM output and the sideband tap of its delay hold the same beat.
  wire d0_short = short_valid_reg[SHORT_DELAY-1];
  wire d0_long = long_valid_reg[LONG_DELAY-1];
  wire d0_valid = d0_short || d0_long;
  wire [5:0] d0_beat = d0_short ? delay_beat_reg[SHORT_DELAY-1] : delay_beat_reg[LONG_DELAY-1];
  wire d0_first = d0_valid && (d0_beat == 6'd0);

  // LLR PIPELINE SIDEBAND
  reg [U_STAGE:1] sb_valid_reg;
  reg [LLR_STAGES:1] sb_data_reg;
  reg [LLR_STAGES:1] sb_first_reg;
  reg [LLR_STAGES:1] sb_last_reg;
  reg [1:0] sb_mod_reg[1:LLR_STAGES];
  reg [DESC_W-1:0] desc_line_reg;
  wire d0_data = d0_valid && (d0_beat <= LAST_DATA_BEAT);
  wire d0_last = d0_valid && (d0_beat == LAST_DATA_BEAT);
  wire [1:0] d0_mod = d0_first ? desc_ifft_reg[F_MOD+:2] : desc_line_reg[F_MOD+:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_valid_reg <= {U_STAGE{1'b0}};
      sb_data_reg  <= {LLR_STAGES{1'b0}};
      sb_first_reg <= {LLR_STAGES{1'b0}};
      sb_last_reg  <= {LLR_STAGES{1'b0}};
    end else begin
      sb_valid_reg <= {sb_valid_reg[U_STAGE-1:1], d0_valid};
      sb_data_reg  <= {sb_data_reg[LLR_STAGES-1:1], d0_data};
      sb_first_reg <= {sb_first_reg[LLR_STAGES-1:1], d0_first};
      sb_last_reg  <= {sb_last_reg[LLR_STAGES-1:1], d0_last};
    end
  end

  always @(posedge clk) begin
    sb_mod_reg[1] <= d0_mod;
    for (k = 2; k <= LLR_STAGES; k = k + 1) begin
      sb_mod_reg[k] <= sb_mod_reg[k-1];
    end
    if (d0_first) begin
      desc_line_reg <= desc_ifft_reg;
    end
  end

  // PER-BLOCK COEFFICIENTS, TAKEN AS THE BLOCK'S FIRST BEAT PASSES
  wire [NS*288-1:0] lane_llr;
  wire [NS*224-1:0] lane_u;

  generate
    for (st = 0; st < NS; st = st + 1) begin : g_stream
      reg  [15:0] cos_hold_reg;
      reg  [15:0] sin_hold_reg;
      reg  [15:0] mant_hold_reg;
      reg  [ 5:0] shift_hold_reg;
      wire [15:0] cos_use = d0_first ? rot_cos[16*st+:16] : cos_hold_reg;
      wire [15:0] sin_use = d0_first ? rot_sin[16*st+:16] : sin_hold_reg;
      wire [15:0] mant_use = sb_first_reg[6] ? scale_mant[16*st+:16] : mant_hold_reg;

      always @(posedge clk) begin
        cos_hold_reg  <= cos_use;
        sin_hold_reg  <= sin_use;
        mant_hold_reg <= mant_use;
        if (sb_first_reg[6]) begin
          shift_hold_reg <= scale_shift[6*st+:6];
        end
      end

      for (ln = 0; ln < 8; ln = ln + 1) begin : g_lane
        agc_eq_llr_lane u_lane (
            .clk        (clk),
            .in_y       (d0_y[Y_W*st+32*ln+:32]),
            .rot_cos    (cos_use),
            .rot_sin    (sin_use),
            .mod_grid   (sb_mod_reg[2]),
            .mod_demap  (sb_mod_reg[5]),
            .scale_mant (mant_use),
            .scale_shift(shift_hold_reg),
            .out_llr    (lane_llr[288*st+36*ln+:36]),
            .out_u      (lane_u[224*st+28*ln+:28])
        );
      end
    end
  endgenerate

  // PACKING
  wire                          pk_valid;
  wire                          pk_last;
  wire [NS*`AGC_LLR_BEAT_W-1:0] pk_data;
  reg  [            DESC_W-1:0] desc_out_reg;

  agc_eq_packer #(
      .NUM_STREAMS(NS)
  ) u_packer (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sb_data_reg[LLR_STAGES]),
      .in_last   (sb_last_reg[LLR_STAGES]),
      .in_mod    (sb_mod_reg[LLR_STAGES]),
      .in_llr    (lane_llr),
      .out_valid (pk_valid),
      .out_last  (pk_last),
      .out_data  (pk_data),
      .fill_empty(pk_fill_empty)
  );

  always @(posedge clk) begin
    if (sb_first_reg[LLR_STAGES]) begin
      desc_out_reg <= desc_line_reg;
    end
  end

  // OUTPUT, RESERVATIONS AND RECORDS
  wire                  rec_req;
  wire [`AGC_REC_W-1:0] rec_base;
  wire                  rec_aborted;
  wire                  rec_trunc;
  wire [          12:0] rec_blocks;
  wire [          12:0] rec_gi_blocks;
  wire [           7:0] rec_missed;
  wire [     NS*37-1:0] rec_err_sum;
  wire [     NS*16-1:0] rec_excess;
  wire [          15:0] rec_ratio;
  wire                  blk_out_done;
  wire                  blk_out_keep;

  agc_eq_output #(
      .NUM_STREAMS(NS)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .pk_valid         (pk_valid),
      .pk_last          (pk_last),
      .pk_data          (pk_data),
      .blk_frame_last   (desc_out_reg[F_FRAME_LAST]),
      .blk_block0       (desc_out_reg[F_BLOCK0]),
      .blk_frame_num    (desc_out_reg[F_FRAME+:32]),
      .blk_beta_inv     (desc_out_reg[F_BETA+:NS*BETA_W]),
      .blk_gi_ratio     (desc_out_reg[F_RATIO+:16]),
      .blk_kg           (desc_out_reg[F_KG+:4]),
      .gi_missed        (|gi_missed),
      .gi_err_var       (gi_err_var),
      .tok_valid        (tok_valid),
      .tok_ready        (tok_ready),
      .tok_blocks       (tok_head[TOK_W-1-:8]),
      .tok_rec          (tok_head[`AGC_REC_W-1:0]),
      .blk_admit        (blk_admit),
      .blk_admit_beats  (blk_admit_beats),
      .frame_reserve    (frame_reserve),
      .eq_room_beats    (eq_room_beats),
      .term_slot_free   (term_slot_free),
      .eq_gi_abort      (eq_gi_abort),
      .eq_gi_abort_frame(eq_gi_abort_frame),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .rec_req          (rec_req),
      .rec_base         (rec_base),
      .rec_aborted      (rec_aborted),
      .rec_trunc        (rec_trunc),
      .rec_blocks       (rec_blocks),
      .rec_gi_blocks    (rec_gi_blocks),
      .rec_missed       (rec_missed),
      .rec_err_sum      (rec_err_sum),
      .rec_excess       (rec_excess),
      .rec_ratio        (rec_ratio),
      .blk_out_done     (blk_out_done),
      .blk_out_keep     (blk_out_keep)
  );

  // CHIPS OF THE DECISIONS FOR THE TRACKER
  agc_eq_track #(
      .NUM_STREAMS(NS)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (sb_valid_reg[U_STAGE]),
      .in_first      (sb_first_reg[U_STAGE]),
      .in_mod        (sb_mod_reg[U_STAGE]),
      .in_gi_seq     (desc_line_reg[F_SEQ+:64]),
      .in_u          (lane_u),
      .gi_angle_valid(gi_angle_valid[0]),
      .gi_angle      (gi_angle),
      .blk_done      (blk_out_done),
      .blk_keep      (blk_out_keep),
      .trk_valid     (trk_valid),
      .trk_first     (trk_first),
      .trk_last      (trk_last),
      .trk_keep      (trk_keep),
      .trk_bins      (trk_bins)
  );

  agc_eq_record #(
      .NUM_STREAMS(NS)
  ) u_record (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rec_req),
      .base     (rec_base),
      .aborted  (rec_aborted),
      .trunc    (rec_trunc),
      .blocks   (rec_blocks),
      .gi_blocks(rec_gi_blocks),
      .missed   (rec_missed),
      .err_sum  (rec_err_sum),
      .excess   (rec_excess),
      .ratio    (rec_ratio),
      .rec_valid(rec_valid),
      .rec_data (rec_data)
  );

endmodule

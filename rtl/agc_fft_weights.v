// Back end ahead of the equalizer: block buffer, transforms, MMSE weights and apply.
`include "agc_defs.vh"

module agc_fft_weights #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input wire clk,
    input wire rst_n,

    // Fold-ratio table of the band-edge unit's frame, and that unit's frame bounds
    input  wire [`AGC_FOLD_W-1:0] fold_table,
    output wire                   fold_take,
    output wire                   fold_release,

    // Frame descriptor and data
    input wire                              fe_ctx_valid,
    input wire [            `AGC_CTX_W-1:0] fe_ctx,
    input wire                              est_valid,
    input wire [            `AGC_IDX_W-1:0] est_tag,
    input wire [NUM_CHAINS*`AGC_BEAT_W-1:0] est_data,
    input wire [                      15:0] est_drift,
    input wire [                      27:0] est_hold_phase,
    input wire [                      29:0] est_hold_drift,
    input wire                              fe_data_abort,
    input wire [            `AGC_ERR_W-1:0] fe_data_abort_code,

    // CIR burst
    input wire                                               cir_valid,
    input wire                                               cir_first,
    input wire                                               cir_last,
    input wire [NUM_CHAINS*NUM_STREAMS*8*`AGC_CIR_TAP_W-1:0] cir_taps,
    input wire [                 NUM_CHAINS*`AGC_NVAR_W-1:0] cir_nvar,
    input wire [                             `AGC_CTX_W-1:0] cir_ctx,

    // Admission
    output wire       blk_admit,
    output wire [5:0] blk_admit_beats,
    input  wire [9:0] eq_room_beats,

    // Equalized bins and terminators
    output wire                                  eqb_valid,
    output wire                                  eqb_first,
    output wire                                  eqb_last,
    output wire [NUM_STREAMS*8*`AGC_BIN_C_W-1:0] eqb_bins,
    output wire                                  eqb_frame_last,
    output wire [                `AGC_CTX_W-1:0] eqb_ctx,
    output wire [   NUM_STREAMS*`AGC_BETA_W-1:0] eqb_beta_inv,
    output wire                                  term_valid,
    output wire [                `AGC_CTX_W-1:0] term_ctx,

    // Transformed decisions of the equalized blocks
    input wire                                  trk_valid,
    input wire                                  trk_first,
    input wire                                  trk_last,
    input wire                                  trk_keep,
    input wire [NUM_STREAMS*2*`AGC_BIN_C_W-1:0] trk_bins
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;
  localparam CIR_ROUNDS = (NC * NS > 4) ? 2 : 1;
  localparam ENGINES = NC * NS / CIR_ROUNDS;
  localparam BUF_BLOCKS = (NC > 2) ? 8 : 4;
  localparam PTR_W = $clog2(64 * BUF_BLOCKS) + 1;
  localparam LANES = `AGC_LANES;
  localparam W_LANE_W = NC * NS * `AGC_BIN_C_W + 6;
  localparam W_W = LANES * W_LANE_W;
  localparam EDGE_W = 2 * W_LANE_W;
  localparam BUF_LAT = 3;
  localparam FFT_LAT = 85;
  localparam APPLY_LAT = 4;
  localparam ROT_LAT = 2;
  localparam TERM_LAT = BUF_LAT + FFT_LAT + APPLY_LAT + ROT_LAT;
  // Block 0 waits until its last W memory word and 1/beta are in place (two rounds and
  // 256 cycles of the 4x4 engine in the large build). In the small build the weights
  // are written well before block 0 reads them, so block 0 may follow the feed at once.
  localparam START_GAP = (CIR_ROUNDS > 1) ? 255 : 0;
  localparam DATA_SCALE_LOG2 = 2;

  // CONTROL
  wire                   buf_wr_en;
  wire [      PTR_W-1:0] buf_wr_ptr;
  wire                   blk_rd_start;
  wire [      PTR_W-1:0] blk_rd_beat;
  wire [            2:0] blk_rd_rot;
  wire [           15:0] blk_rd_drift;
  wire                   tap_wr_en;
  wire [            3:0] tap_wr_addr;
  wire                   feed_valid;
  wire                   feed_first;
  wire                   feed_round;
  wire                   feed_rd_en;
  wire [            3:0] feed_rd_addr;
  wire                   frame_start;
  wire [`AGC_NVAR_W-1:0] frame_nvar;
  wire [           27:0] frame_hold_phase;
  wire [           29:0] frame_hold_drift;
  wire [      NC*16-1:0] frame_frac;
  wire [           15:0] frame_rate;
  wire                   term_issue;
  wire                   out_block0;
  wire                   start_free;

  agc_fw_control #(
      .NUM_CHAINS(NC),
      .BUF_BLOCKS (BUF_BLOCKS),
      .HAS_TAPS   (1),
      .FEED_ROUNDS(CIR_ROUNDS),
      .START_GAP  (START_GAP)
  ) u_control (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_ctx_valid      (fe_ctx_valid),
      .fe_ctx            (fe_ctx),
      .est_valid         (est_valid),
      .est_tag           (est_tag),
      .est_drift         (est_drift),
      .est_hold_phase    (est_hold_phase),
      .est_hold_drift    (est_hold_drift),
      .fe_data_abort     (fe_data_abort),
      .fe_data_abort_code(fe_data_abort_code),
      .cir_valid         (cir_valid),
      .cir_first         (cir_first),
      .cir_last          (cir_last),
      .cir_nvar          (cir_nvar),
      .cir_ctx           (cir_ctx),
      .start_free        (start_free),
      .eq_room_beats     (eq_room_beats),
      .blk_admit         (blk_admit),
      .blk_admit_beats   (blk_admit_beats),
      .buf_wr_en         (buf_wr_en),
      .buf_wr_ptr        (buf_wr_ptr),
      .blk_rd_start      (blk_rd_start),
      .blk_rd_beat       (blk_rd_beat),
      .blk_rd_rot        (blk_rd_rot),
      .blk_rd_drift      (blk_rd_drift),
      .tap_wr_en         (tap_wr_en),
      .tap_wr_addr       (tap_wr_addr),
      .feed_valid        (feed_valid),
      .feed_first        (feed_first),
      .feed_round        (feed_round),
      .feed_rd_en        (feed_rd_en),
      .feed_rd_addr      (feed_rd_addr),
      .frame_start       (frame_start),
      .frame_nvar        (frame_nvar),
      .frame_hold_phase  (frame_hold_phase),
      .frame_hold_drift  (frame_hold_drift),
      .frame_frac        (frame_frac),
      .frame_rate        (frame_rate),
      .term_issue        (term_issue),
      .out_block_first   (eqb_valid && eqb_first),
      .out_term          (term_valid),
      .out_ctx           (eqb_ctx),
      .out_frame_last    (eqb_frame_last),
      .out_block0        (out_block0)
  );

  assign term_ctx = eqb_ctx;

  // The table of a frame is taken as the control starts it and released with its terminator
  assign fold_take = frame_start;
  assign fold_release = term_issue;

  // BLOCK BUFFER
  wire                      win_valid;
  wire                      win_first;
  wire [NC*`AGC_BEAT_W-1:0] win_data;

  agc_fw_buffer #(
      .NUM_CHAINS(NC),
      .BUF_BLOCKS(BUF_BLOCKS)
  ) u_buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (buf_wr_en),
      .wr_ptr  (buf_wr_ptr),
      .wr_data (est_data),
      .rd_start(blk_rd_start),
      .rd_beat (blk_rd_beat),
      .rd_rot  (blk_rd_rot),
      .m_valid (win_valid),
      .m_first (win_first),
      .m_data  (win_data)
  );

  // FORWARD TRANSFORMS
  wire [               NC-1:0] y_valid;
  wire [               NC-1:0] y_first;
  wire [NC*8*`AGC_BIN_C_W-1:0] y_data;

  genvar chain;
  generate
    for (chain = 0; chain < NC; chain = chain + 1) begin : g_chain
      agc_fft512 #(
          .IN_W      (`AGC_SW),
          .OUT_W     (`AGC_BIN_W),
          .SCALE_LOG2(DATA_SCALE_LOG2)
      ) u_fft (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(win_valid),
          .s_first(win_first),
          .s_data (win_data[chain*`AGC_BEAT_W+:`AGC_BEAT_W]),
          .m_valid(y_valid[chain]),
          .m_first(y_first[chain]),
          .m_data (y_data[chain*8*`AGC_BIN_C_W+:8*`AGC_BIN_C_W])
      );
    end
  endgenerate

  // CIR TRANSFORMS
  wire                              h_valid;
  wire                              h_first;
  wire [ENGINES*8*`AGC_BIN_C_W-1:0] h_data;

  agc_fw_cir #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS),
      .ROUNDS     (CIR_ROUNDS)
  ) u_cir (
      .clk         (clk),
      .rst_n       (rst_n),
      .tap_wr_en   (tap_wr_en),
      .tap_wr_addr (tap_wr_addr),
      .cir_taps    (cir_taps),
      .feed_valid  (feed_valid),
      .feed_first  (feed_first),
      .feed_round  (feed_round),
      .feed_rd_en  (feed_rd_en),
      .feed_rd_addr(feed_rd_addr),
      .h_valid     (h_valid),
      .h_first     (h_first),
      .h_data      (h_data)
  );

  // WEIGHTS
  wire           w_wr_en;
  wire [    5:0] w_wr_addr;
  wire [W_W-1:0] w_wr_data;
  wire           w_rd_en;
  wire [    5:0] w_rd_addr;
  wire [W_W-1:0] w_rd_data;
  wire           beta_ready;

  agc_fw_weights #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS),
      .CIR_ROUNDS (CIR_ROUNDS)
  ) u_weights (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .frame_nvar (frame_nvar),
      .h_valid    (h_valid),
      .h_first    (h_first),
      .h_data     (h_data),
      .w_wr_en    (w_wr_en),
      .w_wr_addr  (w_wr_addr),
      .w_wr_data  (w_wr_data),
      .beta_inv   (eqb_beta_inv),
      .beta_ready (beta_ready)
  );

  // Lanes 1 and 6 come from the tracker's memory for every block, so the frame's memory
  // keeps the other six.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [W_W-1:0] frame_w_wr_data = w_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W_W-EDGE_W-1:0] frame_w_kept = {
    frame_w_wr_data[7*W_LANE_W+:W_LANE_W],
    frame_w_wr_data[2*W_LANE_W+:4*W_LANE_W],
    frame_w_wr_data[0+:W_LANE_W]
  };
  wire [W_W-EDGE_W-1:0] frame_w_rd_data;

  agc_ram_1r1w #(
      .DATA_W(W_W - EDGE_W),
      .ADDR_W(6)
  ) u_w_mem (
      .clk    (clk),
      .wr_en  (w_wr_en),
      .wr_addr(w_wr_addr),
      .wr_data(frame_w_kept),
      .rd_en  (w_rd_en),
      .rd_addr(w_rd_addr),
      .rd_data(frame_w_rd_data)
  );

  // BAND-EDGE TRACKER
  wire             start_valid;
  wire [NC*16-1:0] start_phase;

  agc_fw_track_start #(
      .NUM_CHAINS(NC)
  ) u_track_start (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (frame_start),
      .s_read_phase(frame_hold_phase),
      .s_frac      (frame_frac),
      .s_drift     (frame_hold_drift),
      .s_rate      (frame_rate),
      .m_valid     (start_valid),
      .m_phase     (start_phase)
  );

  // The decision update gives every block's phase 11 cycles after its issue, one cycle
  // before the edge unit's pass reads it.
  wire             pass_phase_valid;
  wire [NC*16-1:0] pass_phase;

  agc_fw_track_update #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS),
      .CIR_ROUNDS (CIR_ROUNDS)
  ) u_track_update (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .fold_table (fold_table),
      .start_valid(start_valid),
      .start_phase(start_phase),
      .h_valid    (h_valid),
      .h_first    (h_first),
      .h_data     (h_data),
      .blk_start  (blk_rd_start),
      .blk_delay  (blk_rd_drift),
      .y_valid    (y_valid[0]),
      .y_first    (y_first[0]),
      .y_data     (y_data),
      .trk_valid  (trk_valid),
      .trk_first  (trk_first),
      .trk_last   (trk_last),
      .trk_keep   (trk_keep),
      .trk_bins   (trk_bins),
      .m_valid    (pass_phase_valid),
      .m_phase    (pass_phase),
      .parity_free(start_free)
  );

  wire              edge_wr_en;
  wire [       5:0] edge_wr_addr;
  wire [EDGE_W-1:0] edge_wr_data;
  wire [EDGE_W-1:0] edge_rd_data;

  // The unit reads the block's phase only when the block's pass starts, 24 cycles (small
  // build) or 12 cycles (large build) after the issue.
  agc_fw_track_edge #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS),
      .CIR_ROUNDS (CIR_ROUNDS)
  ) u_track_edge (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .frame_nvar (frame_nvar),
      .frame_rate (frame_rate),
      .fold_table (fold_table),
      .phase_valid(pass_phase_valid),
      .frame_phase(pass_phase),
      .h_valid    (h_valid),
      .h_first    (h_first),
      .h_data     (h_data),
      .blk_start  (blk_rd_start),
      .blk_delay  (blk_rd_drift),
      .m_valid    (edge_wr_en),
      .m_addr     (edge_wr_addr),
      .m_data     (edge_wr_data)
  );

  // One memory serves every block, because word w of a block is written before the block
  // reads it and after the block before has read it (units/tracker.rst).
  agc_ram_1r1w #(
      .DATA_W(EDGE_W),
      .ADDR_W(6)
  ) u_edge_mem (
      .clk    (clk),
      .wr_en  (edge_wr_en),
      .wr_addr(edge_wr_addr),
      .wr_data(edge_wr_data),
      .rd_en  (w_rd_en),
      .rd_addr(w_rd_addr),
      .rd_data(edge_rd_data)
  );

  // LANES 1 AND 6 FROM THE BLOCK'S OWN WEIGHTS
  assign w_rd_data = {
    frame_w_rd_data[5*W_LANE_W+:W_LANE_W],
    edge_rd_data[W_LANE_W+:W_LANE_W],
    frame_w_rd_data[W_LANE_W+:4*W_LANE_W],
    edge_rd_data[0+:W_LANE_W],
    frame_w_rd_data[0+:W_LANE_W]
  };

  // APPLY
  wire                         apply_valid;
  wire                         apply_first;
  wire                         apply_last;
  wire [NS*8*`AGC_BIN_C_W-1:0] apply_bins;

  agc_fw_apply #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS)
  ) u_apply (
      .clk      (clk),
      .rst_n    (rst_n),
      .y_valid  (y_valid[0]),
      .y_first  (y_first[0]),
      .y_data   (y_data),
      .w_rd_en  (w_rd_en),
      .w_rd_addr(w_rd_addr),
      .w_rd_data(w_rd_data),
      .eqb_valid(apply_valid),
      .eqb_first(apply_first),
      .eqb_last (apply_last),
      .eqb_bins (apply_bins)
  );

  // DELAY CORRECTION
  agc_fw_delay_rot #(
      .NUM_STREAMS(NS),
      .LEAD       (APPLY_LAT)
  ) u_delay_rot (
      .clk        (clk),
      .rst_n      (rst_n),
      .drift_valid(blk_rd_start),
      .drift      (blk_rd_drift),
      .ahead_valid(y_valid[0]),
      .ahead_first(y_first[0]),
      .s_valid    (apply_valid),
      .s_first    (apply_first),
      .s_last     (apply_last),
      .s_bins     (apply_bins),
      .m_valid    (eqb_valid),
      .m_first    (eqb_first),
      .m_last     (eqb_last),
      .m_bins     (eqb_bins)
  );

  // TERMINATOR DELAY
  // A terminator takes the same path length as a block so that it leaves after the
  // frame's last bins.
  reg [TERM_LAT-1:0] term_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      term_line_reg <= {TERM_LAT{1'b0}};
    end else begin
      term_line_reg <= {term_line_reg[TERM_LAT-2:0], term_issue};
    end
  end

  assign term_valid = term_line_reg[TERM_LAT-1];

  /* verilator lint_off UNUSEDSIGNAL */  // engines run in lockstep; flags are for the checker
  wire unused_flags = ^{y_valid, y_first, out_block0, beta_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

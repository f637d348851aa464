// Block buffer writer, frame table, descriptor queue and block admission of the back end.
`include "agc_defs.vh"

module agc_fw_control #(
    parameter NUM_CHAINS = 2,
    parameter BUF_BLOCKS = 4,
    parameter HAS_TAPS    = 1,
    parameter FEED_ROUNDS = 1,   // 64-cycle CIR transform rounds per frame
    parameter START_GAP   = 24   // cycles from the CIR transform start to block 0
) (
    input wire clk,
    input wire rst_n,

    // Frame descriptor and estimation stream
    input wire                  fe_ctx_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the data index, N_B and error are read
    input wire [`AGC_CTX_W-1:0] fe_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  est_valid,
    input wire [`AGC_IDX_W-1:0] est_tag,
    input wire [          15:0] est_drift,
    input wire [          27:0] est_hold_phase,
    input wire [          29:0] est_hold_drift,
    input wire                  fe_data_abort,
    input wire [`AGC_ERR_W-1:0] fe_data_abort_code,

    // CIR burst
    input wire                              cir_valid,
    input wire                              cir_first,
    input wire                              cir_last,
    input wire [NUM_CHAINS*`AGC_NVAR_W-1:0] cir_nvar,
    /* verilator lint_off UNUSEDSIGNAL */  // the record fields that the equalizer fills are zero
    input wire [            `AGC_CTX_W-1:0] cir_ctx,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decision update
    input wire start_free,  // no block of the frame two before waits for its update

    // Admission
    input  wire [9:0] eq_room_beats,
    output reg        blk_admit,
    output reg  [5:0] blk_admit_beats,

    // Block buffer
    output wire                           buf_wr_en,
    output wire [$clog2(64*BUF_BLOCKS):0] buf_wr_ptr,
    output reg                            blk_rd_start,
    output reg  [$clog2(64*BUF_BLOCKS):0] blk_rd_beat,
    output reg  [                    2:0] blk_rd_rot,
    output reg  [                   15:0] blk_rd_drift,

    // Tap buffer and CIR transforms
    output wire                     tap_wr_en,
    output wire [              3:0] tap_wr_addr,
    output wire                     feed_valid,
    output wire                     feed_first,
    output wire                     feed_round,
    output wire                     feed_rd_en,
    output wire [              3:0] feed_rd_addr,
    output reg                      frame_start,
    output reg  [  `AGC_NVAR_W-1:0] frame_nvar,
    output reg  [             27:0] frame_hold_phase,
    output reg  [             29:0] frame_hold_drift,
    output reg  [NUM_CHAINS*16-1:0] frame_frac,
    output reg  [             15:0] frame_rate,

    // Output tokens
    output reg                   term_issue,
    input  wire                  out_block_first,
    input  wire                  out_term,
    output wire [`AGC_CTX_W-1:0] out_ctx,
    output wire                  out_frame_last,
    output wire                  out_block0
);

  localparam NC = NUM_CHAINS;
  localparam BUF_BEATS = 64 * BUF_BLOCKS;
  localparam PTR_W = $clog2(BUF_BEATS) + 1;
  localparam SLOTS_LOG2 = 3;
  localparam SLOTS = 1 << SLOTS_LOG2;
  localparam SEQ_W = $clog2(BUF_BLOCKS);
  localparam NB_W = 13;
  localparam COUNT_W = NB_W + 6;
  localparam NVAR_SUM_W = `AGC_NVAR_W + 2;
  localparam FILL_LSB = 320;  // SNR, the first record field that the equalizer fills
  localparam FILL_W = `AGC_REC_W - FILL_LSB;
  localparam CFG_W = `AGC_CTX_W - `AGC_REC_W;
  localparam KEEP_W = `AGC_CTX_W - FILL_W;
  localparam DESC_W = KEEP_W + `AGC_NVAR_W + 4 + 1 + 1;
  localparam TOKEN_W = `AGC_CTX_W + 2;
  localparam GAP_W = 10;
  localparam [6:0] FEED_LAST = 64 * FEED_ROUNDS - 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_BLOCKS = 2'd1;
  localparam [1:0] ST_TERM = 2'd2;

  localparam [1:0] WR_IDLE = 2'd0;
  localparam [1:0] WR_ARMED = 2'd1;
  localparam [1:0] WR_WRITING = 2'd2;

  integer chain;

  // FRAME TABLE
  reg [PTR_W-1:0] tab_base[0:SLOTS-1];
  reg [NB_W-1:0] tab_blocks[0:SLOTS-1];
  reg [`AGC_ERR_W-1:0] tab_code[0:SLOTS-1];
  reg [SEQ_W-1:0] tab_seq[0:SLOTS-1];  // block sequence number of the frame's block 0
  reg [SLOTS-1:0] tab_ended;
  reg [SLOTS-1:0] tab_overflow;
  reg [SLOTS_LOG2-1:0] alloc_ptr_reg;
  reg [SLOTS_LOG2-1:0] read_ptr_reg;
  reg [SLOTS_LOG2:0] tab_count_reg;

  wire [`AGC_ERR_W-1:0] fe_error = fe_ctx[`AGC_REC_ERROR];
  wire alloc = fe_ctx_valid && (tab_count_reg != SLOTS[SLOTS_LOG2:0]);
  wire arm = alloc && (fe_error == `AGC_ERR_NONE);
  reg release_entry;

  // WRITER
  reg [1:0] wr_state_reg;
  reg [SLOTS_LOG2-1:0] wr_entry_reg;
  reg [`AGC_IDX_W-1:0] wr_start_reg;
  reg [COUNT_W-1:0] wr_last_reg;
  reg [COUNT_W-1:0] wr_count_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] keep_ptr;
  reg cancel;

  /* verilator lint_off UNUSEDSIGNAL */  // the sign of the modular distance is enough
  wire [`AGC_IDX_W-1:0] tag_offset = est_tag - wr_start_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tag_reached = !tag_offset[`AGC_IDX_W-1];
  wire wr_live = (wr_state_reg != WR_IDLE);
  wire wr_stop = fe_data_abort || cancel || arm;
  wire                  wr_beat = est_valid && !wr_stop &&
      ((wr_state_reg == WR_WRITING) || ((wr_state_reg == WR_ARMED) && tag_reached));
  wire [PTR_W-1:0] occupancy = wr_ptr_reg - keep_ptr;
  wire wr_overflow = wr_beat && (occupancy >= BUF_BEATS[PTR_W-1:0]);
  wire wr_commit = wr_beat && !wr_overflow;
  wire                  wr_block_done = wr_commit && (wr_count_reg[5:0] == 6'd7) &&
      (wr_count_reg[COUNT_W-1:6] != {NB_W{1'b0}});
  wire wr_done = wr_commit && (wr_count_reg == wr_last_reg);
  wire [`AGC_ERR_W-1:0] stop_code = fe_data_abort ? fe_data_abort_code : `AGC_ERR_PREEMPTED;

  assign buf_wr_en  = wr_commit;
  assign buf_wr_ptr = wr_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_state_reg <= WR_IDLE;
      wr_ptr_reg   <= {PTR_W{1'b0}};
      wr_entry_reg <= {SLOTS_LOG2{1'b0}};
      wr_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (wr_commit) begin
        wr_ptr_reg   <= wr_ptr_reg + 1'b1;
        wr_count_reg <= wr_count_reg + 1'b1;
      end
      if (arm) begin
        wr_state_reg <= WR_ARMED;
        wr_entry_reg <= alloc_ptr_reg;
        wr_count_reg <= {COUNT_W{1'b0}};
      end else if (wr_live && (fe_data_abort || cancel || wr_overflow || wr_done)) begin
        wr_state_reg <= WR_IDLE;
      end else if (wr_commit) begin
        wr_state_reg <= WR_WRITING;
      end
    end
  end

  always @(posedge clk) begin
    if (arm) begin
      wr_start_reg <= fe_ctx[`AGC_CTX_DATA_IDX];
      wr_last_reg  <= {fe_ctx[`AGC_CTX_NB], 6'd7};
    end
  end

  // RESIDUAL DELAY PER BLOCK
  // Blocks are numbered in the order they are completed, over all frames, and a block's
  // delay sits at its number modulo the buffer depth. The delay is taken at beat 40 of a
  // block, when the blocks before it are complete, so a block that is never completed
  // leaves its entry to the next frame's block. An entry is overwritten only by a block
  // that is a whole buffer later, which the overflow check keeps out until it is issued.
  reg [SEQ_W-1:0] wr_seq_reg;
  reg [15:0] drift_mem[0:BUF_BLOCKS-1];

  wire drift_take = wr_commit && (wr_count_reg[5:0] == 6'd40);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_seq_reg <= {SEQ_W{1'b0}};
    end else if (wr_block_done) begin
      wr_seq_reg <= wr_seq_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (drift_take) begin
      drift_mem[wr_seq_reg] <= est_drift;
    end
  end

  // HELD PHASE PER FRAME
  // The resampler holds its phase and residual delay from the frame's first CEF chip to its
  // last data chip, so both are taken with the frame's first written beat. A frame that
  // starts before that beat takes them as they are, because its CEF is already past.
  reg [27:0] tab_hold_phase[0:SLOTS-1];
  reg [29:0] tab_hold_drift[0:SLOTS-1];
  reg [SLOTS-1:0] tab_hold_taken;
  wire hold_take = wr_commit && (wr_count_reg == {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (hold_take) begin
      tab_hold_phase[wr_entry_reg] <= est_hold_phase;
      tab_hold_drift[wr_entry_reg] <= est_hold_drift;
    end
  end

  // TABLE ENTRIES
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire alloc_hit = alloc && (alloc_ptr_reg == slot);
      wire writer_hit = wr_live && (wr_entry_reg == slot);

      always @(posedge clk) begin
        if (!rst_n) begin
          tab_ended[slot]      <= 1'b0;
          tab_overflow[slot]   <= 1'b0;
          tab_blocks[slot]     <= {NB_W{1'b0}};
          tab_code[slot]       <= `AGC_ERR_NONE;
          tab_hold_taken[slot] <= 1'b0;
        end else if (alloc_hit) begin
          tab_hold_taken[slot] <= 1'b0;
          tab_base[slot]       <= wr_ptr_reg;
          tab_seq[slot]        <= wr_seq_reg;
          tab_ended[slot]      <= (fe_error != `AGC_ERR_NONE);
          tab_overflow[slot]   <= 1'b0;
          tab_blocks[slot]     <= {NB_W{1'b0}};
          tab_code[slot]       <= `AGC_ERR_NONE;
        end else if (writer_hit) begin
          if (hold_take) begin
            tab_hold_taken[slot] <= 1'b1;
          end
          if (wr_block_done) begin
            tab_blocks[slot] <= tab_blocks[slot] + 1'b1;
          end
          if (wr_overflow) begin
            tab_ended[slot]    <= 1'b1;
            tab_overflow[slot] <= 1'b1;
            tab_code[slot]     <= `AGC_ERR_OVERFLOW;
          end else if (fe_data_abort || arm) begin
            tab_ended[slot] <= 1'b1;
            tab_code[slot]  <= stop_code;
          end else if (cancel || wr_done) begin
            tab_ended[slot] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg <= {SLOTS_LOG2{1'b0}};
      read_ptr_reg  <= {SLOTS_LOG2{1'b0}};
      tab_count_reg <= {(SLOTS_LOG2 + 1) {1'b0}};
    end else begin
      if (alloc) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      if (release_entry) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      tab_count_reg <= tab_count_reg + {{SLOTS_LOG2{1'b0}}, alloc} -
          {{SLOTS_LOG2{1'b0}}, release_entry};
    end
  end

  // DESCRIPTOR CAPTURE
  reg  [            1:0] slot_busy_reg;
  reg                    cap_slot_reg;
  reg                    cap_overflow_reg;
  reg  [            3:0] cap_beats_reg;
  reg  [     KEEP_W-1:0] cap_ctx_reg;
  reg  [`AGC_NVAR_W-1:0] cap_nvar_reg;
  reg  [ SLOTS_LOG2-1:0] cir_seq_reg;
  reg  [ NVAR_SUM_W-1:0] nvar_sum;
  /* verilator lint_off UNUSEDSIGNAL */  // a mean of 24-bit values fits 24 bits
  wire [ NVAR_SUM_W-1:0] nvar_mean = nvar_sum >> $clog2(NC);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [ `AGC_ERR_W-1:0] cir_error = cir_ctx[`AGC_REC_ERROR];
  wire [     KEEP_W-1:0] cir_keep = {cir_ctx[`AGC_CTX_W-1:`AGC_REC_W], cir_ctx[FILL_LSB-1:0]};
  wire                   cap_start = cir_valid && cir_first;
  wire                   cap_taps = (HAS_TAPS != 0) && (cir_error == `AGC_ERR_NONE);
  wire                   free_slot = slot_busy_reg[0];
  wire                   slot_ok = cap_taps && !(slot_busy_reg[0] && slot_busy_reg[1]);
  wire                   cur_slot = cap_start ? free_slot : cap_slot_reg;
  wire                   cur_overflow = cap_start ? (cap_taps && !slot_ok) : cap_overflow_reg;
  wire [            3:0] cur_beat = cap_start ? 4'd0 : cap_beats_reg;
  wire                   desc_push = cir_valid && cir_last;
  /* verilator lint_off UNUSEDSIGNAL */  // one place per table entry, the checker asserts it
  wire                   desc_ready;
  wire [   SLOTS_LOG2:0] desc_count;
  wire [            2:0] token_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   desc_valid;
  wire [     DESC_W-1:0] desc_data;
  reg                    desc_pop;
  reg                    slot_release;

  always @(*) begin
    nvar_sum = {NVAR_SUM_W{1'b0}};
    for (chain = 0; chain < NC; chain = chain + 1) begin
      nvar_sum = nvar_sum + {2'b00, cir_nvar[chain*`AGC_NVAR_W+:`AGC_NVAR_W]};
    end
  end

  // A descriptor with an error stops the writer at once if that frame is being written, so
  // its data never fills the buffer behind a stalled frame. Releasing an entry stops it too.
  always @(*) begin
    cancel = wr_live && ((cap_start && (cir_error != `AGC_ERR_NONE) && (wr_entry_reg == cir_seq_reg)) ||
                         (release_entry && (wr_entry_reg == read_ptr_reg)));
  end

  assign tap_wr_en   = cir_valid && (cap_start ? slot_ok : (cap_taps && !cap_overflow_reg));
  assign tap_wr_addr = {cur_slot, cur_beat[2:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg <= 2'b00;
      cir_seq_reg   <= {SLOTS_LOG2{1'b0}};
      cap_beats_reg <= 4'd0;
    end else begin
      if (cap_start && slot_ok) begin
        slot_busy_reg[free_slot] <= 1'b1;
      end
      if (slot_release) begin
        slot_busy_reg[desc_data[1]] <= 1'b0;
      end
      if (desc_push) begin
        cir_seq_reg <= cir_seq_reg + 1'b1;
      end
      if (cir_valid) begin
        cap_beats_reg <= cur_beat + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cap_start) begin
      cap_slot_reg     <= free_slot;
      cap_overflow_reg <= cap_taps && !slot_ok;
      cap_ctx_reg      <= cir_keep;
      cap_nvar_reg     <= nvar_mean[`AGC_NVAR_W-1:0];
    end
  end

  wire [KEEP_W-1:0] push_ctx = cap_start ? cir_keep : cap_ctx_reg;
  wire [`AGC_NVAR_W-1:0] push_nvar = cap_start ? nvar_mean[`AGC_NVAR_W-1:0] : cap_nvar_reg;
  wire [3:0] push_beats = cur_beat + 1'b1;

  // One place per frame table entry, because every frame behind a head that waits for
  // room sends its burst. The record fields that the equalizer fills are zero until then
  // and are not kept, so the eight entries stay in flops.
  agc_fifo #(
      .DATA_W    (DESC_W),
      .DEPTH_LOG2(SLOTS_LOG2)
  ) u_desc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(desc_push),
      .s_ready(desc_ready),
      .s_data ({push_ctx, push_nvar, push_beats, cur_slot, cur_overflow}),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data (desc_data),
      .count  (desc_count)
  );

  // HEAD DESCRIPTOR FIELDS
  wire [`AGC_CTX_W-1:0] head_ctx = {
    desc_data[DESC_W-1-:CFG_W], {FILL_W{1'b0}}, desc_data[DESC_W-CFG_W-1-:FILL_LSB]
  };
  wire [`AGC_NVAR_W-1:0] head_nvar = desc_data[6+:`AGC_NVAR_W];
  wire [3:0] head_beats = desc_data[5:2];
  wire head_slot = desc_data[1];
  wire head_tap_overflow = desc_data[0];
  wire [`AGC_ERR_W-1:0] head_error = head_ctx[`AGC_REC_ERROR];
  wire [NB_W-1:0] head_nb = head_ctx[`AGC_CTX_NB];
  wire signed [7:0] head_nt = head_ctx[`AGC_REC_NT];
  wire signed [7:0] head_cut = head_nt - $signed({2'd0, `AGC_CIR_MARGIN});
  wire [1:0] head_mod = head_ctx[`AGC_CTX_MOD];
  /* verilator lint_off UNUSEDSIGNAL */  // the fields of chains past the build's are zero
  wire [63:0] head_frac = head_ctx[`AGC_REC_FRAC_TIMING];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               5:0] head_llr_beats = (head_mod == `AGC_MOD_QPSK) ? 6'd14 :
      (head_mod == `AGC_MOD_QAM16) ? 6'd28 : 6'd42;

  // FRAME SEQUENCER
  reg [1:0] state_reg;
  reg [NB_W-1:0] block_reg;
  reg [GAP_W-1:0] gap_reg;
  reg [6:0] busy_reg;
  reg [6:0] feed_count_reg;
  reg feed_active_reg;
  reg [`AGC_ERR_W-1:0] term_code_reg;

  wire [PTR_W-1:0] head_base = tab_base[read_ptr_reg];
  wire [NB_W-1:0] head_blocks = tab_blocks[read_ptr_reg];
  wire head_ended = tab_ended[read_ptr_reg];
  wire head_overflow = tab_overflow[read_ptr_reg];
  wire [`AGC_ERR_W-1:0] head_code = tab_code[read_ptr_reg];
  wire [SEQ_W-1:0] head_seq = tab_seq[read_ptr_reg] + block_reg[SEQ_W-1:0];
  wire head_taken = tab_hold_taken[read_ptr_reg];
  wire [27:0] head_hold_phase = head_taken ? tab_hold_phase[read_ptr_reg] : est_hold_phase;
  wire [29:0] head_hold_drift = head_taken ? tab_hold_drift[read_ptr_reg] : est_hold_drift;
  wire reader_free = (busy_reg == 7'd0);
  wire token_ready;
  wire admit_ok = (eq_room_beats >= {4'd0, head_llr_beats});
  wire block_avail = (block_reg < head_blocks);
  wire last_block = (block_reg == head_nb - 1'b1);
  wire [     PTR_W-1:0] window_beat = head_base + {block_reg[PTR_W-7:0], 6'd0} + {{(PTR_W - 4) {1'b0}}, 4'd8} +
      {{(PTR_W - 5) {head_cut[7]}}, head_cut[7:3]};
  reg issue_block;

  // Blocks are kept from the start of the current block, which is at most 12 beats before
  // its window, so the writer never reaches a beat that is still to be read.
  always @(*) begin
    if (tab_count_reg == {(SLOTS_LOG2 + 1) {1'b0}}) begin
      keep_ptr = wr_ptr_reg;
    end else begin
      keep_ptr = head_base + {block_reg[PTR_W-7:0], 6'd0};
    end
  end

  always @(*) begin
    issue_block   = 1'b0;
    desc_pop      = 1'b0;
    release_entry = 1'b0;
    if ((state_reg == ST_BLOCKS) && reader_free && !head_overflow && (block_reg != head_nb) &&
        block_avail && admit_ok && token_ready && (gap_reg == {GAP_W{1'b0}})) begin
      issue_block = 1'b1;
    end
    if ((state_reg == ST_TERM) && reader_free && token_ready) begin
      desc_pop      = 1'b1;
      release_entry = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      block_reg       <= {NB_W{1'b0}};
      gap_reg         <= {GAP_W{1'b0}};
      busy_reg        <= 7'd0;
      feed_count_reg  <= 7'd0;
      feed_active_reg <= 1'b0;
      frame_start     <= 1'b0;
      blk_admit       <= 1'b0;
      blk_rd_start    <= 1'b0;
      term_issue      <= 1'b0;
      slot_release    <= 1'b0;
      term_code_reg   <= `AGC_ERR_NONE;
    end else begin
      frame_start  <= 1'b0;
      blk_admit    <= 1'b0;
      blk_rd_start <= 1'b0;
      term_issue   <= 1'b0;
      slot_release <= 1'b0;

      if (busy_reg != 7'd0) begin
        busy_reg <= busy_reg - 1'b1;
      end
      if (gap_reg != {GAP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end

      // CIR FEED
      if (feed_active_reg) begin
        feed_count_reg <= feed_count_reg + 1'b1;
        if (feed_count_reg == FEED_LAST) begin
          feed_active_reg <= 1'b0;
          slot_release    <= (HAS_TAPS != 0);
        end
      end

      case (state_reg)
        ST_IDLE: begin
          block_reg <= {NB_W{1'b0}};
          if (desc_valid && (tab_count_reg != {(SLOTS_LOG2 + 1) {1'b0}})) begin
            if (head_error != `AGC_ERR_NONE) begin
              term_code_reg <= head_error;
              state_reg     <= ST_TERM;
            end else if (head_tap_overflow) begin
              term_code_reg <= `AGC_ERR_OVERFLOW;
              state_reg     <= ST_TERM;
            end else if (start_free) begin
              frame_start      <= 1'b1;
              frame_nvar       <= head_nvar;
              frame_frac       <= head_frac[16*NC-1:0];
              frame_rate       <= head_ctx[`AGC_REC_SCO];
              frame_hold_phase <= head_hold_phase;
              frame_hold_drift <= head_hold_drift;
              feed_active_reg  <= 1'b1;
              feed_count_reg   <= 7'd0;
              gap_reg          <= START_GAP[GAP_W-1:0];
              state_reg        <= ST_BLOCKS;
            end
          end
        end

        ST_BLOCKS: begin
          if (issue_block) begin
            blk_admit       <= 1'b1;
            blk_admit_beats <= head_llr_beats;
            blk_rd_start    <= 1'b1;
            blk_rd_beat     <= window_beat;
            blk_rd_rot      <= head_cut[2:0];
            blk_rd_drift    <= drift_mem[head_seq];
            busy_reg        <= 7'd63;
            block_reg       <= block_reg + 1'b1;
          end else if (reader_free && !feed_active_reg &&
                       (head_overflow || (block_reg == head_nb) ||
                        (head_ended && !block_avail))) begin
            term_code_reg <= head_code;
            state_reg     <= ST_TERM;
          end
        end

        ST_TERM: begin
          if (desc_pop) begin
            term_issue <= 1'b1;
            block_reg  <= {NB_W{1'b0}};
            state_reg  <= ST_IDLE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // CIR FEED PORTS
  assign feed_valid = feed_active_reg;
  assign feed_first = feed_active_reg && (feed_count_reg[5:0] == 6'd0);
  assign feed_round = feed_count_reg[6];
  assign feed_rd_en   = feed_active_reg && (feed_count_reg[5:3] == 3'd0) &&
      ({1'b0, feed_count_reg[2:0]} < head_beats) && (HAS_TAPS != 0);
  assign feed_rd_addr = {head_slot, feed_count_reg[2:0]};

  // OUTPUT TOKENS
  reg  [`AGC_CTX_W-1:0] term_ctx;
  wire                  token_push = issue_block || desc_pop;
  wire [   TOKEN_W-1:0] token_head;
  wire                  token_valid;

  always @(*) begin
    term_ctx = head_ctx;
    term_ctx[`AGC_REC_ERROR] = term_code_reg;
  end

  agc_fifo #(
      .DATA_W    (TOKEN_W),
      .DEPTH_LOG2(2)
  ) u_token_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(token_push),
      .s_ready(token_ready),
      .s_data (issue_block ? {head_ctx, last_block, block_reg == {NB_W{1'b0}}} :
                             {term_ctx, 1'b0, 1'b0}),
      .m_valid(token_valid),
      .m_ready(token_valid && (out_block_first || out_term)),
      .m_data(token_head),
      .count(token_count)
  );

  assign out_ctx        = token_head[TOKEN_W-1-:`AGC_CTX_W];
  assign out_frame_last = token_head[1];
  assign out_block0     = token_head[0];

endmodule

// Block admission of the back end: block order, credits and buffer reads against writes.
`include "agc_defs.vh"

module fw_buffer_props #(
    parameter int BUF_BLOCKS = 2,
    parameter bit BUFFER     = 1,  // reads against writes, else order and credits only
    parameter bit HELPERS    = 1   // off for the BMC of a planted fault
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fe_ctx_valid,
    input logic [`AGC_IDX_W-1:0]  fe_data_idx,
    input logic [           12:0] fe_nb,
    input logic [`AGC_ERR_W-1:0]  fe_error,
    input logic                   est_valid,
    input logic [`AGC_IDX_W-1:0]  est_tag,
    input logic [           15:0] est_drift,
    input logic                   fe_data_abort,
    input logic [`AGC_ERR_W-1:0]  fe_data_abort_code,
    input logic                   start_free,
    input logic                   cir_valid,
    input logic [            7:0] cir_nt,
    input logic [            1:0] cir_mod,
    input logic [`AGC_ERR_W-1:0]  cir_error,
    input logic [            9:0] eq_room_beats,
    input logic                   out_block_first,
    input logic                   out_term
);

  localparam int BUF_BEATS = 64 * BUF_BLOCKS;
  localparam int PTR_W = $clog2(BUF_BEATS) + 1;
  localparam int SLOTS = 8;

  // DESCRIPTOR AND CIR FIELDS
  // Only the fields the unit reads are driven, the rest of each context is zero.
  logic [`AGC_CTX_W-1:0] fe_ctx;
  logic [`AGC_CTX_W-1:0] cir_ctx;

  always_comb begin
    fe_ctx = '0;
    fe_ctx[`AGC_CTX_DATA_IDX] = fe_data_idx;
    fe_ctx[`AGC_CTX_NB] = fe_nb;
    fe_ctx[`AGC_REC_ERROR] = fe_error;
    cir_ctx = '0;
    cir_ctx[`AGC_REC_NT] = cir_nt;
    cir_ctx[`AGC_CTX_MOD] = cir_mod;
    cir_ctx[`AGC_CTX_NB] = fe_nb;
    cir_ctx[`AGC_REC_ERROR] = cir_error;
  end

  logic                   blk_admit;
  logic [            5:0] blk_admit_beats;
  logic                   buf_wr_en;
  logic [      PTR_W-1:0] buf_wr_ptr;
  logic                   blk_rd_start;
  logic [      PTR_W-1:0] blk_rd_beat;
  logic [            2:0] blk_rd_rot;
  logic [           15:0] blk_rd_drift;
  logic                   tap_wr_en;
  logic [            3:0] tap_wr_addr;
  logic                   feed_valid;
  logic                   feed_first;
  logic                   feed_round;
  logic                   feed_rd_en;
  logic [            3:0] feed_rd_addr;
  logic                   frame_start;
  logic [`AGC_NVAR_W-1:0] frame_nvar;
  logic                   term_issue;
  logic [ `AGC_CTX_W-1:0] out_ctx;
  logic                   out_frame_last;
  logic                   out_block0;

  agc_fw_control #(
      .NUM_CHAINS (1),
      .BUF_BLOCKS (BUF_BLOCKS),
      .HAS_TAPS   (1),
      .FEED_ROUNDS(1),
      .START_GAP  (1)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_ctx_valid      (fe_ctx_valid),
      .fe_ctx            (fe_ctx),
      .est_valid         (est_valid),
      .est_tag           (est_tag),
      .est_drift         (est_drift),
      .fe_data_abort     (fe_data_abort),
      .fe_data_abort_code(fe_data_abort_code),
      .cir_valid         (cir_valid),
      .cir_first         (cir_valid),
      .cir_last          (cir_valid),
      .cir_nvar          (`AGC_NVAR_W'(0)),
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
      .term_issue        (term_issue),
      .out_block_first   (out_block_first),
      .out_term          (out_term),
      .out_ctx           (out_ctx),
      .out_frame_last    (out_frame_last),
      .out_block0        (out_block0)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // INPUT RULES
  // Tags step by 8 per beat, N_B is 1 to 4096, n_t lies in -32 .. 0, a CIR burst (one
  // beat here) follows its own descriptor, and frame reservations keep the frame table
  // and the descriptor queue from overflowing (fw_table and fw_desc_room). A descriptor
  // with an error never comes while a frame is written, because the sequencer starts a
  // frame only after the last one's end.
  logic                  tag_known;
  logic [`AGC_IDX_W-1:0] tag_next;
  logic [           3:0] descriptors;  // descriptors without their burst

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_known   <= 1'b0;
      descriptors <= 4'd0;
    end else begin
      if (est_valid) begin
        tag_known <= 1'b1;
        tag_next  <= est_tag + `AGC_IDX_W'(8);
      end
      descriptors <= descriptors + 4'(dut.alloc) - 4'(cir_valid);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (est_valid && tag_known) assume (est_tag == tag_next);
      assume (fe_nb >= 13'd1 && fe_nb <= 13'd4096);
      assume ($signed(cir_nt) >= -8'sd32 && $signed(cir_nt) <= 8'sd0);
      assume (cir_mod != 2'd3);
      assume (!fe_ctx_valid || dut.tab_count_reg != 4'(SLOTS));
      assume (!cir_valid || descriptors != 4'd0);
      assume (!dut.desc_push || dut.desc_ready);
      assume (!(fe_ctx_valid && fe_error != `AGC_ERR_NONE && dut.wr_state_reg != 2'd0));
    end
  end

  // SHADOW FRAMES
  // Bases, N_B and n_t of the frames in descriptor order, and the frame being served.
  logic [PTR_W-1:0] frame_base [SLOTS];
  logic [     12:0] frame_nb   [SLOTS];
  logic [      7:0] frame_nt   [SLOTS];
  logic [      2:0] alloc_index;
  logic [      2:0] cir_index;
  logic [      2:0] serve_index;
  logic [     12:0] issued;  // blocks of the served frame issued so far

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_index <= 3'd0;
      cir_index   <= 3'd0;
      serve_index <= 3'd0;
      issued      <= 13'd0;
    end else begin
      if (dut.alloc) begin
        frame_base[alloc_index] <= buf_wr_ptr;
        frame_nb[alloc_index]   <= fe_nb;
        alloc_index             <= alloc_index + 3'd1;
      end
      if (cir_valid) begin
        frame_nt[cir_index] <= cir_nt;
        cir_index           <= cir_index + 3'd1;
      end
      if (blk_admit) issued <= issued + 13'd1;
      if (dut.release_entry) begin
        serve_index <= serve_index + 3'd1;
        issued      <= 13'd0;
      end
    end
  end

  // READER
  // The block buffer reads beat B + k (with B + k + 1 when the rotation is not zero) in
  // the k-th cycle after blk_rd_start, for 64 cycles.
  logic             reading;
  logic [PTR_W-1:0] read_beat;
  logic [      6:0] read_left;
  logic             read_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading   <= 1'b0;
      read_left <= 7'd0;
    end else if (blk_rd_start) begin
      reading   <= 1'b1;
      read_beat <= blk_rd_beat;
      read_left <= 7'd64;
      read_pair <= (blk_rd_rot != 3'd0);
    end else if (reading) begin
      read_beat <= read_beat + PTR_W'(1);
      read_left <= read_left - 7'd1;
      reading   <= (read_left != 7'd1);
    end
  end

  // The oldest beat still to be read: the window of a block issued in this cycle or
  // waiting for its start, else the next beat of the block being read.
  wire [PTR_W-1:0] window_now = dut.window_beat;
  wire             issued_now = dut.issue_block;

  // PROPERTIES
  // Windows start the precursor margin ahead of n_t.
  wire signed [7:0] cut = $signed(frame_nt[serve_index]) - $signed({2'd0, `AGC_CIR_MARGIN});
  wire signed [PTR_W-1:0] nt_beats = PTR_W'(cut >>> 3);
  wire [PTR_W-1:0] expected_beat = frame_base[serve_index] + PTR_W'({issued, 6'd0}) +
      PTR_W'(8) + nt_beats;

  always_comb begin
    if (reset_seen && rst_n) begin
      // a block is issued only when every beat of its window is written and still held
      if (blk_rd_start) begin
        if (BUFFER) assert (PTR_W'(buf_wr_ptr - blk_rd_beat) >= PTR_W'(64 + (blk_rd_rot != 3'd0)));
        if (BUFFER) assert (PTR_W'(buf_wr_ptr - blk_rd_beat) < PTR_W'(BUF_BEATS));
      end

      // a write never lands on a beat that is still to be read
      if (BUFFER && buf_wr_en && issued_now) assert (PTR_W'(buf_wr_ptr - window_now) < PTR_W'(BUF_BEATS));
      if (BUFFER && buf_wr_en && blk_rd_start) assert (PTR_W'(buf_wr_ptr - blk_rd_beat) < PTR_W'(BUF_BEATS));
      if (BUFFER && buf_wr_en && reading) assert (PTR_W'(buf_wr_ptr - read_beat) < PTR_W'(BUF_BEATS));

      // blocks of a frame leave in order from block 0, at most N_B of them
      if (blk_rd_start) begin
        assert (blk_rd_beat == expected_beat);
        assert (blk_rd_rot == cut[2:0]);
        assert (issued < frame_nb[serve_index]);
      end
    end
  end

  // INDUCTION HELPERS
  // The writer keeps behind the start of the next block, whose window starts 3 to 7
  // beats after it.
  wire [PTR_W-1:0] held = buf_wr_ptr - dut.keep_ptr;

  always_comb begin
    if (HELPERS && reset_seen && rst_n) begin
      if (BUFFER) assert (held <= PTR_W'(BUF_BEATS));
      if (dut.state_reg == 2'd1 && dut.tab_count_reg != 4'd0) begin
        assert (PTR_W'(window_now - dut.keep_ptr) >= PTR_W'(3));
        assert (PTR_W'(window_now - dut.keep_ptr) <= PTR_W'(7));
      end
      if (BUFFER && reading) assert (PTR_W'(buf_wr_ptr - read_beat) < PTR_W'(BUF_BEATS));

      // the beats still to be read are written
      if (BUFFER && reading) assert (PTR_W'(buf_wr_ptr - read_beat) >= PTR_W'(read_left) + PTR_W'(read_pair));

      // the reader runs two cycles behind the sequencer's busy count
      assert (read_left <= 7'd64 && reading == (read_left != 7'd0));
      if (blk_rd_start) assert (dut.busy_reg == 7'd63);
      if (dut.busy_reg != 7'd0 && !blk_rd_start) assert (reading && read_left == dut.busy_reg + 7'd2);
      if (dut.busy_reg == 7'd0) assert (read_left <= 7'd2);
      if (issued_now) assert (!blk_rd_start);
      assert (dut.busy_reg <= 7'd63 && dut.gap_reg <= 10'd1);
      assert (!dut.feed_active_reg || dut.feed_count_reg <= 7'd63);
      if (dut.state_reg != 2'd1) assert (dut.busy_reg == 7'd0 && !dut.feed_active_reg && !blk_rd_start);
      if (dut.state_reg != 2'd1) assert (read_left <= 7'd1);
      if (dut.state_reg == 2'd0) assert (read_left == 7'd0);
      if (blk_rd_start) begin
        assert (read_left <= 7'd1 && dut.block_reg != 13'd0);
        assert (blk_rd_beat + PTR_W'(64) == window_now);
        if (BUFFER) assert (held <= PTR_W'(65));
      end
      if (dut.state_reg != 2'd0 && reading && !blk_rd_start) begin
        assert (dut.block_reg != 13'd0);
        assert (read_beat + PTR_W'(read_left) == window_now);
        assert (read_pair == (dut.head_cut[2:0] != 3'd0));
      end
    end
  end

  // Table, descriptor queue and writer against the shadow frames
  localparam int NT_AT = `AGC_NVAR_W + 6 + 120;
  wire [3:0] open_frames = dut.tab_count_reg;
  wire [2:0] writer_slot = dut.wr_entry_reg;
  wire [18:0] written = dut.wr_count_reg;

  always_comb begin
    if (HELPERS && reset_seen && rst_n) begin
      assert (dut.read_ptr_reg == serve_index);
      assert (dut.alloc_ptr_reg == alloc_index);
      assert (open_frames <= 4'(SLOTS));
      assert (3'(open_frames) == 3'(alloc_index - serve_index));
      assert (open_frames != 4'd0 || alloc_index == serve_index);
      assert (3'(dut.desc_count) == 3'(cir_index - serve_index));
      assert (4'(dut.desc_count) + descriptors == open_frames);
      assert (descriptors <= open_frames);
      if (dut.state_reg == 2'd0) assert (dut.block_reg == 13'd0);
      if (dut.state_reg != 2'd0) assert (dut.block_reg <= dut.tab_blocks[serve_index]);
      if (dut.wr_state_reg != 2'd0 && writer_slot == serve_index)
        if (BUFFER) assert (20'(written) <= 20'({dut.block_reg, 6'd0}) + 20'(BUF_BEATS));
      if (BUFFER && dut.wr_state_reg != 2'd0 && writer_slot != serve_index) assert (written <= 19'(held));
      if (dut.state_reg != 2'd0) assert (dut.block_reg == issued + 13'(blk_admit) && open_frames != 4'd0);
      if (dut.state_reg == 2'd0) assert (issued == 13'd0 && !blk_admit);
      if (dut.wr_state_reg == 2'd1) assert (written == 19'd0);
      assert (dut.wr_state_reg != 2'd3);
      if (dut.wr_state_reg != 2'd0) begin
        assert (open_frames != 4'd0);
        assert (dut.wr_last_reg == {frame_nb[writer_slot], 6'd7} && written <= dut.wr_last_reg);
        assert (frame_nb[writer_slot] >= 13'd1 && frame_nb[writer_slot] <= 13'd4096);
        assert ({1'b0, 3'(writer_slot - serve_index)} < open_frames);
        if (BUFFER) assert (PTR_W'(buf_wr_ptr - frame_base[writer_slot]) == PTR_W'(written));
        assert (dut.tab_blocks[writer_slot] == ((written >= 19'd72) ? 13'((written - 19'd8) >> 6) : 13'd0));
      end
      if (dut.state_reg == 2'd1 && dut.block_reg < dut.tab_blocks[serve_index]) begin
        if (BUFFER) assert (held >= PTR_W'(72));
      end
      assert (dut.state_reg != 2'd3);
      if (dut.state_reg != 2'd0) assert (dut.desc_count != 4'd0);

      // both queues as in the flop FIFO proof
      assert (dut.u_desc_fifo.g_flop.u_fifo.count_reg <= 4'd8);
      assert (3'(dut.u_desc_fifo.g_flop.u_fifo.wr_ptr_reg - dut.u_desc_fifo.g_flop.u_fifo.rd_ptr_reg) ==
              dut.u_desc_fifo.g_flop.u_fifo.count_reg[2:0]);
      assert (dut.u_token_fifo.g_flop.u_fifo.count_reg <= 3'd4);
      assert (2'(dut.u_token_fifo.g_flop.u_fifo.wr_ptr_reg - dut.u_token_fifo.g_flop.u_fifo.rd_ptr_reg) ==
              dut.u_token_fifo.g_flop.u_fifo.count_reg[1:0]);
    end
  end

  // Frames lie back to back in descriptor order, from the kept beats up to the writer.
  wire [2:0] last_slot = alloc_index - 3'd1;
  if (1) begin : g_writer
    always_comb begin
      if (HELPERS && reset_seen && rst_n && dut.wr_state_reg != 2'd0) assert (writer_slot == last_slot);
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    localparam int NEXT = (slot + 1) % SLOTS;
    wire [2:0] place = 3'(slot) - serve_index;
    wire live = {1'b0, place} < open_frames;
    wire head = live && (place == 3'd0);
    wire later = live && (place != 3'd0);
    wire next_live = live && ({1'b0, place} + 4'd1 < open_frames);
    logic [18:0] frame_written;  // beats written for the frame
    wire [PTR_W-1:0] frame_end = frame_base[slot] + PTR_W'(frame_written);
    wire [PTR_W-1:0] end_offset = frame_end - dut.keep_ptr;
    wire [PTR_W-1:0] base_offset = frame_base[slot] - dut.keep_ptr;

    always_ff @(posedge clk) begin
      if (dut.alloc && alloc_index == 3'(slot)) frame_written <= 19'd0;
      else if (buf_wr_en && writer_slot == 3'(slot)) frame_written <= frame_written + 19'd1;
    end

    always_comb begin
      if (HELPERS && reset_seen && rst_n && live) begin
        assert (dut.tab_base[slot] == frame_base[slot]);
        assert (frame_nb[slot] >= 13'd1 && frame_nb[slot] <= 13'd4096);
        assert (frame_written <= {frame_nb[slot], 6'd8});
        assert (dut.tab_blocks[slot] == ((frame_written >= 19'd72) ? 13'((frame_written - 19'd8) >> 6) : 13'd0));
        if (BUFFER) assert (end_offset <= held);
        if (BUFFER && next_live) assert (frame_base[NEXT] == frame_end);
        if (BUFFER && 3'(slot) == last_slot) assert (frame_end == buf_wr_ptr);
        if (dut.wr_state_reg != 2'd0 && writer_slot == 3'(slot)) assert (frame_written == written);
      end
      if (HELPERS && reset_seen && rst_n && head) begin
        if (BUFFER) assert (20'({dut.block_reg, 6'd0}) <= 20'(frame_written));
        if (BUFFER) assert (20'(frame_written) - 20'({dut.block_reg, 6'd0}) == 20'(end_offset));
      end
      if (HELPERS && reset_seen && rst_n && later) begin
        if (BUFFER) assert (20'(frame_written) == 20'(PTR_W'(end_offset - base_offset)));
        if (BUFFER) assert (base_offset <= end_offset);
      end
    end
  end

  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_desc
    wire [2:0] place = 3'(entry) - dut.u_desc_fifo.g_flop.u_fifo.rd_ptr_reg;

    always_comb begin
      if (HELPERS && reset_seen && rst_n && 4'(place) < dut.desc_count) begin
        assert (dut.u_desc_fifo.g_flop.u_fifo.mem[entry][NT_AT+:8] == frame_nt[3'(serve_index + 3'(place))]);
        assert ($signed(frame_nt[3'(serve_index + 3'(place))]) >= -8'sd32);
        assert ($signed(frame_nt[3'(serve_index + 3'(place))]) <= 8'sd0);
      end
    end
  end

  // CREDITS
  logic [9:0] room_before;
  logic [1:0] mod_before;

  always_ff @(posedge clk) begin
    room_before <= eq_room_beats;
    mod_before  <= dut.head_mod;
  end

  always_comb begin
    if (reset_seen && rst_n && blk_admit) begin
      assert (room_before >= 10'(blk_admit_beats));
      assert (blk_admit_beats == ((mod_before == `AGC_MOD_QPSK) ? 6'd14 :
                                  (mod_before == `AGC_MOD_QAM16) ? 6'd28 : 6'd42));
      assert (blk_rd_start);
    end
  end

endmodule

`include "agc_defs.vh"
`include "agc_fold_ratio.vh"

module track_edge_bench #(
    parameter int    NUM_CHAINS = 2,
    parameter string NAME       = "small"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int NC = NUM_CHAINS;
  localparam int NS = NUM_CHAINS;
  localparam int ROUNDS = (NC > 2) ? 2 : 1;
  localparam int ENGINES = NC * NS / ROUNDS;
  localparam int BIN_C_W = `AGC_BIN_C_W;
  localparam int BIN_W = `AGC_BIN_W;
  localparam int MATRIX_W = NC * NS * BIN_C_W;
  localparam int LANE_W = MATRIX_W + 6;
  localparam int H_W = ENGINES * 8 * BIN_C_W;
  localparam int FIELD_W = 40;
  localparam int EXPECT_W = FIELD_W * 4 * NC * NS + 2;
  localparam int FRAME_W = 72 + 16 * NC;
  localparam int SCALE_W = 80 * NC;
  localparam int MAX_FRAMES = 4;
  localparam int MAX_BLOCKS = 16;
  localparam int WORDS = 64;
  localparam int H_LEAD = 26;
  // Issue to the write of word 0: start lag, factor, scale, scaled factor and its rounding,
  // products, rounding, cell, column scaling and output register. Word w of block b must
  // be written after block b - 1 read it (issue + 24 + w at the earliest) and before block
  // b reads it (issue + 88 + w).
  localparam int START_LAG = (NC > 2) ? 12 : 24;
  localparam int LATENCY = START_LAG + 17 + 1 + 2 + 2 + ((NC > 2) ? 50 : 19) + 2;
  localparam int REPORT_LIMIT = 10;

  // VECTORS
  logic [ FRAME_W-1:0] frame_mem   [             MAX_FRAMES];
  logic [     H_W-1:0] h_mem       [MAX_FRAMES*ROUNDS*WORDS];
  logic [        55:0] block_mem   [             MAX_BLOCKS];
  logic [EXPECT_W-1:0] expect_mem  [       MAX_BLOCKS*WORDS];
  logic [        63:0] bound_mem   [       MAX_BLOCKS*WORDS];
  logic [ SCALE_W-1:0] scale_mem   [       MAX_BLOCKS*WORDS];
  logic [        31:0] count_mem   [                      2];
  int                  frame_count;
  int                  block_count;

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) begin
      dir = "build/track";
    end
    $readmemh({dir, "/", NAME, "_edge_frames.hex"}, frame_mem);
    $readmemh({dir, "/", NAME, "_edge_h.hex"}, h_mem);
    $readmemh({dir, "/", NAME, "_edge_blocks.hex"}, block_mem);
    $readmemh({dir, "/", NAME, "_edge_expect.hex"}, expect_mem);
    $readmemh({dir, "/", NAME, "_edge_bound.hex"}, bound_mem);
    $readmemh({dir, "/", NAME, "_edge_scale.hex"}, scale_mem);
    $readmemh({dir, "/", NAME, "_edge_count.hex"}, count_mem);
    frame_count = int'(count_mem[0]);
    block_count = int'(count_mem[1]);
    if (frame_count > MAX_FRAMES || block_count > MAX_BLOCKS)
      $fatal(1, "%s: %0d frames, %0d blocks exceed the memories", NAME, frame_count, block_count);
  end

  // DUT AND FRAME WEIGHT ENGINE
  logic                   frame_start;
  logic [`AGC_NVAR_W-1:0] frame_nvar;
  logic [           15:0] frame_rate;
  logic [      NC*16-1:0] frame_phase;
  // The phase follows the frame start by two cycles, as the starting-phase unit gives it.
  logic                   phase_valid;
  logic [            1:0] phase_due;
  logic [      NC*16-1:0] phase_next;
  logic                   h_valid;
  logic                   h_first;
  logic [        H_W-1:0] h_data;
  logic                   blk_start;
  logic [           15:0] blk_delay;
  logic                   m_valid;
  logic [            5:0] m_addr;
  logic [   2*LANE_W-1:0] m_data;

  agc_fw_track_edge #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS),
      .CIR_ROUNDS (ROUNDS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .frame_nvar (frame_nvar),
      .frame_rate (frame_rate),
      .fold_table (`AGC_DEF_FOLD_TABLE),
      .phase_valid(phase_valid),
      .frame_phase(frame_phase),
      .h_valid    (h_valid),
      .h_first    (h_first),
      .h_data     (h_data),
      .blk_start  (blk_start),
      .blk_delay  (blk_delay),
      .m_valid    (m_valid),
      .m_addr     (m_addr),
      .m_data     (m_data)
  );

  logic                      w_wr_en;
  logic [               5:0] w_wr_addr;
  logic [      8*LANE_W-1:0] w_wr_data;
  logic [NS*`AGC_BETA_W-1:0] beta_inv;
  logic                      beta_ready;

  agc_fw_weights #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS),
      .CIR_ROUNDS (ROUNDS)
  ) u_frame_weights (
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
      .beta_inv   (beta_inv),
      .beta_ready (beta_ready)
  );

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("[%s edge] %s", NAME, text);
    end
  endtask

  // DRIVER
  // Outside their pulses the frame and block inputs carry random values, which the unit
  // must not take. A pulse is driven in the cycle after the one its vector names.
  longint cycle;
  int     next_frame;
  int     next_block;
  int     h_frame;
  int     h_count;
  longint h_at;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      next_frame <= 0;
      next_block <= 0;
      h_frame <= -1;
      h_count <= 0;
      h_at <= -1;
      frame_start <= 1'b0;
      frame_nvar <= '0;
      frame_rate <= '0;
      frame_phase <= '0;
      phase_valid <= 1'b0;
      phase_due <= 2'b00;
      blk_start <= 1'b0;
      blk_delay <= '0;
      h_valid <= 1'b0;
      h_first <= 1'b0;
      h_data <= '0;
    end else begin
      cycle <= cycle + 1;
      frame_start <= 1'b0;
      frame_nvar <= 24'($urandom);
      frame_rate <= 16'($urandom);
      for (int chain = 0; chain < NC; chain++) begin
        frame_phase[16*chain+:16] <= 16'($urandom);
      end
      phase_valid <= 1'b0;
      phase_due   <= {phase_due[0], 1'b0};
      if (phase_due[1]) begin
        phase_valid <= 1'b1;
        frame_phase <= phase_next;
      end
      blk_start <= 1'b0;
      blk_delay <= 16'($urandom);
      h_valid <= 1'b0;
      h_first <= 1'b0;
      h_data <= {H_W{1'b1}};
      if (next_frame < frame_count && longint'(frame_mem[next_frame][31:0]) == cycle) begin
        frame_start <= 1'b1;
        frame_nvar <= frame_mem[next_frame][55:32];
        frame_rate <= frame_mem[next_frame][71:56];
        phase_next <= frame_mem[next_frame][FRAME_W-1:72];
        phase_due <= {phase_due[0], 1'b1};
        h_frame <= next_frame;
        h_count <= 0;
        h_at <= cycle + H_LEAD;
        next_frame <= next_frame + 1;
      end
      if (h_frame >= 0 && cycle >= h_at && h_count < ROUNDS * WORDS) begin
        h_valid <= 1'b1;
        h_first <= (h_count % WORDS) == 0;
        h_data  <= h_mem[h_frame*ROUNDS*WORDS+h_count];
        h_count <= h_count + 1;
      end
      if (next_block < block_count && longint'(block_mem[next_block][31:0]) == cycle) begin
        blk_start  <= 1'b1;
        blk_delay  <= block_mem[next_block][47:32];
        next_block <= next_block + 1;
      end
    end
  end

  // FRAME WEIGHTS OF LANES 1 AND 6
  logic [2*LANE_W-1:0] frame_lanes [MAX_FRAMES][WORDS];
  int                  frame_words;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_words <= 0;
    end else if (w_wr_en) begin
      frame_lanes[frame_words/WORDS][w_wr_addr] <= {
        w_wr_data[6*LANE_W+:LANE_W], w_wr_data[1*LANE_W+:LANE_W]
      };
      frame_words <= frame_words + 1;
    end
  end

  // CHECKER
  logic [2*LANE_W-1:0] edge_lanes    [MAX_BLOCKS*WORDS];
  int                  line;
  real                 worst_ratio;
  int                  edge_checked;
  int                  plain_checked;

  initial begin
    errors = 0;
    line = 0;
    worst_ratio = 0.0;
    edge_checked = 0;
    plain_checked = 0;
  end

  // The scale 2^(16 - shift) is built by halving, because a real power with a variable
  // exponent stops the coverage build in Verilator.
  function automatic real part_value(input logic [BIN_W-1:0] value, input logic [5:0] shift);
    real scale;
    scale = 65536.0;
    for (int step = 0; step < 64; step++) begin
      if (step < shift) scale = scale / 2.0;
    end
    return $itor($signed(value)) * scale;
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      if (line >= block_count * WORDS) begin
        report($sformatf("extra weight word at cycle %0d", cycle));
      end else begin
        int     block;
        int     word;
        longint due;
        block = line / WORDS;
        word  = line % WORDS;
        due   = longint'(block_mem[block][31:0]) + 1 + LATENCY + word;
        if (m_addr != 6'(word) || cycle != due) begin
          report($sformatf(
                 "block %0d word %0d: address %0d at cycle %0d, expected cycle %0d",
                 block,
                 word,
                 m_addr,
                 cycle,
                 due
                 ));
        end
        edge_lanes[line] = m_data;
        for (int slot = 0; slot < 2; slot++) begin
          logic [LANE_W-1:0] lane_word;
          logic [       5:0] shift;
          real               error_sq;
          real               bound;
          lane_word = m_data[slot*LANE_W+:LANE_W];
          shift = lane_word[LANE_W-1-:6];
          error_sq = 0.0;
          for (int stream = 0; stream < NS; stream++) begin
            for (int chain = 0; chain < NC; chain++) begin
              int  entry;
              int  at;
              real got_re;
              real got_im;
              real want_re;
              real want_im;
              entry = stream * NC + chain;
              at = (slot * NS * NC + stream * NC + chain) * 2;
              got_re = part_value(lane_word[entry*BIN_C_W+:BIN_W], shift);
              got_im = part_value(lane_word[entry*BIN_C_W+BIN_W+:BIN_W], shift);
              want_re = $itor($signed(expect_mem[line][FIELD_W*at+:FIELD_W]));
              want_im = $itor($signed(expect_mem[line][FIELD_W*(at+1)+:FIELD_W]));
              error_sq += (got_re - want_re) ** 2 + (got_im - want_im) ** 2;
            end
          end
          bound = $itor(bound_mem[line][32*slot+:32]);
          if (expect_mem[line][EXPECT_W-2+slot]) begin
            edge_checked++;
          end else begin
            plain_checked++;
          end
          if (error_sq > bound * bound) begin
            report($sformatf(
                   "block %0d word %0d lane %0d: error %.1f against a bound of %.1f (2^-28 W)",
                   block,
                   word,
                   (slot == 0) ? 1 : 6,
                   $sqrt(
                       error_sq
                   ),
                   bound
                   ));
          end else if (error_sq / (bound * bound) > worst_ratio) begin
            worst_ratio = error_sq / (bound * bound);
          end
        end
      end
      line <= line + 1;
    end
  end

  // LANES OUTSIDE THE BAND EDGE
  // They must hold the frame's weights bit for bit, because the apply array takes lanes 1
  // and 6 of every word from this unit.
  task automatic check_plain_lanes();
    for (int index = 0; index < block_count * WORDS; index++) begin
      int frame;
      int word;
      frame = int'(block_mem[index/WORDS][55:48]);
      word  = index % WORDS;
      for (int slot = 0; slot < 2; slot++) begin
        if (!expect_mem[index][EXPECT_W-2+slot] &&
            edge_lanes[index][slot*LANE_W+:LANE_W] != frame_lanes[frame][word][slot*LANE_W+:LANE_W]) begin
          report($sformatf(
                 "block %0d word %0d lane %0d: outside the band edge, differs from the frame's weights",
                 index / WORDS,
                 word,
                 (slot == 0) ? 1 : 6
                 ));
        end
      end
    end
  endtask

  logic checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      checked <= 1'b0;
    end else if (!checked && line >= block_count * WORDS && frame_words >= frame_count * WORDS) begin
      if (edge_checked == 0 || plain_checked == 0) begin
        report("no band-edge or no plain lane was checked");
      end
      check_plain_lanes();
      checked <= 1'b1;
    end
  end

  // DRIFT-NOISE SCALE
  // D of every lane and chain, as the factor gives it one cycle after the factor beat,
  // against the double-precision value. Outside the band edge it must be exactly one.
  int  scale_line;
  real scale_worst;
  int  scale_checked;

  initial begin
    scale_line = 0;
    scale_worst = 0.0;
    scale_checked = 0;
  end

  always @(posedge clk) begin
    if (rst_n && dut.scale_valid_reg) begin
      if (scale_line < block_count * WORDS) begin
        for (int slot = 0; slot < 2 * NC; slot++) begin
          logic [39:0] field;
          real got;
          real want;
          real limit;
          field = scale_mem[scale_line][40*slot+:40];
          got   = $itor(dut.factor_scale[17*slot+:17]) * 16.0;
          want  = $itor(field[23:0]);
          limit = $itor(field[38:24]);
          if (!field[39]) begin
            if (dut.factor_scale[17*slot+:17] != 17'h10000) begin
              report($sformatf("line %0d slot %0d: scale %h outside the band edge", scale_line, slot,
                               dut.factor_scale[17*slot+:17]));
            end
          end else begin
            scale_checked++;
            if ((got - want) > limit || (want - got) > limit) begin
              report($sformatf("line %0d slot %0d: scale %.0f, expected %.0f within %.0f (2^-20)", scale_line,
                               slot, got, want, limit));
            end else if ((got - want) / limit > scale_worst) begin
              scale_worst = (got - want) / limit;
            end else if ((want - got) / limit > scale_worst) begin
              scale_worst = (want - got) / limit;
            end
          end
        end
      end
      scale_line <= scale_line + 1;
    end
  end

  assign done = checked;

  final begin
    $display("[%s edge] %0d band-edge scales, worst error %.3f of its bound", NAME, scale_checked, scale_worst);
    $display(
        "[%s edge] %0d blocks, %0d band-edge and %0d other lanes, worst squared error %.3f of its bound, %0d errors",
        NAME, next_block, edge_checked, plain_checked, worst_ratio, errors);
  end

endmodule

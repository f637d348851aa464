// Unit test of agc_eq_demap against vectors from gen.py.
`include "agc_defs.vh"

module tb_eq_demap;

  localparam int NS = 2;
  localparam int EVENT_W = `AGC_CTX_W + 16 * NS + 8;
  localparam int BINS_W = NS * 288;
  localparam int LLR_LINE_W = 450;
  localparam int REC_LINE_W = 152;
  localparam int TRK_LINE_W = NS * 192;
  localparam int NS4 = 4;
  localparam int TRK4_IN_W = NS4 * 224;
  localparam int TRK4_OUT_W = NS4 * 192;
  localparam int MAX_TRK4_BLOCKS = 64;
  localparam int MAX_VECTORS = 8192;
  localparam int TRK4_FIRST_WORD = 89;  // cycles from the block's first grid beat
  localparam int MAX_EVENTS = 256;
  localparam int MAX_BLOCKS = 256;
  localparam int MAX_BEATS = 4096;
  localparam int MAX_RECORDS = 64;
  localparam int WATCHDOG = 400000;
  localparam int READY_PCT = 75;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic                          eqb_valid;
  logic                          eqb_first;
  logic                          eqb_last;
  logic [ NS*8*`AGC_BIN_C_W-1:0] eqb_bins;
  logic                          eqb_frame_last;
  logic [        `AGC_CTX_W-1:0] eqb_ctx;
  logic [    NS*`AGC_BETA_W-1:0] eqb_beta_inv;
  logic                          term_valid;
  logic [        `AGC_CTX_W-1:0] term_ctx;
  logic                          blk_admit;
  logic [                   5:0] blk_admit_beats;
  logic [                   9:0] eq_room_beats;
  logic                          frame_reserve;
  logic                          term_slot_free;
  logic                          eq_gi_abort;
  logic [                  31:0] eq_gi_abort_frame;
  logic [NS*`AGC_LLR_BEAT_W-1:0] m_axis_llr_tdata;
  logic [                NS-1:0] m_axis_llr_tvalid;
  logic [                NS-1:0] m_axis_llr_tready;
  logic [                NS-1:0] m_axis_llr_tlast;
  logic [                NS-1:0] m_axis_llr_tuser;
  logic                          rec_valid;
  logic [        `AGC_REC_W-1:0] rec_data;
  logic                          trk_valid;
  logic                          trk_first;
  logic                          trk_last;
  logic                          trk_keep;
  logic [             NS*72-1:0] trk_bins;

  agc_eq_demap #(
      .NUM_CHAINS (NS),
      .NUM_STREAMS(NS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .eqb_valid        (eqb_valid),
      .eqb_first        (eqb_first),
      .eqb_last         (eqb_last),
      .eqb_bins         (eqb_bins),
      .eqb_frame_last   (eqb_frame_last),
      .eqb_ctx          (eqb_ctx),
      .eqb_beta_inv     (eqb_beta_inv),
      .term_valid       (term_valid),
      .term_ctx         (term_ctx),
      .blk_admit        (blk_admit),
      .blk_admit_beats  (blk_admit_beats),
      .eq_room_beats    (eq_room_beats),
      .frame_reserve    (frame_reserve),
      .term_slot_free   (term_slot_free),
      .eq_gi_abort      (eq_gi_abort),
      .eq_gi_abort_frame(eq_gi_abort_frame),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .rec_valid        (rec_valid),
      .rec_data         (rec_data),
      .trk_valid        (trk_valid),
      .trk_first        (trk_first),
      .trk_last         (trk_last),
      .trk_keep         (trk_keep),
      .trk_bins         (trk_bins)
  );

  // VECTORS
  logic  [   EVENT_W-1:0] event_mem    [        MAX_EVENTS];
  logic  [    BINS_W-1:0] bins_mem     [     64*MAX_BLOCKS];
  logic  [LLR_LINE_W-1:0] llr_mem_0    [         MAX_BEATS];
  logic  [LLR_LINE_W-1:0] llr_mem_1    [         MAX_BEATS];
  logic  [REC_LINE_W-1:0] rec_mem      [       MAX_RECORDS];
  logic  [          31:0] abort_mem    [       MAX_RECORDS];
  logic  [TRK_LINE_W-1:0] trk_mem      [     64*MAX_BLOCKS];
  logic  [           0:0] keep_mem     [        MAX_BLOCKS];
  logic  [ TRK4_IN_W-1:0] trk4_in_mem  [65*MAX_TRK4_BLOCKS];
  logic  [TRK4_OUT_W-1:0] trk4_out_mem [64*MAX_TRK4_BLOCKS];
  logic  [           0:0] trk4_keep_mem[   MAX_TRK4_BLOCKS];
  logic  [   NS4*192-1:0] trk4_chip_mem[64*MAX_TRK4_BLOCKS];
  logic  [          31:0] cordic_mem   [       MAX_VECTORS];
  logic  [          31:0] count_mem    [                14];
  string                  vec_dir;

  int num_events, num_blocks, num_beats, num_records, num_aborts, llr_tol;
  int trk_frac, trk_latency, trk_ambiguous;
  int trk_words, trk_blocks_in, trk_checks, trk_worst_latency, trk_least_latency;
  real trk_worst_error, trk_worst_bound, trk_worst_ratio, trk_tight_error;
  int trk_tight;
  real trk_least_bound = 1.0e9;
  longint block_start_cycle[MAX_BLOCKS];
  int trk4_blocks, cordic_vectors, shift_lsb;
  real table_lsb, steps_lsb;
  bit trk4_done, table_done, vector_done;
  int errors, cycles;
  int beats_seen[NS];
  int records_seen, aborts_seen;
  int value_checks, hard_checks, value_max_diff;
  bit driving_done;
  longint last_block0_cycle, first_llr_cycle;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  initial begin
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = "build/h5/vec";
    $readmemh({vec_dir, "/counts.hex"}, count_mem);
    $readmemh({vec_dir, "/events.hex"}, event_mem);
    $readmemh({vec_dir, "/bins.hex"}, bins_mem);
    $readmemh({vec_dir, "/llr_s0.hex"}, llr_mem_0);
    $readmemh({vec_dir, "/llr_s1.hex"}, llr_mem_1);
    $readmemh({vec_dir, "/records.hex"}, rec_mem);
    $readmemh({vec_dir, "/aborts.hex"}, abort_mem);
    $readmemh({vec_dir, "/trk.hex"}, trk_mem);
    $readmemh({vec_dir, "/trk_keep.hex"}, keep_mem);
    $readmemh({vec_dir, "/trk4_in.hex"}, trk4_in_mem);
    $readmemh({vec_dir, "/trk4_out.hex"}, trk4_out_mem);
    $readmemh({vec_dir, "/trk4_keep.hex"}, trk4_keep_mem);
    $readmemh({vec_dir, "/trk4_chips.hex"}, trk4_chip_mem);
    $readmemh({vec_dir, "/cordic_in.hex"}, cordic_mem);
    num_events     = count_mem[0];
    num_blocks     = count_mem[1];
    num_beats      = count_mem[2];
    num_records    = count_mem[3];
    num_aborts     = count_mem[4];
    llr_tol        = count_mem[5];
    trk_frac       = count_mem[6];
    trk_latency    = count_mem[7];
    trk_ambiguous  = count_mem[8];
    trk4_blocks    = count_mem[9];
    cordic_vectors = count_mem[10];
    table_lsb      = count_mem[11] / 1000.0;
    steps_lsb      = count_mem[12] / 1000.0;
    shift_lsb      = count_mem[13];
  end

  // BLOCK AND TOKEN DRIVER, ACTING AS THE FORWARD SIDE
  initial begin
    int block_index;
    logic [EVENT_W-1:0] ev;
    logic [7:0] flags;
    int beats;
    eqb_valid = 0;
    eqb_first = 0;
    eqb_last = 0;
    eqb_bins = '0;
    eqb_frame_last = 0;
    eqb_ctx = '0;
    eqb_beta_inv = '0;
    term_valid = 0;
    term_ctx = '0;
    blk_admit = 0;
    blk_admit_beats = 0;
    frame_reserve = 0;
    driving_done = 0;
    last_block0_cycle = -1;
    first_llr_cycle = -1;
    block_index = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    for (int e = 0; e < num_events; e++) begin
      ev = event_mem[e];
      flags = ev[7:0];
      if (flags[2]) begin
        // Half of the frames start after an idle gap around the point where block 0 may
        // take the short delay line, so both delays and the boundary between them are hit.
        if ($urandom_range(0, 1) == 0) repeat ($urandom_range(16, 40)) @(posedge clk);
        while (!term_slot_free) @(posedge clk);
        frame_reserve <= 1'b1;
        @(posedge clk);
        frame_reserve <= 1'b0;
      end
      if (flags[0]) begin
        beats = 14 * (flags[5:4]);
        while (eq_room_beats < beats) @(posedge clk);
        blk_admit <= 1'b1;
        blk_admit_beats <= beats[5:0];
        @(posedge clk);
        blk_admit <= 1'b0;
        for (int b = 0; b < 64; b++) begin
          eqb_valid <= 1'b1;
          eqb_first <= (b == 0);
          eqb_last <= (b == 63);
          eqb_bins <= bins_mem[64*block_index+b];
          eqb_frame_last <= (b == 0) ? flags[1] : 1'bx;
          eqb_ctx <= (b == 0) ? ev[EVENT_W-1-:`AGC_CTX_W] : 'x;
          eqb_beta_inv <= (b == 63) ? ev[8+:16*NS] : 'x;
          @(posedge clk);
          if (b == 0) block_start_cycle[block_index] = cycles;
          if (b == 63 && e == 0) last_block0_cycle = cycles;
        end
        eqb_valid <= 1'b0;
        eqb_first <= 1'b0;
        eqb_last  <= 1'b0;
        block_index++;
      end else begin
        term_valid <= 1'b1;
        term_ctx   <= ev[EVENT_W-1-:`AGC_CTX_W];
        @(posedge clk);
        term_valid <= 1'b0;
      end
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 6)) @(posedge clk);
    end
    driving_done = 1;
  end

  // LLR SINK WITH RANDOM READY AND STALL BURSTS
  always @(posedge clk) begin
    cycles <= cycles + 1;
    for (int s = 0; s < NS; s++) begin
      if (!rst_n) m_axis_llr_tready[s] <= 1'b0;
      else if ((cycles % 1500) >= 1380) m_axis_llr_tready[s] <= 1'b0;
      else m_axis_llr_tready[s] <= ($urandom_range(0, 99) < READY_PCT);
    end
  end

  // LLR CHECK
  always @(posedge clk) begin
    if (rst_n && m_axis_llr_tvalid[0] && first_llr_cycle < 0) first_llr_cycle = cycles;
    if (rst_n) begin
      for (int s = 0; s < NS; s++) begin
        if (m_axis_llr_tvalid[s] && m_axis_llr_tready[s]) begin
          logic [LLR_LINE_W-1:0] line;
          if (beats_seen[s] >= num_beats) begin
            fail($sformatf("stream %0d: extra beat", s));
          end else begin
            line = (s == 0) ? llr_mem_0[beats_seen[s]] : llr_mem_1[beats_seen[s]];
            if (m_axis_llr_tlast[s] !== line[449] || m_axis_llr_tuser[s] !== line[448]) begin
              fail($sformatf(
                   "stream %0d beat %0d: tlast %b tuser %b, expected %b %b",
                   s,
                   beats_seen[s],
                   m_axis_llr_tlast[s],
                   m_axis_llr_tuser[s],
                   line[449],
                   line[448]
                   ));
            end
            for (int i = 0; i < 64; i++) begin
              int got, want, diff;
              got  = $signed(m_axis_llr_tdata[384*s+6*i+:6]);
              want = $signed(line[6*i+:6]);
              diff = (got > want) ? got - want : want - got;
              value_checks++;
              if (diff > value_max_diff) value_max_diff = diff;
              if (diff > llr_tol) begin
                fail($sformatf(
                     "stream %0d beat %0d slot %0d: LLR %0d, expected %0d",
                     s,
                     beats_seen[s],
                     i,
                     got,
                     want
                     ));
              end
              if (line[384+i]) begin
                hard_checks++;
                if (m_axis_llr_tdata[384*s+6*i+5] !== line[6*i+5]) begin
                  fail($sformatf(
                       "stream %0d beat %0d slot %0d: hard decision differs", s, beats_seen[s], i));
                end
              end
            end
          end
          beats_seen[s]++;
        end
      end
    end
  end

  // RECORD AND ABORT CHECK
  always @(posedge clk) begin
    if (rst_n && rec_valid) begin
      if (records_seen >= num_records) begin
        fail("extra record");
      end else begin
        logic [REC_LINE_W-1:0] want;
        int tol;
        want = rec_mem[records_seen];
        tol  = want[151:136];
        if (rec_data[`AGC_REC_FRAME_NUM] !== want[31:0])
          fail($sformatf("record %0d: frame", records_seen));
        if (rec_data[`AGC_REC_ERROR] !== want[39:32])
          fail($sformatf(
               "record %0d: error %0d, expected %0d",
               records_seen,
               rec_data[`AGC_REC_ERROR],
               want[39:32]
               ));
        if (rec_data[`AGC_REC_WARN] !== want[47:40])
          fail(
              $sformatf(
              "record %0d: warn %b, expected %b", records_seen, rec_data[`AGC_REC_WARN], want[47:40]
              ));
        if (rec_data[`AGC_REC_BLOCKS] !== want[60:48])
          fail($sformatf(
               "record %0d: blocks %0d, expected %0d",
               records_seen,
               rec_data[`AGC_REC_BLOCKS],
               want[60:48]
               ));
        if (rec_data[`AGC_REC_MISSED_GI] !== want[71:64])
          fail($sformatf(
               "record %0d: missed %0d, expected %0d",
               records_seen,
               rec_data[`AGC_REC_MISSED_GI],
               want[71:64]
               ));
        if (rec_data[`AGC_REC_START_IDX] !== 32'h1234 || rec_data[`AGC_REC_MAIN_TONE] !== 64'hABCD)
          fail($sformatf("record %0d: descriptor fields", records_seen));
        for (int s = 0; s < NS; s++) begin
          int got, exp_snr;
          got = $signed(rec_data[320+16*s+:16]);
          exp_snr = $signed(want[72+16*s+:16]);
          if (got - exp_snr > tol || exp_snr - got > tol)
            fail(
                $sformatf(
                "record %0d stream %0d: SNR %0d, expected %0d (Q8.8)", records_seen, s, got, exp_snr
                ));
        end
      end
      records_seen++;
    end
    if (rst_n && eq_gi_abort) begin
      if (aborts_seen >= num_aborts || eq_gi_abort_frame !== abort_mem[aborts_seen])
        fail($sformatf("unexpected GI abort of frame %0d", eq_gi_abort_frame));
      aborts_seen++;
    end
  end

  // TRACKER BINS
  // Every block that enters leaves as 64 words in order. Each lane must lie within the
  // bound that gen.py derived for its bin, word 63 must leave within trk_latency cycles
  // of the block's first input beat, and trk_keep must mark the delivered blocks.
  always @(posedge clk) begin
    if (rst_n && eqb_valid && eqb_first) trk_blocks_in++;
    if (rst_n && trk_valid) begin
      int block, word;
      logic [TRK_LINE_W-1:0] line;
      block = trk_words / 64;
      word  = trk_words % 64;
      if (block >= num_blocks) begin
        fail("tracker: extra word");
      end else begin
        line = trk_mem[trk_words];
        if (trk_first !== (word == 0) || trk_last !== (word == 63))
          fail($sformatf(
               "tracker block %0d word %0d: first %b last %b", block, word, trk_first, trk_last));
        if (trk_first && trk_keep !== keep_mem[block][0])
          fail($sformatf(
               "tracker block %0d: keep %b, expected %b", block, trk_keep, keep_mem[block][0]));
        if (block >= trk_blocks_in) fail($sformatf("tracker block %0d before its input", block));
        for (int lane = 0; lane < 2 * NS; lane++) begin
          int got_i, got_q, want_i, want_q, limit;
          real err_i, err_q;
          got_i  = $signed(trk_bins[36*lane+:18]);
          got_q  = $signed(trk_bins[36*lane+18+:18]);
          want_i = $signed(line[96*lane+:32]);
          want_q = $signed(line[96*lane+32+:32]);
          limit  = line[96*lane+64+:32];
          err_i  = (got_i * trk_frac - want_i) / real'(trk_frac);
          err_q  = (got_q * trk_frac - want_q) / real'(trk_frac);
          if (err_i < 0) err_i = -err_i;
          if (err_q < 0) err_q = -err_q;
          trk_checks++;
          if (limit < trk_least_bound * trk_frac) trk_least_bound = limit / real'(trk_frac);
          if (limit < 100 * trk_frac) begin
            trk_tight++;
            if (err_i > trk_tight_error) trk_tight_error = err_i;
            if (err_q > trk_tight_error) trk_tight_error = err_q;
          end
          if (err_i > trk_worst_error || err_q > trk_worst_error) begin
            trk_worst_error = (err_i > err_q) ? err_i : err_q;
            trk_worst_bound = limit / real'(trk_frac);
          end
          if (err_i * trk_frac / limit > trk_worst_ratio)
            trk_worst_ratio = err_i * trk_frac / limit;
          if (err_q * trk_frac / limit > trk_worst_ratio)
            trk_worst_ratio = err_q * trk_frac / limit;
          if (err_i * trk_frac > limit || err_q * trk_frac > limit)
            fail($sformatf(
                 "tracker block %0d word %0d lane %0d: bin %0d %0d, expected %0.2f %0.2f within %0.2f",
                 block,
                 word,
                 lane,
                 got_i,
                 got_q,
                 want_i / real'(trk_frac),
                 want_q / real'(trk_frac),
                 limit / real'(trk_frac)
                 ));
        end
        if (trk_last) begin
          int latency;
          latency = int'(cycles - block_start_cycle[block]);
          if (latency > trk_worst_latency) trk_worst_latency = latency;
          if (trk_least_latency == 0 || latency < trk_least_latency) trk_least_latency = latency;
          if (latency > trk_latency)
            fail($sformatf(
                 "tracker block %0d: word 63 %0d cycles after its first bin", block, latency));
        end
      end
      trk_words++;
    end
  end

  // TRACKER UNIT OF FOUR STREAMS, DRIVEN WITH GRID VALUES
  // The unit of the large build takes u, the GI angle and the keep flag straight from
  // the vectors, so its bins are checked without the loop and the model's samples.
  logic               t4_valid;
  logic               t4_first;
  logic [        1:0] t4_mod;
  logic [       63:0] t4_seq;
  logic [NS4*224-1:0] t4_u;
  logic               t4_angle_valid;
  logic [ NS4*16-1:0] t4_angle;
  logic               t4_done;
  logic               t4_keep_in;
  logic               t4_out_valid;
  logic               t4_out_first;
  logic               t4_out_last;
  logic               t4_out_keep;
  logic [ NS4*72-1:0] t4_bins;
  int t4_words, t4_checks, t4_starts_seen, t4_chip_beats;
  real t4_worst_error, t4_worst_ratio;
  longint t4_start_cycle[MAX_TRK4_BLOCKS];

  agc_eq_track #(
      .NUM_STREAMS(NS4)
  ) u_track4 (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (t4_valid),
      .in_first      (t4_first),
      .in_mod        (t4_mod),
      .in_gi_seq     (t4_seq),
      .in_u          (t4_u),
      .gi_angle_valid(t4_angle_valid),
      .gi_angle      (t4_angle),
      .blk_done      (t4_done),
      .blk_keep      (t4_keep_in),
      .trk_valid     (t4_out_valid),
      .trk_first     (t4_out_first),
      .trk_last      (t4_out_last),
      .trk_keep      (t4_out_keep),
      .trk_bins      (t4_bins)
  );

  initial begin
    logic [TRK4_IN_W-1:0] header;
    int gap, angle_at, done_at;
    t4_valid = 0;
    t4_first = 0;
    t4_mod = 0;
    t4_seq = 'x;
    t4_u = 'x;
    t4_angle_valid = 0;
    t4_angle = 'x;
    t4_done = 0;
    t4_keep_in = 'x;
    wait (rst_n);
    repeat (3) @(posedge clk);
    for (int b = 0; b < trk4_blocks; b++) begin
      header = trk4_in_mem[65*b];
      gap = header[7:3];
      angle_at = header[15:8];
      done_at = header[23:16];
      // A block that follows at once must not also see the idle values in its first cycle.
      if (gap > 0) begin
        t4_valid <= 1'b0;
        t4_first <= 1'b0;
        t4_angle_valid <= 1'b0;
        t4_done <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      for (int beat = 0; beat < 64; beat++) begin
        t4_valid <= 1'b1;
        t4_first <= (beat == 0);
        t4_mod <= header[1:0];
        t4_seq <= (beat == 0) ? header[24+:64] : 'x;
        t4_u <= trk4_in_mem[65*b+1+beat];
        t4_angle_valid <= (beat == angle_at);
        t4_angle <= (beat == angle_at) ? header[88+:NS4*16] : 'x;
        t4_done <= (beat == done_at);
        t4_keep_in <= (beat == done_at) ? header[2] : 1'bx;
        @(posedge clk);
        if (beat == 0) t4_start_cycle[b] = cycles;
      end
    end
    t4_valid <= 1'b0;
    t4_first <= 1'b0;
    t4_angle_valid <= 1'b0;
    t4_done <= 1'b0;
    repeat (200) @(posedge clk);
    trk4_done = 1;
  end

  always @(posedge clk) begin
    if (rst_n && t4_out_valid) begin
      int block, word;
      logic [TRK4_OUT_W-1:0] line;
      block = t4_words / 64;
      word  = t4_words % 64;
      if (block >= trk4_blocks) begin
        fail("tracker of four streams: extra word");
      end else begin
        line = trk4_out_mem[t4_words];
        if (t4_out_first !== (word == 0) || t4_out_last !== (word == 63))
          fail($sformatf("tracker of four streams, block %0d word %0d: first or last", block, word
               ));
        if (t4_out_first && t4_out_keep !== trk4_keep_mem[block][0])
          fail($sformatf("tracker of four streams, block %0d: keep %b", block, t4_out_keep));
        if (int'(cycles - t4_start_cycle[block]) != TRK4_FIRST_WORD + word)
          fail($sformatf(
               "tracker of four streams, block %0d word %0d: %0d cycles after the first beat",
               block,
               word,
               cycles - t4_start_cycle[block]
               ));
        for (int lane = 0; lane < 2 * NS4; lane++) begin
          int got_i, got_q, want_i, want_q, limit;
          real err_i, err_q;
          got_i  = $signed(t4_bins[36*lane+:18]);
          got_q  = $signed(t4_bins[36*lane+18+:18]);
          want_i = $signed(line[96*lane+:32]);
          want_q = $signed(line[96*lane+32+:32]);
          limit  = line[96*lane+64+:32];
          err_i  = (got_i * trk_frac - want_i) / real'(trk_frac);
          err_q  = (got_q * trk_frac - want_q) / real'(trk_frac);
          if (err_i < 0) err_i = -err_i;
          if (err_q < 0) err_q = -err_q;
          t4_checks++;
          if (err_i > t4_worst_error) t4_worst_error = err_i;
          if (err_q > t4_worst_error) t4_worst_error = err_q;
          if (err_i * trk_frac / limit > t4_worst_ratio) t4_worst_ratio = err_i * trk_frac / limit;
          if (err_q * trk_frac / limit > t4_worst_ratio) t4_worst_ratio = err_q * trk_frac / limit;
          if (err_i * trk_frac > limit || err_q * trk_frac > limit)
            fail($sformatf(
                 "tracker of four streams, block %0d word %0d lane %0d: bin %0d %0d, expected %0.2f %0.2f within %0.2f",
                 block,
                 word,
                 lane,
                 got_i,
                 got_q,
                 want_i / real'(trk_frac),
                 want_q / real'(trk_frac),
                 limit / real'(trk_frac)
                 ));
        end
      end
      t4_words++;
    end
  end

  // The chips of the four-stream unit follow the chip table exactly, so they are compared
  // bit for bit as they enter the engines.
  always @(posedge clk) begin
    if (rst_n && u_track4.chip_valid_reg) begin
      if (t4_chip_beats >= 64 * trk4_blocks) begin
        fail("tracker of four streams: extra chip beat");
      end else if (u_track4.chips !== trk4_chip_mem[t4_chip_beats]) begin
        fail($sformatf(
             "tracker of four streams, block %0d beat %0d: chips differ",
             t4_chip_beats / 64,
             t4_chip_beats % 64
             ));
      end
      t4_chip_beats++;
    end
  end

  // CORDIC FIGURES OF THE BOUND
  // Every phase goes through the rotating CORDIC, and the vectoring CORDIC gets inputs
  // over the range of c >> 6, so the figures that gen.py assumes are checked here.
  logic        cr_valid;
  logic [15:0] cr_z;
  logic        cr_out_valid;
  logic [15:0] cr_cos;
  logic [15:0] cr_sin;
  logic [15:0] cr_z_unused;
  logic        cv_valid;
  logic [15:0] cv_x;
  logic [15:0] cv_y;
  logic        cv_out_valid;
  logic [15:0] cv_angle;
  logic [15:0] cv_x_unused;
  logic [15:0] cv_y_unused;
  int cr_seen, cv_seen;
  real cr_worst, cv_worst_ratio;

  agc_eq_cordic #(
      .VECTORING(0)
  ) u_table_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cr_valid),
      .in_x     (16'd9949),
      .in_y     (16'd0),
      .in_z     (cr_z),
      .out_valid(cr_out_valid),
      .out_x    (cr_cos),
      .out_y    (cr_sin),
      .out_z    (cr_z_unused)
  );

  agc_eq_cordic #(
      .VECTORING(1)
  ) u_angle_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cv_valid),
      .in_x     (cv_x),
      .in_y     (cv_y),
      .in_z     (16'd0),
      .out_valid(cv_out_valid),
      .out_x    (cv_x_unused),
      .out_y    (cv_y_unused),
      .out_z    (cv_angle)
  );

  initial begin
    cr_valid = 0;
    cr_z = 0;
    cv_valid = 0;
    cv_x = 0;
    cv_y = 0;
    wait (rst_n);
    @(posedge clk);
    for (int a = 0; a < 65536; a++) begin
      cr_valid <= 1'b1;
      cr_z <= a[15:0];
      cv_valid <= (a < cordic_vectors);
      cv_x <= cordic_mem[a%MAX_VECTORS][31:16];
      cv_y <= cordic_mem[a%MAX_VECTORS][15:0];
      @(posedge clk);
    end
    cr_valid <= 1'b0;
    cv_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && cr_out_valid) begin
      real turn, err;
      turn = 2.0 * 3.14159265358979 * cr_seen / 65536.0;
      err = $sqrt(
          ($signed(
              cr_cos
          ) - 16384.0 * $cos(
              turn
          )) ** 2 + ($signed(
              cr_sin
          ) - 16384.0 * $sin(
              turn
          )) ** 2
      );
      if (err > cr_worst) cr_worst = err;
      if (err > table_lsb)
        fail($sformatf("rotating CORDIC at phase %0d: error %0.2f LSB", cr_seen, err));
      cr_seen++;
      if (cr_seen == 65536) table_done = 1;
    end
    if (rst_n && cv_out_valid) begin
      real x, y, radius, want, diff, limit;
      x = $signed(cordic_mem[cv_seen][31:16]);
      y = $signed(cordic_mem[cv_seen][15:0]);
      radius = $sqrt(x * x + y * y);
      want = $atan2(y, x) / (2.0 * 3.14159265358979) * 65536.0;
      diff = $signed(cv_angle) - want;
      if (diff > 32768.0) diff -= 65536.0;
      if (diff < -32768.0) diff += 65536.0;
      if (diff < 0) diff = -diff;
      limit = steps_lsb + shift_lsb / radius;
      if (diff / limit > cv_worst_ratio) cv_worst_ratio = diff / limit;
      if (diff > limit)
        fail($sformatf(
             "vectoring CORDIC at (%0.0f, %0.0f): error %0.2f LSB over %0.2f", x, y, diff, limit));
      cv_seen++;
      if (cv_seen == cordic_vectors) vector_done = 1;
    end
  end

  // END AND WATCHDOG
  initial begin
    wait (rst_n);
    while (!(driving_done && records_seen >= num_records && beats_seen[0] >= num_beats
             && beats_seen[NS-1] >= num_beats && trk4_done && table_done && vector_done)) begin
      @(posedge clk);
      if (cycles > WATCHDOG) begin
        $display("FAIL eq_demap: watchdog, beats %0d/%0d records %0d/%0d", beats_seen[0],
                 num_beats, records_seen, num_records);
        $fatal(1, "watchdog");
      end
    end
    repeat (200) @(posedge clk);
    if (aborts_seen != num_aborts)
      fail($sformatf("GI aborts %0d, expected %0d", aborts_seen, num_aborts));
    if (m_axis_llr_tvalid != '0) fail("beats left in the output FIFOs");
    if (trk_words != 64 * num_blocks || trk_blocks_in != num_blocks)
      fail($sformatf(
           "tracker: %0d words for %0d blocks in, expected %0d blocks",
           trk_words,
           trk_blocks_in,
           num_blocks
           ));
    $display(
        "eq_demap: %0d beats per stream, %0d records, %0d LLR values (max diff %0d), %0d hard decisions",
        num_beats, records_seen, value_checks, value_max_diff, hard_checks);
    $display("eq_demap: first LLR %0d cycles after the last bin of block 0",
             first_llr_cycle - last_block0_cycle);
    $display(
        "eq_demap: tracker %0d blocks, %0d bins, worst error %0.2f LSB (bound %0.2f), worst error/bound %0.3f, latency %0d to %0d, %0d ambiguous axes",
        trk_words / 64, trk_checks, trk_worst_error, trk_worst_bound, trk_worst_ratio,
        trk_least_latency, trk_worst_latency, trk_ambiguous);
    $display(
        "eq_demap: tracker %0d bins with a bound below 100 LSB, worst error %0.2f LSB, least bound %0.2f LSB",
        trk_tight, trk_tight_error, trk_least_bound);
    if (t4_chip_beats != 64 * trk4_blocks)
      fail($sformatf("tracker of four streams: %0d chip beats", t4_chip_beats));
    if (t4_words != 64 * trk4_blocks)
      fail($sformatf("tracker of four streams: %0d words for %0d blocks", t4_words, trk4_blocks));
    $display(
        "eq_demap: tracker of four streams %0d blocks, %0d bins, worst error %0.2f LSB, worst error/bound %0.3f",
        t4_words / 64, t4_checks, t4_worst_error, t4_worst_ratio);
    $display(
        "eq_demap: rotating CORDIC worst %0.2f LSB over 65536 phases, vectoring CORDIC worst error/bound %0.3f over %0d inputs",
        cr_worst, cv_worst_ratio, cv_seen);
    if (errors == 0) $display("PASS eq_demap");
    else $display("FAIL eq_demap: %0d errors", errors);
    $finish;
  end

endmodule

`timescale 1ns / 1ps
`include "agc_defs.vh"

module agc_llr_sink #(
    parameter int STREAM = 0
) (
    input  logic                        clk,
    input  logic                        in_reset,
    input  logic                        enable,         // configuration loaded
    input  logic                        compare,        // outputs from here on are expected
    input  int                          seed,
    input  int                          ready_pct,
    input  int                          stall_period,
    input  int                          stall_len,
    input  int                          exact,          // 1 every beat, 2 block by block, 0 BER only
    input  int                          expected_beats,

    input  logic [`AGC_LLR_BEAT_W-1:0]  tdata,
    input  logic                        tvalid,
    output logic                        tready,
    input  logic                        tlast,
    input  logic                        tuser,

    output int                          beats,          // compared beats
    output int                          beats_ignored,  // accepted before compare
    output int                          frames,
    output longint                      bit_errors,
    output longint                      bits,
    output int                          mismatches,
    output longint                      model_bit_errors,
    output int                          bounded_blocks, // blocks compared by count
    output longint                      bounded_bit_errors,
    output int                          bound_misses,
    output int                          marginal_bits,  // marginal decisions of exact blocks
    output longint                      marginal_errors,
    output int                          marginal_limit,
    output logic                        moved           // a beat was accepted this cycle
);
  import agc_tb_pkg::*;

  localparam int SLOTS = `AGC_LLR_PER_BEAT;
  localparam int BY_BLOCK = 2;
  localparam int MARGINAL_PRINTS = 40;

  int unsigned                  prng;
  longint                       cycle;
  int                           fd;
  logic [SLOTS+1:0]             expected;
  logic [SLOTS-1:0]             hard;
  logic [SLOTS-1:0]             differ;
  int                           errors_here;
  int                           errors_exact;   // outside the marginal decisions
  int                           errors_marginal;
  string                        name;

  int                           block_fd;
  int                           block_index;    // within the frame
  int                           block_beats;    // beats left in the block
  int                           block_model;    // model bit errors in the block
  int                           block_limit;
  int                           block_errors;
  int                           trace_fd;       // blocks with bit errors, beside result.txt
  int                           block_marginal; // RTL flips among the block's marginal decisions

  int                           marginal_fd;
  int                           marginal_beat;  // next beat with marginal decisions
  logic [SLOTS-1:0]             marginal_mask;
  logic [SLOTS-1:0]             mask;
  int                           marginal_read;  // marginal decisions read so far
  logic                         marginal_over;
  int                           floor_prints;

  logic                         held;           // valid and not ready last cycle
  logic [`AGC_LLR_BEAT_W+1:0]   held_beat;

  function automatic int draw(int low, int high);
    prng = prng_step(prng);
    return low + int'(prng % (high - low + 1));
  endfunction

  initial begin
    tready        = 1'b0;
    beats         = 0;
    beats_ignored = 0;
    frames        = 0;
    bit_errors    = 0;
    bits          = 0;
    mismatches    = 0;
    model_bit_errors   = 0;
    bounded_blocks     = 0;
    bounded_bit_errors = 0;
    bound_misses       = 0;
    marginal_bits      = 0;
    marginal_errors    = 0;
    marginal_limit     = 0;
    moved         = 1'b0;
    cycle         = 0;
    fd            = 0;
    held          = 1'b0;
    held_beat     = '0;
    name          = $sformatf("llr_s%0d", STREAM);
    block_fd      = 0;
    block_index   = -1;
    block_beats   = 0;
    block_model   = 0;
    block_limit   = 0;
    block_errors  = 0;
    trace_fd      = 0;
    block_marginal = 0;
    marginal_fd   = 0;
    marginal_beat = -1;
    marginal_mask = '0;
    marginal_read = 0;
    marginal_over = 1'b0;
    floor_prints  = 0;
  end

  // BLOCK LIMITS
  // Each llr_blocks line covers one data block or terminator beat: beats, the model's bit
  // errors and the most RTL bit errors that pass, 0 where the block is compared exactly.
  task automatic next_block();
    if (block_fd == 0) begin
      block_fd = $fopen(case_path({"llr_blocks_s", $sformatf("%0d", STREAM), ".txt"}), "r");
      if (block_fd == 0)
        $fatal(1, "cannot open %s", case_path({"llr_blocks_s", $sformatf("%0d", STREAM), ".txt"}));
    end
    block_errors = 0;
    block_marginal = 0;
    block_index++;
    if ($fscanf(block_fd, "%d %d %d", block_beats, block_model, block_limit) != 3) begin
      tb_error(name, $sformatf("llr_blocks_s%0d.txt ends before beat %0d", STREAM, beats));
      block_beats = 1 << 30;
      block_model = 0;
      block_limit = 0;
    end
  endtask

  // MARGINAL DECISIONS
  // llr_marginal starts with the count of marginal decisions and the most RTL flips that
  // pass among them, then holds a beat index and a slot mask per beat that has any.
  task automatic next_marginal();
    int beat;
    marginal_mask = '0;
    if ($fscanf(marginal_fd, "%d %h", beat, marginal_mask) != 2) begin
      marginal_beat = -1;
      return;
    end
    if (beat <= marginal_beat || beat >= expected_beats)
      tb_error(name, $sformatf("llr_marginal_s%0d.txt: beat %0d out of order", STREAM, beat));
    marginal_beat = beat;
    marginal_read += ones(marginal_mask);
  endtask

  task automatic open_marginal();
    string path;
    path = case_path({"llr_marginal_s", $sformatf("%0d", STREAM), ".txt"});
    marginal_fd = $fopen(path, "r");
    if (marginal_fd == 0)
      $fatal(1, "cannot open %s", path);
    if ($fscanf(marginal_fd, "%d %d", marginal_bits, marginal_limit) != 2)
      $fatal(1, "%s has no count line", path);
    next_marginal();
  endtask

  // READY PATTERN
  // tready follows ready_pct in every cycle, and is also dropped for stall_len cycles out of
  // every stall_period, reset or not, so stalls can meet the reset edge.
  // Seed at the first enabled edge as well, because enable can rise before any edge.
  logic seeded = 1'b0;

  always @(posedge clk) begin
    if (enable && !seeded)
      prng = prng_seed(seed, 101 + STREAM);
    seeded = enable;
    if (!enable) begin
      prng  = prng_seed(seed, 101 + STREAM);
      cycle = 0;
      tready <= 1'b0;
    end else begin
      cycle++;
      if (stall_period > 0 && stall_len > 0 && (cycle % longint'(stall_period)) < longint'(stall_len))
        tready <= 1'b0;
      else
        tready <= (draw(0, 99) < ready_pct);
    end
  end

  function automatic int ones(logic [SLOTS-1:0] value);
    int count = 0;
    for (int i = 0; i < SLOTS; i++)
      count += value[i];
    return count;
  endfunction

  task automatic trace_block();
    string path;
    if (trace_fd == 0) begin
      if ($value$plusargs("result=%s", path) && path.len() > 10)
        path = {path.substr(0, path.len() - 11), "block_errors_s", $sformatf("%0d", STREAM), ".txt"};
      else
        path = case_path({"block_errors_s", $sformatf("%0d", STREAM), ".txt"});
      trace_fd = $fopen(path, "w");
      if (trace_fd == 0)
        $fatal(1, "cannot write %s", path);
      $fdisplay(trace_fd, "# frame block model_errors limit rtl_errors marginal_errors");
    end
    $fdisplay(trace_fd, "%0d %0d %0d %0d %0d %0d", frames, block_index, block_model, block_limit, block_errors,
              block_marginal);
  endtask

  // AXI4-STREAM RULES
  always @(posedge clk) begin
    if (in_reset || !enable) begin
      held <= 1'b0;
    end else begin
      if ($isunknown(tvalid))
        tb_error(name, "tvalid unknown outside reset");
      if (tvalid === 1'b1 && tuser === 1'b1 && tlast !== 1'b1)
        tb_error(name, "tuser set on a beat without tlast");
      if (held) begin
        if (tvalid !== 1'b1)
          tb_error(name, "tvalid dropped before the beat was accepted");
        else if ({tlast, tuser, tdata} !== held_beat)
          tb_error(name, "tdata, tlast or tuser changed while the beat waited for tready");
      end
      held      <= tvalid === 1'b1 && tready !== 1'b1;
      held_beat <= {tlast, tuser, tdata};
    end
  end

  // COMPARE
  always @(posedge clk) begin
    moved <= 1'b0;
    if (!in_reset && enable && tvalid === 1'b1 && tready === 1'b1) begin
      moved <= 1'b1;
      if (!compare) begin
        beats_ignored <= beats_ignored + 1;
      end else if (beats >= expected_beats) begin
        beats <= beats + 1;
        tb_error(name, $sformatf("extra beat %0d (tlast %b tuser %b), %0d expected", beats, tlast, tuser,
                                 expected_beats));
      end else begin
        if (fd == 0) begin
          fd = $fopen(case_path({name, ".hex"}), "r");
          if (fd == 0)
            $fatal(1, "cannot open %s", case_path({name, ".hex"}));
        end
        expected = '0;
        if ($fscanf(fd, "%h", expected) != 1)
          tb_error(name, $sformatf("%s.hex ends before beat %0d", name, beats));

        for (int i = 0; i < SLOTS; i++)
          hard[i] = tdata[`AGC_LLR_W*i + `AGC_LLR_W - 1];
        differ      = hard ^ expected[SLOTS-1:0];
        errors_here = $isunknown(hard) ? SLOTS : ones(differ);
        bit_errors <= bit_errors + longint'(errors_here);
        bits       <= bits + longint'(SLOTS);

        mask = '0;
        if (exact == BY_BLOCK) begin
          if (block_beats == 0)
            next_block();
          block_errors += errors_here;
          block_beats--;
          if (marginal_fd == 0)
            open_marginal();
          if (beats == marginal_beat) begin
            mask = marginal_mask;
            next_marginal();
            if (block_limit != 0)
              tb_error(name, $sformatf("beat %0d: marginal decisions in a block compared by count", beats));
          end
        end

        // Flips of marginal decisions are counted against the stream's limit
        errors_exact    = $isunknown(hard) ? SLOTS : ones(differ & ~mask);
        errors_marginal = $isunknown(hard) ? 0 : ones(differ & mask);
        if (errors_marginal != 0) begin
          block_marginal += errors_marginal;
          marginal_errors = marginal_errors + longint'(errors_marginal);
          if (marginal_errors <= MARGINAL_PRINTS)
            $display("%s: beat %0d, %0d marginal decisions flipped (hard bits %h, expected %h, mask %h)", name, beats,
                     errors_marginal, hard, expected[SLOTS-1:0], mask);
          if (marginal_errors > longint'(marginal_limit) && !marginal_over) begin
            marginal_over = 1'b1;
            tb_error(name, $sformatf("beat %0d: %0d flips among the %0d marginal decisions, the limit is %0d", beats,
                                     marginal_errors, marginal_bits, marginal_limit));
          end
        end
        // Trace for floor blocks, which are counted even where the model decodes them
        if (exact == BY_BLOCK && block_limit != 0 && block_model == 0 && errors_here != 0 && floor_prints < MARGINAL_PRINTS) begin
          floor_prints++;
          $display("%s: beat %0d, %0d decisions flipped in a counted block without model errors (hard bits %h, expected %h)",
                   name, beats, errors_here, hard, expected[SLOTS-1:0]);
        end
        if (exact == BY_BLOCK && beats == expected_beats - 1 && (marginal_beat >= 0 || marginal_read != marginal_bits))
          tb_error(name, $sformatf("llr_marginal_s%0d.txt: %0d of %0d marginal decisions met by the last beat", STREAM,
                                   marginal_read, marginal_bits));

        if ({tlast, tuser} !== expected[SLOTS+1:SLOTS]) begin
          mismatches <= mismatches + 1;
          tb_error(name, $sformatf("beat %0d tlast/tuser %b%b, expected %b%b", beats, tlast, tuser,
                                   expected[SLOTS+1], expected[SLOTS]));
        end else if ((exact == 1 || (exact == BY_BLOCK && block_limit == 0)) && errors_exact != 0) begin
          mismatches <= mismatches + 1;
          tb_error(name, $sformatf("beat %0d hard bits %h, expected %h (%0d differ%s)", beats, hard,
                                   expected[SLOTS-1:0], errors_exact, exact == BY_BLOCK ? " above the margin" : ""));
        end

        if (exact == BY_BLOCK && block_beats == 0 && (block_model != 0 || block_errors != 0))
          trace_block();

        // Blocks compared by count
        if (exact == BY_BLOCK && block_beats == 0 && block_limit != 0) begin
          model_bit_errors   <= model_bit_errors + longint'(block_model);
          bounded_blocks     <= bounded_blocks + 1;
          bounded_bit_errors <= bounded_bit_errors + longint'(block_errors);
          if (block_errors > block_limit) begin
            bound_misses <= bound_misses + 1;
            tb_error(name, $sformatf("frame %0d block %0d: %0d bit errors, the model makes %0d, the limit is %0d",
                                     frames, block_index, block_errors, block_model, block_limit));
          end
        end

        if (tlast === 1'b1) begin
          frames <= frames + 1;
          block_index = -1;
        end
        beats <= beats + 1;
      end
    end
  end

  final begin
    if (fd != 0)
      $fclose(fd);
    if (block_fd != 0)
      $fclose(block_fd);
    if (marginal_fd != 0)
      $fclose(marginal_fd);
    if (trace_fd != 0)
      $fclose(trace_fd);
  end

endmodule

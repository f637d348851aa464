`include "agc_defs.vh"

module track_update_bench #(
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
  localparam int CTRL_W = 24 + 16 * NC;
  localparam int H_W = 2 * ENGINES * BIN_C_W;
  localparam int Y_W = NC * 2 * BIN_C_W;
  localparam int X_W = NS * 2 * BIN_C_W;
  localparam int BLOCK_W = 16 * (4 + 3 * NC);
  localparam int MAX_CYCLES = 8192;
  localparam int MAX_BLOCKS = 64;
  localparam int WORDS = 64;
  localparam int LATENCY = 8;
  localparam int PHASE_LAG = 11;
  localparam int REPORT_LIMIT = 10;

  // VECTORS
  logic [     CTRL_W-1:0] ctrl_mem    [      MAX_CYCLES];
  logic [        H_W-1:0] h_mem       [  2*ROUNDS*WORDS];
  logic [        Y_W-1:0] y_mem       [MAX_BLOCKS*WORDS];
  logic [        X_W-1:0] x_mem       [MAX_BLOCKS*WORDS];
  logic [    BLOCK_W-1:0] block_mem   [      MAX_BLOCKS];
  logic [           63:0] step_mem    [ MAX_BLOCKS*NC*9];
  logic [`AGC_FOLD_W-1:0] fold_mem    [               2];
  logic [           31:0] count_mem   [               2];
  int                     cycle_count;
  int                     block_count;

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) begin
      dir = "build/track";
    end
    $readmemh({dir, "/", NAME, "_upd_ctrl.hex"}, ctrl_mem);
    $readmemh({dir, "/", NAME, "_upd_h.hex"}, h_mem);
    $readmemh({dir, "/", NAME, "_upd_y.hex"}, y_mem);
    $readmemh({dir, "/", NAME, "_upd_x.hex"}, x_mem);
    $readmemh({dir, "/", NAME, "_upd_block.hex"}, block_mem);
    $readmemh({dir, "/", NAME, "_upd_step.hex"}, step_mem);
    $readmemh({dir, "/", NAME, "_upd_fold.hex"}, fold_mem);
    $readmemh({dir, "/", NAME, "_upd_count.hex"}, count_mem);
    cycle_count = int'(count_mem[0]);
    block_count = int'(count_mem[1]);
    if (cycle_count > MAX_CYCLES || block_count > MAX_BLOCKS)
      $fatal(1, "%s: %0d cycles, %0d blocks exceed the memories", NAME, cycle_count, block_count);
    if (cycle_count == 0 || block_count == 0)
      $fatal(1, "%s: no decision update vectors in %s", NAME, dir);
  end

  // DUT
  logic                         frame_start;
  logic [      `AGC_FOLD_W-1:0] fold_table;
  logic                         start_valid;
  logic [            NC*16-1:0] start_phase;
  logic                         h_valid;
  logic                         h_first;
  logic [ENGINES*8*BIN_C_W-1:0] h_data;
  logic                         blk_start;
  logic [                 15:0] blk_delay;
  logic                         y_valid;
  logic                         y_first;
  logic [     NC*8*BIN_C_W-1:0] y_data;
  logic                         trk_valid;
  logic                         trk_first;
  logic                         trk_last;
  logic                         trk_keep;
  logic [     NS*2*BIN_C_W-1:0] trk_bins;
  logic                         m_valid;
  logic [            NC*16-1:0] m_phase;

  agc_fw_track_update #(
      .NUM_CHAINS (NC),
      .NUM_STREAMS(NS),
      .CIR_ROUNDS (ROUNDS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .fold_table (fold_table),
      .start_valid(start_valid),
      .start_phase(start_phase),
      .h_valid    (h_valid),
      .h_first    (h_first),
      .h_data     (h_data),
      .blk_start  (blk_start),
      .blk_delay  (blk_delay),
      .y_valid    (y_valid),
      .y_first    (y_first),
      .y_data     (y_data),
      .trk_valid  (trk_valid),
      .trk_first  (trk_first),
      .trk_last   (trk_last),
      .trk_keep   (trk_keep),
      .trk_bins   (trk_bins),
      .m_valid    (m_valid),
      .m_phase    (m_phase)
  );

  task automatic report(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("[%s update] %s", NAME, text);
    end
  endtask

  // RESULTS
  int checked = 0;
  int updates = 0;
  int now = 0;
  real worst = 0.0;
  logic [NC*16-1:0] seen[MAX_BLOCKS];

  // DRIVER
  // Lanes other than 1 and 6 carry random values, and so does every input outside its
  // valid cycles.
  int cycle;
  int h_count;
  int y_count;
  int x_count;
  int issue_cycle[MAX_BLOCKS];
  int issue_count = 0;

  initial begin
    logic [CTRL_W-1:0] entry;
    done        = 1'b0;
    errors      = 0;
    h_count     = 0;
    y_count     = 0;
    x_count     = 0;
    frame_start = 1'b0;
    start_valid = 1'b0;
    h_valid     = 1'b0;
    blk_start   = 1'b0;
    y_valid     = 1'b0;
    trk_valid   = 1'b0;
    fold_table  = fold_mem[0];
    @(posedge rst_n);
    for (cycle = 0; cycle < cycle_count; cycle++) begin
      @(posedge clk);
      entry = ctrl_mem[cycle];
      frame_start <= entry[0];
      start_valid <= entry[1];
      h_valid     <= entry[2];
      blk_start   <= entry[3];
      y_valid     <= entry[4];
      trk_valid   <= entry[5];
      trk_keep    <= entry[5] ? entry[6] : 1'($urandom);
      fold_table  <= fold_mem[entry[7]];
      blk_delay   <= entry[3] ? entry[23:8] : 16'($urandom);
      start_phase <= entry[1] ? entry[24+:16*NC] : {NC{16'($urandom)}};
      for (int i = 0; i < ENGINES * 8; i++) h_data[i*BIN_C_W+:BIN_C_W] <= 36'({$urandom, $urandom});
      for (int i = 0; i < NC * 8; i++) y_data[i*BIN_C_W+:BIN_C_W] <= 36'({$urandom, $urandom});
      for (int i = 0; i < NS * 2; i++) trk_bins[i*BIN_C_W+:BIN_C_W] <= 36'({$urandom, $urandom});
      h_first   <= entry[2] ? (h_count % WORDS == 0) : 1'($urandom);
      y_first   <= entry[4] ? (y_count % WORDS == 0) : 1'($urandom);
      trk_first <= entry[5] ? (x_count % WORDS == 0) : 1'($urandom);
      trk_last  <= entry[5] ? (x_count % WORDS == WORDS - 1) : 1'($urandom);
      if (entry[2]) begin
        for (int e = 0; e < ENGINES; e++) begin
          h_data[(e*8+1)*BIN_C_W+:BIN_C_W] <= h_mem[h_count][e*BIN_C_W+:BIN_C_W];
          h_data[(e*8+6)*BIN_C_W+:BIN_C_W] <= h_mem[h_count][(ENGINES+e)*BIN_C_W+:BIN_C_W];
        end
        h_count++;
      end
      if (entry[4]) begin
        for (int c = 0; c < NC; c++) begin
          y_data[(c*8+1)*BIN_C_W+:BIN_C_W] <= y_mem[y_count][(c*2)*BIN_C_W+:BIN_C_W];
          y_data[(c*8+6)*BIN_C_W+:BIN_C_W] <= y_mem[y_count][(c*2+1)*BIN_C_W+:BIN_C_W];
        end
        y_count++;
      end
      if (entry[5]) begin
        trk_bins <= x_mem[x_count];
        x_count++;
      end
    end
    @(posedge clk);
    frame_start <= 1'b0;
    start_valid <= 1'b0;
    h_valid     <= 1'b0;
    blk_start   <= 1'b0;
    y_valid     <= 1'b0;
    trk_valid   <= 1'b0;
    repeat (20) @(posedge clk);
    if (checked != block_count)
      report($sformatf("%0d of %0d block phases seen", checked, block_count));
    if (x_count != block_count * WORDS) report($sformatf("%0d decision words driven", x_count));
    if (updates == 0) report("no step was checked");
    $display("[%s update] %0d updates checked, worst error %0.3f of its bound, %0d blocks", NAME,
             updates, worst, checked);
    done = 1'b1;
  end

  // CHECKER
  // The step of block u shows as the change from block u + 7's phase to block u + 8's.
  // An updating block's step is compared with NumPy's at the table indices of the base the
  // unit held, and every other block must leave the phase unchanged.
  function automatic logic [15:0] field(input int block, input int index);
    return block_mem[block][index*16+:16];
  endfunction

  always @(posedge clk) begin
    now <= now + 1;
    if (rst_n && blk_start && issue_count < MAX_BLOCKS) begin
      issue_cycle[issue_count] = now;
      issue_count++;
    end
  end

  task automatic check_block(input int k);
    int b;
    int u;
    logic [NC*16-1:0] start;
    logic [NC*16-1:0] prior;
    logic signed [15:0] change;
    logic [9:0] index_start;
    logic [9:0] index_block;
    logic [15:0] turned;
    logic [15:0] delay;
    int d_start;
    int d_block;
    logic [63:0] line;
    real expect_step;
    real bound;
    real miss;
    b = int'(field(k, 0));
    for (int c = 0; c < NC; c++) start[c*16+:16] = field(k, 4 + 2 * NC + c);
    seen[k] = m_phase;
    if (now - issue_cycle[k] != PHASE_LAG)
      report($sformatf("block %0d: phase %0d cycles after the issue", k, now - issue_cycle[k]));
    if (b < LATENCY) begin
      if (m_phase !== start)
        report($sformatf(
               "block %0d (%0d of its frame): %h, not the starting phase %h", k, b, m_phase, start
               ));
      return;
    end
    u = k - LATENCY;
    prior = (b - 1 >= LATENCY) ? seen[k-1] : start;
    delay = field(u, 3);
    for (int c = 0; c < NC; c++) begin
      change = m_phase[c*16+:16] - prior[c*16+:16];
      if (field(u, 2) == 16'd0) begin
        if (change != 0)
          report(
              $sformatf(
              "block %0d chain %0d: block %0d gives no update, phase moved by %0d", k, c, u, change
              ));
        continue;
      end
      index_start = prior[c*16+6+:10];
      turned = prior[c*16+:16] + {delay[13:0], 2'b00};
      index_block = turned[15:6];
      d_start = int'(index_start) - int'(field(u, 4 + c));
      d_block = int'(index_block) - int'(field(u, 4 + NC + c));
      if (d_start > 512) d_start -= 1024;
      if (d_start < -512) d_start += 1024;
      if (d_block > 512) d_block -= 1024;
      if (d_block < -512) d_block += 1024;
      if (d_start > 1 || d_start < -1 || d_block > 1 || d_block < -1) begin
        report($sformatf(
               "block %0d chain %0d: base %h, table indices %0d and %0d off the reference",
               u,
               c,
               prior[c*16+:16],
               d_start,
               d_block
               ));
        continue;
      end
      line = step_mem[(u*NC+c)*9+(d_start+1)*3+(d_block+1)];
      expect_step = real'($signed(line[31:0])) / 256.0;
      bound = real'(line[63:32]) / 256.0;
      miss = real'(change) - expect_step;
      if (miss < 0) miss = -miss;
      if (miss / bound > worst) worst = miss / bound;
      updates++;
      if (miss > bound)
        report($sformatf(
               "block %0d chain %0d: step %0d, NumPy %0.2f, bound %0.2f",
               u,
               c,
               change,
               expect_step,
               bound
               ));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      if (checked >= block_count) begin
        report("a phase without a block");
      end else begin
        check_block(checked);
      end
      checked++;
    end
  end

endmodule

// Decision update of the band-edge tracker's chain phases and the phase of every block's pass.
`include "agc_defs.vh"

module agc_fw_track_update #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2,
    parameter CIR_ROUNDS  = 1
) (
    input wire clk,
    input wire rst_n,

    // Frame settings
    input wire                     frame_start,
    input wire [  `AGC_FOLD_W-1:0] fold_table,
    input wire                     start_valid,
    input wire [NUM_CHAINS*16-1:0] start_phase,  // psi per chain, 2^-16 sample

    // CIR spectra
    input wire                                                        h_valid,
    input wire                                                        h_first,
    input wire [NUM_CHAINS*NUM_STREAMS/CIR_ROUNDS*8*`AGC_BIN_C_W-1:0] h_data,

    // Block issue
    input wire        blk_start,
    input wire [15:0] blk_delay,  // d_b, 2^-14 sample

    // Forward bins as they enter the apply array
    input wire                                 y_valid,
    input wire                                 y_first,
    input wire [NUM_CHAINS*8*`AGC_BIN_C_W-1:0] y_data,

    // Transformed decisions, lanes 1 and 6 of every word
    input wire                                  trk_valid,
    input wire                                  trk_first,
    /* verilator lint_off UNUSEDSIGNAL */  // the word count ends a block, the checker compares
    input wire                                  trk_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                                  trk_keep,
    input wire [NUM_STREAMS*2*`AGC_BIN_C_W-1:0] trk_bins,

    // Phase of the block issued 11 cycles before
    output reg                     m_valid,
    output reg [NUM_CHAINS*16-1:0] m_phase,

    // Frame start
    output wire parity_free  // no block of the frame two before waits for its update
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;
  localparam LANES = `AGC_LANES;
  localparam ENTRIES = NC * NS;
  localparam ENGINES = ENTRIES / CIR_ROUNDS;
  localparam BIN_W = `AGC_BIN_W;
  localparam BIN_C_W = `AGC_BIN_C_W;
  localparam BANK_W = 2 * ENGINES * BIN_C_W;
  localparam Y_WORD_W = NC * 2 * BIN_C_W;
  localparam X_WORD_W = NS * 2 * BIN_C_W;
  localparam R_W = 16;
  localparam SLOTS = 8;
  localparam HISTORY = 16;
  localparam LATENCY = 8;  // blocks from an update to the first pass that uses it
  localparam PHASE_LAG = 11;  // issue to m_valid, the edge unit reads at 12
  localparam TABLE_LAG = 13;  // issue to the edge unit's table load
  localparam X_LAG = 11;  // word arrival to the store reads
  localparam [5:0] LANE6_FIRST = 6'd13;
  localparam [5:0] LANE1_LAST = 6'd51;
  // Per chain and lane
  localparam STREAM_W = 2 * BIN_W + 1;
  localparam FULL_W = STREAM_W + 2;  // sum over up to four streams
  localparam N_W = 22;  // normalized M and Y
  localparam ROT_W = BIN_W + 16 + 1;
  localparam QM_W = BIN_W + N_W;
  localparam ERR_W = 24;
  localparam J_W = 24;
  localparam HALF_W = 12;
  localparam SQ_W = 2 * J_W;
  localparam ACC_W = 60;
  localparam DEN_W = 62;
  localparam MANT_W = 16;
  localparam A_W = 24;
  localparam P_W = A_W + MANT_W + 1;

  integer index;
  integer lane;
  integer part;
  genvar g;

  // FRAME STATE
  // A frame takes one of two parities. Its H copy, start phase, table and channel scale
  // sit under that parity, so the last blocks of one frame can still be updated while
  // the next frame's CIR beats arrive.
  reg                   parity_reg;
  reg [      NC*16-1:0] start_reg                                    [0:1];
  reg [`AGC_FOLD_W-1:0] table_reg                                    [0:1];
  reg [      BIN_W-2:0] scale_reg                                    [0:1];
  reg [            3:0] count_reg;  // blocks of the frame, held at 8
  reg                   odd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      parity_reg <= 1'b0;
      count_reg  <= 4'd0;
      odd_reg    <= 1'b0;
    end else if (frame_start) begin
      parity_reg <= !parity_reg;
      count_reg  <= 4'd0;
      odd_reg    <= 1'b0;
    end else if (blk_start) begin
      odd_reg <= !odd_reg;
      if (count_reg != LATENCY) begin
        count_reg <= count_reg + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (start_valid) begin
      start_reg[parity_reg] <= start_phase;
    end
  end

  // H COPY OF LANES 1 AND 6
  reg next_round_reg;
  reg round_reg;
  reg [5:0] h_beat_reg;
  wire h_round = h_first ? next_round_reg : round_reg;
  wire [5:0] h_beat = h_first ? 6'd0 : h_beat_reg;
  reg [BANK_W-1:0] h_edge;
  reg [BIN_W-2:0] h_magnitude;
  reg [BIN_W-1:0] h_part;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_round_reg <= 1'b0;
      round_reg      <= 1'b0;
      h_beat_reg     <= 6'd0;
    end else begin
      if (frame_start) begin
        next_round_reg <= 1'b0;
      end else if (h_valid && h_first && (CIR_ROUNDS > 1)) begin
        next_round_reg <= 1'b1;
      end
      if (h_valid) begin
        round_reg  <= h_round;
        h_beat_reg <= h_beat + 1'b1;
      end
    end
  end

  // The scale is the OR of every part's magnitude (one's complement for negative parts),
  // whose leading one is that of the largest part.
  always @* begin
    h_magnitude = {(BIN_W - 1) {1'b0}};
    for (index = 0; index < ENGINES; index = index + 1) begin
      h_edge[index*BIN_C_W+:BIN_C_W] = h_data[(index*LANES+1)*BIN_C_W+:BIN_C_W];
      h_edge[(ENGINES+index)*BIN_C_W+:BIN_C_W] = h_data[(index*LANES+6)*BIN_C_W+:BIN_C_W];
    end
    for (index = 0; index < 4 * ENGINES; index = index + 1) begin
      h_part = h_edge[index*BIN_W+:BIN_W];
      h_magnitude = h_magnitude | (h_part[BIN_W-2:0] ^ {(BIN_W - 1) {h_part[BIN_W-1]}});
    end
  end

  always @(posedge clk) begin
    if (frame_start) begin
      scale_reg[!parity_reg] <= {(BIN_W - 1) {1'b0}};
    end else if (h_valid) begin
      scale_reg[parity_reg] <= scale_reg[parity_reg] | h_magnitude;
    end
  end

  // BLOCK ISSUE
  reg [3:0] issue_num_reg;
  reg [15:0] slot_delay[0:SLOTS-1];
  reg [SLOTS-1:0] slot_parity;
  reg [SLOTS-1:0] slot_first;
  reg [SLOTS-1:0] slot_even;
  reg [PHASE_LAG-1:0] phase_line_reg;
  reg [TABLE_LAG-1:0] table_line_reg;
  reg early_reg;
  reg [3:0] known_num_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_num_reg  <= 4'd0;
      phase_line_reg <= {PHASE_LAG{1'b0}};
      table_line_reg <= {TABLE_LAG{1'b0}};
    end else begin
      if (blk_start) begin
        issue_num_reg <= issue_num_reg + 4'd1;
      end
      phase_line_reg <= {phase_line_reg[PHASE_LAG-2:0], blk_start};
      table_line_reg <= {table_line_reg[TABLE_LAG-2:0], blk_start && (count_reg == 4'd0)};
    end
  end

  always @(posedge clk) begin
    if (blk_start) begin
      slot_delay[issue_num_reg[2:0]]  <= blk_delay;
      slot_parity[issue_num_reg[2:0]] <= parity_reg;
      slot_first[issue_num_reg[2:0]]  <= count_reg == 4'd0;
      slot_even[issue_num_reg[2:0]]   <= !odd_reg;
      early_reg                       <= count_reg != LATENCY;
      known_num_reg                   <= issue_num_reg - LATENCY[3:0];
    end
  end

  // The edge unit takes the frame's table in the cycle that this copy does.
  always @(posedge clk) begin
    if (table_line_reg[TABLE_LAG-1]) begin
      table_reg[parity_reg] <= fold_table;
    end
  end

  // PHASE OF EACH PASS
  // An entry is valid from its block's update to the issue that reuses it. A block whose
  // decisions never came leaves its entry invalid, and the pass then keeps the phase of
  // the pass before, because that block gives no update.
  reg [NC*16-1:0] history_reg[0:HISTORY-1];
  reg [HISTORY-1:0] history_valid_reg;
  wire update_valid;
  wire [3:0] update_num;

  always @(posedge clk) begin
    if (!rst_n) begin
      history_valid_reg <= {HISTORY{1'b0}};
    end else begin
      if (blk_start) begin
        history_valid_reg[issue_num_reg] <= 1'b0;
      end
      if (update_valid) begin
        history_valid_reg[update_num] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= phase_line_reg[PHASE_LAG-2];
    end
  end

  always @(posedge clk) begin
    if (phase_line_reg[PHASE_LAG-2]) begin
      if (early_reg) begin
        m_phase <= start_reg[parity_reg];
      end else if (history_valid_reg[known_num_reg]) begin
        m_phase <= history_reg[known_num_reg];
      end
    end
  end

  // FORWARD BIN STORE
  reg [2:0] y_slot_reg;
  reg [5:0] y_beat_reg;
  wire [5:0] y_beat = y_first ? 6'd0 : y_beat_reg;
  reg [Y_WORD_W-1:0] y_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      y_slot_reg <= 3'd0;
      y_beat_reg <= 6'd0;
    end else if (y_valid) begin
      y_beat_reg <= y_beat + 6'd1;
      if (y_beat == 6'd63) begin
        y_slot_reg <= y_slot_reg + 3'd1;
      end
    end
  end

  always @* begin
    for (index = 0; index < NC; index = index + 1) begin
      y_word[(index*2)*BIN_C_W+:BIN_C_W]   = y_data[(index*LANES+1)*BIN_C_W+:BIN_C_W];
      y_word[(index*2+1)*BIN_C_W+:BIN_C_W] = y_data[(index*LANES+6)*BIN_C_W+:BIN_C_W];
    end
  end

  // DECISION WORDS
  reg [3:0] x_num_reg;
  reg [5:0] x_word_reg;
  wire [5:0] x_word = trk_first ? 6'd0 : x_word_reg;
  wire [2:0] x_slot = x_num_reg[2:0];
  reg [SLOTS-1:0] slot_apply;
  reg [3:0] slot_shift[0:SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      x_num_reg  <= 4'd0;
      x_word_reg <= 6'd0;
    end else if (trk_valid) begin
      x_word_reg <= x_word + 6'd1;
      if (x_word == 6'd63) begin
        x_num_reg <= x_num_reg + 4'd1;
      end
    end
  end

  // Scale of the frame's H copy: M is taken 2^(lead - 3) down, which leaves M of a full
  // 18-bit channel and 18-bit decisions within the 22-bit normalized range.
  reg [4:0] scale_lead;
  reg [BIN_W-2:0] scale_word;

  always @* begin
    scale_word = scale_reg[slot_parity[x_slot]];
    scale_lead = 5'd0;
    for (index = 0; index < BIN_W - 1; index = index + 1) begin
      if (scale_word[index]) begin
        scale_lead = index[4:0];
      end
    end
  end

  always @(posedge clk) begin
    if (trk_valid && trk_first) begin
      slot_apply[x_slot] <= trk_keep && slot_even[x_slot];
      slot_shift[x_slot] <= (scale_lead > 5'd3) ? scale_lead[3:0] - 4'd3 : 4'd0;
    end
  end

  // CONTROL LINE
  // Per word {number of the block, word, valid}, one entry a cycle from the arrival on.
  localparam CTL_W = 11;
  localparam CTL_LEN = 48;
  reg [CTL_W-1:0] ctl_reg[0:CTL_LEN-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < CTL_LEN; index = index + 1) begin
        ctl_reg[index] <= {CTL_W{1'b0}};
      end
    end else begin
      ctl_reg[0] <= {x_num_reg, x_word, trk_valid};
      for (index = 1; index < CTL_LEN; index = index + 1) begin
        ctl_reg[index] <= ctl_reg[index-1];
      end
    end
  end

  // ctl_reg[k] holds the word that arrived k + 1 cycles before. Stage fN below is the
  // cycle N + 2 after the arrival, so the ratio lookup is f0, and stage rN of the store
  // reads is f(N + 9).

  // BLOCK PHASE TERMS
  // The running phase is final when an updating block's first word arrives, because at
  // least the 64 words of the block before lie between it and the last update.
  reg  [NC*16-1:0] psi_run_reg;
  wire [NC*16-1:0] base = slot_first[x_slot] ? start_reg[slot_parity[x_slot]] : psi_run_reg;
  reg  [NC*10-1:0] phase_reg;
  reg  [NC*10-1:0] turned_reg;
  reg  [NC*10-1:0] phase_next;
  reg  [NC*10-1:0] turned_next;
  /* verilator lint_off UNUSEDSIGNAL */  // the table's phase step, whole samples of d_b
  reg  [     15:0] turned;
  wire [     15:0] x_delay = slot_delay[x_slot];
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (index = 0; index < NC; index = index + 1) begin
      turned = base[index*16+:16] + {x_delay[13:0], 2'b00};
      turned_next[index*10+:10] = turned[15:6];
      phase_next[index*10+:10] = base[index*16+6+:10];
    end
  end

  always @(posedge clk) begin
    if (trk_valid && trk_first) begin
      phase_reg  <= phase_next;
      turned_reg <= turned_next;
    end
  end

  reg [NC*4*16-1:0] turn_reg;
  reg [NC*4*16-1:0] turn_conj_reg;
  wire load_turn = ctl_reg[0][0] && (ctl_reg[0][6:1] == 6'd0);

  generate
    for (g = 0; g < NC; g = g + 1) begin : g_table
      wire signed [15:0] start_cos;
      wire signed [15:0] start_sin;
      wire signed [15:0] block_cos;
      wire signed [15:0] block_sin;

      agc_sincos_rom u_start (
          .phase (phase_reg[g*10+:10]),
          .cosine(start_cos),
          .sine  (start_sin)
      );

      agc_sincos_rom u_block (
          .phase (turned_reg[g*10+:10]),
          .cosine(block_cos),
          .sine  (block_sin)
      );

      wire signed [15:0] start_sin_conj = -start_sin;
      wire signed [15:0] block_sin_conj = -block_sin;

      always @(posedge clk) begin
        if (load_turn) begin
          turn_reg[g*64+:64] <= {block_sin, block_cos, start_sin, start_cos};
          turn_conj_reg[g*64+:64] <= {block_sin_conj, block_cos, start_sin_conj, start_cos};
        end
      end
    end
  endgenerate

  // RATIOS OF THE WORD
  // Both parities' tables are laid out by word, so the lookup stays a plain mux.
  /* verilator lint_off UNUSEDSIGNAL */  // the block number past its slot
  wire [CTL_W-1:0] ratio_ctl = ctl_reg[1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] ratio_word = ratio_ctl[6:1];
  wire ratio_parity = slot_parity[ratio_ctl[9:7]];
  wire [64*R_W-1:0] ratio1_by_word[0:1];
  wire [64*R_W-1:0] ratio6_by_word[0:1];
  genvar w;
  genvar t;

  generate
    for (t = 0; t < 2; t = t + 1) begin : g_parity
      for (w = 0; w < 64; w = w + 1) begin : g_by_word
        localparam [5:0] BIN = {w[0], w[1], w[2], w[3], w[4], w[5]};
        if (BIN <= LANE1_LAST) begin : g_lane1
          assign ratio1_by_word[t][w*R_W+:R_W] = table_reg[t][(LANE1_LAST-BIN)*R_W+:R_W];
        end else begin : g_lane1_none
          assign ratio1_by_word[t][w*R_W+:R_W] = {R_W{1'b0}};
        end
        if (BIN >= LANE6_FIRST) begin : g_lane6
          assign ratio6_by_word[t][w*R_W+:R_W] = table_reg[t][(BIN-LANE6_FIRST)*R_W+:R_W];
        end else begin : g_lane6_none
          assign ratio6_by_word[t][w*R_W+:R_W] = {R_W{1'b0}};
        end
      end
    end
  endgenerate

  reg bins_valid_reg;
  reg [R_W-1:0] bins_ratio1_reg;
  reg [R_W-1:0] bins_ratio6_reg;
  reg [NC*4*16-1:0] bins_turn_reg;
  reg [NC*4*16-1:0] bins_turn_conj_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bins_valid_reg <= 1'b0;
    end else begin
      bins_valid_reg <= ratio_ctl[0];
    end
  end

  always @(posedge clk) begin
    bins_ratio1_reg    <= ratio1_by_word[ratio_parity][ratio_word*R_W+:R_W];
    bins_ratio6_reg    <= ratio6_by_word[ratio_parity][ratio_word*R_W+:R_W];
    bins_turn_reg      <= turn_reg;
    bins_turn_conj_reg <= turn_conj_reg;
  end

  // FACTOR AND DERIVATIVE OF EVERY LANE
  /* verilator lint_off UNUSEDSIGNAL */  // the control line carries the timing
  wire q_valid;
  wire g_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NC*2*BIN_C_W-1:0] q_data;
  wire [NC*2*BIN_C_W-1:0] g_data;

  agc_fw_track_upd_bins #(
      .NUM_CHAINS(NC)
  ) u_bins (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (bins_valid_reg),
      .s_ratio1   (bins_ratio1_reg),
      .s_ratio6   (bins_ratio6_reg),
      .s_turn     (bins_turn_reg),
      .s_turn_conj(bins_turn_conj_reg),
      .q_valid    (q_valid),
      .q_data     (q_data),
      .g_valid    (g_valid),
      .g_data     (g_data)
  );

  // STORE READS
  wire [X_WORD_W-1:0] x_late;

  agc_fw_delay #(
      .WIDTH(X_WORD_W),
      .DEPTH(X_LAG)
  ) u_x_line (
      .clk     (clk),
      .in_data (trk_bins),
      .out_data(x_late)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // the block number past its slot
  wire [CTL_W-1:0] read_ctl = ctl_reg[X_LAG-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire read_valid = read_ctl[0];
  wire [5:0] read_word = read_ctl[6:1];
  wire [2:0] read_slot = read_ctl[9:7];
  wire [BANK_W-1:0] bank_data[0:CIR_ROUNDS-1];
  wire [Y_WORD_W-1:0] y_read;

  generate
    for (g = 0; g < CIR_ROUNDS; g = g + 1) begin : g_bank
      agc_ram_1r1w #(
          .DATA_W(BANK_W),
          .ADDR_W(7)
      ) u_h_mem (
          .clk    (clk),
          .wr_en  (h_valid && (h_round == g)),
          .wr_addr({parity_reg, h_beat}),
          .wr_data(h_edge),
          .rd_en  (read_valid),
          .rd_addr({slot_parity[read_slot], read_word}),
          .rd_data(bank_data[g])
      );
    end
  endgenerate

  agc_ram_1r1w #(
      .DATA_W(Y_WORD_W),
      .ADDR_W(9)
  ) u_y_mem (
      .clk    (clk),
      .wr_en  (y_valid),
      .wr_addr({y_slot_reg, y_beat}),
      .wr_data(y_word),
      .rd_en  (read_valid),
      .rd_addr({read_slot, read_word}),
      .rd_data(y_read)
  );

  reg [X_WORD_W-1:0] x_hold_reg;

  always @(posedge clk) begin
    x_hold_reg <= x_late;
  end

  // ROTATION PHASE OF THE DELAY CORRECTION
  // Lane j of word w holds subcarrier bitrev9(8 w + j), taken signed, as in the delay
  // correction, so Y is turned by exactly the phase that the equalized bins were.
  wire [15:0] read_delay = slot_delay[read_slot];
  reg [2*10-1:0] rot_phase_reg;
  reg [2*10-1:0] rot_phase_next;
  reg signed [8:0] bin_index;
  /* verilator lint_off UNUSEDSIGNAL */  // the phase is taken modulo 1024
  reg signed [24:0] rot_turn;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      bin_index = {
        (lane == 0) ? 3'b100 : 3'b011,
        read_word[0],
        read_word[1],
        read_word[2],
        read_word[3],
        read_word[4],
        read_word[5]
      };
      rot_turn = bin_index * $signed(read_delay);
      rot_phase_next[lane*10+:10] = rot_turn[13+:10];
    end
  end

  always @(posedge clk) begin
    rot_phase_reg <= rot_phase_next;
  end

  reg [2*32-1:0] rot_trig_reg;
  reg [Y_WORD_W-1:0] y_hold_reg;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_rot_rom
      wire signed [15:0] rom_cos;
      wire signed [15:0] rom_sin;

      agc_sincos_rom u_rom (
          .phase (rot_phase_reg[g*10+:10]),
          .cosine(rom_cos),
          .sine  (rom_sin)
      );

      always @(posedge clk) begin
        rot_trig_reg[g*32+:32] <= {rom_sin, rom_cos};
      end
    end
  endgenerate

  always @(posedge clk) begin
    y_hold_reg <= y_read;
  end

  // Shift of the block at each stage that needs it
  wire [3:0] shift_y = slot_shift[ctl_reg[X_LAG+2][9:7]];
  wire [3:0] shift_m = slot_shift[ctl_reg[X_LAG+4][9:7]];

  // MODEL AND ROTATED BINS, PER CHAIN AND LANE
  // Stage r1 registers the products of H and X, r2 the per-stream sums, r3 and r4 the sum
  // over streams, r5 the shift with one extra bit, r6 the rounding and r7 the saturation.
  // The rotated bin follows r2 to r6 in parallel.
  localparam NORM_MAX = (1 << (N_W - 1)) - 1;
  localparam signed [FULL_W:0] M_MAX = NORM_MAX;
  localparam signed [FULL_W:0] M_MIN = -NORM_MAX - 1;
  localparam signed [ROT_W:0] Y_MAX = NORM_MAX;
  localparam signed [ROT_W:0] Y_MIN = -NORM_MAX - 1;

  wire [NC*2*2*N_W-1:0] model_norm;
  wire [NC*2*2*N_W-1:0] bin_norm;

  generate
    for (g = 0; g < 2 * NC; g = g + 1) begin : g_lane
      localparam CHAIN = g / 2;
      localparam LANE = g % 2;

      // Products H_0[c][s] X_s
      reg signed [2*BIN_W-1:0] prod_rr[0:NS-1];
      reg signed [2*BIN_W-1:0] prod_ii[0:NS-1];
      reg signed [2*BIN_W-1:0] prod_ri[0:NS-1];
      reg signed [2*BIN_W-1:0] prod_ir[0:NS-1];
      reg signed [STREAM_W-1:0] stream_re[0:NS-1];
      reg signed [STREAM_W-1:0] stream_im[0:NS-1];
      reg signed [STREAM_W:0] pair_re[0:1];
      reg signed [STREAM_W:0] pair_im[0:1];
      reg signed [FULL_W-1:0] full_re;
      reg signed [FULL_W-1:0] full_im;
      reg signed [FULL_W:0] half_re;
      reg signed [FULL_W:0] half_im;
      /* verilator lint_off UNUSEDSIGNAL */  // the sign extension past the saturation
      reg signed [FULL_W:0] round_re;
      reg signed [FULL_W:0] round_im;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [N_W-1:0] norm_re;
      reg signed [N_W-1:0] norm_im;
      integer s;

      for (genvar sg = 0; sg < NS; sg = sg + 1) begin : g_stream
        localparam ENTRY = CHAIN * NS + sg;
        localparam ROUND = ENTRY / ENGINES;
        localparam H_AT = (LANE * ENGINES + ENTRY % ENGINES) * BIN_C_W;
        localparam X_AT = (2 * sg + LANE) * BIN_C_W;
        wire signed [BIN_W-1:0] h_re = bank_data[ROUND][H_AT+:BIN_W];
        wire signed [BIN_W-1:0] h_im = bank_data[ROUND][H_AT+BIN_W+:BIN_W];
        wire signed [BIN_W-1:0] x_re = x_hold_reg[X_AT+:BIN_W];
        wire signed [BIN_W-1:0] x_im = x_hold_reg[X_AT+BIN_W+:BIN_W];

        always @(posedge clk) begin
          prod_rr[sg] <= h_re * x_re;
          prod_ii[sg] <= h_im * x_im;
          prod_ri[sg] <= h_re * x_im;
          prod_ir[sg] <= h_im * x_re;
        end
      end

      always @(posedge clk) begin
        for (s = 0; s < NS; s = s + 1) begin
          stream_re[s] <= prod_rr[s] - prod_ii[s];
          stream_im[s] <= prod_ri[s] + prod_ir[s];
        end
      end

      always @(posedge clk) begin
        pair_re[0] <= stream_re[0] + stream_re[1];
        pair_im[0] <= stream_im[0] + stream_im[1];
        if (NS > 2) begin
          pair_re[1] <= stream_re[NS-2] + stream_re[NS-1];
          pair_im[1] <= stream_im[NS-2] + stream_im[NS-1];
        end else begin
          pair_re[1] <= {(STREAM_W + 1) {1'b0}};
          pair_im[1] <= {(STREAM_W + 1) {1'b0}};
        end
      end

      always @(posedge clk) begin
        full_re <= pair_re[0] + pair_re[1];
        full_im <= pair_im[0] + pair_im[1];
      end

      always @(posedge clk) begin
        half_re <= $signed({full_re, 1'b0}) >>> shift_m;
        half_im <= $signed({full_im, 1'b0}) >>> shift_m;
      end

      always @(posedge clk) begin
        round_re <= (half_re + 1) >>> 1;
        round_im <= (half_im + 1) >>> 1;
      end

      always @(posedge clk) begin
        norm_re <= (round_re > M_MAX) ? M_MAX[N_W-1:0] :
            (round_re < M_MIN) ? M_MIN[N_W-1:0] : round_re[N_W-1:0];
        norm_im <= (round_im > M_MAX) ? M_MAX[N_W-1:0] :
            (round_im < M_MIN) ? M_MIN[N_W-1:0] : round_im[N_W-1:0];
      end

      assign model_norm[g*2*N_W+:2*N_W] = {norm_im, norm_re};

      // Y rotated by the delay correction, in units of 2^-15 of the forward bin
      wire signed [BIN_W-1:0] y_re = y_hold_reg[g*BIN_C_W+:BIN_W];
      wire signed [BIN_W-1:0] y_im = y_hold_reg[g*BIN_C_W+BIN_W+:BIN_W];
      wire signed [15:0] rot_cos = rot_trig_reg[LANE*32+:16];
      wire signed [15:0] rot_sin = rot_trig_reg[LANE*32+16+:16];
      reg signed [ROT_W-1:0] turned_re;
      reg signed [ROT_W-1:0] turned_im;
      reg signed [ROT_W:0] y_half_re;
      reg signed [ROT_W:0] y_half_im;
      /* verilator lint_off UNUSEDSIGNAL */  // the sign extension past the saturation
      reg signed [ROT_W:0] y_round_re;
      reg signed [ROT_W:0] y_round_im;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [N_W-1:0] y_norm_re;
      reg signed [N_W-1:0] y_norm_im;
      reg signed [N_W-1:0] y_wait_re[0:1];
      reg signed [N_W-1:0] y_wait_im[0:1];

      always @(posedge clk) begin
        turned_re <= y_re * rot_cos - y_im * rot_sin;
        turned_im <= y_im * rot_cos + y_re * rot_sin;
      end

      // The turned bin is 2^15 Y_q and M is 2^13 Y_q before the shift, hence 2 more bits.
      always @(posedge clk) begin
        y_half_re <= $signed({turned_re, 1'b0}) >>> ({1'b0, shift_y} + 5'd2);
        y_half_im <= $signed({turned_im, 1'b0}) >>> ({1'b0, shift_y} + 5'd2);
      end

      always @(posedge clk) begin
        y_round_re <= (y_half_re + 1) >>> 1;
        y_round_im <= (y_half_im + 1) >>> 1;
      end

      always @(posedge clk) begin
        y_norm_re <= (y_round_re > Y_MAX) ? Y_MAX[N_W-1:0] :
            (y_round_re < Y_MIN) ? Y_MIN[N_W-1:0] : y_round_re[N_W-1:0];
        y_norm_im <= (y_round_im > Y_MAX) ? Y_MAX[N_W-1:0] :
            (y_round_im < Y_MIN) ? Y_MIN[N_W-1:0] : y_round_im[N_W-1:0];
        y_wait_re[0] <= y_norm_re;
        y_wait_im[0] <= y_norm_im;
        y_wait_re[1] <= y_wait_re[0];
        y_wait_im[1] <= y_wait_im[0];
      end

      assign bin_norm[g*2*N_W+:2*N_W] = {y_wait_im[1], y_wait_re[1]};
    end
  endgenerate

  // ERROR, DERIVATIVE AND THE THREE PRODUCTS, PER CHAIN AND LANE
  localparam signed [QM_W:0] ROUND_QM = 1 <<< 11;
  localparam signed [QM_W:0] ROUND_J = 1 <<< 9;
  localparam signed [ERR_W-1:0] ERR_MAX = (1 <<< (ERR_W - 1)) - 1;
  localparam signed [ERR_W-1:0] ERR_MIN = -(1 <<< (ERR_W - 1));
  localparam signed [QM_W+1:0] ERR_MAX_WIDE = (1 <<< (ERR_W - 1)) - 1;
  localparam signed [QM_W+1:0] ERR_MIN_WIDE = -(1 <<< (ERR_W - 1));
  localparam signed [QM_W:0] J_MAX_WIDE = (1 <<< (J_W - 1)) - 1;
  localparam signed [QM_W:0] J_MIN_WIDE = -(1 <<< (J_W - 1));

  wire [NC*2*3*(SQ_W+2)-1:0] lane_terms;

  generate
    for (g = 0; g < 2 * NC; g = g + 1) begin : g_error
      localparam LANE = g % 2;
      wire signed [BIN_W-1:0] q_re = q_data[g*BIN_C_W+:BIN_W];
      wire signed [BIN_W-1:0] q_im = q_data[g*BIN_C_W+BIN_W+:BIN_W];
      wire signed [BIN_W-1:0] d_re = g_data[g*BIN_C_W+:BIN_W];
      wire signed [BIN_W-1:0] d_im = g_data[g*BIN_C_W+BIN_W+:BIN_W];
      wire signed [N_W-1:0] m_re = model_norm[g*2*N_W+:N_W];
      wire signed [N_W-1:0] m_im = model_norm[g*2*N_W+N_W+:N_W];
      wire signed [N_W-1:0] y_re = bin_norm[g*2*N_W+:N_W];
      wire signed [N_W-1:0] y_im = bin_norm[g*2*N_W+N_W+:N_W];

      // M waits for q (f17), G (f19) and the squares (f22), Y for the error (f19).
      reg signed [N_W-1:0] m_wait_re[0:4];
      reg signed [N_W-1:0] m_wait_im[0:4];
      reg signed [N_W-1:0] y_wait_re[0:1];
      reg signed [N_W-1:0] y_wait_im[0:1];
      integer k;

      always @(posedge clk) begin
        m_wait_re[0] <= m_re;
        m_wait_im[0] <= m_im;
        for (k = 1; k < 5; k = k + 1) begin
          m_wait_re[k] <= m_wait_re[k-1];
          m_wait_im[k] <= m_wait_im[k-1];
        end
        y_wait_re[0] <= y_re;
        y_wait_im[0] <= y_im;
        y_wait_re[1] <= y_wait_re[0];
        y_wait_im[1] <= y_wait_im[0];
      end

      // q M
      reg signed [QM_W-1:0] qm_rr;
      reg signed [QM_W-1:0] qm_ii;
      reg signed [QM_W-1:0] qm_ri;
      reg signed [QM_W-1:0] qm_ir;
      reg signed [QM_W:0] qm_re;
      reg signed [QM_W:0] qm_im;
      /* verilator lint_off UNUSEDSIGNAL */  // the sign extension past the saturation
      reg signed [QM_W+1:0] err_wide_re;
      reg signed [QM_W+1:0] err_wide_im;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [ERR_W-1:0] err_re;
      reg signed [ERR_W-1:0] err_im;
      reg signed [ERR_W-1:0] err_wait_re;
      reg signed [ERR_W-1:0] err_wait_im;

      always @(posedge clk) begin
        qm_rr <= q_re * m_re;
        qm_ii <= q_im * m_im;
        qm_ri <= q_re * m_im;
        qm_ir <= q_im * m_re;
      end

      always @(posedge clk) begin
        qm_re <= (qm_rr - qm_ii + ROUND_QM) >>> 12;
        qm_im <= (qm_ri + qm_ir + ROUND_QM) >>> 12;
      end

      always @(posedge clk) begin
        err_wide_re <= $signed({{(QM_W + 1 - N_W) {y_wait_re[1][N_W-1]}}, y_wait_re[1]}) - qm_re;
        err_wide_im <= $signed({{(QM_W + 1 - N_W) {y_wait_im[1][N_W-1]}}, y_wait_im[1]}) - qm_im;
      end

      always @(posedge clk) begin
        err_re <= (err_wide_re > ERR_MAX_WIDE) ? ERR_MAX :
            (err_wide_re < ERR_MIN_WIDE) ? ERR_MIN : err_wide_re[ERR_W-1:0];
        err_im <= (err_wide_im > ERR_MAX_WIDE) ? ERR_MAX :
            (err_wide_im < ERR_MIN_WIDE) ? ERR_MIN : err_wide_im[ERR_W-1:0];
        err_wait_re <= err_re;
        err_wait_im <= err_im;
      end

      // J = j sgn(k) G M in units of 2^3 of M
      reg signed [QM_W-1:0] gm_rr;
      reg signed [QM_W-1:0] gm_ii;
      reg signed [QM_W-1:0] gm_ri;
      reg signed [QM_W-1:0] gm_ir;
      /* verilator lint_off UNUSEDSIGNAL */  // the sign extension past the saturation
      reg signed [  QM_W:0] j_wide_re;
      reg signed [  QM_W:0] j_wide_im;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [ J_W-1:0] j_re;
      reg signed [ J_W-1:0] j_im;

      always @(posedge clk) begin
        gm_rr <= d_re * m_wait_re[1];
        gm_ii <= d_im * m_wait_im[1];
        gm_ri <= d_re * m_wait_im[1];
        gm_ir <= d_im * m_wait_re[1];
      end

      // Lane 1 has sgn(k) = -1, so j sgn(k) (a + j b) = b - j a there and -b + j a on lane 6.
      always @(posedge clk) begin
        if (LANE == 0) begin
          j_wide_re <= (gm_ri + gm_ir + ROUND_J) >>> 10;
          j_wide_im <= (gm_ii - gm_rr + ROUND_J) >>> 10;
        end else begin
          j_wide_re <= (ROUND_J - gm_ri - gm_ir) >>> 10;
          j_wide_im <= (gm_rr - gm_ii + ROUND_J) >>> 10;
        end
      end

      always @(posedge clk) begin
        j_re <= (j_wide_re > J_MAX_WIDE) ? ERR_MAX :
            (j_wide_re < J_MIN_WIDE) ? ERR_MIN : j_wide_re[J_W-1:0];
        j_im <= (j_wide_im > J_MAX_WIDE) ? ERR_MAX :
            (j_wide_im < J_MIN_WIDE) ? ERR_MIN : j_wide_im[J_W-1:0];
      end

      // Half products: the first factor in a signed upper and an unsigned lower half of
      // 12 bits, because a 24 x 24-bit product does not fit one cycle.
      wire signed [  J_W-1:0] first_part [0:5];
      wire signed [ERR_W-1:0] second_part[0:5];
      assign first_part[0]  = j_re;
      assign second_part[0] = err_wait_re;
      assign first_part[1]  = j_im;
      assign second_part[1] = err_wait_im;
      assign first_part[2]  = j_re;
      assign second_part[2] = j_re;
      assign first_part[3]  = j_im;
      assign second_part[3] = j_im;
      assign first_part[4]  = {{(J_W - N_W) {m_wait_re[4][N_W-1]}}, m_wait_re[4]};
      assign second_part[4] = {{(ERR_W - N_W) {m_wait_re[4][N_W-1]}}, m_wait_re[4]};
      assign first_part[5]  = {{(J_W - N_W) {m_wait_im[4][N_W-1]}}, m_wait_im[4]};
      assign second_part[5] = {{(ERR_W - N_W) {m_wait_im[4][N_W-1]}}, m_wait_im[4]};

      reg signed [J_W-HALF_W+ERR_W-1:0] high_reg[0:5];
      reg signed [HALF_W+ERR_W:0] low_reg[0:5];
      reg signed [SQ_W:0] whole_reg[0:5];

      for (genvar pg = 0; pg < 6; pg = pg + 1) begin : g_part
        wire signed [J_W-HALF_W-1:0] high = first_part[pg][J_W-1:HALF_W];
        wire signed [HALF_W:0] low = {1'b0, first_part[pg][HALF_W-1:0]};

        always @(posedge clk) begin
          high_reg[pg] <= high * second_part[pg];
          low_reg[pg]  <= low * second_part[pg];
        end

        always @(posedge clk) begin
          whole_reg[pg] <= $signed({high_reg[pg], {HALF_W{1'b0}}}) +
              $signed({{(SQ_W - HALF_W - ERR_W - 1) {low_reg[pg][HALF_W+ERR_W]}}, low_reg[pg]});
        end
      end

      reg signed [SQ_W+1:0] term_a;
      reg signed [SQ_W+1:0] term_b;
      reg signed [SQ_W+1:0] term_c;

      always @(posedge clk) begin
        term_a <= whole_reg[0] + whole_reg[1];
        term_b <= whole_reg[2] + whole_reg[3];
        term_c <= whole_reg[4] + whole_reg[5];
      end

      assign lane_terms[g*3*(SQ_W+2)+:3*(SQ_W+2)] = {term_c, term_b, term_a};
    end
  endgenerate

  // SUMS OVER THE BAND EDGE
  // ctl_reg[k] is the word of stage f(k - 1), so the lane terms of stage f25 go with
  // ctl_reg[26].
  localparam SUM_AT = 26;
  wire [CTL_W-1:0] sum_ctl = ctl_reg[SUM_AT];
  wire [5:0] sum_word = sum_ctl[6:1];
  wire [5:0] sum_reversed = {
    sum_word[0], sum_word[1], sum_word[2], sum_word[3], sum_word[4], sum_word[5]
  };
  wire sum_edge1 = sum_reversed <= LANE1_LAST;
  wire sum_edge6 = sum_reversed >= LANE6_FIRST;
  reg [NC*3*(SQ_W+3)-1:0] word_sum;
  reg [NC*3*(SQ_W+3)-1:0] word_sum_next;
  reg sum_valid_reg;
  reg sum_first_reg;
  reg sum_last_reg;
  reg [3:0] sum_num_reg;
  reg signed [SQ_W+1:0] lane1_term;
  reg signed [SQ_W+1:0] lane6_term;

  always @* begin
    for (index = 0; index < NC; index = index + 1) begin
      for (part = 0; part < 3; part = part + 1) begin
        lane1_term = sum_edge1 ? lane_terms[((index*2)*3+part)*(SQ_W+2)+:SQ_W+2] :
            {(SQ_W + 2) {1'b0}};
        lane6_term = sum_edge6 ? lane_terms[((index*2+1)*3+part)*(SQ_W+2)+:SQ_W+2] :
            {(SQ_W + 2) {1'b0}};
        word_sum_next[(index*3+part)*(SQ_W+3)+:SQ_W+3] = lane1_term + lane6_term;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
      sum_first_reg <= 1'b0;
      sum_last_reg  <= 1'b0;
    end else begin
      sum_valid_reg <= sum_ctl[0];
      sum_first_reg <= sum_ctl[0] && (sum_word == 6'd0);
      sum_last_reg  <= sum_ctl[0] && (sum_word == 6'd63);
    end
  end

  always @(posedge clk) begin
    word_sum    <= word_sum_next;
    sum_num_reg <= sum_ctl[10:7];
  end

  reg [NC*3*ACC_W-1:0] acc_reg;
  reg [NC*3*ACC_W-1:0] acc_next;
  reg acc_done_reg;
  reg [3:0] acc_num_reg;
  reg [SQ_W+2:0] acc_part;
  reg [ACC_W-1:0] acc_term;

  always @* begin
    for (index = 0; index < NC * 3; index = index + 1) begin
      acc_part = word_sum[index*(SQ_W+3)+:SQ_W+3];
      acc_term = {{(ACC_W - SQ_W - 3) {acc_part[SQ_W+2]}}, acc_part};
      if (sum_first_reg) begin
        acc_next[index*ACC_W+:ACC_W] = acc_term;
      end else begin
        acc_next[index*ACC_W+:ACC_W] = acc_reg[index*ACC_W+:ACC_W] + acc_term;
      end
    end
  end

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      acc_reg <= acc_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_done_reg <= 1'b0;
    end else begin
      acc_done_reg <= sum_valid_reg && sum_last_reg;
    end
  end

  always @(posedge clk) begin
    if (sum_valid_reg && sum_last_reg) begin
      acc_num_reg <= sum_num_reg;
    end
  end

  // STEP, PER CHAIN
  // step = (1/2) 2^3 A / (2^6 B + C) with J in 2^3 units of M, so in 2^-16 sample the
  // step is 2^18 A / den = A m 2^(3 - e) for 1/den = m 2^-15 2^-e.
  localparam RECIP_LAT = 7;
  localparam signed [P_W:0] STEP_MAX = 32767;
  localparam signed [P_W:0] STEP_MIN = -32767;
  reg [NC*DEN_W-1:0] den_reg;
  reg [NC*ACC_W-1:0] a_reg;
  reg [NC*ACC_W-1:0] a_next;
  reg [NC*ACC_W-1:0] a_abs_reg;
  reg [NC*6-1:0] a_lead_reg;
  reg [NC*A_W-1:0] a_mant_reg;
  localparam STEP_LAT = RECIP_LAT + 4;  // sums to the step register
  reg [STEP_LAT-1:0] step_line_reg;
  reg [3:0] step_num_reg;
  reg [5:0] lead_next;
  reg [ACC_W-1:0] abs_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_line_reg <= {STEP_LAT{1'b0}};
    end else begin
      step_line_reg <= {step_line_reg[STEP_LAT-2:0], acc_done_reg};
    end
  end

  always @(posedge clk) begin
    if (acc_done_reg) begin
      step_num_reg <= acc_num_reg;
    end
  end

  reg [NC*6-1:0] a_lead_next;
  reg [NC*A_W-1:0] a_mant_next;
  reg [NC*DEN_W-1:0] den_next;
  reg [NC*ACC_W-1:0] a_abs_next;
  reg signed [ACC_W-1:0] a_signed;
  /* verilator lint_off UNUSEDSIGNAL */  // the bits below the mantissa
  reg signed [ACC_W-1:0] a_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [5:0] a_shift;

  always @* begin
    for (index = 0; index < NC; index = index + 1) begin
      den_next[index*DEN_W+:DEN_W] = {acc_reg[(index*3+1)*ACC_W+:DEN_W-6], 6'd0} +
          {{(DEN_W - ACC_W) {1'b0}}, acc_reg[(index*3+2)*ACC_W+:ACC_W]};
      a_signed = acc_reg[(index*3)*ACC_W+:ACC_W];
      a_next[index*ACC_W+:ACC_W] = a_signed;
      a_abs_next[index*ACC_W+:ACC_W] = a_signed[ACC_W-1] ? -a_signed : a_signed;
      abs_word = a_abs_reg[index*ACC_W+:ACC_W];
      lead_next = 6'd0;
      for (part = 0; part < ACC_W; part = part + 1) begin
        if (abs_word[part]) begin
          lead_next = part[5:0];
        end
      end
      a_lead_next[index*6+:6] = (lead_next > 6'd22) ? lead_next - 6'd22 : 6'd0;
      a_shift = a_lead_reg[index*6+:6];
      a_shifted = $signed(a_reg[index*ACC_W+:ACC_W]) >>> a_shift;
      a_mant_next[index*A_W+:A_W] = a_shifted[A_W-1:0];
    end
  end

  // The sums are taken with the block's last word and held until the next block's, at
  // least 64 cycles on, so A's lead and mantissa stay in place for the reciprocal.
  always @(posedge clk) begin
    if (acc_done_reg) begin
      den_reg   <= den_next;
      a_reg     <= a_next;
      a_abs_reg <= a_abs_next;
    end
    a_lead_reg <= a_lead_next;
    a_mant_reg <= a_mant_next;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [NC-1:0] den_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NC*MANT_W-1:0] den_mant;
  wire [NC*6-1:0] den_exp;

  generate
    for (g = 0; g < NC; g = g + 1) begin : g_den_recip
      agc_recip #(
          .IN_W (DEN_W),
          .OUT_W(MANT_W)
      ) u_recip (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(step_line_reg[0]),
          .s_data (den_reg[g*DEN_W+:DEN_W]),
          .m_valid(den_valid[g]),
          .m_mant (den_mant[g*MANT_W+:MANT_W]),
          .m_exp  (den_exp[g*6+:6])
      );
    end
  endgenerate

  reg [NC*P_W-1:0] p_reg;
  reg [NC*8-1:0] p_shift_reg;
  reg [NC*(P_W+1)-1:0] p_half_reg;
  reg [NC-1:0] p_over_reg;
  reg [NC*16-1:0] step_reg;
  reg signed [A_W-1:0] a_mant;
  reg signed [MANT_W:0] mant_signed;
  reg signed [7:0] shift_signed;
  reg [NC*P_W-1:0] p_next;
  reg [NC*8-1:0] p_shift_next;
  reg [NC*(P_W+1)-1:0] p_half_next;
  reg [NC-1:0] p_over_next;
  reg [NC*16-1:0] step_next;
  reg signed [P_W:0] p_wide;
  /* verilator lint_off UNUSEDSIGNAL */  // the extra bit and the sign extension
  reg signed [P_W:0] p_round;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (index = 0; index < NC; index = index + 1) begin
      a_mant = a_mant_reg[index*A_W+:A_W];
      mant_signed = {1'b0, den_mant[index*MANT_W+:MANT_W]};
      p_next[index*P_W+:P_W] = a_mant * mant_signed;
      p_shift_next[index*8+:8] = {2'b00, den_exp[index*6+:6]} - 8'd3 -
          {2'b00, a_lead_reg[index*6+:6]};
      shift_signed = p_shift_reg[index*8+:8];
      p_wide = $signed({p_reg[index*P_W+:P_W], 1'b0});
      p_half_next[index*(P_W+1)+:P_W+1] = p_wide >>> shift_signed[6:0];
      p_over_next[index] = shift_signed[7] && (p_reg[index*P_W+:P_W] != {P_W{1'b0}});
      p_round = ($signed(p_half_reg[index*(P_W+1)+:P_W+1]) + 1) >>> 1;
      if (p_over_reg[index] || p_round > STEP_MAX) begin
        step_next[index*16+:16] = p_round[P_W] ? STEP_MIN[15:0] : STEP_MAX[15:0];
      end else if (p_round < STEP_MIN) begin
        step_next[index*16+:16] = STEP_MIN[15:0];
      end else begin
        step_next[index*16+:16] = p_round[15:0];
      end
    end
  end

  always @(posedge clk) begin
    p_reg       <= p_next;
    p_shift_reg <= p_shift_next;
    p_half_reg  <= p_half_next;
    p_over_reg  <= p_over_next;
    step_reg    <= step_next;
  end

  // PHASE UPDATE
  // Every block passes this point in order and leaves its phase in the history, an
  // updating block the sum of its base and step and any other block the running phase.
  assign update_valid = step_line_reg[STEP_LAT-1];
  assign update_num   = step_num_reg;
  wire [2:0] update_slot = update_num[2:0];
  wire [NC*16-1:0] update_base = slot_first[update_slot] ? start_reg[slot_parity[update_slot]] :
      psi_run_reg;
  reg [NC*16-1:0] psi_next;

  always @* begin
    for (index = 0; index < NC; index = index + 1) begin
      psi_next[index*16+:16] = update_base[index*16+:16] +
          (slot_apply[update_slot] ? step_reg[index*16+:16] : 16'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      psi_run_reg <= {(NC * 16) {1'b0}};
    end else if (update_valid) begin
      psi_run_reg <= psi_next;
    end
  end

  always @(posedge clk) begin
    if (update_valid) begin
      history_reg[update_num] <= psi_next;
    end
  end

  // BLOCKS HELD PER PARITY
  // A new frame takes the parity of the frame two before it, so the back end starts it
  // only once every block of that parity has passed its update. Frames that queue behind
  // a frame waiting for output room start closer than that.
  reg [3:0] held_reg[0:1];
  wire update_parity = slot_parity[update_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg[0] <= 4'd0;
      held_reg[1] <= 4'd0;
    end else begin
      held_reg[0] <= held_reg[0] + {3'd0, blk_start && !parity_reg} -
          {3'd0, update_valid && !update_parity};
      held_reg[1] <= held_reg[1] + {3'd0, blk_start && parity_reg} -
          {3'd0, update_valid && update_parity};
    end
  end

  assign parity_free = (held_reg[!parity_reg] == 4'd0);

endmodule

// Per-block MMSE weights of the band-edge lanes from the frame's channel and the block's phase.
`include "agc_defs.vh"

module agc_fw_track_edge #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2,
    parameter CIR_ROUNDS  = 1
) (
    input wire clk,
    input wire rst_n,

    // Frame settings
    input wire                     frame_start,
    input wire [  `AGC_NVAR_W-1:0] frame_nvar,
    input wire [  `AGC_FOLD_W-1:0] fold_table,
    input wire                     phase_valid,
    input wire [NUM_CHAINS*16-1:0] frame_phase,  // psi per chain, 2^-16 sample

    // CIR spectra
    input wire                                                        h_valid,
    input wire                                                        h_first,
    input wire [NUM_CHAINS*NUM_STREAMS/CIR_ROUNDS*8*`AGC_BIN_C_W-1:0] h_data,

    // Block issue
    input wire        blk_start,
    input wire [15:0] blk_delay,  // d_b, 2^-14 sample

    // Weights of lanes 1 and 6
    output reg                                                 m_valid,
    output reg [                                          5:0] m_addr,
    output reg [2*(NUM_CHAINS*NUM_STREAMS*`AGC_BIN_C_W+6)-1:0] m_data
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;
  localparam LANES = `AGC_LANES;
  localparam ENTRIES = NC * NS;
  localparam ENGINES = ENTRIES / CIR_ROUNDS;
  localparam BIN_W = `AGC_BIN_W;
  localparam BIN_C_W = `AGC_BIN_C_W;
  localparam Q_W = `AGC_TRACK_Q_W;
  localparam MATRIX_W = ENTRIES * BIN_C_W;
  localparam BANK_W = 2 * ENGINES * BIN_C_W;
  localparam PROD_W = Q_W + BIN_W;
  localparam SUM_W = PROD_W + 1;
  localparam Q_FRAC = 12;
  localparam CELL_LAT = (NC * NS > 4) ? 50 : 19;
  // The factor pass starts this many cycles after the issue, so that the H words of a
  // frame's block 0 are in place when the pass reads them.
  localparam START_LAG = 12;
  localparam signed [SUM_W-1:0] ROUND_Q = 1 <<< (Q_FRAC - 1);
  localparam signed [SUM_W-1:0] BIN_MAX = (1 <<< (BIN_W - 1)) - 1;
  localparam signed [SUM_W-1:0] BIN_MIN = -(1 <<< (BIN_W - 1));

  integer index;
  integer entry;
  genvar bank;
  genvar slot;

  // FRAME SETTINGS
  reg [`AGC_NVAR_W-1:0] frame_nvar_reg;
  reg signed [6:0] frame_k_noise_reg;
  reg [NC*16-1:0] frame_phase_reg;

  wire signed [6:0] frame_k_noise;

  agc_fw_noise_exp u_noise_exp (
      .nvar   (frame_nvar),
      .k_noise(frame_k_noise)
  );

  always @(posedge clk) begin
    if (frame_start) begin
      frame_nvar_reg    <= frame_nvar;
      frame_k_noise_reg <= frame_k_noise;
    end
  end

  // H MEMORY OF LANES 1 AND 6
  reg next_round_reg;
  reg round_reg;
  reg [5:0] h_beat_reg;
  wire h_round = h_first ? next_round_reg : round_reg;
  wire [5:0] h_beat = h_first ? 6'd0 : h_beat_reg;
  reg [BANK_W-1:0] h_edge;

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

  always @(*) begin
    for (entry = 0; entry < ENGINES; entry = entry + 1) begin
      h_edge[entry*BIN_C_W+:BIN_C_W] = h_data[(entry*LANES+1)*BIN_C_W+:BIN_C_W];
      h_edge[(ENGINES+entry)*BIN_C_W+:BIN_C_W] = h_data[(entry*LANES+6)*BIN_C_W+:BIN_C_W];
    end
  end

  // BLOCK SETTINGS
  reg [START_LAG-1:0] start_line_reg;
  reg [15:0] delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_line_reg <= {START_LAG{1'b0}};
    end else begin
      start_line_reg <= {start_line_reg[START_LAG-2:0], blk_start};
    end
  end

  // The phase is read when the pass starts, so a phase that arrives up to START_LAG - 1
  // cycles after block 0's issue still reaches block 0.
  always @(posedge clk) begin
    if (blk_start) begin
      delay_reg <= blk_delay;
    end
    if (phase_valid) begin
      frame_phase_reg <= frame_phase;
    end
  end

  // FOLD-RATIO TABLE OF THE FRAME
  // The table is taken as the frame's first pass loads, not at the frame start, because
  // the last pass of the frame before may still read its table 64 cycles after its issue.
  reg                   fold_wait_reg;
  reg                   pass_load_reg;
  reg [`AGC_FOLD_W-1:0] frame_fold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fold_wait_reg <= 1'b0;
      pass_load_reg <= 1'b0;
    end else begin
      pass_load_reg <= start_line_reg[START_LAG-1];
      if (frame_start) begin
        fold_wait_reg <= 1'b1;
      end else if (pass_load_reg) begin
        fold_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pass_load_reg && fold_wait_reg) begin
      frame_fold_reg <= fold_table;
    end
  end

  // FACTOR
  wire factor_valid;
  wire factor_first;
  wire [5:0] factor_word;
  wire [NC*2*2*Q_W-1:0] factor;

  /* verilator lint_off UNUSEDSIGNAL */  // word order is fixed, lanes outside the edge get 1
  wire factor_last;
  wire [1:0] factor_edge;
  /* verilator lint_on UNUSEDSIGNAL */

  agc_fw_track_factor #(
      .NUM_CHAINS(NC)
  ) u_factor (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start_line_reg[START_LAG-1]),
      .start_delay(delay_reg),
      .start_phase(frame_phase_reg),
      .fold_table (frame_fold_reg),
      .m_valid    (factor_valid),
      .m_first    (factor_first),
      .m_last     (factor_last),
      .m_word     (factor_word),
      .m_edge     (factor_edge),
      .m_factor   (factor)
  );

  // H READ, ONE CYCLE BEHIND THE FACTOR
  wire [BANK_W-1:0] bank_data[0:CIR_ROUNDS-1];

  for (bank = 0; bank < CIR_ROUNDS; bank = bank + 1) begin : g_bank
    agc_ram_1r1w #(
        .DATA_W(BANK_W),
        .ADDR_W(6)
    ) u_h_mem (
        .clk    (clk),
        .wr_en  (h_valid && (h_round == bank)),
        .wr_addr(h_beat),
        .wr_data(h_edge),
        .rd_en  (factor_valid),
        .rd_addr(factor_word),
        .rd_data(bank_data[bank])
    );
  end

  reg read_valid_reg;
  reg read_first_reg;
  reg [5:0] read_word_reg;
  reg [NC*2*2*Q_W-1:0] read_factor_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_first_reg <= 1'b0;
    end else begin
      read_valid_reg <= factor_valid;
      read_first_reg <= factor_valid && factor_first;
    end
  end

  always @(posedge clk) begin
    read_word_reg   <= factor_word;
    read_factor_reg <= factor;
  end

  // CHANNEL OF THE BLOCK, PRODUCTS
  // Entry e of a lane is chain e / NS, stream e % NS, and sits in round e / ENGINES.
  reg signed [PROD_W-1:0] prod_rr_reg[0:2*ENTRIES-1];
  reg signed [PROD_W-1:0] prod_ii_reg[0:2*ENTRIES-1];
  reg signed [PROD_W-1:0] prod_ri_reg[0:2*ENTRIES-1];
  reg signed [PROD_W-1:0] prod_ir_reg[0:2*ENTRIES-1];
  reg prod_valid_reg;
  reg prod_first_reg;
  reg [5:0] prod_word_reg;

  for (slot = 0; slot < 2 * ENTRIES; slot = slot + 1) begin : g_entry
    localparam LANE = slot / ENTRIES;
    localparam ENTRY = slot % ENTRIES;
    localparam ROUND = ENTRY / ENGINES;
    localparam H_AT = (LANE * ENGINES + ENTRY % ENGINES) * BIN_C_W;
    localparam Q_AT = ((ENTRY / NS) * 4 + LANE * 2) * Q_W;
    wire signed [BIN_W-1:0] h_re = bank_data[ROUND][H_AT+:BIN_W];
    wire signed [BIN_W-1:0] h_im = bank_data[ROUND][H_AT+BIN_W+:BIN_W];
    wire signed [  Q_W-1:0] q_re = read_factor_reg[Q_AT+:Q_W];
    wire signed [  Q_W-1:0] q_im = read_factor_reg[Q_AT+Q_W+:Q_W];

    always @(posedge clk) begin
      prod_rr_reg[slot] <= q_re * h_re;
      prod_ii_reg[slot] <= q_im * h_im;
      prod_ri_reg[slot] <= q_re * h_im;
      prod_ir_reg[slot] <= q_im * h_re;
    end
  end

  always @(posedge clk) begin
    prod_word_reg <= read_word_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
      prod_first_reg <= 1'b0;
    end else begin
      prod_valid_reg <= read_valid_reg;
      prod_first_reg <= read_valid_reg && read_first_reg;
    end
  end

  // CHANNEL OF THE BLOCK, ROUNDING
  // A factor of exactly one gives the frame's channel back bit for bit, so the lanes
  // outside the band edge get the frame's weights.
  function automatic [BIN_W-1:0] scale_bin(input signed [PROD_W-1:0] plus,
                                           input signed [PROD_W-1:0] minus, input sign);
    reg signed [SUM_W-1:0] sum;
    begin
      if (sign) begin
        sum = plus - minus;
      end else begin
        sum = plus + minus;
      end
      sum = (sum + ROUND_Q) >>> Q_FRAC;
      if (sum > BIN_MAX) begin
        scale_bin = BIN_MAX[BIN_W-1:0];
      end else if (sum < BIN_MIN) begin
        scale_bin = BIN_MIN[BIN_W-1:0];
      end else begin
        scale_bin = sum[BIN_W-1:0];
      end
    end
  endfunction

  reg [2*MATRIX_W-1:0] cell_h_reg;
  reg cell_in_valid_reg;
  reg cell_in_first_reg;
  reg [5:0] cell_in_word_reg;

  always @(posedge clk) begin
    for (index = 0; index < 2 * ENTRIES; index = index + 1) begin
      cell_h_reg[index*BIN_C_W+:BIN_C_W] <= {
        scale_bin(prod_ri_reg[index], prod_ir_reg[index], 1'b0),
        scale_bin(prod_rr_reg[index], prod_ii_reg[index], 1'b1)
      };
    end
    cell_in_word_reg <= prod_word_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_in_valid_reg <= 1'b0;
      cell_in_first_reg <= 1'b0;
    end else begin
      cell_in_valid_reg <= prod_valid_reg;
      cell_in_first_reg <= prod_valid_reg && prod_first_reg;
    end
  end

  // NOISE OF THE PASS
  // The cells read the noise exponent one cycle and the noise two cycles after a word
  // enters. Both are taken from the frame when word 0 of a pass enters, the noise one cycle
  // later, so the last words of the pass before keep their own frame's noise.
  reg [`AGC_NVAR_W-1:0] cell_nvar_reg;
  reg signed [6:0] cell_k_noise_reg;
  reg cell_first_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_first_seen_reg <= 1'b0;
    end else begin
      cell_first_seen_reg <= cell_in_valid_reg && cell_in_first_reg;
    end
  end

  always @(posedge clk) begin
    if (cell_in_valid_reg && cell_in_first_reg) begin
      cell_k_noise_reg <= frame_k_noise_reg;
    end
    if (cell_first_seen_reg) begin
      cell_nvar_reg <= frame_nvar_reg;
    end
  end

  // CELLS
  wire [MATRIX_W-1:0] cell_w[0:1];
  wire [5:0] cell_shift[0:1];

  for (slot = 0; slot < 2; slot = slot + 1) begin : g_cell
    if (ENTRIES > 4) begin : g_quad
      /* verilator lint_off UNUSEDSIGNAL */  // the bias stays the frame's
      wire [71:0] cell_beta;
      /* verilator lint_on UNUSEDSIGNAL */

      agc_fw_quad_cell u_cell (
          .clk    (clk),
          .h      (cell_h_reg[slot*MATRIX_W+:MATRIX_W]),
          .nvar   (cell_nvar_reg),
          .k_noise(cell_k_noise_reg),
          .w      (cell_w[slot]),
          .shift  (cell_shift[slot]),
          .beta   (cell_beta)
      );
    end else begin : g_pair
      /* verilator lint_off UNUSEDSIGNAL */  // the bias stays the frame's
      wire [35:0] cell_beta;
      /* verilator lint_on UNUSEDSIGNAL */

      agc_fw_weight_cell u_cell (
          .clk    (clk),
          .h      (cell_h_reg[slot*MATRIX_W+:MATRIX_W]),
          .nvar   (cell_nvar_reg),
          .k_noise(cell_k_noise_reg),
          .w      (cell_w[slot]),
          .shift  (cell_shift[slot]),
          .beta   (cell_beta)
      );
    end
  end

  // OUTPUT
  reg [CELL_LAT-1:0] cell_valid_line_reg;
  wire [5:0] cell_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_valid_line_reg <= {CELL_LAT{1'b0}};
      m_valid             <= 1'b0;
    end else begin
      cell_valid_line_reg <= {cell_valid_line_reg[CELL_LAT-2:0], cell_in_valid_reg};
      m_valid             <= cell_valid_line_reg[CELL_LAT-1];
    end
  end

  agc_fw_delay #(
      .WIDTH(6),
      .DEPTH(CELL_LAT)
  ) u_word_line (
      .clk     (clk),
      .in_data (cell_in_word_reg),
      .out_data(cell_word)
  );

  always @(posedge clk) begin
    m_addr <= cell_word;
    m_data <= {cell_shift[1], cell_w[1], cell_shift[0], cell_w[0]};
  end

endmodule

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
    input wire [             15:0] frame_rate,   // fine SCO, signed, 2^-28 sample per sample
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
  localparam ROUND_CHAINS = NC / CIR_ROUNDS;
  localparam SLOTS = 2 * NC;
  localparam LEVEL_W = 29;
  localparam DRIFT_W = 24;
  localparam SCALE_W = 17;
  localparam [SCALE_W-1:0] ONE_SCALE = 17'h10000;
  localparam LEVEL_BANK_W = 2 * ROUND_CHAINS * LEVEL_W;
  // The factor pass starts this many cycles after the issue, so that the H words and the
  // drift levels of a frame's block 0 are in place when the pass reads them. In the small
  // build block 0 may follow the CIR feed by one cycle, and the level of word w is written
  // 29 + w cycles after such an issue and read 8 + w cycles after the pass starts.
  localparam START_LAG = (NC * NS > 4) ? 12 : 24;
  localparam signed [SUM_W-1:0] ROUND_Q = 1 <<< (Q_FRAC - 1);
  localparam signed [SUM_W-1:0] BIN_MAX = (1 <<< (BIN_W - 1)) - 1;
  localparam signed [SUM_W-1:0] BIN_MIN = -(1 <<< (BIN_W - 1));

  integer index;
  integer entry;
  genvar bank;
  genvar slot;

  // FRAME SETTINGS
  reg [`AGC_NVAR_W-1:0] frame_nvar_reg;
  reg [NC*16-1:0] frame_phase_reg;

  always @(posedge clk) begin
    if (frame_start) begin
      frame_nvar_reg <= frame_nvar;
    end
  end

  // DRIFT LEVEL OF THE FRAME
  // Kn = sin^2(pi r) / (3 v) with r = 512 SCO, as K0 (1 - K0), K0 = (pi r)^2 / 3, whose
  // error against the sine is below 2^-14 of it over the SCO field.
  localparam [17:0] PI_SQ_THIRD = 18'd215604;  // pi^2 / 3, UQ2.16
  reg        [           15:0] rate_mag_reg;
  reg        [`AGC_NVAR_W-1:0] level_nvar_reg;
  reg                          level_load_reg;
  reg        [           31:0] rate_sq_reg;
  reg        [           47:0] k0_reg;
  reg        [            5:0] k0_lead;
  reg        [           17:0] k0_mant_reg;
  reg        [           17:0] k0_rest_reg;
  reg signed [            7:0] k0_exp_reg;
  reg        [           17:0] k_mant_reg;
  reg signed [            7:0] k_exp_reg;
  reg                          k_zero_reg;
  reg        [           15:0] kn_mant_reg;
  reg signed [            7:0] kn_exp_reg;
  reg                          kn_zero_reg;
  wire                         noise_recip_valid;
  wire       [           15:0] noise_recip_mant;
  wire       [            5:0] noise_recip_exp;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the mantissas
  wire       [           47:0] k0_wide = k0_reg << (6'd47 - k0_lead);
  wire       [           35:0] k_product = k0_mant_reg * k0_rest_reg;
  wire       [           33:0] kn_product = k_mant_reg * noise_recip_mant;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    k0_lead = 6'd0;
    for (index = 0; index < 48; index = index + 1) begin
      if (k0_reg[index]) begin
        k0_lead = index[5:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level_load_reg <= 1'b0;
    end else begin
      level_load_reg <= frame_start;
    end
  end

  always @(posedge clk) begin
    if (frame_start) begin
      rate_mag_reg   <= frame_rate[15] ? 16'd0 - frame_rate : frame_rate;
      level_nvar_reg <= frame_nvar | {{(`AGC_NVAR_W - 1) {1'b0}}, ~|frame_nvar};
    end
  end

  agc_recip #(
      .IN_W (`AGC_NVAR_W),
      .OUT_W(16)
  ) u_noise_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(level_load_reg),
      .s_data (level_nvar_reg),
      .m_valid(noise_recip_valid),
      .m_mant (noise_recip_mant),
      .m_exp  (noise_recip_exp)
  );

  // The constant stages follow the held SCO and settle long before the reciprocal.
  always @(posedge clk) begin
    rate_sq_reg <= rate_mag_reg * rate_mag_reg;
    k0_reg      <= rate_sq_reg * PI_SQ_THIRD;
    k0_mant_reg <= k0_wide[47:30];
    k0_exp_reg  <= $signed({2'd0, k0_lead}) - 8'sd54;
    k0_rest_reg <= 18'h20000 - {7'd0, k0_reg[47:37]};
    if (k_product[34]) begin
      k_mant_reg <= k_product[34:17];
      k_exp_reg  <= k0_exp_reg;
    end else begin
      k_mant_reg <= k_product[33:16];
      k_exp_reg  <= k0_exp_reg - 8'sd1;
    end
    k_zero_reg <= rate_mag_reg == 16'd0;
  end

  always @(posedge clk) begin
    if (noise_recip_valid) begin
      if (kn_product[33]) begin
        kn_mant_reg <= kn_product[33:18];
        kn_exp_reg  <= k_exp_reg - $signed({2'd0, noise_recip_exp}) + 8'sd1;
      end else begin
        kn_mant_reg <= kn_product[32:17];
        kn_exp_reg  <= k_exp_reg - $signed({2'd0, noise_recip_exp});
      end
      kn_zero_reg <= k_zero_reg;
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

  // DRIFT LEVELS OF LANES 1 AND 6
  // A = Kn sum_s |H_0|^2 of every chain of a round, written four cycles after its H beat.
  localparam ENTRY_SQ_W = 2 * BIN_W;
  localparam POWER_SUM_W = ENTRY_SQ_W + 2;
  reg [2*ENGINES*ENTRY_SQ_W-1:0] level_sq_reg;
  reg [2*ROUND_CHAINS*POWER_SUM_W-1:0] level_sum_reg;
  reg [2*ROUND_CHAINS*16-1:0] level_mant_reg;
  reg [2*ROUND_CHAINS*6-1:0] level_lead_reg;
  reg [LEVEL_BANK_W-1:0] level_word_reg;
  reg [2*ENGINES*BIN_W-1:0] level_part_reg;
  reg [2*ENGINES*BIN_W-1:0] level_part_next;
  reg [2*ROUND_CHAINS*BIN_W-1:0] level_row_reg;
  reg [2*ROUND_CHAINS*BIN_W-1:0] level_row_next;
  reg [2*ROUND_CHAINS*5-1:0] level_row_lead_reg;
  reg [2*ROUND_CHAINS*5-1:0] level_row_lead_next;
  reg [BIN_W-1:0] level_part;
  reg [4:0] level_part_lead;
  reg [3:0] level_valid_reg;
  reg [5:0] level_beat_reg[0:3];
  reg level_round_reg[0:3];
  reg [POWER_SUM_W-1:0] level_sum;
  reg [5:0] level_lead;
  reg signed [BIN_W-1:0] level_re;
  reg signed [BIN_W-1:0] level_im;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the mantissas
  reg [POWER_SUM_W-1:0] level_wide;
  reg [31:0] level_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] level_mant;
  reg signed [7:0] level_exp;
  integer stream;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_valid_reg <= 4'd0;
    end else begin
      level_valid_reg <= {level_valid_reg[2:0], h_valid};
    end
  end

  always @(posedge clk) begin
    level_beat_reg[0]  <= h_beat;
    level_round_reg[0] <= h_round;
    for (index = 1; index < 4; index = index + 1) begin
      level_beat_reg[index]  <= level_beat_reg[index-1];
      level_round_reg[index] <= level_round_reg[index-1];
    end
  end

  reg [2*ENGINES*ENTRY_SQ_W-1:0] level_sq_next;
  reg [2*ROUND_CHAINS*POWER_SUM_W-1:0] level_sum_next;
  reg [2*ROUND_CHAINS*16-1:0] level_mant_next;
  reg [2*ROUND_CHAINS*6-1:0] level_lead_next;
  reg [LEVEL_BANK_W-1:0] level_word_next;

  always @(*) begin
    for (entry = 0; entry < 2 * ENGINES; entry = entry + 1) begin
      level_re = h_edge[entry*BIN_C_W+:BIN_W];
      level_im = h_edge[entry*BIN_C_W+BIN_W+:BIN_W];
      level_sq_next[entry*ENTRY_SQ_W+:ENTRY_SQ_W] = level_re * level_re + level_im * level_im;
      level_part = level_re[BIN_W-1] ? -level_re : level_re;
      level_part_next[entry*BIN_W+:BIN_W] = level_im[BIN_W-1] ? -level_im : level_im;
      if (level_part > level_part_next[entry*BIN_W+:BIN_W]) begin
        level_part_next[entry*BIN_W+:BIN_W] = level_part;
      end
    end
    for (index = 0; index < 2 * ROUND_CHAINS; index = index + 1) begin
      level_sum = {POWER_SUM_W{1'b0}};
      for (stream = 0; stream < NS; stream = stream + 1) begin
        level_sum = level_sum + {
          2'd0, level_sq_reg[((index%2)*ENGINES+(index/2)*NS+stream)*ENTRY_SQ_W+:ENTRY_SQ_W]
        };
      end
      level_sum_next[index*POWER_SUM_W+:POWER_SUM_W] = level_sum;
      level_row_next[index*BIN_W+:BIN_W] = {BIN_W{1'b0}};
      for (stream = 0; stream < NS; stream = stream + 1) begin
        level_part = level_part_reg[((index%2)*ENGINES+(index/2)*NS+stream)*BIN_W+:BIN_W];
        if (level_part > level_row_next[index*BIN_W+:BIN_W]) begin
          level_row_next[index*BIN_W+:BIN_W] = level_part;
        end
      end
    end
  end

  always @(*) begin
    for (index = 0; index < 2 * ROUND_CHAINS; index = index + 1) begin
      level_wide = level_sum_reg[index*POWER_SUM_W+:POWER_SUM_W];
      level_lead = 6'd0;
      for (entry = 0; entry < POWER_SUM_W; entry = entry + 1) begin
        if (level_wide[entry]) begin
          level_lead = entry[5:0];
        end
      end
      level_wide = level_wide << (POWER_SUM_W - 1 - level_lead);
      level_mant_next[index*16+:16] = level_wide[POWER_SUM_W-1-:16];
      level_lead_next[index*6+:6] = level_lead;
      level_part_lead = 5'd0;
      for (entry = 0; entry < BIN_W; entry = entry + 1) begin
        if (level_row_reg[index*BIN_W+entry]) begin
          level_part_lead = entry[4:0];
        end
      end
      level_row_lead_next[index*5+:5] = level_part_lead;
    end
  end

  always @(*) begin
    for (index = 0; index < 2 * ROUND_CHAINS; index = index + 1) begin
      level_product = level_mant_reg[index*16+:16] * kn_mant_reg;
      if (level_product[31]) begin
        level_mant = level_product[31:16];
        level_exp  = kn_exp_reg + $signed({2'd0, level_lead_reg[index*6+:6]}) + 8'sd1;
      end else begin
        level_mant = level_product[30:15];
        level_exp  = kn_exp_reg + $signed({2'd0, level_lead_reg[index*6+:6]});
      end
      if (kn_zero_reg || !level_mant_reg[index*16+15]) begin
        level_mant = 16'd0;
      end
      level_word_next[index*LEVEL_W+:LEVEL_W] = {
        level_row_lead_reg[index*5+:5], level_exp, level_mant
      };
    end
  end

  always @(posedge clk) begin
    level_sq_reg <= level_sq_next;
    level_part_reg <= level_part_next;
    level_sum_reg <= level_sum_next;
    level_row_reg <= level_row_next;
    level_row_lead_reg <= level_row_lead_next;
    level_mant_reg <= level_mant_next;
    level_lead_reg <= level_lead_next;
    level_word_reg <= level_word_next;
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
  wire [SLOTS*SCALE_W-1:0] factor_scale;
  wire level_rd_en;
  wire [5:0] level_rd_addr;
  wire [SLOTS*LEVEL_W-1:0] level_data;
  reg [SLOTS*DRIFT_W-1:0] level_drift;
  reg [SLOTS*5-1:0] level_row_lead;

  always @(*) begin
    for (index = 0; index < SLOTS; index = index + 1) begin
      level_drift[index*DRIFT_W+:DRIFT_W] = level_data[index*LEVEL_W+:DRIFT_W];
      level_row_lead[index*5+:5] = level_data[index*LEVEL_W+DRIFT_W+:5];
    end
  end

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
      .ahead_valid(level_rd_en),
      .ahead_word (level_rd_addr),
      .drift_level(level_drift),
      .m_scale    (factor_scale),
      .m_valid    (factor_valid),
      .m_first    (factor_first),
      .m_last     (factor_last),
      .m_word     (factor_word),
      .m_edge     (factor_edge),
      .m_factor   (factor)
  );

  // LEVEL MEMORY, ONE BANK PER ROUND
  for (bank = 0; bank < CIR_ROUNDS; bank = bank + 1) begin : g_level_bank
    agc_ram_1r1w #(
        .DATA_W(LEVEL_BANK_W),
        .ADDR_W(6)
    ) u_level_mem (
        .clk    (clk),
        .wr_en  (level_valid_reg[3] && (level_round_reg[3] == bank)),
        .wr_addr(level_beat_reg[3]),
        .wr_data(level_word_reg),
        .rd_en  (level_rd_en),
        .rd_addr(level_rd_addr),
        .rd_data(level_data[bank*LEVEL_BANK_W+:LEVEL_BANK_W])
    );
  end

  // SCALED FACTOR
  // q' = 2^m D q, the product one cycle after the scale and the rounding the next. Rows
  // scaled by a small D would lose their bits to the rounding of H_b, so a lane's rows are
  // raised by 2^m as far as its largest part allows, and its noise by 4^m. The cell then
  // gives 2^-m of the weights, which the column scaling by D and a shift of m less
  // restore.
  reg scale_valid_reg;
  reg scale_first_reg;
  reg [5:0] scale_word_reg;
  reg [NC*2*2*Q_W-1:0] scale_factor_reg;
  reg signed [Q_W+SCALE_W:0] scaled_reg[0:2*SLOTS-1];
  reg scaled_valid_reg;
  reg [5:0] scaled_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg  <= 1'b0;
      scale_first_reg  <= 1'b0;
      scaled_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg  <= factor_valid;
      scale_first_reg  <= factor_valid && factor_first;
      scaled_valid_reg <= scale_valid_reg;
    end
  end

  always @(posedge clk) begin
    scale_word_reg   <= factor_word;
    scale_factor_reg <= factor;
    scaled_word_reg  <= scale_word_reg;
  end

  for (slot = 0; slot < 2 * SLOTS; slot = slot + 1) begin : g_scaled
    always @(posedge clk) begin
      scaled_reg[slot] <= $signed(scale_factor_reg[slot*Q_W+:Q_W]) *
          $signed({1'b0, factor_scale[(slot/2)*SCALE_W+:SCALE_W]});
    end
  end

  // Lane shift m from the headroom of the lane's rows and of the pass's noise. A lane
  // whose every D is one keeps m = 0, so the lanes outside the band edge and every lane of
  // a frame without SCO give the frame engine's weights bit for bit.
  reg [`AGC_NVAR_W-1:0] pass_nvar_reg;
  reg [`AGC_NVAR_W-1:0] scale_nvar_reg;
  reg [SLOTS*5-1:0] factor_lead_reg;
  reg [SLOTS*5-1:0] factor_lead_next;
  reg [Q_W-1:0] factor_magnitude;
  reg [4:0] part_lead;
  reg [4:0] scale_lead;
  reg [4:0] noise_lead;
  reg [3:0] noise_room;
  reg signed [7:0] factor_sum;
  reg signed [7:0] lead_sum;
  reg signed [7:0] row_room;
  reg signed [7:0] lane_room;
  reg [3:0] lane_raise;
  reg lane_drift;
  /* verilator lint_off UNUSEDSIGNAL */  // the noise gap is below 24
  reg [4:0] noise_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [7:0] raise_next;
  reg [7:0] raise_reg;
  reg [SLOTS*SCALE_W-1:0] scaled_scale_reg;
  wire [SLOTS*5-1:0] row_lead;
  wire [`AGC_NVAR_W-1:0] word_nvar = scale_first_reg ? frame_nvar_reg : pass_nvar_reg;

  // The rows' leading ones are written with the levels and read with them ten cycles
  // before the scale.
  agc_fw_delay #(
      .WIDTH(SLOTS * 5),
      .DEPTH(10)
  ) u_row_line (
      .clk     (clk),
      .in_data (level_row_lead),
      .out_data(row_lead)
  );

  // Leading one of the larger part of q, one's complement for a negative part
  always @(*) begin
    for (index = 0; index < SLOTS; index = index + 1) begin
      factor_lead_next[index*5+:5] = 5'd0;
      for (entry = 0; entry < 2; entry = entry + 1) begin
        factor_magnitude = factor[(2*index+entry)*Q_W+:Q_W];
        if (factor_magnitude[Q_W-1]) begin
          factor_magnitude = ~factor_magnitude;
        end
        part_lead = 5'd0;
        for (stream = 0; stream < Q_W; stream = stream + 1) begin
          if (factor_magnitude[stream]) begin
            part_lead = stream[4:0];
          end
        end
        if (part_lead > factor_lead_next[index*5+:5]) begin
          factor_lead_next[index*5+:5] = part_lead;
        end
      end
    end
  end

  // The pass's noise is taken with its word 0, which the word 0 of the next pass follows by
  // at least 64 cycles, and before the next frame's start can change the frame's.
  always @(posedge clk) begin
    if (scale_valid_reg && scale_first_reg) begin
      pass_nvar_reg <= frame_nvar_reg;
    end
    factor_lead_reg  <= factor_lead_next;
    scale_nvar_reg   <= word_nvar;
    scaled_scale_reg <= factor_scale;
  end

  // A part of 2^m D q is below 2^(lead D + lead q + m - 14) and a part of H_b below
  // 2^(lead D + lead q + lead H_0 + m - 24), so m at most 30 less the first sum and 40
  // less the second keeps both within 17 bits. 4^m v must also stay below 2^24.
  always @(*) begin
    noise_lead = 5'd0;
    for (index = 0; index < `AGC_NVAR_W; index = index + 1) begin
      if (word_nvar[index]) begin
        noise_lead = index[4:0];
      end
    end
    noise_gap  = 5'd23 - noise_lead;
    noise_room = noise_gap[4:1];
    for (entry = 0; entry < 2; entry = entry + 1) begin
      lane_room  = 8'sd15;
      lane_drift = 1'b0;
      for (index = 0; index < NC; index = index + 1) begin
        scale_lead = 5'd0;
        for (stream = 0; stream < SCALE_W; stream = stream + 1) begin
          if (factor_scale[(index*2+entry)*SCALE_W+stream]) begin
            scale_lead = stream[4:0];
          end
        end
        factor_sum = $signed({3'd0, scale_lead}) +
            $signed({3'd0, factor_lead_reg[(index*2+entry)*5+:5]});
        lead_sum = factor_sum + $signed({3'd0, row_lead[(index*2+entry)*5+:5]});
        row_room = 8'sd30 - factor_sum;
        if (8'sd40 - lead_sum < row_room) begin
          row_room = 8'sd40 - lead_sum;
        end
        if (row_room < lane_room) begin
          lane_room = row_room;
        end
        if (factor_scale[(index*2+entry)*SCALE_W+:SCALE_W] != ONE_SCALE) begin
          lane_drift = 1'b1;
        end
      end
      lane_raise = lane_room[7] ? 4'd0 : lane_room[3:0];
      if (!lane_drift) begin
        raise_next[entry*4+:4] = 4'd0;
      end else begin
        raise_next[entry*4+:4] = (lane_raise > noise_room) ? noise_room : lane_raise;
      end
    end
  end

  always @(posedge clk) begin
    raise_reg <= raise_next;
  end

  // The noise 4^m v of both lanes
  reg [2*`AGC_NVAR_W-1:0] raised_nvar;

  always @(*) begin
    for (entry = 0; entry < 2; entry = entry + 1) begin
      raised_nvar[entry*`AGC_NVAR_W+:`AGC_NVAR_W] = scale_nvar_reg << {raise_reg[entry*4+:4], 1'b0};
    end
  end

  // H READ, IN STEP WITH THE ROUNDED FACTOR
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
        .rd_en  (scaled_valid_reg),
        .rd_addr(scaled_word_reg),
        .rd_data(bank_data[bank])
    );
  end

  reg read_valid_reg;
  reg [5:0] read_word_reg;
  reg [NC*2*2*Q_W-1:0] read_factor_reg;
  // |D q| is at most |q|, so the rounding cannot overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [Q_W+SCALE_W:0] scaled_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= scaled_valid_reg;
    end
  end

  reg [NC*2*2*Q_W-1:0] read_factor_next;

  always @(*) begin
    for (index = 0; index < 2 * SLOTS; index = index + 1) begin
      scaled_rounded = (scaled_reg[index] + ((1 <<< (SCALE_W - 2)) >>> raise_reg[(index/2%2)*4+:4]))
          >>> (SCALE_W - 1 - raise_reg[(index/2%2)*4+:4]);
      read_factor_next[index*Q_W+:Q_W] = scaled_rounded[Q_W-1:0];
    end
  end

  always @(posedge clk) begin
    read_word_reg   <= scaled_word_reg;
    read_factor_reg <= read_factor_next;
  end

  // CHANNEL OF THE BLOCK, PRODUCTS
  // Entry e of a lane is chain e / NS, stream e % NS, and sits in round e / ENGINES.
  reg signed [PROD_W-1:0] prod_rr_reg[0:2*ENTRIES-1];
  reg signed [PROD_W-1:0] prod_ii_reg[0:2*ENTRIES-1];
  reg signed [PROD_W-1:0] prod_ri_reg[0:2*ENTRIES-1];
  reg signed [PROD_W-1:0] prod_ir_reg[0:2*ENTRIES-1];
  reg prod_valid_reg;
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
    end else begin
      prod_valid_reg <= read_valid_reg;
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
    end else begin
      cell_in_valid_reg <= prod_valid_reg;
    end
  end

  // NOISE OF THE WORD
  // The cells read the noise exponent one cycle and the noise two cycles after a word
  // enters. Each word carries the noise of its pass, raised by its lane's 4^m, so the last
  // words of a frame's last block keep their own frame's noise.
  reg [2*`AGC_NVAR_W-1:0] noise_line_reg[0:3];
  reg [`AGC_NVAR_W-1:0] cell_nvar_reg[0:1];
  reg signed [6:0] cell_k_noise_reg[0:1];
  wire signed [6:0] word_k_noise[0:1];

  always @(posedge clk) begin
    noise_line_reg[0] <= raised_nvar;
    noise_line_reg[1] <= noise_line_reg[0];
    noise_line_reg[2] <= noise_line_reg[1];
    noise_line_reg[3] <= noise_line_reg[2];
  end

  for (slot = 0; slot < 2; slot = slot + 1) begin : g_noise
    agc_fw_noise_exp u_word_noise_exp (
        .nvar   (noise_line_reg[2][slot*`AGC_NVAR_W+:`AGC_NVAR_W]),
        .k_noise(word_k_noise[slot])
    );

    always @(posedge clk) begin
      cell_k_noise_reg[slot] <= word_k_noise[slot];
      cell_nvar_reg[slot]    <= noise_line_reg[3][slot*`AGC_NVAR_W+:`AGC_NVAR_W];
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
          .nvar   (cell_nvar_reg[slot]),
          .k_noise(cell_k_noise_reg[slot]),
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
          .nvar   (cell_nvar_reg[slot]),
          .k_noise(cell_k_noise_reg[slot]),
          .w      (cell_w[slot]),
          .shift  (cell_shift[slot]),
          .beta   (cell_beta)
      );
    end
  end

  // SCALE MEMORY
  // D and m of a word wait for the cell's weights in a memory, which word w of the next
  // block overwrites only 64 cycles later.
  wire [SLOTS*SCALE_W-1:0] scale_rd_scale;
  wire [7:0] scale_rd_raise;
  reg [SLOTS*SCALE_W-1:0] column_scale;
  reg [7:0] column_raise;
  wire scale_rd_en;
  wire [5:0] scale_rd_addr;

  agc_ram_1r1w #(
      .DATA_W(SLOTS * SCALE_W + 8),
      .ADDR_W(6)
  ) u_scale_mem (
      .clk    (clk),
      .wr_en  (scaled_valid_reg),
      .wr_addr(scaled_word_reg),
      .wr_data({raise_reg, scaled_scale_reg}),
      .rd_en  (scale_rd_en),
      .rd_addr(scale_rd_addr),
      .rd_data({scale_rd_raise, scale_rd_scale})
  );

  // Read one cycle ahead and registered, so no logic follows the memory
  always @(posedge clk) begin
    column_scale <= scale_rd_scale;
    column_raise <= scale_rd_raise;
  end

  // COLUMN SCALING
  reg [CELL_LAT-1:0] cell_valid_line_reg;
  reg [5:0] scale_rd_word_reg;
  reg [5:0] cell_word_reg;
  reg column_valid_reg;
  reg [5:0] column_word_reg;
  reg [5:0] column_shift_reg[0:1];
  reg signed [BIN_W+SCALE_W:0] column_reg[0:4*ENTRIES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_valid_line_reg <= {CELL_LAT{1'b0}};
      column_valid_reg    <= 1'b0;
      m_valid             <= 1'b0;
    end else begin
      cell_valid_line_reg <= {cell_valid_line_reg[CELL_LAT-2:0], cell_in_valid_reg};
      column_valid_reg    <= cell_valid_line_reg[CELL_LAT-1];
      m_valid             <= column_valid_reg;
    end
  end

  assign scale_rd_en = cell_valid_line_reg[CELL_LAT-3];

  agc_fw_delay #(
      .WIDTH(6),
      .DEPTH(CELL_LAT - 2)
  ) u_word_line (
      .clk     (clk),
      .in_data (cell_in_word_reg),
      .out_data(scale_rd_addr)
  );

  // Entry e of a lane is stream e / NC and chain e % NC, so column c takes D of chain c.
  always @(posedge clk) begin
    scale_rd_word_reg <= scale_rd_addr;
    cell_word_reg <= scale_rd_word_reg;
    column_word_reg <= cell_word_reg;
    for (index = 0; index < 2; index = index + 1) begin
      if (cell_shift[index] > {2'd0, column_raise[index*4+:4]}) begin
        column_shift_reg[index] <= cell_shift[index] - {2'd0, column_raise[index*4+:4]};
      end else begin
        column_shift_reg[index] <= 6'd0;
      end
    end
  end

  for (slot = 0; slot < 4 * ENTRIES; slot = slot + 1) begin : g_column
    localparam LANE = slot / (2 * ENTRIES);
    localparam PART = slot % (2 * ENTRIES);
    localparam CHAIN = (PART / 2) % NC;

    always @(posedge clk) begin
      column_reg[slot] <= $signed(cell_w[LANE][PART*BIN_W+:BIN_W]) *
          $signed({1'b0, column_scale[(CHAIN*2+LANE)*SCALE_W+:SCALE_W]});
    end
  end

  // |D W| is at most |W|, so the rounding cannot overflow, and D = 1 gives W bit for bit.
  reg [2*MATRIX_W-1:0] column_next;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [BIN_W+SCALE_W:0] column_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (index = 0; index < 4 * ENTRIES; index = index + 1) begin
      column_rounded = (column_reg[index] + (1 <<< (SCALE_W - 2))) >>> (SCALE_W - 1);
      column_next[index*BIN_W+:BIN_W] = column_rounded[BIN_W-1:0];
    end
  end

  always @(posedge clk) begin
    m_addr <= column_word_reg;
    m_data <= {
      column_shift_reg[1],
      column_next[MATRIX_W+:MATRIX_W],
      column_shift_reg[0],
      column_next[0+:MATRIX_W]
    };
  end

endmodule

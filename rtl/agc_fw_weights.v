// Weight engine: per-frame noise level, weight cells, bias and its reciprocal.
`include "agc_defs.vh"

module agc_fw_weights #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2,
    parameter CIR_ROUNDS  = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                                                        frame_start,
    input wire [                                     `AGC_NVAR_W-1:0] frame_nvar,
    input wire                                                        h_valid,
    input wire                                                        h_first,
    input wire [NUM_CHAINS*NUM_STREAMS/CIR_ROUNDS*8*`AGC_BIN_C_W-1:0] h_data,

    output reg                                                  w_wr_en,
    output reg  [                                          5:0] w_wr_addr,
    output reg  [8*(NUM_CHAINS*NUM_STREAMS*`AGC_BIN_C_W+6)-1:0] w_wr_data,
    output wire [                  NUM_STREAMS*`AGC_BETA_W-1:0] beta_inv,
    output reg                                                  beta_ready
);

  localparam NC = NUM_CHAINS;
  localparam NS = NUM_STREAMS;
  localparam LANES = `AGC_LANES;
  localparam MATRIX_W = NC * NS * `AGC_BIN_C_W;
  localparam LANE_W = MATRIX_W + 6;
  localparam CELL_LAT = 19;
  localparam BETA_W = 18;
  localparam LANE_SUM_W = BETA_W + 3;
  localparam ACC_W = LANE_SUM_W + 6;

  integer lane_index;
  integer stream_index;

  generate
    if ((NC == 2) && (NS == 2)) begin : g_mmse

      // FRAME NOISE EXPONENT
      reg [`AGC_NVAR_W-1:0] nvar_reg;
      reg signed [6:0] k_noise_reg;
      wire signed [6:0] frame_k_noise;

      agc_fw_noise_exp u_noise_exp (
          .nvar   (frame_nvar),
          .k_noise(frame_k_noise)
      );

      always @(posedge clk) begin
        if (frame_start) begin
          nvar_reg    <= frame_nvar;
          k_noise_reg <= frame_k_noise;
        end
      end

      // CELLS
      wire [LANES*MATRIX_W-1:0] cell_w;
      wire [LANES*6-1:0] cell_shift;
      wire [LANES*2*BETA_W-1:0] cell_beta;

      genvar lane;
      genvar cir;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [4*`AGC_BIN_C_W-1:0] cell_h;

        for (cir = 0; cir < 4; cir = cir + 1) begin : g_cir
          assign cell_h[cir*`AGC_BIN_C_W+:`AGC_BIN_C_W] =
              h_data[(cir*LANES+lane)*`AGC_BIN_C_W+:`AGC_BIN_C_W];
        end

        agc_fw_weight_cell u_cell (
            .clk    (clk),
            .h      (cell_h),
            .nvar   (nvar_reg),
            .k_noise(k_noise_reg),
            .w      (cell_w[lane*MATRIX_W+:MATRIX_W]),
            .shift  (cell_shift[lane*6+:6]),
            .beta   (cell_beta[lane*2*BETA_W+:2*BETA_W])
        );
      end

      // VALID ALIGNMENT
      reg [CELL_LAT-1:0] valid_line_reg;
      reg [CELL_LAT-1:0] first_line_reg;
      reg [5:0] addr_reg;
      wire cell_valid = valid_line_reg[CELL_LAT-1];
      wire cell_first = first_line_reg[CELL_LAT-1];
      wire [5:0] cell_addr = cell_first ? 6'd0 : addr_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_line_reg <= {CELL_LAT{1'b0}};
          first_line_reg <= {CELL_LAT{1'b0}};
          addr_reg       <= 6'd0;
          w_wr_en        <= 1'b0;
        end else begin
          valid_line_reg <= {valid_line_reg[CELL_LAT-2:0], h_valid};
          first_line_reg <= {first_line_reg[CELL_LAT-2:0], h_valid && h_first};
          if (cell_valid) begin
            addr_reg <= cell_addr + 1'b1;
          end
          w_wr_en <= cell_valid;
        end
      end

      always @(posedge clk) begin
        w_wr_addr <= cell_addr;
        for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
          w_wr_data[lane_index*LANE_W+:LANE_W] <= {
            cell_shift[lane_index*6+:6], cell_w[lane_index*MATRIX_W+:MATRIX_W]
          };
        end
      end

      // BIAS SUM OVER THE FRAME
      reg [LANE_SUM_W-1:0] lane_sum[0:1];
      reg [LANE_SUM_W-1:0] lane_sum_reg[0:1];
      reg [ACC_W-1:0] acc_reg[0:1];
      reg sum_valid_reg;
      reg sum_first_reg;
      reg sum_last_reg;
      reg acc_done_reg;

      always @(*) begin
        for (stream_index = 0; stream_index < 2; stream_index = stream_index + 1) begin
          lane_sum[stream_index] = {LANE_SUM_W{1'b0}};
          for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
            lane_sum[stream_index] = lane_sum[stream_index] +
                {3'b000, cell_beta[(2*lane_index+stream_index)*BETA_W+:BETA_W]};
          end
        end
      end

      always @(posedge clk) begin
        lane_sum_reg[0] <= lane_sum[0];
        lane_sum_reg[1] <= lane_sum[1];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          sum_valid_reg <= 1'b0;
          sum_first_reg <= 1'b0;
          sum_last_reg  <= 1'b0;
          acc_done_reg  <= 1'b0;
        end else begin
          sum_valid_reg <= cell_valid;
          sum_first_reg <= cell_valid && cell_first;
          sum_last_reg  <= cell_valid && (cell_addr == 6'd63);
          acc_done_reg  <= sum_valid_reg && sum_last_reg;
        end
      end

      always @(posedge clk) begin
        if (sum_valid_reg) begin
          for (stream_index = 0; stream_index < 2; stream_index = stream_index + 1) begin
            acc_reg[stream_index] <= (sum_first_reg ? {ACC_W{1'b0}} : acc_reg[stream_index]) +
                {6'd0, lane_sum_reg[stream_index]};
          end
        end
      end

      // BIAS RECIPROCAL, EVERY STREAM READY IN THE SAME CYCLE
      wire [1:0] recip_valid;

      genvar stream;
      for (stream = 0; stream < 2; stream = stream + 1) begin : g_stream
        agc_fw_beta_inv #(
            .SUM_W(ACC_W)
        ) u_beta_inv (
            .clk       (clk),
            .rst_n     (rst_n),
            .s_valid   (acc_done_reg),
            .s_sum     (acc_reg[stream]),
            .m_valid   (recip_valid[stream]),
            .m_beta_inv(beta_inv[stream*`AGC_BETA_W+:`AGC_BETA_W])
        );
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          beta_ready <= 1'b0;
        end else if (frame_start) begin
          beta_ready <= 1'b0;
        end else if (&recip_valid) begin
          beta_ready <= 1'b1;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */  // lockstep with the engines, flags come from h
      wire unused_h_data = ^h_data;
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_quad

      localparam QUAD_LAT = 50;
      localparam ENGINES = NC * NS / 2;
      localparam BANK_W = ENGINES * LANES * `AGC_BIN_C_W;
      localparam CELL_H_W = 16 * `AGC_BIN_C_W;
      localparam QUAD_BETA_W = 4 * BETA_W;
      localparam PAIR_SUM_W = BETA_W + 1;
      localparam QUAD_ACC_W = PAIR_SUM_W + 8;

      // FRAME NOISE EXPONENT
      reg [`AGC_NVAR_W-1:0] nvar_reg;
      reg signed [6:0] k_noise_reg;
      wire signed [6:0] frame_k_noise;

      agc_fw_noise_exp u_noise_exp (
          .nvar   (frame_nvar),
          .k_noise(frame_k_noise)
      );

      always @(posedge clk) begin
        if (frame_start) begin
          nvar_reg    <= frame_nvar;
          k_noise_reg <= frame_k_noise;
        end
      end

      // H MEMORY WRITE
      // Round 0 holds chains 0 and 1, round 1 chains 2 and 3, one bank each, so a full beat
      // is written without a mask.
      reg next_round_reg;
      reg round_reg;
      reg [5:0] h_beat_reg;
      wire h_round = h_first ? next_round_reg : round_reg;
      wire [5:0] h_beat = h_first ? 6'd0 : h_beat_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          next_round_reg <= 1'b0;
          round_reg      <= 1'b0;
          h_beat_reg     <= 6'd0;
        end else begin
          if (frame_start) begin
            next_round_reg <= 1'b0;
          end else if (h_valid && h_first) begin
            next_round_reg <= 1'b1;
          end
          if (h_valid) begin
            round_reg  <= h_round;
            h_beat_reg <= h_beat + 1'b1;
          end
        end
      end

      // H MEMORY READ
      // The weight engine starts with the first beat of round 1 and reads one beat every
      // four cycles, so it never overtakes the round 1 writes.
      reg read_active_reg;
      reg [7:0] read_count_reg;
      wire read_start = h_valid && h_first && h_round;
      wire read_en = read_active_reg && (read_count_reg[1:0] == 2'd0);
      wire [BANK_W-1:0] bank_data[0:1];

      always @(posedge clk) begin
        if (!rst_n) begin
          read_active_reg <= 1'b0;
          read_count_reg  <= 8'd0;
        end else if (read_start) begin
          read_active_reg <= 1'b1;
          read_count_reg  <= 8'd0;
        end else if (read_active_reg) begin
          read_count_reg <= read_count_reg + 1'b1;
          if (read_count_reg == 8'd255) begin
            read_active_reg <= 1'b0;
          end
        end
      end

      genvar bank;
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        agc_ram_1r1w #(
            .DATA_W(BANK_W),
            .ADDR_W(6)
        ) u_h_mem (
            .clk    (clk),
            .wr_en  (h_valid && (h_round == bank)),
            .wr_addr(h_beat),
            .wr_data(h_data),
            .rd_en  (read_en),
            .rd_addr(read_count_reg[7:2]),
            .rd_data(bank_data[bank])
        );
      end

      // SUBCARRIER PAIR SELECT
      reg sel_valid_reg;
      reg [7:0] sel_count_reg;
      reg cell_in_valid_reg;
      reg [7:0] cell_in_count_reg;
      reg [CELL_H_W-1:0] cell_h_reg[0:1];
      integer cir_index;

      always @(posedge clk) begin
        if (!rst_n) begin
          sel_valid_reg     <= 1'b0;
          cell_in_valid_reg <= 1'b0;
        end else begin
          sel_valid_reg     <= read_active_reg;
          cell_in_valid_reg <= sel_valid_reg;
        end
      end

      always @(posedge clk) begin
        sel_count_reg     <= read_count_reg;
        cell_in_count_reg <= sel_count_reg;
        for (lane_index = 0; lane_index < 2; lane_index = lane_index + 1) begin
          for (cir_index = 0; cir_index < 16; cir_index = cir_index + 1) begin
            cell_h_reg[lane_index][cir_index*`AGC_BIN_C_W+:`AGC_BIN_C_W] <=
                bank_data[cir_index>>3][((cir_index&7)*LANES+2*sel_count_reg[1:0]+lane_index)*
                `AGC_BIN_C_W+:`AGC_BIN_C_W];
          end
        end
      end

      // CELLS
      wire [CELL_H_W-1:0] cell_w[0:1];
      wire [5:0] cell_shift[0:1];
      wire [QUAD_BETA_W-1:0] cell_beta[0:1];

      genvar cell_index;
      for (cell_index = 0; cell_index < 2; cell_index = cell_index + 1) begin : g_cell
        agc_fw_quad_cell u_cell (
            .clk    (clk),
            .h      (cell_h_reg[cell_index]),
            .nvar   (nvar_reg),
            .k_noise(k_noise_reg),
            .w      (cell_w[cell_index]),
            .shift  (cell_shift[cell_index]),
            .beta   (cell_beta[cell_index])
        );
      end

      // VALID ALIGNMENT
      reg [QUAD_LAT-1:0] valid_line_reg;
      wire cell_valid = valid_line_reg[QUAD_LAT-1];
      wire [7:0] cell_count;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_line_reg <= {QUAD_LAT{1'b0}};
          w_wr_en        <= 1'b0;
        end else begin
          valid_line_reg <= {valid_line_reg[QUAD_LAT-2:0], cell_in_valid_reg};
          w_wr_en        <= cell_valid && (cell_count[1:0] == 2'd3);
        end
      end

      agc_fw_delay #(
          .WIDTH(8),
          .DEPTH(QUAD_LAT)
      ) u_count_line (
          .clk     (clk),
          .in_data (cell_in_count_reg),
          .out_data(cell_count)
      );

      // W MEMORY BEAT
      // Lanes 2q and 2q + 1 arrive in cycle q of a beat, the word is written with lanes 6 and 7.
      reg  [6*LANE_W-1:0] collect_reg;
      wire [2*LANE_W-1:0] pair_word = {cell_shift[1], cell_w[1], cell_shift[0], cell_w[0]};

      always @(posedge clk) begin
        if (cell_valid) begin
          case (cell_count[1:0])
            2'd0: collect_reg[0+:2*LANE_W] <= pair_word;
            2'd1: collect_reg[2*LANE_W+:2*LANE_W] <= pair_word;
            2'd2: collect_reg[4*LANE_W+:2*LANE_W] <= pair_word;
            default: ;
          endcase
        end
        w_wr_addr <= cell_count[7:2];
        w_wr_data <= {pair_word, collect_reg};
      end

      // BIAS SUM OVER THE FRAME
      reg [PAIR_SUM_W-1:0] pair_sum_reg[0:3];
      reg [QUAD_ACC_W-1:0] acc_reg[0:3];
      reg sum_valid_reg;
      reg sum_first_reg;
      reg sum_last_reg;
      reg acc_done_reg;

      always @(posedge clk) begin
        for (stream_index = 0; stream_index < 4; stream_index = stream_index + 1) begin
          pair_sum_reg[stream_index] <= {1'b0, cell_beta[0][stream_index*BETA_W+:BETA_W]} +
              {1'b0, cell_beta[1][stream_index*BETA_W+:BETA_W]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          sum_valid_reg <= 1'b0;
          sum_first_reg <= 1'b0;
          sum_last_reg  <= 1'b0;
          acc_done_reg  <= 1'b0;
        end else begin
          sum_valid_reg <= cell_valid;
          sum_first_reg <= cell_valid && (cell_count == 8'd0);
          sum_last_reg  <= cell_valid && (cell_count == 8'd255);
          acc_done_reg  <= sum_valid_reg && sum_last_reg;
        end
      end

      always @(posedge clk) begin
        if (sum_valid_reg) begin
          for (stream_index = 0; stream_index < 4; stream_index = stream_index + 1) begin
            acc_reg[stream_index] <= (sum_first_reg ? {QUAD_ACC_W{1'b0}} : acc_reg[stream_index]) +
                {8'd0, pair_sum_reg[stream_index]};
          end
        end
      end

      // BIAS RECIPROCAL, EVERY STREAM READY IN THE SAME CYCLE
      wire [3:0] recip_valid;

      genvar stream;
      for (stream = 0; stream < 4; stream = stream + 1) begin : g_stream
        agc_fw_beta_inv #(
            .SUM_W(QUAD_ACC_W)
        ) u_beta_inv (
            .clk       (clk),
            .rst_n     (rst_n),
            .s_valid   (acc_done_reg),
            .s_sum     (acc_reg[stream]),
            .m_valid   (recip_valid[stream]),
            .m_beta_inv(beta_inv[stream*`AGC_BETA_W+:`AGC_BETA_W])
        );
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          beta_ready <= 1'b0;
        end else if (frame_start) begin
          beta_ready <= 1'b0;
        end else if (&recip_valid) begin
          beta_ready <= 1'b1;
        end
      end
    end
  endgenerate

endmodule

// Builds the status record with SNR per stream, GI counts, warnings and error code.
`include "agc_defs.vh"

module agc_eq_record #(
    parameter NUM_STREAMS = 2
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      req,
    input  wire [    `AGC_REC_W-1:0] base,
    input  wire                      aborted,
    input  wire                      trunc,
    input  wire [              12:0] blocks,
    input  wire [              12:0] gi_blocks,  // GIs in the SNR and the GI error test
    input  wire [               7:0] missed,
    input  wire [NUM_STREAMS*37-1:0] err_sum,
    input  wire [NUM_STREAMS*16-1:0] excess,     // beta_inv - 2^14 of block 0
    input  wire [              15:0] ratio,      // UQ8.8
    output reg                       rec_valid,
    output reg  [    `AGC_REC_W-1:0] rec_data
);

  localparam NS = NUM_STREAMS;
  localparam MAX_STREAMS = 4;
  localparam [17:0] DB_PER_OCTAVE = 18'd197283;  // 10 log10(2) x 2^16
  localparam signed [7:0] UNIT_OCTAVES = 8'sd20;

  // STAGE 1: LEADING ONES AND PREDICTED VARIANCE
  reg        s1_valid_reg;
  reg [ 5:0] s1_lead_err_reg [0:NS-1];
  reg [36:0] s1_err_reg      [0:NS-1];
  reg [31:0] s1_limit_reg    [0:NS-1];
  reg [ 3:0] s1_lead_blk_reg;
  reg [12:0] s1_blocks_reg;

  reg [ 5:0] lead_err        [0:NS-1];
  reg [ 3:0] lead_blk;
  integer s, b;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      lead_err[s] = 6'd0;
      for (b = 0; b < 37; b = b + 1) begin
        if (err_sum[37*s+b]) begin
          lead_err[s] = b[5:0];
        end
      end
    end
    lead_blk = 4'd0;
    for (b = 0; b < 13; b = b + 1) begin
      if (gi_blocks[b]) begin
        lead_blk = b[3:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= req;
    end
  end

  always @(posedge clk) begin
    if (req) begin
      for (s = 0; s < NS; s = s + 1) begin
        s1_lead_err_reg[s] <= lead_err[s];
        s1_err_reg[s]      <= err_sum[37*s+:37];
        s1_limit_reg[s]    <= excess[16*s+:16] * ratio;
      end
      s1_lead_blk_reg <= lead_blk;
      s1_blocks_reg   <= gi_blocks;
    end
  end

  // STAGE 2: MANTISSA INDEX AND GI ERROR TEST
  reg           s2_valid_reg;
  reg  [   6:0] s2_index_err_reg                                                          [0:NS-1];
  reg  [   6:0] s2_index_blk_reg;
  reg  [   5:0] s2_lead_err_reg                                                           [0:NS-1];
  reg  [   3:0] s2_lead_blk_reg;
  reg  [NS-1:0] s2_gi_error_reg;
  reg           s2_has_blocks_reg;

  // Only the seven bits below the leading one are kept from the normalized values.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  49:0] s1_blk_norm = {37'd0, s1_blocks_reg} << (6'd49 - {2'd0, s1_lead_blk_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NS; g = g + 1) begin : g_norm
      wire [49:0] err_norm = {13'd0, s1_err_reg[g]} << (6'd49 - s1_lead_err_reg[g]);
      wire [44:0] limit = s1_limit_reg[g] * s1_blocks_reg;
      wire [44:0] err_x4 = {6'd0, s1_err_reg[g], 2'b00};

      always @(posedge clk) begin
        if (s1_valid_reg) begin
          s2_index_err_reg[g] <= err_norm[48:42];
          /* verilator lint_on UNUSEDSIGNAL */
          s2_lead_err_reg[g]  <= s1_lead_err_reg[g];
          s2_gi_error_reg[g]  <= (s1_blocks_reg != 13'd0) && (err_x4 > limit);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_index_blk_reg  <= s1_blk_norm[48:42];
      s2_lead_blk_reg   <= s1_lead_blk_reg;
      s2_has_blocks_reg <= (s1_blocks_reg != 13'd0);
    end
  end

  // STAGE 3: SNR IN Q8.8 DB
  reg           s3_valid_reg;
  reg  [  15:0] s3_snr_reg      [0:NS-1];
  reg  [NS-1:0] s3_gi_error_reg;
  wire [   9:0] table_blk;

  agc_eq_db_table u_table_blk (
      .index(s2_index_blk_reg),
      .value(table_blk)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  generate
    for (g = 0; g < NS; g = g + 1) begin : g_snr
      wire [9:0] table_err;
      wire signed [ 7:0] octaves = {4'd0, s2_lead_blk_reg} - {2'd0, s2_lead_err_reg[g]} + UNIT_OCTAVES;
      wire signed [27:0] octave_db = octaves * $signed({1'b0, DB_PER_OCTAVE});
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [27:0] snr_full = ((octave_db + 28'sd128) >>> 8) + $signed(
          {18'd0, table_blk}
      ) - $signed(
          {18'd0, table_err}
      );

      /* verilator lint_on UNUSEDSIGNAL */

      agc_eq_db_table u_table_err (
          .index(s2_index_err_reg[g]),
          .value(table_err)
      );

      always @(posedge clk) begin
        if (s2_valid_reg) begin
          s3_snr_reg[g] <= s2_has_blocks_reg ? snr_full[15:0] : 16'd0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_gi_error_reg <= s2_gi_error_reg;
    end
  end

  // RECORD FIELDS
  reg [`AGC_REC_W-1:0] fields;
  reg [`AGC_REC_W-1:0] base_s1_reg;
  reg [`AGC_REC_W-1:0] base_s2_reg;
  reg [`AGC_REC_W-1:0] base_s3_reg;
  reg [           1:0] flags_s1_reg;
  reg [           1:0] flags_s2_reg;
  reg [           1:0] flags_s3_reg;
  reg [          20:0] counts_s1_reg;
  reg [          20:0] counts_s2_reg;
  reg [          20:0] counts_s3_reg;

  always @(posedge clk) begin
    if (req) begin
      base_s1_reg   <= base;
      flags_s1_reg  <= {trunc, aborted};
      counts_s1_reg <= {missed, blocks};
    end
    if (s1_valid_reg) begin
      base_s2_reg   <= base_s1_reg;
      flags_s2_reg  <= flags_s1_reg;
      counts_s2_reg <= counts_s1_reg;
    end
    if (s2_valid_reg) begin
      base_s3_reg   <= base_s2_reg;
      flags_s3_reg  <= flags_s2_reg;
      counts_s3_reg <= counts_s2_reg;
    end
  end

  always @(*) begin
    fields = base_s3_reg;
    if (flags_s3_reg[0]) begin
      fields[`AGC_REC_ERROR] = `AGC_ERR_TRUNCATED;
    end
    fields[104+`AGC_WARN_TRUNCATED] = base_s3_reg[104+`AGC_WARN_TRUNCATED] || flags_s3_reg[1];
    fields[104+`AGC_WARN_GI_ERROR]  = base_s3_reg[104+`AGC_WARN_GI_ERROR] || (|s3_gi_error_reg);
    for (s = 0; s < MAX_STREAMS; s = s + 1) begin
      fields[320+16*s+:16] = 16'd0;
    end
    for (s = 0; s < NS; s = s + 1) begin
      fields[320+16*s+:16] = s3_snr_reg[s];
    end
    fields[`AGC_REC_BLOCKS] = counts_s3_reg[12:0];
    fields[`AGC_REC_MISSED_GI] = counts_s3_reg[20:13];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      rec_valid <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      rec_data <= fields;
    end
  end

endmodule

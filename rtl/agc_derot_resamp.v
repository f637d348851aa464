// Derotator, elastic buffer and Farrow resampler of one chain's conditioned stream.
`include "agc_defs.vh"

module agc_derot_resamp (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    input  wire [ `AGC_IDX_W-1:0] s_tag,
    input  wire [`AGC_BEAT_W-1:0] s_data,
    input  wire                   freq_load,
    input  wire [           23:0] freq,
    input  wire                   phase_clear,
    input  wire                   align_load,
    input  wire [            2:0] align_phase,
    input  wire                   rate_load,
    input  wire [           23:0] rate,
    input  wire                   frac_load,
    input  wire [           15:0] frac,
    input  wire                   hold_load,
    input  wire [           29:0] hold_drift,
    input  wire                   load_at,
    input  wire [ `AGC_IDX_W-1:0] load_chip,
    input  wire                   grid_load,
    input  wire [ `AGC_IDX_W-1:0] grid_chip,
    output wire                   m_valid,
    output wire [ `AGC_IDX_W-1:0] m_tag,
    output wire [`AGC_BEAT_W-1:0] m_data,
    output wire                   m_ins,
    output wire                   m_del,
    output wire [           15:0] m_drift,
    output wire [           27:0] hold_phase,
    output wire                   overflow
);

  localparam LANES = `AGC_LANES;
  localparam SW = `AGC_SW;
  localparam SAMPLE_W = `AGC_SAMPLE_W;
  localparam BEAT_W = `AGC_BEAT_W;
  localparam IDX_W = `AGC_IDX_W;
  localparam TRIG_W = 16;
  localparam PRODUCT_W = SW + TRIG_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam FRAC_BITS = 15;  // cosine and sine scale 2^15
  localparam ROUNDED_W = SUM_W - FRAC_BITS;
  localparam NCO_STAGES = 3;
  localparam signed [SW-1:0] SAMPLE_MAX = {1'b0, {(SW - 1) {1'b1}}};
  localparam signed [SW-1:0] SAMPLE_MIN = {1'b1, {(SW - 1) {1'b0}}};
  localparam signed [ROUNDED_W-1:0] ROUNDED_MAX = {
    {(ROUNDED_W - SW + 1) {1'b0}}, {(SW - 1) {1'b1}}
  };
  localparam signed [ROUNDED_W-1:0] ROUNDED_MIN = {
    {(ROUNDED_W - SW + 1) {1'b1}}, {(SW - 1) {1'b0}}
  };

  // RESTART MARK
  // A clear in a bubble cycle belongs to the next valid beat, as for the NCO.
  reg  clear_pending_reg;
  wire restart_now = s_valid && (phase_clear || clear_pending_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_pending_reg <= 1'b0;
    end else if (s_valid) begin
      clear_pending_reg <= 1'b0;
    end else if (phase_clear) begin
      clear_pending_reg <= 1'b1;
    end
  end

  // NCO
  wire [LANES*TRIG_W-1:0] nco_cos;
  wire [LANES*TRIG_W-1:0] nco_sin;

  agc_nco u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .freq_load  (freq_load),
      .freq       (freq),
      .phase_clear(phase_clear),
      .m_cos      (nco_cos),
      .m_sin      (nco_sin)
  );

  // DATA PIPELINE TO THE NCO OUTPUT
  reg [NCO_STAGES-1:0] valid_pipe_reg;
  reg [NCO_STAGES*IDX_W-1:0] tag_pipe_reg;
  reg [NCO_STAGES*BEAT_W-1:0] data_pipe_reg;
  reg [NCO_STAGES-1:0] restart_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {NCO_STAGES{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[NCO_STAGES-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      tag_pipe_reg[IDX_W-1:0] <= s_tag;
      data_pipe_reg[BEAT_W-1:0] <= s_data;
      restart_pipe_reg[0] <= restart_now;
    end
  end

  genvar slot;
  generate
    for (slot = 1; slot < NCO_STAGES; slot = slot + 1) begin : g_pipe
      always @(posedge clk) begin
        if (valid_pipe_reg[slot-1]) begin
          tag_pipe_reg[slot*IDX_W+:IDX_W] <= tag_pipe_reg[(slot-1)*IDX_W+:IDX_W];
          data_pipe_reg[slot*BEAT_W+:BEAT_W] <= data_pipe_reg[(slot-1)*BEAT_W+:BEAT_W];
          restart_pipe_reg[slot] <= restart_pipe_reg[slot-1];
        end
      end
    end
  endgenerate

  wire                       valid_3 = valid_pipe_reg[NCO_STAGES-1];
  wire [          IDX_W-1:0] tag_3 = tag_pipe_reg[(NCO_STAGES-1)*IDX_W+:IDX_W];
  wire [         BEAT_W-1:0] data_3 = data_pipe_reg[(NCO_STAGES-1)*BEAT_W+:BEAT_W];
  wire                       restart_3 = restart_pipe_reg[NCO_STAGES-1];

  // PRODUCTS
  reg                        valid_4_reg;
  reg  [          IDX_W-1:0] tag_4_reg;
  reg                        restart_4_reg;
  reg  [LANES*PRODUCT_W-1:0] i_cos_reg;
  reg  [LANES*PRODUCT_W-1:0] q_sin_reg;
  reg  [LANES*PRODUCT_W-1:0] q_cos_reg;
  reg  [LANES*PRODUCT_W-1:0] i_sin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_4_reg <= 1'b0;
    end else begin
      valid_4_reg <= valid_3;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_product
      wire signed [    SW-1:0] sample_i = data_3[lane*SAMPLE_W+:SW];
      wire signed [    SW-1:0] sample_q = data_3[lane*SAMPLE_W+SW+:SW];
      wire signed [TRIG_W-1:0] cosine = nco_cos[lane*TRIG_W+:TRIG_W];
      wire signed [TRIG_W-1:0] sine = nco_sin[lane*TRIG_W+:TRIG_W];

      always @(posedge clk) begin
        if (valid_3) begin
          i_cos_reg[lane*PRODUCT_W+:PRODUCT_W] <= sample_i * cosine;
          q_sin_reg[lane*PRODUCT_W+:PRODUCT_W] <= sample_q * sine;
          q_cos_reg[lane*PRODUCT_W+:PRODUCT_W] <= sample_q * cosine;
          i_sin_reg[lane*PRODUCT_W+:PRODUCT_W] <= sample_i * sine;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_3) begin
      tag_4_reg     <= tag_3;
      restart_4_reg <= restart_3;
    end
  end

  // ROUND AND SATURATE
  reg              valid_5_reg;
  reg [ IDX_W-1:0] tag_5_reg;
  reg              restart_5_reg;
  reg [BEAT_W-1:0] rotated_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_5_reg <= 1'b0;
    end else begin
      valid_5_reg <= valid_4_reg;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round
      wire signed [PRODUCT_W-1:0] i_cos = i_cos_reg[lane*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] q_sin = q_sin_reg[lane*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] q_cos = q_cos_reg[lane*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] i_sin = i_sin_reg[lane*PRODUCT_W+:PRODUCT_W];
      wire signed [SUM_W-1:0] half = {{(SUM_W - FRAC_BITS) {1'b0}}, 1'b1, {(FRAC_BITS - 1) {1'b0}}};
      wire signed [SUM_W-1:0] sum_i = i_cos + q_sin + half;
      wire signed [SUM_W-1:0] sum_q = q_cos - i_sin + half;
      // verilator lint_off UNUSEDSIGNAL
      // The fraction bits are dropped after rounding.
      wire signed [SUM_W-1:0] shifted_i = sum_i >>> FRAC_BITS;
      wire signed [SUM_W-1:0] shifted_q = sum_q >>> FRAC_BITS;
      // verilator lint_on UNUSEDSIGNAL
      wire signed [ROUNDED_W-1:0] rounded_i = shifted_i[ROUNDED_W-1:0];
      wire signed [ROUNDED_W-1:0] rounded_q = shifted_q[ROUNDED_W-1:0];
      reg signed [SW-1:0] saturated_i;
      reg signed [SW-1:0] saturated_q;

      always @(*) begin
        if (rounded_i > ROUNDED_MAX) begin
          saturated_i = SAMPLE_MAX;
        end else if (rounded_i < ROUNDED_MIN) begin
          saturated_i = SAMPLE_MIN;
        end else begin
          saturated_i = rounded_i[SW-1:0];
        end
        if (rounded_q > ROUNDED_MAX) begin
          saturated_q = SAMPLE_MAX;
        end else if (rounded_q < ROUNDED_MIN) begin
          saturated_q = SAMPLE_MIN;
        end else begin
          saturated_q = rounded_q[SW-1:0];
        end
      end

      always @(posedge clk) begin
        if (valid_4_reg) begin
          rotated_reg[lane*SAMPLE_W+:SAMPLE_W] <= {saturated_q, saturated_i};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_4_reg) begin
      tag_5_reg     <= tag_4_reg;
      restart_5_reg <= restart_4_reg;
    end
  end

  // PREFILTER
  wire                          pre_valid;
  wire [             IDX_W-1:0] pre_tag;
  wire                          pre_restart;
  wire [`AGC_RESAMP_BEAT_W-1:0] pre_data;

  agc_resamp_prefilter u_prefilter (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (valid_5_reg),
      .s_tag    (tag_5_reg),
      .s_restart(restart_5_reg),
      .s_data   (rotated_reg),
      .m_valid  (pre_valid),
      .m_tag    (pre_tag),
      .m_restart(pre_restart),
      .m_data   (pre_data)
  );

  // ELASTIC BUFFER
  wire                           emit_valid;
  wire [              IDX_W-1:0] emit_tag;
  wire [14*2*`AGC_RESAMP_GW-1:0] emit_window;
  wire [                   11:0] emit_mu;
  wire                           emit_ins;
  wire                           emit_del;
  wire [                   15:0] emit_drift;
  wire [          LANES*2*5-1:0] emit_taps;
  // verilator lint_off UNUSEDSIGNAL
  // The tap selects carry the offset and the slip lane to the Farrow.
  wire [                    1:0] emit_offset;
  wire                           emit_shift;
  wire [                    2:0] emit_lane;
  // verilator lint_on UNUSEDSIGNAL

  agc_resamp_buffer u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (pre_valid),
      .s_tag      (pre_tag),
      .s_restart  (pre_restart),
      .s_data     (pre_data),
      .rate_load  (rate_load),
      .rate       (rate),
      .frac_load  (frac_load),
      .frac       (frac),
      .hold_load  (hold_load),
      .hold_drift (hold_drift),
      .load_at    (load_at),
      .load_chip  (load_chip),
      .grid_load  (grid_load),
      .grid_chip  (grid_chip),
      .align_load (align_load),
      .align_phase(align_phase),
      .emit_valid (emit_valid),
      .emit_tag   (emit_tag),
      .emit_window(emit_window),
      .emit_offset(emit_offset),
      .emit_mu    (emit_mu),
      .emit_ins   (emit_ins),
      .emit_del   (emit_del),
      .emit_shift (emit_shift),
      .emit_lane  (emit_lane),
      .emit_drift (emit_drift),
      .emit_taps  (emit_taps),
      .held_mu    (hold_phase),
      .overflow   (overflow)
  );

  // FARROW INTERPOLATOR
  agc_resamp_farrow u_farrow (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (emit_valid),
      .s_tag   (emit_tag),
      .s_window(emit_window),
      .s_taps  (emit_taps),
      .s_mu    (emit_mu),
      .s_ins   (emit_ins),
      .s_del   (emit_del),
      .s_drift (emit_drift),
      .m_valid (m_valid),
      .m_tag   (m_tag),
      .m_data  (m_data),
      .m_ins   (m_ins),
      .m_del   (m_del),
      .m_drift (m_drift)
  );

endmodule

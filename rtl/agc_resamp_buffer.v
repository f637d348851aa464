// Elastic buffer and slip control of the resampler: sample window, beat FIFO, Farrow phase.
`include "agc_defs.vh"

module agc_resamp_buffer (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           s_valid,
    input  wire [         `AGC_IDX_W-1:0] s_tag,
    input  wire                           s_restart,
    input  wire [ `AGC_RESAMP_BEAT_W-1:0] s_data,
    input  wire                           rate_load,
    input  wire [                   23:0] rate,
    input  wire                           frac_load,
    input  wire [                   15:0] frac,
    input  wire                           align_load,
    input  wire [                    2:0] align_phase,
    output wire                           emit_valid,
    output wire [         `AGC_IDX_W-1:0] emit_tag,
    output wire [13*2*`AGC_RESAMP_GW-1:0] emit_window,
    output wire [                    1:0] emit_offset,
    output wire [                   11:0] emit_mu,
    output wire                           emit_ins,
    output wire                           emit_del,
    output reg                            overflow
);

  localparam IDX_W = `AGC_IDX_W;
  localparam GW = `AGC_RESAMP_GW;
  localparam GS = 2 * GW;
  localparam GBEAT_W = `AGC_RESAMP_BEAT_W;
  localparam LANES = `AGC_LANES;
  localparam WINDOW = 32;
  localparam FILL_W = 6;
  localparam NEED = 13;
  localparam ROOM = WINDOW - LANES;
  localparam FIFO_LOG2 = 5;
  localparam MU_W = 28;
  localparam STEP_W = MU_W + 2;
  localparam FRAC_W = 13;
  localparam PHASE_W = 15;
  localparam signed [15:0] FRAC_MAX = 16'sd4095;
  localparam signed [15:0] FRAC_MIN = -16'sd4096;

  // CONTROLS
  reg signed [23:0] rate_reg;
  reg signed [FRAC_W-1:0] frac_reg;
  reg [2:0] align_reg;
  reg skip_pending_reg;
  wire signed [15:0] frac_in = frac;
  wire       [ FRAC_W-1:0] frac_clamped = (frac_in > FRAC_MAX) ? FRAC_MAX[FRAC_W-1:0] :
      (frac_in < FRAC_MIN) ? FRAC_MIN[FRAC_W-1:0] : frac_in[FRAC_W-1:0];

  // WINDOW AND POSITION STATE
  reg [WINDOW*GS-1:0] window_reg;
  reg [FILL_W-1:0] fill_reg;
  reg [IDX_W-1:0] base_reg;  // sample index of window entry 0
  reg [IDX_W-1:0] chip_reg;  // chip index of the next output beat
  reg [MU_W-1:0] mu_reg;

  // FIFO
  wire fifo_s_ready;
  wire fifo_m_valid;
  wire [GBEAT_W-1:0] fifo_m_data;
  wire [FIFO_LOG2:0] fifo_count;
  wire fifo_busy = (fifo_count != {(FIFO_LOG2 + 1) {1'b0}});

  // DECISIONS
  wire restart_now = s_valid && s_restart;
  wire skip_now = !restart_now && skip_pending_reg && (fill_reg >= LANES[FILL_W-1:0]);
  wire emit_now = !restart_now && !skip_now && (fill_reg >= NEED[FILL_W-1:0]);

  // The phase step of the next emit is formed a cycle ahead from the next phase and
  // rate, so the slip decision starts at a register.
  reg signed [STEP_W-1:0] mu_step_reg;
  wire ins_now = mu_step_reg[STEP_W-1];
  wire del_now = !mu_step_reg[STEP_W-1] && mu_step_reg[MU_W];
  wire [FILL_W-1:0] take = ins_now ? 6'd7 : (del_now ? 6'd9 : 6'd8);
  wire [2:0] delta = align_reg - base_reg[2:0] - 3'd2;
  wire [FILL_W-1:0] shift = emit_now ? take : (skip_now ? {3'd0, delta} : {FILL_W{1'b0}});
  wire [FILL_W-1:0] fill_after = fill_reg - shift;
  wire room = (fill_after <= ROOM[FILL_W-1:0]);

  wire take_fifo = fifo_busy && fifo_m_valid && room && !restart_now;
  wire take_input = !fifo_busy && s_valid && room && !restart_now;
  wire append = take_fifo || take_input;
  wire push = s_valid && !restart_now && (fifo_busy || !room);
  wire [GBEAT_W-1:0] source = fifo_busy ? fifo_m_data : s_data;

  agc_fifo_ram #(
      .DATA_W    (GBEAT_W),
      .DEPTH_LOG2(FIFO_LOG2)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (restart_now),
      .s_valid(push),
      .s_ready(fifo_s_ready),
      .s_data (s_data),
      .m_valid(fifo_m_valid),
      .m_ready(take_fifo),
      .m_data (fifo_m_data),
      .count  (fifo_count)
  );

  // WINDOW UPDATE
  reg     [WINDOW*GS-1:0] window_next;
  // verilator lint_off UNUSEDSIGNAL
  // Kept entries lie below 32, so the top bit is not needed.
  reg     [   FILL_W-1:0] kept_index;
  // verilator lint_on UNUSEDSIGNAL
  reg     [   FILL_W-1:0] new_index;
  integer                 entry;

  // Kept entries satisfy entry + shift < fill, so the index never wraps.
  always @(*) begin
    for (entry = 0; entry < WINDOW; entry = entry + 1) begin
      kept_index = entry[FILL_W-1:0] + shift;
      new_index  = entry[FILL_W-1:0] - fill_after;
      if (entry < fill_after) begin
        window_next[entry*GS+:GS] = window_reg[kept_index[4:0]*GS+:GS];
      end else if (new_index[FILL_W-1:3] == 3'd0) begin
        window_next[entry*GS+:GS] = source[new_index[2:0]*GS+:GS];
      end else begin
        window_next[entry*GS+:GS] = window_reg[entry*GS+:GS];
      end
    end
  end

  always @(posedge clk) begin
    if (restart_now) begin
      window_reg[GBEAT_W-1:0] <= s_data;
    end else if (shift != {FILL_W{1'b0}} || append) begin
      window_reg <= window_next;
    end
  end

  // POSITION AND CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      rate_reg         <= 24'sd0;
      frac_reg         <= {FRAC_W{1'b0}};
      align_reg        <= 3'd0;
      skip_pending_reg <= 1'b0;
      fill_reg         <= {FILL_W{1'b0}};
      base_reg         <= {IDX_W{1'b0}};
      chip_reg         <= {IDX_W{1'b0}};
      mu_reg           <= {MU_W{1'b0}};
      overflow         <= 1'b0;
    end else begin
      if (rate_load) rate_reg <= rate;
      if (frac_load) frac_reg <= frac_clamped;
      if (align_load) align_reg <= align_phase;
      if (align_load) skip_pending_reg <= 1'b1;
      else if (skip_now) skip_pending_reg <= 1'b0;
      overflow <= push && !fifo_s_ready;

      if (restart_now) begin
        fill_reg <= LANES[FILL_W-1:0];
        base_reg <= s_tag;
        chip_reg <= s_tag + 32'd2;
        mu_reg   <= {MU_W{1'b0}};
      end else begin
        fill_reg <= append ? fill_after + 6'd8 : fill_after;
        if (fill_reg == {FILL_W{1'b0}} && take_input) begin
          base_reg <= s_tag;
          chip_reg <= s_tag + 32'd2;
        end else begin
          base_reg <= base_reg + {{(IDX_W - FILL_W) {1'b0}}, shift};
          if (emit_now) chip_reg <= chip_reg + 32'd8;
          if (skip_now) chip_reg <= base_reg + {29'd0, delta} + 32'd2;
        end
        if (emit_now) mu_reg <= mu_step_reg[MU_W-1:0];
      end
    end
  end

  // NEXT PHASE STEP
  wire [MU_W-1:0] mu_next = restart_now ? {MU_W{1'b0}} : (emit_now ? mu_step_reg[MU_W-1:0] : mu_reg);
  wire signed [23:0] rate_next = rate_load ? rate : rate_reg;
  wire signed [STEP_W-1:0] rate_step = {{(STEP_W - 27) {rate_next[23]}}, rate_next, 3'b000};

  always @(posedge clk) begin
    if (!rst_n) begin
      mu_step_reg <= {STEP_W{1'b0}};
    end else begin
      mu_step_reg <= $signed({2'b00, mu_next}) - rate_step;
    end
  end

  // EMIT
  // Chain offset and Farrow phase: the integer part moves the taps by -1, 0 or +1.
  // verilator lint_off UNUSEDSIGNAL
  // The phase lies in -4096 .. 8190, so bit 14 is a sign copy.
  wire signed [PHASE_W-1:0] phase = $signed(
      {3'b000, mu_reg[MU_W-1:MU_W-12]}
  ) + $signed(
      {{(PHASE_W - FRAC_W) {frac_reg[FRAC_W-1]}}, frac_reg}
  );
  // verilator lint_on UNUSEDSIGNAL

  assign emit_valid  = emit_now;
  assign emit_tag    = chip_reg;
  assign emit_window = window_reg[13*GS-1:0];
  assign emit_offset = phase[13:12];
  assign emit_mu     = phase[11:0];
  assign emit_ins    = ins_now;
  assign emit_del    = del_now;

endmodule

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
    input  wire                           hold_load,
    input  wire [                   29:0] hold_drift,
    input  wire                           load_at,
    input  wire [         `AGC_IDX_W-1:0] load_chip,
    input  wire                           grid_load,
    input  wire [         `AGC_IDX_W-1:0] grid_chip,
    input  wire                           align_load,
    input  wire [                    2:0] align_phase,
    output wire                           emit_valid,
    output wire [         `AGC_IDX_W-1:0] emit_tag,
    output wire [14*2*`AGC_RESAMP_GW-1:0] emit_window,
    output wire [                    1:0] emit_offset,
    output wire [                   11:0] emit_mu,
    output wire                           emit_ins,
    output wire                           emit_del,
    output wire                           emit_shift,
    output wire [                    2:0] emit_lane,
    output wire [                   15:0] emit_drift,
    output wire [     `AGC_LANES*2*5-1:0] emit_taps,
    output wire [                   27:0] held_mu,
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
  localparam NEED_HELD = 14;  // a deletion on a slip beat reads one more entry
  localparam ROOM = WINDOW - LANES;
  localparam FIFO_LOG2 = 5;
  localparam MU_W = 28;
  localparam STEP_W = MU_W + 2;
  localparam DRIFT_W = 16;
  localparam FRAC_W = 13;
  localparam PHASE_W = 15;
  localparam BLOCK_LOG2 = 9;
  localparam [IDX_W-1:0] GRID_LEAD = 8;
  localparam signed [15:0] FRAC_MAX = 16'sd4095;
  localparam signed [15:0] FRAC_MIN = -16'sd4096;
  localparam TAPS = 5;  // one-hot tap offsets -2 .. 2
  localparam [TAPS-1:0] TAP_CENTRE = 5'b00100;

  // CONTROLS IN FORCE
  reg signed [23:0] rate_reg;
  reg [FRAC_W-1:0] frac_reg;
  reg [2:0] align_reg;
  reg skip_pending_reg;
  reg held_reg;
  reg [STEP_W-1:0] drift_reg;  // residual delay r, 2^-28 sample
  wire signed [15:0] frac_in = frac;
  wire       [ FRAC_W-1:0] frac_clamped = (frac_in > FRAC_MAX) ? FRAC_MAX[FRAC_W-1:0] :
      (frac_in < FRAC_MIN) ? FRAC_MIN[FRAC_W-1:0] : frac_in[FRAC_W-1:0];

  // STAGED LOADS AND GRID
  reg stage_rate_valid_reg;
  reg [23:0] stage_rate_reg;
  reg stage_frac_valid_reg;
  reg [FRAC_W-1:0] stage_frac_reg;
  reg stage_hold_valid_reg;
  reg [STEP_W-1:0] stage_drift_reg;
  reg [IDX_W-1:0] stage_chip_reg;
  reg grid_valid_reg;
  reg [IDX_W-1:0] grid_lead_reg;  // G - 8

  // WINDOW AND POSITION STATE
  reg [WINDOW*GS-1:0] window_reg;
  reg [FILL_W-1:0] fill_reg;
  reg [IDX_W-1:0] base_reg;  // sample index of window entry 0
  reg [IDX_W-1:0] chip_reg;  // chip index of the next output beat
  reg [MU_W-1:0] mu_reg;

  // NEXT EMIT STATE
  // Everything the emit decision needs is registered in the cycle before, from the next
  // state, so the slip decision and the take start at registers.
  reg due_reg;  // the staged loads act at this emit
  reg emit_held_reg;
  reg [FRAC_W-1:0] emit_frac_reg;
  reg [STEP_W-1:0] step_reg;  // mu - 8 rho, or r - 8 rho in held mode
  reg ins_reg;
  reg del_reg;
  reg [2:0] slip_lane_reg;  // M, the last lane before the grid point

  // FIFO
  wire fifo_s_ready;
  wire fifo_m_valid;
  wire [GBEAT_W-1:0] fifo_m_data;
  wire [FIFO_LOG2:0] fifo_count;
  wire fifo_busy = (fifo_count != {(FIFO_LOG2 + 1) {1'b0}});

  // DECISIONS
  wire restart_now = s_valid && s_restart;
  wire skip_now = !restart_now && skip_pending_reg && (fill_reg >= LANES[FILL_W-1:0]);
  wire [FILL_W-1:0] need = emit_held_reg ? NEED_HELD[FILL_W-1:0] : NEED[FILL_W-1:0];
  wire emit_now = !restart_now && !skip_now && (fill_reg >= need);
  wire ins_now = ins_reg;
  wire del_now = del_reg;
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
  // An empty window always has room, so the first beat needs no room test.
  wire first_beat = (fill_reg == {FILL_W{1'b0}}) && s_valid && !fifo_busy && !restart_now;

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

  // NEXT POSITION
  wire [FILL_W-1:0] fill_next = restart_now ? LANES[FILL_W-1:0] :
      (append ? fill_after + 6'd8 : fill_after);
  wire [ IDX_W-1:0] base_next = (restart_now || first_beat) ? s_tag :
      base_reg + {{(IDX_W - FILL_W) {1'b0}}, shift};
  reg [IDX_W-1:0] chip_next;

  always @(*) begin
    if (restart_now || first_beat) chip_next = s_tag + 32'd2;
    else if (skip_now) chip_next = base_reg + {29'd0, delta} + 32'd2;
    else if (emit_now) chip_next = chip_reg + 32'd8;
    else chip_next = chip_reg;
  end

  // NEXT CONTROLS
  // A restart or an emit acts first, and the loads of the same cycle are taken after it.
  wire apply_staged = emit_now && due_reg;
  wire keep_staged = !restart_now && !apply_staged;
  wire rate_direct = rate_load && !load_at;
  wire frac_direct = frac_load && !load_at;
  wire hold_direct = hold_load && !load_at;
  wire rate_staged_in = rate_load && load_at;
  wire frac_staged_in = frac_load && load_at;
  wire hold_staged_in = hold_load && load_at;
  wire stage_in = rate_staged_in || frac_staged_in || hold_staged_in;

  wire stage_rate_valid_next = (keep_staged && stage_rate_valid_reg) || rate_staged_in;
  wire stage_frac_valid_next = (keep_staged && stage_frac_valid_reg) || frac_staged_in;
  wire stage_hold_valid_next = (keep_staged && stage_hold_valid_reg) || hold_staged_in;
  wire [23:0] stage_rate_next = rate_staged_in ? rate : stage_rate_reg;
  wire [FRAC_W-1:0] stage_frac_next = frac_staged_in ? frac_clamped : stage_frac_reg;
  wire [STEP_W-1:0] stage_drift_next = hold_staged_in ? hold_drift : stage_drift_reg;
  wire [IDX_W-1:0] stage_chip_next = stage_in ? load_chip : stage_chip_reg;

  // a held slip moves r by one sample
  wire [1:0] drift_turn = ins_now ? 2'b01 : (del_now ? 2'b11 : 2'b00);
  wire [STEP_W-1:0] drift_after = {step_reg[STEP_W-1:MU_W] + drift_turn, step_reg[MU_W-1:0]};

  wire signed [23:0] rate_next = rate_direct ? rate :
      ((apply_staged && stage_rate_valid_reg) ? stage_rate_reg : rate_reg);
  wire [FRAC_W-1:0] frac_next = frac_direct ? frac_clamped :
      ((apply_staged && stage_frac_valid_reg) ? stage_frac_reg : frac_reg);
  wire held_next = hold_direct || (!restart_now && (emit_now ? emit_held_reg : held_reg));
  wire [STEP_W-1:0] drift_next = hold_direct ? hold_drift : (restart_now ? {STEP_W{1'b0}} :
      ((emit_now && emit_held_reg) ? drift_after : drift_reg));
  wire [MU_W-1:0] mu_next = restart_now ? {MU_W{1'b0}} :
      ((emit_now && !emit_held_reg) ? step_reg[MU_W-1:0] : mu_reg);
  wire grid_valid_next = grid_load || (!restart_now && grid_valid_reg);
  wire [IDX_W-1:0] grid_lead_next = grid_load ? grid_chip - GRID_LEAD : grid_lead_reg;

  // NEXT EMIT
  // The steps with and without the staged loads are formed side by side, and the chip
  // comparison only selects between them.
  wire [IDX_W-1:0] due_distance = chip_next - stage_chip_next;
  wire due_next = (stage_rate_valid_next || stage_frac_valid_next || stage_hold_valid_next) &&
      !due_distance[IDX_W-1];
  wire signed [23:0] rate_staged = stage_rate_valid_next ? stage_rate_next : rate_next;
  wire [FRAC_W-1:0] frac_staged = stage_frac_valid_next ? stage_frac_next : frac_next;
  wire [STEP_W-1:0] drift_staged = stage_hold_valid_next ? stage_drift_next : drift_next;
  wire held_staged = held_next || stage_hold_valid_next;

  wire signed [STEP_W-1:0] rate_step = {{(STEP_W - 27) {rate_next[23]}}, rate_next, 3'b000};
  wire signed [STEP_W-1:0] rate_step_staged = {
    {(STEP_W - 27) {rate_staged[23]}}, rate_staged, 3'b000
  };
  wire [STEP_W-1:0] mu_step = {2'b00, mu_next} - rate_step;
  wire [STEP_W-1:0] mu_step_staged = {2'b00, mu_next} - rate_step_staged;
  wire [STEP_W-1:0] drift_step = drift_next - rate_step;
  wire [STEP_W-1:0] drift_step_staged = drift_staged - rate_step_staged;

  wire emit_held_next = due_next ? held_staged : held_next;
  reg [STEP_W-1:0] step_next;

  always @(*) begin
    case ({
      emit_held_next, due_next
    })
      2'b11:   step_next = drift_step_staged;
      2'b10:   step_next = drift_step;
      2'b01:   step_next = mu_step_staged;
      default: step_next = mu_step;
    endcase
  end

  // The beat holding chip G - 1 + 512 m (m >= 0) is a slip beat, with that chip in lane M.
  wire [IDX_W-1:0] grid_distance = chip_next - grid_lead_next;
  wire [BLOCK_LOG2-1:0] grid_ahead = grid_lead_next[BLOCK_LOG2-1:0] + 9'd7 -
      chip_next[BLOCK_LOG2-1:0];
  wire slip_beat_next = grid_valid_next && !grid_distance[IDX_W-1] &&
      (grid_ahead[BLOCK_LOG2-1:3] == {(BLOCK_LOG2 - 3) {1'b0}});

  // half a sample either way, 2^27
  wire below_half = step_next[STEP_W-1] && !(step_next[MU_W] && step_next[MU_W-1]);
  wire above_half = !step_next[STEP_W-1] && (step_next[MU_W] || step_next[MU_W-1]);
  wire ins_next = emit_held_next ? (slip_beat_next && below_half) : step_next[STEP_W-1];
  wire del_next = emit_held_next ? (slip_beat_next && above_half) :
      (!step_next[STEP_W-1] && step_next[MU_W]);

  // TAP SELECT
  // Each lane's one-hot tap offset is registered from the next emit state, as the offset
  // of the phase plus the lane's turn on a held slip beat. The select of the I half and
  // that of the Q half are separate registers under keep, because synthesis joins equal
  // registers otherwise and the tap multiplexers then hang on nets of over 100 loads.
  wire signed [PHASE_W-1:0] whole_next = $signed({3'b000, mu_next[MU_W-1:MU_W-12]});
  // verilator lint_off UNUSEDSIGNAL
  // Only the integer part of the phase selects taps.
  wire signed [PHASE_W-1:0] phase_plain = whole_next + $signed(
      {{(PHASE_W - FRAC_W) {frac_next[FRAC_W-1]}}, frac_next}
  );
  wire signed [PHASE_W-1:0] phase_staged = whole_next + $signed(
      {{(PHASE_W - FRAC_W) {frac_staged[FRAC_W-1]}}, frac_staged}
  );
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] offset_next = due_next ? phase_staged[13:12] : phase_plain[13:12];
  reg [TAPS-1:0] level_next;

  // The phase lies in -4096 .. 8190, so the offset is -1, 0 or 1.
  always @(*) begin
    case (offset_next)
      2'b00:   level_next = TAP_CENTRE;
      2'b01:   level_next = TAP_CENTRE << 1;
      default: level_next = TAP_CENTRE >> 1;
    endcase
  end

  wire slip_next = emit_held_next && (ins_next || del_next);
  wire [TAPS-1:0] level_down = {1'b0, level_next[TAPS-1:1]};
  wire [TAPS-1:0] level_up = {level_next[TAPS-2:0], 1'b0};

  genvar lane;
  genvar part;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_tap_lane
      localparam [2:0] LANE_INDEX = lane;
      wire late;

      if (lane == 0) begin : g_first
        assign late = 1'b0;
      end else begin : g_later
        assign late = slip_next && (grid_ahead[2:0] < LANE_INDEX);
      end

      wire [TAPS-1:0] select_next = late ? (ins_next ? level_down : level_up) : level_next;

      for (part = 0; part < 2; part = part + 1) begin : g_part
        (* keep *) reg [TAPS-1:0] select_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            select_reg <= TAP_CENTRE;
          end else begin
            select_reg <= select_next;
          end
        end

        assign emit_taps[(lane*2+part)*TAPS+:TAPS] = select_reg;
      end
    end
  endgenerate

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      align_reg        <= 3'd0;
      skip_pending_reg <= 1'b0;
      overflow         <= 1'b0;
    end else begin
      if (align_load) align_reg <= align_phase;
      if (align_load) skip_pending_reg <= 1'b1;
      else if (skip_now) skip_pending_reg <= 1'b0;
      overflow <= push && !fifo_s_ready;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg             <= {FILL_W{1'b0}};
      base_reg             <= {IDX_W{1'b0}};
      chip_reg             <= {IDX_W{1'b0}};
      mu_reg               <= {MU_W{1'b0}};
      rate_reg             <= 24'sd0;
      frac_reg             <= {FRAC_W{1'b0}};
      held_reg             <= 1'b0;
      drift_reg            <= {STEP_W{1'b0}};
      stage_rate_valid_reg <= 1'b0;
      stage_frac_valid_reg <= 1'b0;
      stage_hold_valid_reg <= 1'b0;
      stage_rate_reg       <= 24'd0;
      stage_frac_reg       <= {FRAC_W{1'b0}};
      stage_drift_reg      <= {STEP_W{1'b0}};
      stage_chip_reg       <= {IDX_W{1'b0}};
      grid_valid_reg       <= 1'b0;
      grid_lead_reg        <= {IDX_W{1'b0}};
      due_reg              <= 1'b0;
      emit_held_reg        <= 1'b0;
      emit_frac_reg        <= {FRAC_W{1'b0}};
      step_reg             <= {STEP_W{1'b0}};
      ins_reg              <= 1'b0;
      del_reg              <= 1'b0;
      slip_lane_reg        <= 3'd0;
    end else begin
      fill_reg             <= fill_next;
      base_reg             <= base_next;
      chip_reg             <= chip_next;
      mu_reg               <= mu_next;
      rate_reg             <= rate_next;
      frac_reg             <= frac_next;
      held_reg             <= held_next;
      drift_reg            <= drift_next;
      stage_rate_valid_reg <= stage_rate_valid_next;
      stage_frac_valid_reg <= stage_frac_valid_next;
      stage_hold_valid_reg <= stage_hold_valid_next;
      stage_rate_reg       <= stage_rate_next;
      stage_frac_reg       <= stage_frac_next;
      stage_drift_reg      <= stage_drift_next;
      stage_chip_reg       <= stage_chip_next;
      grid_valid_reg       <= grid_valid_next;
      grid_lead_reg        <= grid_lead_next;
      due_reg              <= due_next;
      emit_held_reg        <= emit_held_next;
      emit_frac_reg        <= due_next ? frac_staged : frac_next;
      step_reg             <= step_next;
      ins_reg              <= ins_next;
      del_reg              <= del_next;
      slip_lane_reg        <= grid_ahead[2:0];
    end
  end

  // EMIT
  // Chain offset and Farrow phase: the integer part moves the taps by -1, 0 or +1.
  // verilator lint_off UNUSEDSIGNAL
  // The phase lies in -4096 .. 8190, so bit 14 is a sign copy.
  wire signed [PHASE_W-1:0] phase = $signed(
      {3'b000, mu_reg[MU_W-1:MU_W-12]}
  ) + $signed(
      {{(PHASE_W - FRAC_W) {emit_frac_reg[FRAC_W-1]}}, emit_frac_reg}
  );
  // The residual delay leaves with its top 16 bits.
  wire [STEP_W-1:0] drift_beat = (due_reg && stage_hold_valid_reg) ? stage_drift_reg : drift_reg;
  // verilator lint_on UNUSEDSIGNAL

  assign emit_valid  = emit_now;
  assign emit_tag    = chip_reg;
  assign emit_window = window_reg[14*GS-1:0];
  assign emit_offset = phase[13:12];
  assign emit_mu     = phase[11:0];
  assign emit_ins    = ins_now;
  assign emit_del    = del_now;
  assign emit_shift  = emit_held_reg && (ins_now || del_now);
  assign emit_lane   = slip_lane_reg;
  assign emit_drift  = emit_held_reg ? drift_beat[STEP_W-1:STEP_W-DRIFT_W] : {DRIFT_W{1'b0}};
  assign held_mu     = mu_reg;

endmodule

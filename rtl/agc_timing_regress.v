// Two-stage quadratic-regression timing of every chain.
`include "agc_defs.vh"

module agc_timing_regress #(
    parameter NUM_CHAINS = 2
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 clear,
    input  wire [                         15:0] cfg_w,
    input  wire                                 short_lstf,
    input  wire [               NUM_CHAINS-1:0] s1_valid,
    input  wire [    NUM_CHAINS*`AGC_IDX_W-1:0] s1_idx,
    input  wire [ NUM_CHAINS*`AGC_TR_XC3_W-1:0] s1_xc3,
    input  wire                                 s1_close,
    input  wire [               `AGC_IDX_W-1:0] s1_pb,
    input  wire [               NUM_CHAINS-1:0] s2_valid,
    input  wire [ NUM_CHAINS*`AGC_TR_XC3_W-1:0] s2_xc3,
    input  wire                                 s2_close,
    output wire                                 frac_valid,
    output wire                                 frac_stage,
    output wire [NUM_CHAINS*`AGC_TR_FRAC_W-1:0] frac
);

  localparam IDX_W = `AGC_IDX_W;
  localparam STAGE_W = `AGC_TR_STAGE_W;
  localparam FRAC_W = `AGC_TR_FRAC_W;
  localparam READ_DELAY = 7;  // report or close to the filter states that hold it
  localparam VALUE_DELAY = 7;  // read to the stage value
  localparam PIPE = READ_DELAY + VALUE_DELAY;
  localparam HISTORY = 8;  // stage-1 results kept per chain
  localparam SLOT_W = 3;
  localparam [IDX_W-1:0] HALF_PERIOD_LONG = 32;
  localparam [IDX_W-1:0] HALF_PERIOD_SHORT = 16;

  wire [IDX_W-1:0] half_period = short_lstf ? HALF_PERIOD_SHORT : HALF_PERIOD_LONG;

  // STAGE-2 CLOSE PIPELINE
  reg  [ PIPE-1:0] s2_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_pipe_reg <= {PIPE{1'b0}};
    end else begin
      s2_pipe_reg <= {s2_pipe_reg[PIPE-2:0], s2_close};
    end
  end

  wire                  read_stage = s2_pipe_reg[READ_DELAY-1];
  wire                  s2_done = s2_pipe_reg[PIPE-1];

  // STAGE-1 CLOSE
  // Stage 1 is divided after every report. The close picks, per chain, the result of the
  // newest report lying less than half a period after p_b, in its own cycle to meet the
  // boundary load deadline. A result still in the divider is waited for.
  reg                   s1_open_reg;  // no stage-1 close since clear
  reg                   wait_reg;
  wire                  s1_pick = s1_close && s1_open_reg;
  wire [NUM_CHAINS-1:0] chain_ready;
  wire                  s1_done = (s1_pick || wait_reg) && (&chain_ready) && !s2_done;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_open_reg <= 1'b1;
      wait_reg    <= 1'b0;
    end else begin
      if (s1_close) s1_open_reg <= 1'b0;
      wait_reg <= (s1_pick || wait_reg) && !s1_done;
    end
  end

  // OUTPUT FLAGS
  reg frac_valid_reg;
  reg frac_stage_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      frac_valid_reg <= 1'b0;
      frac_stage_reg <= 1'b0;
    end else begin
      frac_valid_reg <= s2_done || s1_done;
      if (s2_done) begin
        frac_stage_reg <= 1'b1;
      end else if (s1_done) begin
        frac_stage_reg <= 1'b0;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker only.
  wire [      NUM_CHAINS-1:0] s1_picked;
  wire [NUM_CHAINS*IDX_W-1:0] s1_picked_idx;
  // verilator lint_on UNUSEDSIGNAL

  // PER CHAIN
  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      wire signed [STAGE_W-1:0] value;

      // A stage-2 input in the same cycle wins, as in the fit.
      wire s1_take = s1_valid[chain] && s1_open_reg && !s1_close && !s2_valid[chain] && !s2_close;

      reg [PIPE-1:0] s1_pipe_reg;

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          s1_pipe_reg <= {PIPE{1'b0}};
        end else begin
          s1_pipe_reg <= {s1_pipe_reg[PIPE-2:0], s1_take};
        end
      end

      wire s1_result = s1_pipe_reg[PIPE-1];

      agc_timing_regress_fit u_fit (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .cfg_w1    (cfg_w[7:0]),
          .cfg_w2    (cfg_w[15:8]),
          .s1_valid  (s1_take),
          .s1_xc3    (s1_xc3[chain*`AGC_TR_XC3_W+:`AGC_TR_XC3_W]),
          .s2_valid  (s2_valid[chain]),
          .s2_xc3    (s2_xc3[chain*`AGC_TR_XC3_W+:`AGC_TR_XC3_W]),
          .read_stage(read_stage),
          .value     (value)
      );

      // STAGE-1 HISTORY
      // Results leave the divider in report order, so one slot pointer follows the reports
      // and another the results. At most four reports are in the divider at once.
      reg [IDX_W-1:0] hist_idx_reg[0:HISTORY-1];
      reg [STAGE_W-1:0] hist_value_reg[0:HISTORY-1];
      reg [HISTORY-1:0] hist_used_reg;
      reg [HISTORY-1:0] hist_done_reg;
      reg [SLOT_W-1:0] write_slot_reg;
      reg [SLOT_W-1:0] result_slot_reg;

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          hist_used_reg   <= {HISTORY{1'b0}};
          hist_done_reg   <= {HISTORY{1'b0}};
          write_slot_reg  <= {SLOT_W{1'b0}};
          result_slot_reg <= {SLOT_W{1'b0}};
        end else begin
          if (s1_take) begin
            hist_used_reg[write_slot_reg] <= 1'b1;
            hist_done_reg[write_slot_reg] <= 1'b0;
            write_slot_reg                <= write_slot_reg + 1'b1;
          end
          if (s1_result) begin
            hist_done_reg[result_slot_reg] <= 1'b1;
            result_slot_reg                <= result_slot_reg + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (s1_take) hist_idx_reg[write_slot_reg] <= s1_idx[chain*IDX_W+:IDX_W];
        if (s1_result) hist_value_reg[result_slot_reg] <= value;
      end

      // PICK
      // Report indices rise with age, so the slots inside the window run from the oldest
      // up to one whose next slot is outside it or is the next to be written.
      reg     [HISTORY-1:0] in_window;
      reg     [HISTORY-1:0] newest;
      reg     [  IDX_W-1:0] after;
      integer               slot;

      always @(*) begin
        for (slot = 0; slot < HISTORY; slot = slot + 1) begin
          after           = hist_idx_reg[slot] - s1_pb;
          in_window[slot] = hist_used_reg[slot] && (after[IDX_W-1] || after < half_period);
        end
        for (slot = 0; slot < HISTORY; slot = slot + 1) begin
          if (slot == HISTORY - 1) begin
            newest[slot] = in_window[slot] && (write_slot_reg == {SLOT_W{1'b0}} || !in_window[0]);
          end else begin
            newest[slot] = in_window[slot] &&
                (write_slot_reg == slot[SLOT_W-1:0] + 1'b1 || !in_window[slot+1]);
          end
        end
      end

      reg  [HISTORY-1:0] pick_slot_reg;
      wire [HISTORY-1:0] pick_slot = wait_reg ? pick_slot_reg : newest;

      always @(posedge clk) begin
        if (s1_pick) pick_slot_reg <= newest;
      end

      // PICKED RESULT
      reg [STAGE_W-1:0] stored;
      reg [  IDX_W-1:0] stored_idx;

      always @(*) begin
        stored     = {STAGE_W{1'b0}};
        stored_idx = {IDX_W{1'b0}};
        for (slot = 0; slot < HISTORY; slot = slot + 1) begin
          if (pick_slot[slot]) stored = stored | hist_value_reg[slot];
          if (pick_slot_reg[slot]) stored_idx = stored_idx | hist_idx_reg[slot];
        end
      end

      wire arriving = s1_result && pick_slot[result_slot_reg];
      wire signed [STAGE_W-1:0] picked = arriving ? value : stored;

      assign chain_ready[chain] = (pick_slot == {HISTORY{1'b0}}) ||
          ((pick_slot & hist_done_reg) != {HISTORY{1'b0}}) || arriving;
      assign s1_picked[chain] = (pick_slot_reg != {HISTORY{1'b0}});
      assign s1_picked_idx[chain*IDX_W+:IDX_W] = stored_idx;

      // TOTAL OF BOTH STAGES
      reg signed [STAGE_W-1:0] stage1_reg;
      reg signed [FRAC_W-1:0] frac_reg;

      wire signed [FRAC_W-1:0] value_wide = {{(FRAC_W - STAGE_W) {value[STAGE_W-1]}}, value};
      wire signed [FRAC_W-1:0] picked_wide = {{(FRAC_W - STAGE_W) {picked[STAGE_W-1]}}, picked};
      wire signed [FRAC_W-1:0] stage1_wide = {
        {(FRAC_W - STAGE_W) {stage1_reg[STAGE_W-1]}}, stage1_reg
      };

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          stage1_reg <= {STAGE_W{1'b0}};
          frac_reg   <= {FRAC_W{1'b0}};
        end else if (s2_done) begin
          frac_reg <= stage1_wide + value_wide;
        end else if (s1_done) begin
          stage1_reg <= picked;
          frac_reg   <= picked_wide;
        end
      end

      assign frac[chain*FRAC_W+:FRAC_W] = frac_reg;
    end
  endgenerate

  assign frac_valid = frac_valid_reg;
  assign frac_stage = frac_stage_reg;

endmodule

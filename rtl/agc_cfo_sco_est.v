// Stream-combined boundary test, coarse and fine CFO, SCO and STF peak powers.
`include "agc_defs.vh"

module agc_cfo_sco_est #(
    parameter NUM_CHAINS = 2
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               clear,
    input  wire                               coarse_en,
    input  wire [             `AGC_IDX_W-1:0] start_idx,
    input  wire [                        1:0] ref_chain,
    input  wire [             NUM_CHAINS-1:0] member,
    input  wire                               short_lstf,
    input  wire [                        3:0] cfg_ks,
    input  wire [                        7:0] cfg_rs,
    input  wire [                       23:0] cfg_sco_k,
    input  wire [                       23:0] cfg_cfo_limit,
    input  wire [                       15:0] cfg_stf_th,
    input  wire [             NUM_CHAINS-1:0] pk_valid,
    input  wire [  NUM_CHAINS*`AGC_IDX_W-1:0] pk_idx,
    // verilator lint_off UNUSEDSIGNAL
    // The two LSBs of each 18-bit component are below the 16-bit product width.
    input  wire [          NUM_CHAINS*36-1:0] pk_xc,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [          NUM_CHAINS*30-1:0] det_pwr,
    input  wire                               stf_start,
    input  wire [             `AGC_IDX_W-1:0] stf_pb,
    input  wire                               slot_valid,
    input  wire [             `AGC_IDX_W-1:0] slot_tag,
    input  wire [NUM_CHAINS*`AGC_XBEAT_W-1:0] slot_xc,
    output wire                               per_valid,
    output wire [                        9:0] per_num,
    output wire                               per_bnd,
    output wire                               bnd_valid,
    output wire [             `AGC_IDX_W-1:0] bnd_idx,
    output wire [                       23:0] coarse_cfo,
    output wire                               coarse_range,
    output wire [           NUM_CHAINS*6-1:0] chain_off,
    output wire                               fine_valid,
    output wire [                       23:0] fine_cfo,
    output wire                               fine_range,
    output wire [                       15:0] sco,
    output wire [             NUM_CHAINS-1:0] stf_pass,
    output wire [          NUM_CHAINS*32-1:0] stf_power,
    output wire [             NUM_CHAINS-1:0] s2_valid,
    output wire [         NUM_CHAINS*108-1:0] s2_xc3,
    output wire                               s2_close
);

  localparam NC = NUM_CHAINS;
  localparam IDX_W = `AGC_IDX_W;
  localparam XW = `AGC_XW;
  localparam PER_W = 10;  // period number
  localparam AC_W = 33;  // product of two 16-bit values, summed
  localparam ACS_W = AC_W + 2;  // summed over chains
  localparam S_W = ACS_W + PER_W;  // accumulated over periods
  localparam CIN_W = 20;  // CORDIC input
  localparam COMBINE_WAIT = 7;  // covers chain offsets of +-32 samples
  localparam SHORT_WAIT = 5;  // +-16 samples at N_L = 32
  localparam CORDIC_LAT = 11;
  localparam STF_PEAKS = 8;
  localparam FPOW_W = 2 * XW + 3;
  localparam DPWR_W = 30;
  localparam FPWR_W = DPWR_W + 3;
  localparam SHIFT_W = 6;
  localparam ANGLE_W = 24;
  localparam REF_W = CIN_W + PER_W + 3;  // normalized sum times four times the period count
  localparam PROD_W = CIN_W + REF_W;
  localparam DROP = 14;  // low product bits left out of the boundary test
  localparam TEST_W = PROD_W - DROP;
  localparam SQ_W = 2 * CIN_W + 1;
  localparam TR_W = `AGC_TR_XC_W;
  localparam XA_C_W = 2 * XW;

  integer chain;

  // NORMALIZATION TO THE CORDIC INPUT WIDTH
  function [SHIFT_W-1:0] norm_shift;
    input [S_W-1:0] re;
    input [S_W-1:0] im;
    reg [S_W-1:0] bits;
    integer position;
    begin
      bits = (re ^ {S_W{re[S_W-1]}}) | (im ^ {S_W{im[S_W-1]}});
      norm_shift = {SHIFT_W{1'b0}};
      for (position = CIN_W - 1; position < S_W; position = position + 1)
      if (bits[position]) norm_shift = position[SHIFT_W-1:0] - (CIN_W - 2);
    end
  endfunction

  // Slot A XA, halved and saturated, as the regression takes it
  function [2*TR_W-1:0] regress_xa;
    input [XA_C_W-1:0] value;
    reg [XW-1:0] half_i;
    reg [XW-1:0] half_q;
    begin
      half_i = $signed(value[XW-1:0]) >>> 1;
      half_q = $signed(value[XA_C_W-1:XW]) >>> 1;
      regress_xa[TR_W-1:0] = (half_i[XW-1:TR_W-1] == {(XW - TR_W + 1) {half_i[XW-1]}}) ?
          half_i[TR_W-1:0] : {half_i[XW-1], {(TR_W - 1) {~half_i[XW-1]}}};
      regress_xa[2*TR_W-1:TR_W] = (half_q[XW-1:TR_W-1] == {(XW - TR_W + 1) {half_q[XW-1]}}) ?
          half_q[TR_W-1:0] : {half_q[XW-1], {(TR_W - 1) {~half_q[XW-1]}}};
    end
  endfunction

  function [CIN_W-1:0] sat_cin;
    input [S_W-1:0] value;
    begin
      if (value[S_W-1:CIN_W-1] == {(S_W - CIN_W + 1) {1'b0}} ||
          value[S_W-1:CIN_W-1] == {(S_W - CIN_W + 1) {1'b1}})
        sat_cin = value[CIN_W-1:0];
      else sat_cin = {value[S_W-1], {(CIN_W - 1) {~value[S_W-1]}}};
    end
  endfunction

  // L-STF PERIOD
  // Report indices are taken relative to the start, half a period early, so the period
  // number and the offset from the reference are plain bit fields.
  wire [             IDX_W-1:0] half_period = short_lstf ? 32'd16 : 32'd32;
  wire [                   2:0] lag_log2 = short_lstf ? 3'd5 : 3'd6;

  // PERIOD COMBINE TRIGGER
  reg  [      COMBINE_WAIT-1:0] trig_pipe_reg;
  reg  [COMBINE_WAIT*PER_W-1:0] trig_per_pipe_reg;
  reg  [COMBINE_WAIT*IDX_W-1:0] trig_idx_pipe_reg;
  reg  [             IDX_W-1:0] ref_idx;
  // verilator lint_off UNUSEDSIGNAL
  // Only the period number is needed from the offset of the reference report.
  wire [             IDX_W-1:0] ref_rel = ref_idx - start_idx + half_period;
  wire [             PER_W-1:0] ref_per = short_lstf ? ref_rel[5+:PER_W] : ref_rel[6+:PER_W];
  // verilator lint_on UNUSEDSIGNAL
  reg                           ref_event;

  always @(*) begin
    ref_idx   = pk_idx[IDX_W-1:0];
    ref_event = 1'b0;
    for (chain = 0; chain < NC; chain = chain + 1) begin
      if (chain[1:0] == ref_chain) ref_idx = pk_idx[IDX_W*chain+:IDX_W];
      if (chain[1:0] == ref_chain && pk_valid[chain] && member[chain]) ref_event = coarse_en;
    end
  end
  // At N_L = 32 the coarse angle follows a period test by more cycles, so the combine is
  // taken two cycles earlier to keep the boundary loads within their 32-cycle deadline.
  wire combine_now = short_lstf ? trig_pipe_reg[SHORT_WAIT-1] : trig_pipe_reg[COMBINE_WAIT-1];
  wire [PER_W-1:0] combine_per = short_lstf ? trig_per_pipe_reg[(SHORT_WAIT-1)*PER_W+:PER_W] :
      trig_per_pipe_reg[(COMBINE_WAIT-1)*PER_W+:PER_W];
  wire [IDX_W-1:0] combine_idx = short_lstf ? trig_idx_pipe_reg[(SHORT_WAIT-1)*IDX_W+:IDX_W] :
      trig_idx_pipe_reg[(COMBINE_WAIT-1)*IDX_W+:IDX_W];
  wire combine_par = combine_per[0];

  always @(posedge clk) begin
    if (!rst_n || clear) trig_pipe_reg <= {COMBINE_WAIT{1'b0}};
    else trig_pipe_reg <= {trig_pipe_reg[COMBINE_WAIT-2:0], ref_event};
    trig_per_pipe_reg <= {trig_per_pipe_reg[0+:(COMBINE_WAIT-1)*PER_W], ref_per};
    trig_idx_pipe_reg <= {trig_idx_pipe_reg[0+:(COMBINE_WAIT-1)*IDX_W], ref_idx};
  end

  // MEMBER MASK FOR THE STF STEPS
  // The STF capture and the fine sum take the mask of the cycle before. The sequencer holds
  // it steady from the boundary on, and the registered copy keeps the frame start logic
  // off the target adder.
  reg [NC-1:0] member_last_reg;

  always @(posedge clk) begin
    if (!rst_n) member_last_reg <= {NC{1'b0}};
    else member_last_reg <= member;
  end

  // PER-CHAIN PEAK PRODUCTS AND STF CAPTURE
  wire [  NC*AC_W-1:0] hold_re_all;
  wire [  NC*AC_W-1:0] hold_im_all;
  wire [       NC-1:0] hold_valid_all;
  wire [  NC*AC_W-1:0] fine_re_all;
  wire [  NC*AC_W-1:0] fine_im_all;
  wire [NC*FPOW_W-1:0] fine_pow_all;
  wire [NC*FPWR_W-1:0] fine_pwr_all;
  wire [       NC-1:0] fine_done_all;
  wire [       NC-1:0] regress_done_all;
  wire [    IDX_W-1:0] stf_first = stf_pb + ({24'd0, cfg_rs} - 32'd10 << cfg_ks);
  wire [    IDX_W-1:0] stf_step = 32'd1 << cfg_ks;

  genvar gc;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_chain
      wire signed [     15:0] cur_i = pk_xc[36*gc+2+:16];
      wire signed [     15:0] cur_q = pk_xc[36*gc+18+2+:16];
      // verilator lint_off UNUSEDSIGNAL
      // Period parity and offset only; the period number comes from the reference chain.
      wire        [IDX_W-1:0] rel = pk_idx[IDX_W*gc+:IDX_W] - start_idx + half_period;
      // verilator lint_on UNUSEDSIGNAL
      wire        [      5:0] rel_low = short_lstf ? {1'b0, rel[4:0]} : rel[5:0];
      wire        [      5:0] rel_off = rel_low - (short_lstf ? 6'd16 : 6'd32);
      wire                    rel_par = short_lstf ? rel[5] : rel[6];
      reg                     have_prev_reg;
      reg signed  [     15:0] prev_i_reg;
      reg signed  [     15:0] prev_q_reg;
      reg                     prod_valid_reg;
      reg                     prod_par_reg;
      reg signed  [     31:0] p_ii_reg;
      reg signed  [     31:0] p_qq_reg;
      reg signed  [     31:0] p_iq_reg;
      reg signed  [     31:0] p_qi_reg;
      reg         [      1:0] hold_valid_reg;
      reg signed  [ AC_W-1:0] hold_re_reg                                             [0:1];
      reg signed  [ AC_W-1:0] hold_im_reg                                             [0:1];
      reg         [      5:0] off_reg;

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          have_prev_reg  <= 1'b0;
          prod_valid_reg <= 1'b0;
          off_reg        <= 6'd0;
        end else begin
          prod_valid_reg <= 1'b0;
          if (coarse_en && member[gc] && pk_valid[gc]) begin
            have_prev_reg  <= 1'b1;
            off_reg        <= rel_off;
            prod_valid_reg <= have_prev_reg;
          end
        end
      end

      // conj(previous) x current = (ii + qq) + j (iq - qi)
      always @(posedge clk) begin
        if (pk_valid[gc]) begin
          prev_i_reg   <= cur_i;
          prev_q_reg   <= cur_q;
          prod_par_reg <= rel_par;
          p_ii_reg     <= prev_i_reg * cur_i;
          p_qq_reg     <= prev_q_reg * cur_q;
          p_iq_reg     <= prev_i_reg * cur_q;
          p_qi_reg     <= prev_q_reg * cur_i;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          hold_valid_reg <= 2'b00;
        end else begin
          if (combine_now) hold_valid_reg[combine_par] <= 1'b0;
          if (prod_valid_reg) hold_valid_reg[prod_par_reg] <= 1'b1;
        end
        if (prod_valid_reg) begin
          hold_re_reg[prod_par_reg] <= {p_ii_reg[31], p_ii_reg} + {p_qq_reg[31], p_qq_reg};
          hold_im_reg[prod_par_reg] <= {p_iq_reg[31], p_iq_reg} - {p_qi_reg[31], p_qi_reg};
        end
      end

      assign hold_re_all[AC_W*gc+:AC_W] = hold_re_reg[combine_par];
      assign hold_im_all[AC_W*gc+:AC_W] = hold_im_reg[combine_par];
      assign hold_valid_all[gc]         = hold_valid_reg[combine_par];
      assign chain_off[6*gc+:6]         = off_reg;

      // STF peaks of slot A at q_k = p_b + (k + 1) N_S + offset
      reg [IDX_W-1:0] target_reg;
      reg [3:0] taken_reg;
      reg cap_valid_reg;
      reg signed [XW-1:0] cap_i_reg;
      reg signed [XW-1:0] cap_q_reg;
      reg [DPWR_W-1:0] cap_pwr_reg;
      reg cap_first_reg;
      reg signed [15:0] last_i_reg;
      reg signed [15:0] last_q_reg;
      reg sq_valid_reg;
      reg sq_first_reg;
      reg [2*XW-1:0] sq_reg;
      reg [DPWR_W-1:0] sq_pwr_reg;
      reg signed [31:0] f_ii_reg;
      reg signed [31:0] f_qq_reg;
      reg signed [31:0] f_iq_reg;
      reg signed [31:0] f_qi_reg;
      reg [FPOW_W-1:0] pow_sum_reg;
      reg [FPWR_W-1:0] pwr_sum_reg;
      reg signed [AC_W-1:0] fre_sum_reg;
      reg signed [AC_W-1:0] fim_sum_reg;
      reg [3:0] summed_reg;
      wire [IDX_W-1:0] ahead = target_reg - slot_tag;
      wire [2:0] cap_lane = ahead[2:0];
      wire cap_hit = slot_valid && (taken_reg != STF_PEAKS[3:0]) && $signed(ahead - 32'd8) < 0;
      wire signed [2*XW-1:0] sq_i = cap_i_reg * cap_i_reg;
      wire signed [2*XW-1:0] sq_q = cap_q_reg * cap_q_reg;
      wire signed [15:0] cap_i16 = cap_i_reg[XW-1:XW-16];
      wire signed [15:0] cap_q16 = cap_q_reg[XW-1:XW-16];

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          taken_reg     <= STF_PEAKS[3:0];
          cap_valid_reg <= 1'b0;
          sq_valid_reg  <= 1'b0;
          summed_reg    <= 4'd0;
        end else begin
          cap_valid_reg <= 1'b0;
          sq_valid_reg  <= cap_valid_reg;
          if (stf_start) begin
            taken_reg <= 4'd0;
            summed_reg <= 4'd0;
            target_reg <= stf_first + {{(IDX_W - 6) {off_reg[5] & member_last_reg[gc]}},
                                       off_reg & {6{member_last_reg[gc]}}};
          end else if (cap_hit) begin
            taken_reg     <= taken_reg + 1'b1;
            target_reg    <= target_reg + stf_step;
            cap_valid_reg <= 1'b1;
          end
          if (sq_valid_reg) summed_reg <= summed_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (cap_hit) begin
          cap_i_reg     <= slot_xc[`AGC_XBEAT_W*gc+80*cap_lane+:XW];
          cap_q_reg     <= slot_xc[`AGC_XBEAT_W*gc+80*cap_lane+XW+:XW];
          cap_pwr_reg   <= det_pwr[DPWR_W*gc+:DPWR_W];
          cap_first_reg <= (taken_reg == 4'd0);
        end
        if (cap_valid_reg) begin
          last_i_reg   <= cap_i16;
          last_q_reg   <= cap_q16;
          sq_first_reg <= cap_first_reg;
          sq_reg       <= $unsigned(sq_i) + $unsigned(sq_q);
          sq_pwr_reg   <= cap_pwr_reg;
          f_ii_reg     <= last_i_reg * cap_i16;
          f_qq_reg     <= last_q_reg * cap_q16;
          f_iq_reg     <= last_i_reg * cap_q16;
          f_qi_reg     <= last_q_reg * cap_i16;
        end
        if (sq_valid_reg) begin
          if (sq_first_reg) begin
            pow_sum_reg <= {3'b000, sq_reg};
            pwr_sum_reg <= {3'b000, sq_pwr_reg};
            fre_sum_reg <= {AC_W{1'b0}};
            fim_sum_reg <= {AC_W{1'b0}};
          end else begin
            pow_sum_reg <= pow_sum_reg + {3'b000, sq_reg};
            pwr_sum_reg <= pwr_sum_reg + {3'b000, sq_pwr_reg};
            fre_sum_reg <= fre_sum_reg + ((f_ii_reg + f_qq_reg) >>> 3);
            fim_sum_reg <= fim_sum_reg + ((f_iq_reg - f_qi_reg) >>> 3);
          end
        end
      end

      assign fine_re_all[AC_W*gc+:AC_W]      = fre_sum_reg;
      assign fine_im_all[AC_W*gc+:AC_W]      = fim_sum_reg;
      assign fine_pow_all[FPOW_W*gc+:FPOW_W] = pow_sum_reg;
      assign fine_pwr_all[FPWR_W*gc+:FPWR_W] = pwr_sum_reg;
      assign fine_done_all[gc]               = (summed_reg == STF_PEAKS[3:0]);

      // STAGE-2 REGRESSION CAPTURE
      // The neighbours of a capture at lane 0 or 7 lie in the adjacent valid beats, so
      // every capture is sent with the next valid beat.
      reg [XA_C_W-1:0] last_lane7_reg;
      reg nb_wait_reg;
      reg nb_need_next_reg;
      reg [XA_C_W-1:0] nb_minus_reg;
      reg [XA_C_W-1:0] nb_zero_reg;
      reg [XA_C_W-1:0] nb_plus_reg;
      reg [3:0] regress_count_reg;
      reg s2_valid_reg;
      reg [`AGC_TR_XC3_W-1:0] s2_xc3_reg;
      wire [`AGC_XBEAT_W-1:0] slot_beat = slot_xc[`AGC_XBEAT_W*gc+:`AGC_XBEAT_W];
      wire [2:0] minus_lane = cap_lane - 3'd1;
      wire [2:0] plus_lane = cap_lane + 3'd1;
      wire nb_send = slot_valid && nb_wait_reg;
      wire [XA_C_W-1:0] nb_plus = nb_need_next_reg ? slot_beat[0+:XA_C_W] : nb_plus_reg;

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          nb_wait_reg       <= 1'b0;
          s2_valid_reg      <= 1'b0;
          regress_count_reg <= 4'd0;
        end else begin
          s2_valid_reg <= nb_send;
          if (cap_hit) nb_wait_reg <= 1'b1;
          else if (nb_send) nb_wait_reg <= 1'b0;
          if (stf_start) regress_count_reg <= 4'd0;
          else if (nb_send) regress_count_reg <= regress_count_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (slot_valid) last_lane7_reg <= slot_beat[80*(`AGC_LANES-1)+:XA_C_W];
        if (cap_hit) begin
          nb_minus_reg <= (cap_lane == 3'd0) ? last_lane7_reg : slot_beat[80*minus_lane+:XA_C_W];
          nb_zero_reg <= slot_beat[80*cap_lane+:XA_C_W];
          nb_plus_reg <= slot_beat[80*plus_lane+:XA_C_W];
          nb_need_next_reg <= (cap_lane == 3'd7);
        end
        if (nb_send) begin
          s2_xc3_reg <= {regress_xa(nb_plus), regress_xa(nb_zero_reg), regress_xa(nb_minus_reg)};
        end
      end

      assign regress_done_all[gc]                    = (regress_count_reg == STF_PEAKS[3:0]);
      assign s2_valid[gc]                            = s2_valid_reg;
      assign s2_xc3[`AGC_TR_XC3_W*gc+:`AGC_TR_XC3_W] = s2_xc3_reg;
    end
  endgenerate

  // STAGE-2 CLOSE
  reg regress_done_reg;
  reg s2_close_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      regress_done_reg <= 1'b0;
      s2_close_reg     <= 1'b0;
    end else begin
      regress_done_reg <= &regress_done_all;
      s2_close_reg     <= (&regress_done_all) && !regress_done_reg;
    end
  end

  assign s2_close = s2_close_reg;

  // COARSE: STREAM-COMBINED SUM AND BOUNDARY TEST
  reg signed [ACS_W-1:0] comb_re;
  reg signed [ACS_W-1:0] comb_im;
  reg                    comb_any;

  always @(*) begin
    comb_re  = {ACS_W{1'b0}};
    comb_im  = {ACS_W{1'b0}};
    comb_any = 1'b0;
    for (chain = 0; chain < NC; chain = chain + 1) begin
      if (hold_valid_all[chain]) begin
        comb_re  = comb_re + {{(ACS_W - AC_W) {hold_re_all[AC_W*chain+AC_W-1]}}, hold_re_all[AC_W*chain+:AC_W]};
        comb_im  = comb_im + {{(ACS_W - AC_W) {hold_im_all[AC_W*chain+AC_W-1]}}, hold_im_all[AC_W*chain+:AC_W]};
        comb_any = 1'b1;
      end
    end
  end

  reg                         ac_valid_reg;
  reg signed  [      S_W-1:0] ac_re_reg;
  reg signed  [      S_W-1:0] ac_im_reg;
  reg         [    PER_W-1:0] ac_per_reg;
  reg         [    IDX_W-1:0] ac_idx_reg;
  reg signed  [      S_W-1:0] sum_re_reg;  // sum of AC over the periods before the newest
  reg signed  [      S_W-1:0] sum_im_reg;
  reg                         sum_any_reg;
  reg         [  SHIFT_W-1:0] sum_shift_reg;
  reg signed  [    CIN_W-1:0] sum_re_n_reg;
  reg signed  [    CIN_W-1:0] sum_im_n_reg;
  reg                         norm_valid_reg;
  reg         [    PER_W-1:0] norm_per_reg;
  reg                         shift_valid_reg;
  reg         [    PER_W-1:0] shift_per_reg;
  reg                         test_valid_reg;
  reg                         test_armed_reg;
  reg signed  [    CIN_W-1:0] test_re_reg;
  reg signed  [    CIN_W-1:0] test_im_reg;
  reg         [    PER_W-1:0] test_per_reg;
  reg         [    IDX_W-1:0] test_idx_reg;
  reg         [    PER_W-1:0] sum_count_reg;  // periods in the running sum
  reg signed  [    REF_W-1:0] ref_re_reg;
  reg signed  [    REF_W-1:0] ref_im_reg;
  reg         [SQ_W-DROP-1:0] sum_sq_reg;
  // verilator lint_off UNUSEDSIGNAL
  // The low DROP bits of the products are below the resolution of the boundary test.
  wire signed [   PROD_W-1:0] dot_rr_full = test_re_reg * ref_re_reg;
  wire signed [   PROD_W-1:0] dot_ii_full = test_im_reg * ref_im_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg                         dot_valid_reg;
  reg                         per_valid_reg;
  reg signed  [   TEST_W-1:0] dot_rr_reg;
  reg signed  [   TEST_W-1:0] dot_ii_reg;
  reg         [    PER_W-1:0] dot_per_reg;
  reg         [    IDX_W-1:0] dot_idx_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ac_valid_reg    <= 1'b0;
      sum_re_reg      <= {S_W{1'b0}};
      sum_im_reg      <= {S_W{1'b0}};
      sum_any_reg     <= 1'b0;
      sum_count_reg   <= {PER_W{1'b0}};
      norm_valid_reg  <= 1'b0;
      shift_valid_reg <= 1'b0;
      test_valid_reg  <= 1'b0;
      dot_valid_reg   <= 1'b0;
      per_valid_reg   <= 1'b0;
      sum_shift_reg   <= {SHIFT_W{1'b0}};
    end else begin
      // stage A: combined AC of the period
      ac_valid_reg <= combine_now && comb_any;
      ac_re_reg    <= {{(S_W - ACS_W) {comb_re[ACS_W-1]}}, comb_re};
      ac_im_reg    <= {{(S_W - ACS_W) {comb_im[ACS_W-1]}}, comb_im};
      ac_per_reg   <= combine_per;
      ac_idx_reg   <= combine_idx;

      // stage B: scale the new AC like the running sum, and accumulate
      test_valid_reg <= ac_valid_reg;
      test_armed_reg <= sum_any_reg;
      test_re_reg    <= sat_cin(ac_re_reg >>> sum_shift_reg);
      test_im_reg    <= sat_cin(ac_im_reg >>> sum_shift_reg);
      test_per_reg   <= ac_per_reg;
      test_idx_reg   <= ac_idx_reg;
      norm_valid_reg <= ac_valid_reg;
      norm_per_reg   <= ac_per_reg + 1'b1;
      if (ac_valid_reg) begin
        sum_re_reg <= sum_re_reg + ac_re_reg;
        sum_im_reg <= sum_im_reg + ac_im_reg;
        sum_any_reg <= 1'b1;
        sum_count_reg <= sum_count_reg + 1'b1;
      end

      // stage C: products of the test, shift of the new sum
      dot_valid_reg   <= test_valid_reg && test_armed_reg;
      per_valid_reg   <= test_valid_reg;
      dot_rr_reg      <= dot_rr_full[PROD_W-1:DROP];
      dot_ii_reg      <= dot_ii_full[PROD_W-1:DROP];
      dot_per_reg     <= test_per_reg;
      dot_idx_reg     <= test_idx_reg;
      shift_valid_reg <= norm_valid_reg;
      shift_per_reg   <= norm_per_reg;
      if (norm_valid_reg) sum_shift_reg <= norm_shift(sum_re_reg, sum_im_reg);
    end
  end

  // stage D: normalized sum, which is the CORDIC input for the next period's boundary
  reg             cordic_coarse_reg;
  reg [PER_W-1:0] cordic_per_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_re_n_reg      <= {CIN_W{1'b0}};
      sum_im_n_reg      <= {CIN_W{1'b0}};
      cordic_coarse_reg <= 1'b0;
    end else begin
      cordic_coarse_reg <= shift_valid_reg;
      if (shift_valid_reg) begin
        sum_re_n_reg <= sat_cin(sum_re_reg >>> sum_shift_reg);
        sum_im_n_reg <= sat_cin(sum_im_reg >>> sum_shift_reg);
      end
    end
    cordic_per_reg <= shift_per_reg;
  end

  // REFERENCE OF THE MAGNITUDE TEST
  // Taken in every cycle from the registered sum. The next period's products come at
  // least two cycles after a new sum, and the count moves only in the cycle that loads
  // the test, so both are those of the periods before the tested one.
  wire signed [2*CIN_W-1:0] sum_sq_re = sum_re_n_reg * sum_re_n_reg;
  wire signed [2*CIN_W-1:0] sum_sq_im = sum_im_n_reg * sum_im_n_reg;
  // verilator lint_off UNUSEDSIGNAL
  // The low DROP bits are below the resolution of the boundary test.
  wire        [   SQ_W-1:0] sum_sq = {1'b0, $unsigned(sum_sq_re)} + {1'b0, $unsigned(sum_sq_im)};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    ref_re_reg <= sum_re_n_reg * $signed({1'b0, sum_count_reg, 2'b00});
    ref_im_reg <= sum_im_n_reg * $signed({1'b0, sum_count_reg, 2'b00});
    sum_sq_reg <= sum_sq[SQ_W-1:DROP];
  end

  // The period's AC counts as inverted when 4 n (An . Sn) + |Sn|^2 < 0, which is a
  // projection against the running sum of at least a quarter of the mean AC per period.
  // The low bits of the three terms are dropped to keep the sum short on its way to the
  // sequencer.
  wire signed [TEST_W+1:0] inverted_margin = $signed(
      {{2{dot_rr_reg[TEST_W-1]}}, dot_rr_reg}
  ) + $signed(
      {{2{dot_ii_reg[TEST_W-1]}}, dot_ii_reg}
  ) + $signed(
      {{(TEST_W + 2 - SQ_W + DROP) {1'b0}}, sum_sq_reg}
  );
  wire boundary_seen = dot_valid_reg && inverted_margin < 0;

  // FINE: STREAM-COMBINED SUM AND STREAM CHECK
  reg signed [S_W-1:0] fine_sum_re;
  reg signed [S_W-1:0] fine_sum_im;

  always @(*) begin
    fine_sum_re = {S_W{1'b0}};
    fine_sum_im = {S_W{1'b0}};
    for (chain = 0; chain < NC; chain = chain + 1) begin
      if (member_last_reg[chain]) begin
        fine_sum_re = fine_sum_re + {{(S_W - AC_W) {fine_re_all[AC_W*chain+AC_W-1]}}, fine_re_all[AC_W*chain+:AC_W]};
        fine_sum_im = fine_sum_im + {{(S_W - AC_W) {fine_im_all[AC_W*chain+AC_W-1]}}, fine_im_all[AC_W*chain+:AC_W]};
      end
    end
  end

  reg                             fine_armed_reg;
  reg        [               2:0] fine_step_reg;
  reg signed [           S_W-1:0] fine_re_reg;
  reg signed [           S_W-1:0] fine_im_reg;
  reg        [       SHIFT_W-1:0] fine_shift_reg;
  reg                             cordic_fine_reg;
  reg signed [         CIN_W-1:0] fine_re_n_reg;
  reg signed [         CIN_W-1:0] fine_im_n_reg;
  reg        [NC*(16+FPWR_W)-1:0] pass_rhs_reg;
  reg        [         NC*32-1:0] rhs_lo_reg;  // threshold times power bits 15:0
  reg        [     NC*FPWR_W-1:0] rhs_hi_reg;  // threshold times the bits above
  reg        [              15:0] stf_th_reg;
  reg        [               3:0] ks_reg;
  reg        [              23:0] sco_k_reg;
  reg        [            NC-1:0] pass_reg;
  reg        [         NC*32-1:0] power_reg;
  wire       [               4:0] pow_shift = {ks_reg, 1'b0} - 5'd3;
  wire       [               4:0] lhs_shift = 5'd18 - {ks_reg, 1'b0};

  // The threshold, K_S and the SCO constant hold for the whole frame, so they are
  // registered here to keep the products and the total off the input port's budget.
  always @(posedge clk) begin
    stf_th_reg <= cfg_stf_th;
    ks_reg     <= cfg_ks;
    sco_k_reg  <= cfg_sco_k;
  end

  always @(posedge clk) begin : fine_close
    reg [FPOW_W+8-1:0] lhs;
    reg [  FPOW_W-1:0] scaled;
    if (!rst_n || clear) begin
      fine_armed_reg  <= 1'b0;
      fine_step_reg   <= 3'd0;
      cordic_fine_reg <= 1'b0;
    end else if (stf_start) begin
      fine_armed_reg  <= 1'b1;
      fine_step_reg   <= 3'd0;
      cordic_fine_reg <= 1'b0;
    end else begin
      cordic_fine_reg <= 1'b0;
      if (fine_armed_reg && (&fine_done_all)) begin
        fine_armed_reg <= 1'b0;
        fine_step_reg  <= 3'd1;
      end
      case (fine_step_reg)
        3'd1: begin
          fine_re_reg <= fine_sum_re;
          fine_im_reg <= fine_sum_im;
          for (chain = 0; chain < NC; chain = chain + 1) begin
            rhs_lo_reg[32*chain+:32] <= stf_th_reg * fine_pwr_all[FPWR_W*chain+:16];
            rhs_hi_reg[(FPWR_W)*chain+:FPWR_W] <=
                stf_th_reg * fine_pwr_all[FPWR_W*chain+16+:FPWR_W-16];
          end
          fine_step_reg <= 3'd2;
        end
        3'd2: begin
          fine_shift_reg <= norm_shift(fine_re_reg, fine_im_reg);
          for (chain = 0; chain < NC; chain = chain + 1) begin
            pass_rhs_reg[(16+FPWR_W)*chain+:16+FPWR_W] <=
                {rhs_hi_reg[FPWR_W*chain+:FPWR_W], 16'd0} +
                {{(FPWR_W - 16) {1'b0}}, rhs_lo_reg[32*chain+:32]};
            scaled = fine_pow_all[FPOW_W*chain+:FPOW_W] >> pow_shift;
            power_reg[32*chain+:32] <= (|scaled[FPOW_W-1:32]) ? 32'hFFFF_FFFF : scaled[31:0];
          end
          fine_step_reg <= 3'd3;
        end
        3'd3: begin
          for (chain = 0; chain < NC; chain = chain + 1) begin
            lhs = {8'd0, fine_pow_all[FPOW_W*chain+:FPOW_W]} << lhs_shift;
            pass_reg[chain] <= {{(FPOW_W + 8 - 16 - FPWR_W) {1'b0}},
                                pass_rhs_reg[(16+FPWR_W)*chain+:16+FPWR_W]} < lhs;
          end
          fine_re_n_reg   <= sat_cin(fine_re_reg >>> fine_shift_reg);
          fine_im_n_reg   <= sat_cin(fine_im_reg >>> fine_shift_reg);
          cordic_fine_reg <= 1'b1;
          fine_step_reg   <= 3'd0;
        end
        default: ;
      endcase
    end
  end

  // CORDIC, SHARED BY THE COARSE AND FINE STEPS
  wire                        angle_valid;
  wire [         ANGLE_W-1:0] angle;
  reg  [      CORDIC_LAT-1:0] kind_pipe_reg;  // 1 for the fine step
  reg  [      CORDIC_LAT-1:0] live_pipe_reg;  // launched since the last clear
  reg  [CORDIC_LAT*PER_W-1:0] per_pipe_reg;

  agc_cordic #(
      .IN_W(CIN_W)
  ) u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cordic_coarse_reg || cordic_fine_reg),
      .s_x    (cordic_fine_reg ? fine_re_n_reg : sum_re_n_reg),
      .s_y    (cordic_fine_reg ? fine_im_n_reg : sum_im_n_reg),
      .m_valid(angle_valid),
      .m_angle(angle)
  );

  always @(posedge clk) begin
    if (!rst_n) kind_pipe_reg <= {CORDIC_LAT{1'b0}};
    else kind_pipe_reg <= {kind_pipe_reg[CORDIC_LAT-2:0], cordic_fine_reg};
    per_pipe_reg <= {per_pipe_reg[0+:(CORDIC_LAT-1)*PER_W], cordic_per_reg};
  end

  // A clear drops the operations in flight, because their frame has ended.
  always @(posedge clk) begin
    if (!rst_n || clear) live_pipe_reg <= {CORDIC_LAT{1'b0}};
    else live_pipe_reg <= {live_pipe_reg[CORDIC_LAT-2:0], cordic_coarse_reg || cordic_fine_reg};
  end

  wire               angle_live = angle_valid && live_pipe_reg[CORDIC_LAT-1];
  wire               angle_fine = kind_pipe_reg[CORDIC_LAT-1];
  wire [  PER_W-1:0] angle_per = per_pipe_reg[(CORDIC_LAT-1)*PER_W+:PER_W];

  // COARSE RESULT AT THE BOUNDARY
  reg                angle_seen_reg;
  reg  [  PER_W-1:0] angle_per_reg;
  reg  [ANGLE_W-1:0] angle_reg;
  reg                bnd_wait_reg;
  reg  [  PER_W-1:0] bnd_per_reg;
  reg                bnd_valid_reg;
  reg  [  IDX_W-1:0] bnd_idx_reg;
  reg  [ANGLE_W-1:0] coarse_reg;
  reg                coarse_range_reg;
  reg                fine_valid_reg;
  reg  [ANGLE_W-1:0] fine_reg;
  reg                fine_range_reg;
  reg                sco_load_reg;
  reg  [ANGLE_W-1:0] sco_cfo_reg;

  wire               coarse_ready = angle_live && !angle_fine && angle_per == bnd_per_reg;
  wire               coarse_early = angle_seen_reg && angle_per_reg == bnd_per_reg;
  wire [ANGLE_W-1:0] coarse_angle = coarse_ready ? angle : angle_reg;
  wire [ANGLE_W-1:0] coarse_new = $signed(coarse_angle) >>> lag_log2;
  wire [ANGLE_W-1:0] residual = $signed(angle) >>> ks_reg;
  wire [ANGLE_W-1:0] total_new = coarse_reg + residual;
  wire [ANGLE_W-1:0] coarse_mag = coarse_new[ANGLE_W-1] ? -coarse_new : coarse_new;
  wire [ANGLE_W-1:0] total_mag = total_new[ANGLE_W-1] ? -total_new : total_new;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      angle_seen_reg   <= 1'b0;
      bnd_wait_reg     <= 1'b0;
      bnd_valid_reg    <= 1'b0;
      coarse_reg       <= {ANGLE_W{1'b0}};
      coarse_range_reg <= 1'b0;
      fine_valid_reg   <= 1'b0;
      fine_reg         <= {ANGLE_W{1'b0}};
      fine_range_reg   <= 1'b0;
      sco_load_reg     <= 1'b0;
      sco_cfo_reg      <= {ANGLE_W{1'b0}};
      bnd_per_reg      <= {PER_W{1'b0}};
      bnd_idx_reg      <= {IDX_W{1'b0}};
    end else begin
      bnd_valid_reg  <= 1'b0;
      fine_valid_reg <= 1'b0;
      sco_load_reg   <= 1'b0;
      if (angle_live && !angle_fine) begin
        angle_seen_reg <= 1'b1;
        angle_per_reg  <= angle_per;
        angle_reg      <= angle;
      end
      if (boundary_seen && !bnd_wait_reg && coarse_en) begin
        bnd_wait_reg <= 1'b1;
        bnd_per_reg  <= dot_per_reg;
        bnd_idx_reg  <= dot_idx_reg;
      end else if (bnd_wait_reg && (coarse_ready || coarse_early)) begin
        bnd_wait_reg     <= 1'b0;
        bnd_valid_reg    <= 1'b1;
        coarse_reg       <= coarse_new;
        coarse_range_reg <= coarse_mag > cfg_cfo_limit;
        sco_load_reg     <= 1'b1;
        sco_cfo_reg      <= coarse_new;
      end
      if (angle_live && angle_fine) begin
        fine_valid_reg <= 1'b1;
        fine_reg       <= total_new;
        fine_range_reg <= total_mag > cfg_cfo_limit;
        sco_load_reg   <= 1'b1;
        sco_cfo_reg    <= total_new;
      end
    end
  end

  // SCO = CFO x SCO_K / 2^20, two partial products
  reg signed [ANGLE_W+13-1:0] sco_hi_reg;
  reg signed [ANGLE_W+13-1:0] sco_lo_reg;
  reg sco_sum_reg;
  reg [15:0] sco_reg;
  // verilator lint_off UNUSEDSIGNAL
  // The low 20 bits are the division by 2^20.
  wire signed [ANGLE_W+25-1:0] sco_full = {sco_hi_reg, 12'd0} + {{12{sco_lo_reg[ANGLE_W+12]}}, sco_lo_reg};
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ANGLE_W+5-1:0] sco_shifted = sco_full[ANGLE_W+25-1:20];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sco_sum_reg <= 1'b0;
      sco_reg     <= 16'd0;
    end else begin
      sco_sum_reg <= sco_load_reg;
      if (sco_sum_reg) begin
        if (sco_shifted > 32767) sco_reg <= 16'h7FFF;
        else if (sco_shifted < -32768) sco_reg <= 16'h8000;
        else sco_reg <= sco_shifted[15:0];
      end
    end
    sco_hi_reg <= $signed(sco_cfo_reg) * $signed({1'b0, sco_k_reg[23:12]});
    sco_lo_reg <= $signed(sco_cfo_reg) * $signed({1'b0, sco_k_reg[11:0]});
  end

  assign per_valid    = per_valid_reg;
  assign per_num      = dot_per_reg;
  assign per_bnd      = boundary_seen;
  assign bnd_valid    = bnd_valid_reg;
  assign bnd_idx      = bnd_idx_reg;
  assign coarse_cfo   = coarse_reg;
  assign coarse_range = coarse_range_reg;
  assign fine_valid   = fine_valid_reg;
  assign fine_cfo     = fine_reg;
  assign fine_range   = fine_range_reg;
  assign sco          = sco_reg;
  assign stf_pass     = pass_reg;
  assign stf_power    = power_reg;

endmodule

`include "agc_defs.vh"

module agc_detector_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  short_lstf,
    input logic                  c_valid,
    input logic [`AGC_IDX_W-1:0] c_tag,
    input logic                  hold,
    input logic                  drop,
    input logic                  take,
    input logic                  busy,
    input logic                  ver_valid,
    input logic                  pk_valid,
    input logic [`AGC_IDX_W-1:0] pk_idx,
    input logic                  pk_hit,
    input logic                  pre_valid,
    input logic [`AGC_IDX_W-1:0] pre_idx,
    input logic                  ev_false_start,
    input logic [           1:0] state_reg,
    input logic [           5:0] phase_reg,
    input logic [           5:0] count_at,
    input logic [           4:0] settle_reg
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam logic [1:0] ST_SCAN = 2'd1;
  localparam logic [1:0] ST_CAND = 2'd2;
  localparam logic [1:0] ST_LOCK = 2'd3;

  // input tags step by one beat and sit on beat boundaries
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) c_valid |-> c_tag[2:0] == 3'd0);

  // a verification is always a report of a hit at the candidate phase
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ver_valid |-> pk_valid && pk_hit);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && pk_valid |-> pk_idx[4:0] == $past(
      phase_reg[4:0]
  ));
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && pk_valid && !short_lstf |-> pk_idx[5] == $past(
      phase_reg[5]
  ));

  // at N_L = 32 only the phases below 32 are used
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && short_lstf && $past(
      short_lstf
  ) && !$past(
      flush
  ) && state_reg[1] |-> !phase_reg[5]);

  // a checked candidate keeps its phase unless it fails, and is scanned again only on a low count
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && $past(
      state_reg
  ) == ST_CAND && state_reg == ST_CAND && phase_reg != $past(
      phase_reg
  ) |-> $past(
      count_at
  ) == 6'd0);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && $past(
      state_reg
  ) == ST_CAND && state_reg == ST_SCAN |-> $past(
      count_at
  ) == 6'd1 || $past(
      count_at
  ) == 6'd2);

  // reports only in the locked state or at the verifying check
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && pk_valid && !ver_valid |-> $past(
      state_reg
  ) == ST_LOCK);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ver_valid |-> state_reg == ST_LOCK);

  // nothing is reported while the correlator output settles
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) settle_reg != 5'd0 |-> !ver_valid);

  // a held lock is never dropped by a missing peak
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && $past(
      state_reg
  ) == ST_LOCK && $past(
      hold
  ) && !$past(
      drop
  ) && !$past(
      flush
  ) |-> state_reg == ST_LOCK);

  // a flush or drop always leaves the state idle
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) flush || drop |=> !busy);

  // a peak counted across a beat boundary is reported once
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && pre_valid && $past(
      pre_valid
  ) |-> pre_idx - $past(
      pre_idx
  ) >= 32'd3);

  // events are single pulses on distinct checks
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ev_false_start |-> !ver_valid);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) take |=> state_reg == ST_LOCK || $past(
      flush
  ) || $past(
      drop
  ));

endmodule

bind agc_detector agc_detector_chk u_agc_detector_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .short_lstf    (short_lstf),
    .c_valid       (c_valid),
    .c_tag         (c_tag),
    .hold          (hold),
    .drop          (drop),
    .take          (take),
    .busy          (busy),
    .ver_valid     (ver_valid),
    .pk_valid      (pk_valid),
    .pk_idx        (pk_idx),
    .pk_hit        (pk_hit),
    .pre_valid     (pre_valid),
    .pre_idx       (pre_idx),
    .ev_false_start(ev_false_start),
    .state_reg     (state_reg),
    .phase_reg     (phase_reg),
    .count_at      (count_at),
    .settle_reg    (settle_reg)
);

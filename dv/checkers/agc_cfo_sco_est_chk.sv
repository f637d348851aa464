`include "agc_defs.vh"

module agc_cfo_sco_est_chk #(
    parameter int NUM_CHAINS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stf_start,
    input logic bnd_valid,
    input logic fine_valid,
    input logic per_valid,
    input logic cordic_launch,
    input logic angle_valid,
    input logic angle_fine,
    input logic bnd_wait_reg,
    input logic slot_valid,
    input logic [NUM_CHAINS*`AGC_XBEAT_W-1:0] slot_xc,
    input logic [NUM_CHAINS-1:0] s2_valid,
    input logic [NUM_CHAINS*`AGC_TR_XC3_W-1:0] s2_xc3,
    input logic s2_close
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int CORDIC_LAT = 11;
  logic stf_seen;

  logic [CORDIC_LAT-1:0] launch_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) launch_pipe <= '0;
    else launch_pipe <= {launch_pipe[CORDIC_LAT-2:0], cordic_launch};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stf_seen <= 1'b0;
    end else begin
      if (stf_start) stf_seen <= 1'b1;
    end
  end

  // boundaries end with the STF start, and a fine result only comes after it
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || clear) bnd_valid |-> !stf_seen);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || clear) fine_valid |-> stf_seen);

  // the CORDIC returns every operation after its fixed latency
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cordic_launch |-> ##CORDIC_LAT angle_valid);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) angle_valid |-> launch_pipe[CORDIC_LAT-1]);

  // a pending boundary gets its coarse angle within two periods, unless a clear ends it
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && $rose(
      bnd_wait_reg
  ) |-> ##[1:16] !bnd_wait_reg);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && $fell(
      bnd_wait_reg
  ) && !$past(
      clear
  ) |-> bnd_valid);

  // the fine step closes once per frame
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fine_valid |=> !fine_valid);

  // STAGE-2 REGRESSION REPORTS
  localparam int PEAKS = 8;
  localparam int XA_W = 2 * `AGC_XW;
  localparam int BEAT_XA_W = `AGC_LANES * XA_W;
  localparam int TR_W = `AGC_TR_XC_W;

  function automatic logic [2*TR_W-1:0] halved(input logic [XA_W-1:0] xa);
    int part;
    logic [2*TR_W-1:0] out;
    for (int k = 0; k < 2; k++) begin
      part = int'($signed(xa[k*`AGC_XW+:`AGC_XW])) >>> 1;
      if (part > (1 << (TR_W - 1)) - 1) part = (1 << (TR_W - 1)) - 1;
      if (part < -(1 << (TR_W - 1))) part = -(1 << (TR_W - 1));
      out[k*TR_W+:TR_W] = TR_W'(part);
    end
    return out;
  endfunction

  // XA of the last three valid slot beats per chain, oldest lowest
  logic [3*BEAT_XA_W-1:0] window[NUM_CHAINS];
  int s2_count[NUM_CHAINS];
  logic [NUM_CHAINS-1:0] s2_found;
  logic [NUM_CHAINS-1:0] s2_full;
  logic [NUM_CHAINS-1:0] s2_room;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (slot_valid) begin
        logic [BEAT_XA_W-1:0] beat;
        for (int lane = 0; lane < `AGC_LANES; lane++) begin
          beat[lane*XA_W+:XA_W] = slot_xc[c*`AGC_XBEAT_W+80*lane+:XA_W];
        end
        window[c] <= {beat, window[c][3*BEAT_XA_W-1:BEAT_XA_W]};
      end
      if (!rst_n || clear || stf_start) s2_count[c] <= 0;
      else if (s2_valid[c]) s2_count[c] <= s2_count[c] + 1;
    end
  end

  // A report is three consecutive samples around a sample of the capture beat, whose next valid
  // beat has just arrived.
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      s2_found[c] = 1'b0;
      for (int j = `AGC_LANES; j < 2 * `AGC_LANES; j++) begin
        if (s2_xc3[c*`AGC_TR_XC3_W+:`AGC_TR_XC3_W] == {halved(
                window[c][(j+1)*XA_W+:XA_W]
            ), halved(
                window[c][j*XA_W+:XA_W]
            ), halved(
                window[c][(j-1)*XA_W+:XA_W]
            )})
          s2_found[c] = 1'b1;
      end
      s2_full[c] = (s2_count[c] == PEAKS);
      s2_room[c] = (s2_count[c] < PEAKS);
    end
  end

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_s2
    assert property (@(posedge clk) disable iff (!rst_n || in_reset) s2_valid[c] |-> s2_found[c] && s2_room[c]);
  end

  // the stage-2 close follows the eighth report of every chain, once per STF
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s2_close |-> &s2_full);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || clear) s2_close |-> stf_seen);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s2_close |=> !s2_close);
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || clear) $past(
      rst_n
  ) && $rose(
      &s2_full
  ) |-> s2_close);

endmodule

bind agc_cfo_sco_est agc_cfo_sco_est_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_agc_cfo_sco_est_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .stf_start    (stf_start),
    .bnd_valid    (bnd_valid),
    .fine_valid   (fine_valid),
    .per_valid    (per_valid),
    .cordic_launch(cordic_coarse_reg || cordic_fine_reg),
    .angle_valid  (angle_valid),
    .angle_fine   (angle_fine),
    .bnd_wait_reg (bnd_wait_reg),
    .slot_valid   (slot_valid),
    .slot_xc      (slot_xc),
    .s2_valid     (s2_valid),
    .s2_xc3       (s2_xc3),
    .s2_close     (s2_close)
);

`include "agc_defs.vh"

module agc_cfo_sco_est_chk (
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
    input logic bnd_wait_reg
);

  localparam int CORDIC_LAT = 11;

  logic bnd_seen;
  logic stf_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bnd_seen <= 1'b0;
      stf_seen <= 1'b0;
    end else begin
      if (bnd_valid) bnd_seen <= 1'b1;
      if (stf_start) stf_seen <= 1'b1;
    end
  end

  // one boundary per frame, and a fine result only after the STF captures were set up
  assert property (@(posedge clk) disable iff (!rst_n || clear) bnd_valid |-> !bnd_seen);
  assert property (@(posedge clk) disable iff (!rst_n || clear) fine_valid |-> stf_seen);

  // the CORDIC returns every operation after its fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) cordic_launch |-> ##CORDIC_LAT angle_valid);
  assert property (@(posedge clk) disable iff (!rst_n) angle_valid |-> $past(
      cordic_launch, CORDIC_LAT
  ));

  // a pending boundary gets its coarse angle within two periods
  assert property (@(posedge clk) disable iff (!rst_n || clear) $rose(
      bnd_wait_reg
  ) |-> ##[1:16] bnd_valid);

  // the fine step closes once per frame
  assert property (@(posedge clk) disable iff (!rst_n) fine_valid |=> !fine_valid);

endmodule

bind agc_cfo_sco_est agc_cfo_sco_est_chk u_agc_cfo_sco_est_chk (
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
    .bnd_wait_reg (bnd_wait_reg)
);

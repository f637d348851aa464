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
  assert property (@(posedge clk) disable iff (!rst_n || clear) bnd_valid |-> !stf_seen);
  assert property (@(posedge clk) disable iff (!rst_n || clear) fine_valid |-> stf_seen);

  // the CORDIC returns every operation after its fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) cordic_launch |-> ##CORDIC_LAT angle_valid);
  assert property (@(posedge clk) disable iff (!rst_n) angle_valid |-> launch_pipe[CORDIC_LAT-1]);

  // a pending boundary gets its coarse angle within two periods, unless a clear ends it
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      bnd_wait_reg
  ) |-> ##[1:16] !bnd_wait_reg);
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      bnd_wait_reg
  ) && !$past(
      clear
  ) |-> bnd_valid);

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

// Assertions on the delay correction's latency, flags and delay queue.
module agc_fw_delay_rot_chk #(
    parameter ROT_LAT   = 2,
    parameter PHASE_LAT = 2
) (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    input wire s_first,
    input wire s_last,
    input wire m_valid,
    input wire m_first,
    input wire m_last,
    input wire drift_valid,
    input wire drift_ready,
    input wire drift_avail,
    input wire start_valid,
    input wire start_first
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // CYCLES OUT OF RESET
  // A latency check looks back only over edges that sampled rst_n high.
  localparam int SETTLE = (ROT_LAT > PHASE_LAT) ? ROT_LAT : PHASE_LAT;
  int settled;

  always @(posedge clk) begin
    if (!rst_n) settled <= 0;
    else if (settled < SETTLE) settled <= settled + 1;
  end

  // LATENCY AND FLAGS
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) settled >= ROT_LAT |-> m_valid == $past(
      s_valid, ROT_LAT
  ))
  else $error("rotated beat not %0d cycles after its input beat", ROT_LAT);

  a_first :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) settled >= ROT_LAT |-> m_first == $past(
      s_valid && s_first, ROT_LAT
  ))
  else $error("first flag not kept through the rotation");

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) settled >= ROT_LAT |-> m_last == $past(
      s_valid && s_last, ROT_LAT
  ))
  else $error("last flag not kept through the rotation");

  // PHASE ALIGNED WITH THE BINS
  a_phase_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) settled >= PHASE_LAT |-> s_valid == $past(
      start_valid, PHASE_LAT
  ))
  else $error("phase of a beat not ready with its bins");

  a_phase_first :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      settled >= PHASE_LAT && s_valid && s_first |-> $past(
      start_first, PHASE_LAT
  ))
  else $error("block phase did not start %0d cycles ahead of its bins", PHASE_LAT);

  // DELAY QUEUE
  a_drift_push :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) drift_valid |-> drift_ready)
  else $error("block delay queue overflow");

  a_drift_pop :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) start_first |-> drift_avail)
  else $error("block reached the rotation without its delay");

endmodule

bind agc_fw_delay_rot agc_fw_delay_rot_chk #(
    .ROT_LAT  (ROT_LAT),
    .PHASE_LAT(PHASE_LAT)
) u_delay_rot_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_first    (s_first),
    .s_last     (s_last),
    .m_valid    (m_valid),
    .m_first    (m_first),
    .m_last     (m_last),
    .drift_valid(drift_valid),
    .drift_ready(drift_ready),
    .drift_avail(drift_avail),
    .start_valid(start_valid),
    .start_first(start_first)
);

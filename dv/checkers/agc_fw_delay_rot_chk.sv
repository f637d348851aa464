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

  // LATENCY AND FLAGS
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, ROT_LAT
  ) |-> m_valid == $past(
      s_valid, ROT_LAT
  ))
  else $error("rotated beat not %0d cycles after its input beat", ROT_LAT);

  a_first :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, ROT_LAT
  ) |-> m_first == $past(
      s_valid && s_first, ROT_LAT
  ))
  else $error("first flag not kept through the rotation");

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, ROT_LAT
  ) |-> m_last == $past(
      s_valid && s_last, ROT_LAT
  ))
  else $error("last flag not kept through the rotation");

  // PHASE ALIGNED WITH THE BINS
  a_phase_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, PHASE_LAT
  ) |-> s_valid == $past(
      start_valid, PHASE_LAT
  ))
  else $error("phase of a beat not ready with its bins");

  a_phase_first :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_first |-> $past(
      start_first, PHASE_LAT
  ))
  else $error("block phase did not start %0d cycles ahead of its bins", PHASE_LAT);

  // DELAY QUEUE
  a_drift_push :
  assert property (@(posedge clk) disable iff (!rst_n) drift_valid |-> drift_ready)
  else $error("block delay queue overflow");

  a_drift_pop :
  assert property (@(posedge clk) disable iff (!rst_n) start_first |-> drift_avail)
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

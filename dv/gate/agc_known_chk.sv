// Control outputs that must hold known values in every cycle out of reset.
`include "agc_defs.vh"

module agc_known_chk #(
    parameter int    WIDTH = 1,
    parameter string NAME  = ""
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] signals
);

  longint checked_cycles = 0;
  longint unknown_cycles = 0;

  always @(posedge clk)
    if (rst_n === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown(signals))
        unknown_cycles <= unknown_cycles + 1;
    end

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(signals))
  else $error("%s: control outputs unknown out of reset: %b", NAME, signals);

  // The run script reads this line and fails a run that checked no cycle.
  final $display("known-check %s width %0d cycles %0d unknown %0d", NAME, WIDTH, checked_cycles, unknown_cycles);

endmodule

// Signals that count only beside a valid, such as TLAST and payload, known on every
// valid beat. data holds COUNT signals of LANES * W bits, lane l at bits l * W.
module agc_known_when_chk #(
    parameter int    LANES = 1,
    parameter int    W     = 1,
    parameter int    COUNT = 1,
    parameter string NAME  = ""
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [          LANES-1:0] valid,
    input logic [COUNT*LANES*W-1:0] data
);

  longint checked_cycles = 0;
  longint checked_beats  = 0;
  longint unknown_beats  = 0;

  function automatic logic lane_unknown(int lane);
    for (int c = 0; c < COUNT; c++)
      if ($isunknown(data[(c*LANES+lane)*W+:W]))
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic any_unknown();
    if ($isunknown(valid))
      return 1'b1;
    for (int lane = 0; lane < LANES; lane++)
      if (valid[lane] && lane_unknown(lane))
        return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk)
    if (rst_n === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      for (int lane = 0; lane < LANES; lane++)
        if (valid[lane] === 1'b1) begin
          checked_beats = checked_beats + 1;
          if (lane_unknown(lane))
            unknown_beats = unknown_beats + 1;
        end
    end

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !any_unknown())
  else $error("%s: unknown on a valid beat or in valid: valid %b", NAME, valid);

  final $display("known-check %s width %0d cycles %0d unknown %0d beats %0d", NAME, COUNT * LANES * W,
                 checked_cycles, unknown_beats, checked_beats);

endmodule

// TOP-LEVEL PORTS
bind agc_top agc_known_chk #(
    .WIDTH($bits({s_axis_adc_tready, m_axis_llr_tvalid, m_axis_status_tvalid, s_axil_awready, s_axil_wready,
                  s_axil_bresp, s_axil_bvalid, s_axil_arready, s_axil_rresp, s_axil_rvalid, gain_req_valid,
                  irq})),
    .NAME ("agc_top")
) u_agc_known_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .signals({s_axis_adc_tready, m_axis_llr_tvalid, m_axis_status_tvalid, s_axil_awready, s_axil_wready,
              s_axil_bresp, s_axil_bvalid, s_axil_arready, s_axil_rresp, s_axil_rvalid, gain_req_valid, irq})
);

bind agc_top agc_known_when_chk #(
    .LANES(NUM_STREAMS),
    .W    (1),
    .COUNT(2),
    .NAME ("agc_top.llr_last")
) u_agc_known_llr_last_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axis_llr_tvalid),
    .data ({m_axis_llr_tlast, m_axis_llr_tuser})
);

bind agc_top agc_known_when_chk #(
    .LANES(NUM_STREAMS),
    .W    (`AGC_LLR_BEAT_W),
    .COUNT(1),
    .NAME ("agc_top.llr_data")
) u_agc_known_llr_data_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axis_llr_tvalid),
    .data (m_axis_llr_tdata)
);

bind agc_top agc_known_when_chk #(
    .LANES(1),
    .W    (65),
    .COUNT(1),
    .NAME ("agc_top.status")
) u_agc_known_status_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axis_status_tvalid),
    .data ({m_axis_status_tlast, m_axis_status_tdata})
);

bind agc_top agc_known_when_chk #(
    .LANES(1),
    .W    (32),
    .COUNT(1),
    .NAME ("agc_top.rdata")
) u_agc_known_rdata_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axil_rvalid),
    .data (s_axil_rdata)
);

bind agc_top agc_known_when_chk #(
    .LANES(NUM_CHAINS),
    .W    (5),
    .COUNT(1),
    .NAME ("agc_top.gain_step")
) u_agc_known_gain_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(gain_req_valid),
    .data (gain_req_step)
);

// Output transfers of the top, one line per beat with its cycle, for comparing runs.
`include "agc_defs.vh"

module agc_port_trace #(
    parameter int NUM_CHAINS  = 2,
    parameter int NUM_STREAMS = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [                 NUM_CHAINS-1:0] adc_tready,
    input logic [NUM_STREAMS*`AGC_LLR_BEAT_W-1:0] llr_tdata,
    input logic [                NUM_STREAMS-1:0] llr_tvalid,
    input logic [                NUM_STREAMS-1:0] llr_tready,
    input logic [                NUM_STREAMS-1:0] llr_tlast,
    input logic [                NUM_STREAMS-1:0] llr_tuser,
    input logic [                           63:0] status_tdata,
    input logic                                   status_tvalid,
    input logic                                   status_tready,
    input logic                                   status_tlast,
    input logic [                            1:0] bresp,
    input logic                                   bvalid,
    input logic                                   bready,
    input logic [                           31:0] rdata,
    input logic [                            1:0] rresp,
    input logic                                   rvalid,
    input logic                                   rready,
    input logic [                 NUM_CHAINS-1:0] gain_req_valid,
    input logic [               NUM_CHAINS*5-1:0] gain_req_step,
    input logic                                   irq
);

  int     fd = 0;
  longint cycle = 0;
  logic   irq_last = 1'b0;
  logic [NUM_CHAINS-1:0] tready_last = '0;
  string  path;

  initial
    if ($value$plusargs("port_trace=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0)
        $fatal(1, "cannot write %s", path);
    end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (fd != 0 && rst_n === 1'b1) begin
      for (int s = 0; s < NUM_STREAMS; s++)
        if (llr_tvalid[s] === 1'b1 && llr_tready[s] === 1'b1)
          $fdisplay(fd, "%0d llr %0d %h %b %b", cycle, s, llr_tdata[s*`AGC_LLR_BEAT_W+:`AGC_LLR_BEAT_W],
                    llr_tlast[s], llr_tuser[s]);
      if (status_tvalid === 1'b1 && status_tready === 1'b1)
        $fdisplay(fd, "%0d status %h %b", cycle, status_tdata, status_tlast);
      if (bvalid === 1'b1 && bready === 1'b1)
        $fdisplay(fd, "%0d bresp %b", cycle, bresp);
      if (rvalid === 1'b1 && rready === 1'b1)
        $fdisplay(fd, "%0d rdata %h %b", cycle, rdata, rresp);
      for (int c = 0; c < NUM_CHAINS; c++)
        if (gain_req_valid[c] !== 1'b0)
          $fdisplay(fd, "%0d gain %0d %b %h", cycle, c, gain_req_valid[c], gain_req_step[5*c+:5]);
      if (irq !== irq_last)
        $fdisplay(fd, "%0d irq %b", cycle, irq);
      if (adc_tready !== tready_last)
        $fdisplay(fd, "%0d adc_tready %b", cycle, adc_tready);
      irq_last    <= irq;
      tready_last <= adc_tready;
    end
  end

  final
    if (fd != 0)
      $fclose(fd);

endmodule

bind agc_top agc_port_trace #(
    .NUM_CHAINS (NUM_CHAINS),
    .NUM_STREAMS(NUM_STREAMS)
) u_agc_port_trace (
    .clk           (clk),
    .rst_n         (rst_n),
    .adc_tready    (s_axis_adc_tready),
    .llr_tdata     (m_axis_llr_tdata),
    .llr_tvalid    (m_axis_llr_tvalid),
    .llr_tready    (m_axis_llr_tready),
    .llr_tlast     (m_axis_llr_tlast),
    .llr_tuser     (m_axis_llr_tuser),
    .status_tdata  (m_axis_status_tdata),
    .status_tvalid (m_axis_status_tvalid),
    .status_tready (m_axis_status_tready),
    .status_tlast  (m_axis_status_tlast),
    .bresp         (s_axil_bresp),
    .bvalid        (s_axil_bvalid),
    .bready        (s_axil_bready),
    .rdata         (s_axil_rdata),
    .rresp         (s_axil_rresp),
    .rvalid        (s_axil_rvalid),
    .rready        (s_axil_rready),
    .gain_req_valid(gain_req_valid),
    .gain_req_step (gain_req_step),
    .irq           (irq)
);

`timescale 1ns / 1ps
`include "agc_defs.vh"

module agc_adc_bfm #(
    parameter int NUM_CHAINS = 2
) (
    input  logic                                   clk,
    input  logic                                   in_reset,   // the last edge sampled rst_n low
    input  logic                                   enable,     // start presenting lines
    input  int                                     beats,      // lines in adc.hex

    output logic [NUM_CHAINS*`AGC_ADC_BEAT_W-1:0]  tdata,
    output logic [NUM_CHAINS-1:0]                  tvalid,
    input  logic [NUM_CHAINS-1:0]                  tready,

    output int                                     line,       // line presented this cycle, -1 before
    output logic                                   done,       // every line presented
    output int                                     beats_presented,
    output int                                     beats_in_reset,
    output int                                     input_loss,
    output int                                     ready_low_cycles,
    output int                                     lines_dropped   // lines presented with a chain not valid
);
  import agc_tb_pkg::*;

  localparam int LINE_W = NUM_CHAINS * (`AGC_ADC_BEAT_W + 1);

  int                fd;
  logic [LINE_W-1:0] next_line;
  logic              reset_seen;
  logic              in_reset_last;

  initial begin
    tdata            = '0;
    tvalid           = '0;
    line             = -1;
    done             = 1'b0;
    beats_presented  = 0;
    beats_in_reset   = 0;
    input_loss       = 0;
    ready_low_cycles = 0;
    lines_dropped    = 0;
    reset_seen       = 1'b0;
    in_reset_last    = 1'b1;
    fd               = 0;
  end

  // PRESENT ONE LINE A CYCLE
  always @(posedge clk) begin
    if (enable && !done) begin
      if (fd == 0) begin
        fd = $fopen(case_path("adc.hex"), "r");
        if (fd == 0)
          $fatal(1, "cannot open %s", case_path("adc.hex"));
      end
      if (line + 1 < beats) begin
        next_line = '0;
        if ($fscanf(fd, "%h", next_line) != 1)
          tb_error("adc", $sformatf("adc.hex ends at line %0d of %0d", line + 1, beats));
        tdata  <= next_line[NUM_CHAINS*`AGC_ADC_BEAT_W-1:0];
        tvalid <= next_line[LINE_W-1 -: NUM_CHAINS];
        line   <= line + 1;
        if (next_line[LINE_W-1 -: NUM_CHAINS] != '1)
          lines_dropped <= lines_dropped + 1;
      end else begin
        tdata  <= '0;
        tvalid <= '0;
        done   <= 1'b1;
        $fclose(fd);
      end
    end
  end

  // INPUT LOSS AND READY CHECKS
  // The ADC cannot stall, so a beat that meets tready low outside reset is lost data.
  always @(posedge clk) begin
    in_reset_last <= in_reset;
    if (in_reset) begin
      reset_seen <= 1'b1;
      if (|tvalid)
        beats_in_reset <= beats_in_reset + 1;
    end else if (reset_seen) begin
      if ($isunknown(tready))
        tb_error("adc", $sformatf("tready unknown (%b) outside reset", tready));
      if (in_reset_last && tready !== '1)
        tb_error("adc", $sformatf("tready %b in the first cycle after reset, all chains must be ready", tready));
      if (tready !== '1)
        ready_low_cycles <= ready_low_cycles + 1;
      if (|tvalid)
        beats_presented <= beats_presented + 1;
      if ((tvalid & ~tready) != '0 || (|tvalid && $isunknown(tready))) begin
        input_loss <= input_loss + 1;
        tb_error("adc", $sformatf("line %0d lost, tvalid %b tready %b", line, tvalid, tready));
      end
    end
  end

endmodule

`timescale 1ns / 1ps
`include "agc_defs.vh"

module agc_slip_monitor #(
    parameter int NUM_CHAINS = 2
) (
    input logic        clk,
    input logic        in_reset,
    input logic        enable,
    input logic        compare,
    // status stream, watched beside the status sink
    input logic [63:0] tdata,
    input logic        tvalid,
    input logic        tready,
    input logic        tlast,
    // chain 0 of the estimation path
    input logic        frame_active,
    input logic [31:0] frame_num,
    input logic        est_valid,
    input logic [31:0] est_tag,
    input logic [31:0] data_idx,
    input logic [12:0] data_blocks,
    input logic        est_ins,
    input logic        est_del,
    input logic        buf_restart,
    input logic        buf_written,
    input logic        buf_dropped,
    input logic        emit,
    input logic        skip,
    input logic        emit_ins,
    input logic        emit_del,
    input logic [ 5:0] shift,
    input logic [ 5:0] fill,
    input logic [ 5:0] fifo_count,
    output int         records,
    output int         mismatches,
    output longint     slips
);
  import agc_tb_pkg::*;

  // EXPECTED SLIPS AND FRACTIONAL TIMING
  // slips.txt: per record, insertions, deletions, their tolerance, the FRAC_TIMING
  // tolerance (-1: not checked) and FRAC_TIMING of chains 0 to 3
  int expected_ins[$];
  int expected_del[$];
  int expected_tol[$];
  int expected_frac_tol[$];
  int expected_frac[$][4];

  initial begin
    int fd;
    int ins, del, tol, frac_tol;
    int frac[4];
    fd = $fopen(case_path("slips.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_path("slips.txt"));
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d", ins, del, tol, frac_tol, frac[0], frac[1], frac[2],
                   frac[3]) == 8) begin
      expected_ins.push_back(ins);
      expected_del.push_back(del);
      expected_tol.push_back(tol);
      expected_frac_tol.push_back(frac_tol);
      expected_frac.push_back(frac);
    end
    $fclose(fd);
  end

  // SLIPS PER FRAME, AS THE RESAMPLER REPORTS THEM
  // A slip in the GI beats of a data block (beats 0 to 7 counted from T_data) is an edge
  // slip. Held-mode slips fall between two FFT windows, and with n_t in -32 .. 0 every
  // window boundary lies in those beats.
  int counted_ins[longint];
  int counted_del[longint];
  int edge_slips;
  logic [31:0] data_offset;

  assign data_offset = est_tag - data_idx;

  always @(posedge clk) begin
    if (in_reset) begin
      counted_ins.delete();
      counted_del.delete();
      slips <= 0;
    end else if (frame_active && est_valid === 1'b1 && (est_ins || est_del)) begin
      counted_ins[frame_num] = (counted_ins.exists(frame_num) ? counted_ins[frame_num] : 0) + est_ins;
      counted_del[frame_num] = (counted_del.exists(frame_num) ? counted_del[frame_num] : 0) + est_del;
      slips <= slips + 1;
      if (data_offset < {10'd0, data_blocks, 9'd0} && data_offset[8:6] == 3'd0) begin
        edge_slips <= edge_slips + 1;
      end
      $display("[%0t] slip %s at chip %0d, block %0d beat %0d", $time, est_ins ? "insertion" : "deletion",
               est_tag, $signed(data_offset) >>> 9, data_offset[8:3]);
    end
  end

  // SAMPLE BALANCE SINCE THE LAST RESTART
  longint written, consumed, skipped, dropped, produced, insertions, deletions;

  always @(posedge clk) begin
    if (in_reset || buf_restart) begin
      written    <= buf_restart ? 8 : 0;
      consumed   <= 0;
      skipped    <= 0;
      dropped    <= 0;
      produced   <= 0;
      insertions <= 0;
      deletions  <= 0;
    end else begin
      written    <= written + (buf_written ? 8 : 0);
      consumed   <= consumed + (emit ? shift : 0);
      skipped    <= skipped + (skip ? shift : 0);
      dropped    <= dropped + (buf_dropped ? 8 : 0);
      produced   <= produced + (emit ? 8 : 0);
      insertions <= insertions + (emit && emit_ins);
      deletions  <= deletions + (emit && emit_del);
    end
  end

  task automatic check_balance();
    longint held = fill + 8 * fifo_count;
    if (written - skipped - dropped - held != consumed)
      tb_error("slips", $sformatf("resampler wrote %0d samples, skipped %0d, dropped %0d, holds %0d, consumed %0d",
                                  written, skipped, dropped, held, consumed));
    if (produced != consumed + insertions - deletions)
      tb_error("slips", $sformatf("resampler produced %0d samples from %0d with %0d insertions and %0d deletions",
                                  produced, consumed, insertions, deletions));
  endtask

  // RECORD COMPARE
  logic [`AGC_REC_W-1:0] record;
  int                    beat;

  task automatic compare_record();
    longint frame = record[`AGC_REC_FRAME_NUM];
    int seen_ins = record[`AGC_REC_SLIP_INS];
    int seen_del = record[`AGC_REC_SLIP_DEL];
    int own_ins = counted_ins.exists(frame) ? counted_ins[frame] : 0;
    int own_del = counted_del.exists(frame) ? counted_del[frame] : 0;
    string diff = "";
    if (seen_ins != (own_ins > 255 ? 255 : own_ins) || seen_del != (own_del > 255 ? 255 : own_del))
      diff = {diff, $sformatf(" record %0d/%0d, resampler %0d/%0d", seen_ins, seen_del, own_ins, own_del)};
    if (records < expected_tol.size() && expected_tol[records] >= 0) begin
      if (seen_ins > expected_ins[records] + expected_tol[records] ||
          seen_ins < expected_ins[records] - expected_tol[records] ||
          seen_del > expected_del[records] + expected_tol[records] ||
          seen_del < expected_del[records] - expected_tol[records])
        diff = {diff, $sformatf(" record %0d/%0d, model %0d/%0d tol %0d", seen_ins, seen_del,
                                expected_ins[records], expected_del[records], expected_tol[records])};
    end
    // FRAC_TIMING, modulo one sample
    if (records < expected_frac_tol.size() && expected_frac_tol[records] >= 0) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        int seen_frac = int'($signed(record[256+16*c+:16]));
        int error = (seen_frac - expected_frac[records][c]) & 4095;
        if (error >= 2048) error -= 4096;
        if (error > expected_frac_tol[records] || -error > expected_frac_tol[records])
          diff = {diff, $sformatf(" chain %0d fractional timing %0d, channel %0d tol %0d", c, seen_frac,
                                  expected_frac[records][c], expected_frac_tol[records])};
      end
    end
    if (diff != "") begin
      mismatches++;
      tb_error("slips", $sformatf("record %0d:%s", records, diff));
    end
  endtask

  always @(posedge clk) begin
    if (in_reset || !enable) begin
      beat <= 0;
    end else if (tvalid === 1'b1 && tready === 1'b1) begin
      record[64*beat+:64] = tdata;
      if (tlast === 1'b1 || beat == `AGC_REC_BEATS - 1) begin
        beat <= 0;
        if (compare && beat == `AGC_REC_BEATS - 1) begin
          compare_record();
          records <= records + 1;
        end
      end else begin
        beat <= beat + 1;
      end
    end
  end

  initial begin
    records    = 0;
    mismatches = 0;
    edge_slips = 0;
  end

endmodule

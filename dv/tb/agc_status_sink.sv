`timescale 1ns / 1ps
`include "agc_defs.vh"

module agc_status_sink #(
    parameter int NUM_CHAINS  = 2,
    parameter int NUM_STREAMS = 2
) (
    input  logic         clk,
    input  logic         in_reset,
    input  logic         enable,
    input  logic         compare,
    input  int           seed,
    input  int           ready_pct,
    input  int           expected_records,

    input  logic [63:0]  tdata,
    input  logic         tvalid,
    output logic         tready,
    input  logic         tlast,

    output int           records,           // compared records
    output int           records_ignored,   // completed before compare
    output int           mismatches,
    output int           error_records [9], // compared records per error code
    output int           warn_records,      // compared records with a warning bit set
    output logic         moved
);
  import agc_tb_pkg::*;

  int unsigned                 prng;
  int                          fd;
  int                          fields_fd;
  int                          beat;
  logic [`AGC_REC_W-1:0]       record;
  logic                        held;
  logic [64:0]                 held_beat;
  logic                        ready_last;

  function automatic int draw(int low, int high);
    prng = prng_step(prng);
    return low + int'(prng % (high - low + 1));
  endfunction

  initial begin
    tready          = 1'b0;
    records         = 0;
    records_ignored = 0;
    mismatches      = 0;
    moved           = 1'b0;
    fd              = 0;
    fields_fd       = 0;
    warn_records    = 0;
    foreach (error_records[e])
      error_records[e] = 0;
    beat            = 0;
    record          = '0;
    held            = 1'b0;
    held_beat       = '0;
    ready_last      = 1'b0;
  end

  // READY PATTERN
  // Seed at the first enabled edge as well, because enable can rise before any edge.
  logic seeded = 1'b0;

  always @(posedge clk) begin
    if (enable && !seeded)
      prng = prng_seed(seed, 7);
    seeded = enable;
    if (!enable) begin
      prng = prng_seed(seed, 7);
      tready <= 1'b0;
    end else begin
      tready <= (draw(0, 99) < ready_pct);
    end
  end

  // AXI4-STREAM RULES
  // Inside a record the next beat must be valid in every cycle after one with tready high.
  always @(posedge clk) begin
    ready_last <= tready;
    if (in_reset || !enable) begin
      held <= 1'b0;
    end else begin
      if ($isunknown(tvalid))
        tb_error("status", "tvalid unknown outside reset");
      if (beat != 0 && ready_last && tvalid !== 1'b1)
        tb_error("status", $sformatf("gap before beat %0d of record %0d", beat, records));
      if (held) begin
        if (tvalid !== 1'b1)
          tb_error("status", "tvalid dropped before the beat was accepted");
        else if ({tlast, tdata} !== held_beat)
          tb_error("status", "tdata or tlast changed while the beat waited for tready");
      end
      held      <= tvalid === 1'b1 && tready !== 1'b1;
      held_beat <= {tlast, tdata};
    end
  end

  // FIELDS.TXT
  // start_low start_high stf_mask tone_tol frac[4] frac_tol coarse coarse_tol sco_k sco sco_tol sco_rel
  // snr_check snr_low[4] snr_high[4] missed_low missed_high slip_ins slip_del slip_tol frac_start; a
  // negative tolerance or bound skips the field
  localparam int FIELD_COUNT = 30;
  localparam longint TIMING_SPAN = 32 * 4096;

  function automatic bit outside(longint seen, longint expected, longint tolerance);
    return seen - expected > tolerance || expected - seen > tolerance;
  endfunction

  task automatic compare_fields(input logic [`AGC_REC_W-1:0] seen, inout string diff);
    longint value [FIELD_COUNT];
    longint start_low, start_high, stf_mask, tone_tol, frac_tol, coarse, coarse_tol;
    longint sco_k, sco, sco_tol, sco_rel, snr_check, missed_low, missed_high;
    longint slip_ins, slip_del, slip_tol, frac_start;
    longint seen_field, product, related, timing;
    logic [31:0] start_diff;
    logic [23:0] coarse_diff;

    if (fields_fd == 0) begin
      fields_fd = $fopen(case_path("fields.txt"), "r");
      if (fields_fd == 0)
        $fatal(1, "cannot open %s", case_path("fields.txt"));
    end
    for (int i = 0; i < FIELD_COUNT; i++)
      if ($fscanf(fields_fd, "%d", value[i]) != 1) begin
        tb_error("status", $sformatf("fields.txt ends before record %0d", records));
        return;
      end
    start_low   = value[0];
    start_high  = value[1];
    stf_mask    = value[2];
    tone_tol    = value[3];
    frac_tol    = value[8];
    coarse      = value[9];
    coarse_tol  = value[10];
    sco_k       = value[11];
    sco         = value[12];
    sco_tol     = value[13];
    sco_rel     = value[14];
    snr_check   = value[15];
    missed_low  = value[24];
    missed_high = value[25];
    slip_ins    = value[26];
    slip_del    = value[27];
    slip_tol    = value[28];
    frac_start  = value[29];

    // TIMING
    start_diff = seen[`AGC_REC_START_IDX] - start_low[31:0];
    if ($isunknown(seen[`AGC_REC_START_IDX]) || $signed(start_diff) < 0 || $signed(start_diff) > start_high - start_low)
      diff = {diff, $sformatf(" start %0d/%0d..%0d", seen[`AGC_REC_START_IDX], start_low, start_high)};
    for (int c = 0; c < NUM_CHAINS; c++) begin
      seen_field = longint'($signed(seen[192+16*c +: 16]));
      if (tone_tol >= 0 && ($isunknown(seen[192+16*c +: 16]) || outside(seen_field, 0, tone_tol)))
        diff = {diff, $sformatf(" main_tone%0d %0d/0", c, seen_field)};
      seen_field = longint'($signed(seen[256+16*c +: 16]));
      if (frac_start != 0) begin
        // Chain timing from START_IDX, compared modulo 32 samples
        timing = (longint'(seen[`AGC_REC_START_IDX]) + longint'($signed(seen[192+16*c +: 16]))) * 4096 + seen_field;
        timing = ((timing - value[4+c]) % TIMING_SPAN + TIMING_SPAN + TIMING_SPAN / 2) % TIMING_SPAN - TIMING_SPAN / 2;
        if (frac_tol >= 0 && ($isunknown(seen[`AGC_REC_START_IDX]) || $isunknown(seen[192+16*c +: 16]) ||
                              $isunknown(seen[256+16*c +: 16]) || outside(timing, 0, frac_tol)))
          diff = {diff, $sformatf(" timing%0d %0d+%0d+%0d/%0d tol %0d", c, seen[`AGC_REC_START_IDX],
                                  $signed(seen[192+16*c +: 16]), seen_field, value[4+c], frac_tol)};
      end else if (frac_tol >= 0 && ($isunknown(seen[256+16*c +: 16]) || outside(seen_field, value[4+c], frac_tol)))
        diff = {diff, $sformatf(" frac%0d %0d/%0d tol %0d", c, seen_field, value[4+c], frac_tol)};
    end

    // STF AND FREQUENCY
    if (stf_mask >= 0 && seen[`AGC_REC_STF_MASK] !== stf_mask[3:0])
      diff = {diff, $sformatf(" stf_mask %h/%h", seen[`AGC_REC_STF_MASK], stf_mask[3:0])};
    coarse_diff = seen[`AGC_REC_CFO_COARSE] - coarse[23:0];
    if (coarse_tol >= 0 && ($isunknown(seen[`AGC_REC_CFO_COARSE]) ||
                            outside(longint'($signed(coarse_diff)), 0, coarse_tol)))
      diff = {diff, $sformatf(" coarse %0d/%0d tol %0d", $signed(seen[`AGC_REC_CFO_COARSE]), coarse, coarse_tol)};
    seen_field = longint'($signed(seen[`AGC_REC_SCO]));
    if (sco_tol >= 0 && ($isunknown(seen[`AGC_REC_SCO]) || outside(seen_field, sco, sco_tol)))
      diff = {diff, $sformatf(" sco %0d/%0d tol %0d", seen_field, sco, sco_tol)};
    if (sco_rel != 0) begin
      product = longint'($signed(seen[`AGC_REC_CFO_FINE])) * sco_k;
      related = product >>> 20;
      if (related > 32767)
        related = 32767;
      else if (related < -32768)
        related = -32768;
      if ($isunknown(seen[`AGC_REC_SCO]) || seen_field != related)
        diff = {diff, $sformatf(" sco %0d, the fine CFO gives %0d", seen_field, related)};
    end

    // EQUALIZER
    for (int s = 0; s < NUM_STREAMS; s++) begin
      seen_field = longint'($signed(seen[320+16*s +: 16]));
      if (snr_check != 0 && ($isunknown(seen[320+16*s +: 16]) || seen_field < value[16+s] ||
                             seen_field > value[20+s]))
        diff = {diff, $sformatf(" snr%0d %0d/%0d..%0d", s, seen_field, value[16+s], value[20+s])};
    end
    seen_field = longint'(seen[`AGC_REC_MISSED_GI]);
    if (missed_low >= 0 && ($isunknown(seen[`AGC_REC_MISSED_GI]) ||
                            seen_field < missed_low || seen_field > missed_high))
      diff = {diff, $sformatf(" missed_gi %0d/%0d..%0d", seen_field, missed_low, missed_high)};
    if (slip_tol >= 0 && ($isunknown(seen[`AGC_REC_SLIP_INS]) || $isunknown(seen[`AGC_REC_SLIP_DEL]) ||
                          outside(longint'(seen[`AGC_REC_SLIP_INS]), slip_ins, slip_tol) ||
                          outside(longint'(seen[`AGC_REC_SLIP_DEL]), slip_del, slip_tol)))
      diff = {diff, $sformatf(" slips %0d,%0d/%0d,%0d tol %0d", seen[`AGC_REC_SLIP_INS],
                              seen[`AGC_REC_SLIP_DEL], slip_ins, slip_del, slip_tol)};
  endtask

  // RECORD COMPARE
  // status.txt: frame error det_mask boundary nt blocks warn_mask warn_value cfo cfo_tol boundary_tol
  // window_tol
  task automatic compare_record(input logic [`AGC_REC_W-1:0] seen);
    longint frame, error, det_mask, boundary, nt, blocks, warn_mask, warn_value, cfo, cfo_tol, boundary_tol;
    longint window_tol;
    longint seen_nt, seen_cfo, seen_boundary;
    int     count;
    string  diff;

    if (fd == 0) begin
      fd = $fopen(case_path("status.txt"), "r");
      if (fd == 0)
        $fatal(1, "cannot open %s", case_path("status.txt"));
    end
    count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d", frame, error, det_mask, boundary, nt,
                    blocks, warn_mask, warn_value, cfo, cfo_tol, boundary_tol, window_tol);
    if (count != 12) begin
      tb_error("status", $sformatf("status.txt ends before record %0d", records));
      return;
    end

    seen_nt  = longint'($signed(seen[`AGC_REC_NT]));
    seen_cfo = longint'($signed(seen[`AGC_REC_CFO_FINE]));
    diff     = "";
    if (seen[`AGC_REC_FRAME_NUM] !== frame[31:0])
      diff = {diff, $sformatf(" frame %0d/%0d", seen[`AGC_REC_FRAME_NUM], frame)};
    if (seen[`AGC_REC_ERROR] !== error[7:0])
      diff = {diff, $sformatf(" error %0d/%0d", seen[`AGC_REC_ERROR], error)};
    if (seen[`AGC_REC_DET_MASK] !== det_mask[3:0])
      diff = {diff, $sformatf(" det_mask %h/%h", seen[`AGC_REC_DET_MASK], det_mask[3:0])};
    seen_boundary = longint'(seen[`AGC_REC_BOUNDARY_IDX]);
    if ($isunknown(seen[`AGC_REC_BOUNDARY_IDX]) || seen_boundary - boundary > boundary_tol ||
        boundary - seen_boundary > boundary_tol)
      diff = {diff, $sformatf(" boundary %0d/%0d", seen[`AGC_REC_BOUNDARY_IDX], boundary)};
    if (window_tol >= 0) begin
      if ($isunknown(seen[`AGC_REC_NT]) || $isunknown(seen[`AGC_REC_BOUNDARY_IDX]) ||
          outside(seen_boundary + seen_nt, boundary + nt, window_tol))
        diff = {diff, $sformatf(" window %0d/%0d tol %0d", seen_boundary + seen_nt, boundary + nt, window_tol)};
    end else if (seen_nt != nt || $isunknown(seen[`AGC_REC_NT]))
      diff = {diff, $sformatf(" nt %0d/%0d", seen_nt, nt)};
    if (seen[`AGC_REC_BLOCKS] !== blocks[12:0])
      diff = {diff, $sformatf(" blocks %0d/%0d", seen[`AGC_REC_BLOCKS], blocks)};
    if ((seen[`AGC_REC_WARN] & warn_mask[7:0]) !== warn_value[7:0])
      diff = {diff, $sformatf(" warn %h mask %h/%h", seen[`AGC_REC_WARN], warn_mask[7:0], warn_value[7:0])};
    if (cfo_tol >= 0 && ($isunknown(seen[`AGC_REC_CFO_FINE]) ||
                         seen_cfo - cfo > cfo_tol || cfo - seen_cfo > cfo_tol))
      diff = {diff, $sformatf(" cfo %0d/%0d tol %0d", seen_cfo, cfo, cfo_tol)};

    if (seen[399:397] !== '0 || seen[447:424] !== '0)
      diff = {diff, " reserved bits set"};
    for (int c = NUM_CHAINS; c < 4; c++)
      if (seen[`AGC_REC_DET_MASK] >> c != 0 || seen[192+16*c +: 16] !== '0 || seen[256+16*c +: 16] !== '0)
        diff = {diff, $sformatf(" chain %0d fields set", c)};
    for (int s = NUM_STREAMS; s < 4; s++)
      if (seen[`AGC_REC_STF_MASK] >> s != 0 || seen[320+16*s +: 16] !== '0)
        diff = {diff, $sformatf(" stream %0d fields set", s)};

    compare_fields(seen, diff);

    if (seen[`AGC_REC_ERROR] < 9)
      error_records[seen[`AGC_REC_ERROR]]++;
    if (seen[`AGC_REC_WARN] != '0)
      warn_records++;

    if (diff != "") begin
      mismatches++;
      tb_error("status", $sformatf("record %0d (seen/expected):%s", records, diff));
    end
  endtask

  always @(posedge clk) begin
    moved <= 1'b0;
    if (in_reset || !enable) begin
      beat <= 0;
    end else if (tvalid === 1'b1 && tready === 1'b1) begin
      moved <= 1'b1;
      record[64*beat +: 64] = tdata;
      if ((tlast === 1'b1) != (beat == `AGC_REC_BEATS - 1))
        tb_error("status", $sformatf("tlast %b on record beat %0d", tlast, beat));

      if (tlast === 1'b1 || beat == `AGC_REC_BEATS - 1) begin
        beat <= 0;
        if (!compare) begin
          records_ignored <= records_ignored + 1;
        end else if (records >= expected_records) begin
          tb_error("status", $sformatf("extra record %0d (frame %0d error %0d boundary %0d blocks %0d), %0d expected",
                                       records, record[`AGC_REC_FRAME_NUM], record[`AGC_REC_ERROR],
                                       record[`AGC_REC_BOUNDARY_IDX], record[`AGC_REC_BLOCKS], expected_records));
          records <= records + 1;
        end else begin
          if (beat == `AGC_REC_BEATS - 1)
            compare_record(record);
          else
            mismatches++;
          records <= records + 1;
        end
      end else begin
        beat <= beat + 1;
      end
    end
  end

  final begin
    if (fd != 0)
      $fclose(fd);
    if (fields_fd != 0)
      $fclose(fields_fd);
  end

endmodule

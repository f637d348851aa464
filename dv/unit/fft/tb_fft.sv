// Forward and inverse FFT engines against NumPy transforms.
`timescale 1ns / 1ps

module tb_fft;

  localparam LANES = 8;
  localparam BLOCKS = 12;
  localparam BEATS = 64 * BLOCKS;
  localparam LATENCY = 85;
  localparam CIR_LATENCY = 24;
  localparam ENGINES = 7;
  localparam WATCHDOG = 20000;

  // name, IN_W, OUT_W
  localparam FWD_IN = 12, FWD_OUT = 18;
  localparam DATA_IN = 12, DATA_OUT = 18;
  localparam CIR_IN = 16, CIR_OUT = 18;
  localparam INV_IN = 18, INV_OUT = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // VECTORS
  reg [8*2*FWD_IN-1:0] fwd_in[0:BEATS-1];
  reg [8*2*FWD_OUT-1:0] fwd_out[0:BEATS-1];
  reg [8*2*DATA_IN-1:0] data_in[0:BEATS-1];
  reg [8*2*DATA_OUT-1:0] data_out[0:BEATS-1];
  reg [8*2*CIR_IN-1:0] cir_in[0:BEATS-1];
  reg [8*2*CIR_OUT-1:0] cir_out[0:BEATS-1];
  reg [8*2*CIR_OUT-1:0] cir_exact[0:BEATS-1];
  reg [8*2*INV_IN-1:0] inv_in[0:BEATS-1];
  reg [8*2*INV_OUT-1:0] inv_out[0:BEATS-1];
  reg [15:0] gaps[0:BLOCKS-1];
  string vec_dir;

  initial begin
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      $fatal(1, "FAIL: +vec_dir not given");
    end
    $readmemh({vec_dir, "/fwd_in.hex"}, fwd_in);
    $readmemh({vec_dir, "/fwd_out.hex"}, fwd_out);
    $readmemh({vec_dir, "/data_in.hex"}, data_in);
    $readmemh({vec_dir, "/data_out.hex"}, data_out);
    $readmemh({vec_dir, "/cir_in.hex"}, cir_in);
    $readmemh({vec_dir, "/cir_out.hex"}, cir_out);
    $readmemh({vec_dir, "/cir_exact.hex"}, cir_exact);
    $readmemh({vec_dir, "/inv_in.hex"}, inv_in);
    $readmemh({vec_dir, "/inv_out.hex"}, inv_out);
    $readmemh({vec_dir, "/gaps.hex"}, gaps);
  end

  // STIMULUS
  reg s_valid = 1'b0;
  reg s_first = 1'b0;
  integer beat_in = 0;
  integer cycle = 0;
  integer first_in_cycle[0:BLOCKS-1];

  wire [8*2*FWD_IN-1:0] fwd_s = s_valid ? fwd_in[beat_in] : {8 * 2 * FWD_IN{1'bx}};
  wire [8*2*DATA_IN-1:0] data_s = s_valid ? data_in[beat_in] : {8 * 2 * DATA_IN{1'bx}};
  wire [8*2*CIR_IN-1:0] cir_s = s_valid ? cir_in[beat_in] : {8 * 2 * CIR_IN{1'bx}};
  wire [8*2*INV_IN-1:0] inv_s = s_valid ? inv_in[beat_in] : {8 * 2 * INV_IN{1'bx}};

  integer blocks_in = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (s_valid && s_first) begin
      first_in_cycle[blocks_in] <= cycle;
      blocks_in <= blocks_in + 1;
    end
  end

  initial begin
    integer block;
    integer beat;
    integer gap;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    // One assignment per signal and cycle keeps every simulator's update order alike.
    for (block = 0; block < BLOCKS; block = block + 1) begin
      for (gap = 0; gap < gaps[block]; gap = gap + 1) begin
        s_valid <= 1'b0;
        s_first <= 1'b0;
        @(posedge clk);
      end
      for (beat = 0; beat < 64; beat = beat + 1) begin
        s_valid <= 1'b1;
        s_first <= (beat == 0);
        beat_in <= 64 * block + beat;
        @(posedge clk);
      end
    end
    s_valid <= 1'b0;
    s_first <= 1'b0;
  end

  // ENGINES
  wire fwd_valid, fwd_first, data_valid, data_first, cir_valid, cir_first, inv_valid, inv_first;
  wire pruned_valid, pruned_first;
  wire [ 8*2*FWD_OUT-1:0] fwd_m;
  wire [8*2*DATA_OUT-1:0] data_m;
  wire [ 8*2*CIR_OUT-1:0] cir_m;
  wire [ 8*2*CIR_OUT-1:0] pruned_m;
  wire [ 8*2*INV_OUT-1:0] inv_m;

  agc_fft512 #(
      .IN_W      (FWD_IN),
      .OUT_W     (FWD_OUT),
      .SCALE_LOG2(4)
  ) u_fwd (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_data (fwd_s),
      .m_valid(fwd_valid),
      .m_first(fwd_first),
      .m_data (fwd_m)
  );

  agc_fft512 #(
      .IN_W      (DATA_IN),
      .OUT_W     (DATA_OUT),
      .SCALE_LOG2(2)
  ) u_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_data (data_s),
      .m_valid(data_valid),
      .m_first(data_first),
      .m_data (data_m)
  );

  agc_fft512 #(
      .IN_W        (CIR_IN),
      .OUT_W       (CIR_OUT),
      .SCALE_LOG2  (0),
      .IN_SPAN_LOG2(6)
  ) u_cir (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_data (cir_s),
      .m_valid(cir_valid),
      .m_first(cir_first),
      .m_data (cir_m)
  );

  agc_cir_fft #(
      .IN_W (CIR_IN),
      .OUT_W(CIR_OUT)
  ) u_pruned (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_data (cir_s),
      .m_valid(pruned_valid),
      .m_first(pruned_first),
      .m_data (pruned_m)
  );

  agc_ifft512 #(
      .IN_W (INV_IN),
      .OUT_W(INV_OUT)
  ) u_inv (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_data (inv_s),
      .m_valid(inv_valid),
      .m_first(inv_first),
      .m_data (inv_m)
  );

  // CHECKS
  // Checks 4 and 5 hold the full and the pruned CIR engine to the integer model bit for
  // bit, and check 6 holds the pruned engine to NumPy.
  integer errors = 0;
  integer count[0:ENGINES-1];
  integer worst[0:ENGINES-1];
  integer tolerance[0:ENGINES-1];
  integer latency[0:ENGINES-1];

  initial begin
    integer engine;
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      count[engine]   = 0;
      worst[engine]   = 0;
      latency[engine] = LATENCY;
    end
    tolerance[0] = 1;
    tolerance[1] = 2;
    tolerance[2] = 4;
    tolerance[3] = 1;
    tolerance[4] = 0;
    tolerance[5] = 0;
    tolerance[6] = 4;
    latency[5]   = CIR_LATENCY;
    latency[6]   = CIR_LATENCY;
  end

  task automatic check_beat(input integer engine, input integer width, input logic first,
                            input logic [8*2*18-1:0] got, input logic [8*2*18-1:0] want);
    integer value;
    integer got_value;
    integer want_value;
    integer error;
    integer block;
    begin
      block = count[engine] / 64;
      if (first !== ((count[engine] % 64) == 0)) begin
        $error("FAIL: engine %0d beat %0d first flag %b", engine, count[engine], first);
        errors = errors + 1;
      end
      if (first && (cycle - first_in_cycle[block] != latency[engine])) begin
        $error("FAIL: engine %0d block %0d latency %0d", engine, block,
               cycle - first_in_cycle[block]);
        errors = errors + 1;
      end
      for (value = 0; value < 16; value = value + 1) begin
        got_value = $signed(got[value*width+:18]) <<< (32 - width) >>> (32 - width);
        want_value = $signed(want[value*width+:18]) <<< (32 - width) >>> (32 - width);
        error = (got_value > want_value) ? got_value - want_value : want_value - got_value;
        if (error > worst[engine]) worst[engine] = error;
        if (error > tolerance[engine] || $isunknown(
                got[value*width+:18] & ((1 << width) - 1)
            )) begin
          $error("FAIL: engine %0d beat %0d value %0d got %0d want %0d", engine, count[engine],
                 value, got_value, want_value);
          errors = errors + 1;
        end
      end
      count[engine] = count[engine] + 1;
    end
  endtask

  always @(posedge clk) begin
    if (fwd_valid && count[0] < BEATS) check_beat(0, FWD_OUT, fwd_first, fwd_m, fwd_out[count[0]]);
    if (data_valid && count[1] < BEATS)
      check_beat(1, DATA_OUT, data_first, data_m, data_out[count[1]]);
    if (cir_valid && count[2] < BEATS) check_beat(2, CIR_OUT, cir_first, cir_m, cir_out[count[2]]);
    if (inv_valid && count[3] < BEATS) check_beat(3, INV_OUT, inv_first, inv_m, inv_out[count[3]]);
    if (cir_valid && count[4] < BEATS)
      check_beat(4, CIR_OUT, cir_first, cir_m, cir_exact[count[4]]);
    if (pruned_valid && count[5] < BEATS)
      check_beat(5, CIR_OUT, pruned_first, pruned_m, cir_exact[count[5]]);
    if (pruned_valid && count[6] < BEATS)
      check_beat(6, CIR_OUT, pruned_first, pruned_m, cir_out[count[6]]);
  end

  // RECIPROCALS
  localparam RECIPS = 256;
  localparam RECIP_LATENCY = 7;

  reg [23:0] recip24_in[0:RECIPS-1];
  reg [39:0] recip24_out[0:RECIPS-1];
  reg [47:0] recip48_in[0:RECIPS-1];
  reg [39:0] recip48_out[0:RECIPS-1];
  reg recip_valid = 1'b0;
  integer recip_index = 0;
  integer recip_count[0:1];
  integer recip_worst[0:1];
  wire [1:0] recip_m_valid;
  wire [15:0] recip_mant[0:1];
  wire [5:0] recip_exp[0:1];
  integer recip_issue_cycle[0:RECIPS-1];

  initial begin
    recip_count[0] = 0;
    recip_count[1] = 0;
    recip_worst[0] = 0;
    recip_worst[1] = 0;
    wait (vec_dir.len() > 0);
    $readmemh({vec_dir, "/recip24_in.hex"}, recip24_in);
    $readmemh({vec_dir, "/recip24_out.hex"}, recip24_out);
    $readmemh({vec_dir, "/recip48_in.hex"}, recip48_in);
    $readmemh({vec_dir, "/recip48_out.hex"}, recip48_out);
    wait (rst_n);
    @(posedge clk);
    while (recip_index < RECIPS - 1) begin
      recip_valid <= 1'b1;
      recip_index <= recip_valid ? recip_index + 1 : 0;
      @(posedge clk);
    end
    recip_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (recip_valid) recip_issue_cycle[recip_index] <= cycle;
  end

  agc_recip #(
      .IN_W (24),
      .OUT_W(16)
  ) u_recip24 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(recip_valid),
      .s_data (recip24_in[recip_index]),
      .m_valid(recip_m_valid[0]),
      .m_mant (recip_mant[0]),
      .m_exp  (recip_exp[0])
  );

  agc_recip #(
      .IN_W (48),
      .OUT_W(16)
  ) u_recip48 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(recip_valid),
      .s_data (recip48_in[recip_index]),
      .m_valid(recip_m_valid[1]),
      .m_mant (recip_mant[1]),
      .m_exp  (recip_exp[1])
  );

  task automatic check_recip(input integer unit, input logic [15:0] mant,
                             input logic [5:0] exponent, input logic [39:0] want);
    longint got_scaled;
    longint want_scaled;
    longint error;
    integer index;
    begin
      index = recip_count[unit];
      want_scaled = want[39:8];
      got_scaled = longint'(mant) * 256;
      if (exponent > want[7:0]) got_scaled = got_scaled >>> (exponent - want[7:0]);
      else got_scaled = got_scaled <<< (want[7:0] - exponent);
      error = (got_scaled > want_scaled) ? got_scaled - want_scaled : want_scaled - got_scaled;
      if (error > recip_worst[unit]) recip_worst[unit] = error;
      if (error > 256 || mant[15] !== 1'b1 || cycle - recip_issue_cycle[index] != RECIP_LATENCY) begin
        $error("FAIL: recip %0d value %0d got %h e %0d want %h e %0d", unit, index, mant, exponent,
               want[39:8], want[7:0]);
        errors = errors + 1;
      end
      recip_count[unit] = recip_count[unit] + 1;
    end
  endtask

  always @(posedge clk) begin
    if (recip_m_valid[0] && recip_count[0] < RECIPS)
      check_recip(0, recip_mant[0], recip_exp[0], recip24_out[recip_count[0]]);
    if (recip_m_valid[1] && recip_count[1] < RECIPS)
      check_recip(1, recip_mant[1], recip_exp[1], recip48_out[recip_count[1]]);
  end

  // END
  initial begin
    integer engine;
    wait (count[0] == BEATS && count[1] == BEATS && count[2] == BEATS && count[3] == BEATS &&
          count[4] == BEATS && count[5] == BEATS && count[6] == BEATS &&
          recip_count[0] == RECIPS && recip_count[1] == RECIPS);
    repeat (100) @(posedge clk);
    if (fwd_valid || data_valid || cir_valid || inv_valid || pruned_valid) begin
      $error("FAIL: output valid after the last block");
      errors = errors + 1;
    end
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      $display("engine %0d: %0d beats, worst error %0d LSB", engine, count[engine], worst[engine]);
    end
    $display("recip 24: worst error %0d/256 LSB, recip 48: worst error %0d/256 LSB",
             recip_worst[0], recip_worst[1]);
    if (errors == 0) $display("PASS: tb_fft");
    else $display("FAIL: tb_fft with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("FAIL: watchdog");
    $finish;
  end

endmodule

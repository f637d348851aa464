module tb_tables;

  localparam int REPORT_LIMIT = 10;
  localparam int ENTRIES = 256 + 128 + 256 + 128 + 1024 + 1024;

  // EXPECTED CONTENTS
  logic [24:0] recip_mem  [ 256];
  logic [15:0] gain_mem   [ 128];
  logic [14:0] seed_mem   [ 256];
  logic [ 9:0] db_mem     [ 128];
  logic [31:0] sincos_mem [1024];
  logic [35:0] twiddle_mem[1024];

  // TABLES
  logic [ 9:0] addr;
  logic [24:0] recip;
  logic [15:0] gain;
  logic [14:0] seed;
  logic [ 9:0] db_value;
  logic [15:0] cosine;
  logic [15:0] sine;
  logic [35:0] twiddle;

  agc_chan_est_recip u_recip (
      .count(addr[7:0]),
      .recip(recip)
  );

  agc_denoise_gain u_gain (
      .count(addr[6:0]),
      .gain (gain)
  );

  agc_recip_seed_rom u_seed (
      .addr(addr[7:0]),
      .seed(seed)
  );

  agc_eq_db_table u_db (
      .index(addr[6:0]),
      .value(db_value)
  );

  agc_sincos_rom u_sincos (
      .phase (addr),
      .cosine(cosine),
      .sine  (sine)
  );

  agc_fft_twiddle_rom u_twiddle (
      .addr   (addr),
      .twiddle(twiddle)
  );

  int errors;
  int checked;

  task automatic compare(input string name, input int index, input logic [63:0] got,
                         input logic [63:0] want);
    checked++;
    if (got !== want) begin
      errors++;
      if (errors <= REPORT_LIMIT) $error("%s[%0d]: got %h, expected %h", name, index, got, want);
    end
  endtask

  // SWEEP
  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) dir = ".";
    $readmemh({dir, "/chan_est_recip.hex"}, recip_mem);
    $readmemh({dir, "/denoise_gain.hex"}, gain_mem);
    $readmemh({dir, "/recip_seed.hex"}, seed_mem);
    $readmemh({dir, "/db_table.hex"}, db_mem);
    $readmemh({dir, "/sincos.hex"}, sincos_mem);
    $readmemh({dir, "/twiddle.hex"}, twiddle_mem);
    errors  = 0;
    checked = 0;

    for (int index = 0; index < 1024; index++) begin
      addr = 10'(index);
      #1;
      if (index < 256) begin
        compare("chan_est_recip", index, 64'(recip), 64'(recip_mem[index]));
        compare("recip_seed", index, 64'(seed), 64'(seed_mem[index]));
      end
      if (index < 128) begin
        compare("denoise_gain", index, 64'(gain), 64'(gain_mem[index]));
        compare("db_table", index, 64'(db_value), 64'(db_mem[index]));
      end
      compare("sincos", index, 64'({sine, cosine}), 64'(sincos_mem[index]));
      compare("twiddle", index, 64'(twiddle), 64'(twiddle_mem[index]));
    end

    $display("tb_tables: %0d entries checked, %0d differ", checked, errors);
    if (errors == 0 && checked == ENTRIES) $display("tb_tables PASS");
    else $display("tb_tables FAIL");
    $finish;
  end

endmodule

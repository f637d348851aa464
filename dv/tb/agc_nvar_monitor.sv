`timescale 1ns / 1ps
`include "agc_defs.vh"

module agc_nvar_monitor (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  valid,
    input logic                  first,
    input logic [`AGC_CTX_W-1:0] ctx,
    input logic [          95:0] nvar
);
  import agc_tb_pkg::*;

  localparam int MAX_ROWS = 1024;

  int     rows;
  longint frame [MAX_ROWS];
  longint low   [MAX_ROWS][4];
  longint high  [MAX_ROWS][4];

  // NVAR.TXT
  // "frame low0 high0 .. low3 high3", UQ18.6, for the cases that check the noise variance
  initial begin
    int     fd;
    longint value [9];
    int     count;

    rows = 0;
    fd = $fopen(case_path("nvar.txt"), "r");
    if (fd != 0) begin
      forever begin
        count = 0;
        for (int i = 0; i < 9; i++)
          if ($fscanf(fd, "%d", value[i]) == 1)
            count++;
        if (count == 0)
          break;
        if (count != 9 || rows == MAX_ROWS) begin
          tb_error("nvar", $sformatf("nvar.txt: cannot read row %0d", rows));
          break;
        end
        frame[rows] = value[0];
        for (int c = 0; c < 4; c++) begin
          low[rows][c]  = value[1+2*c];
          high[rows][c] = value[2+2*c];
        end
        rows++;
      end
      $fclose(fd);
    end
  end

  // COMPARE AT EACH BURST
  always @(posedge clk) begin
    longint seen;
    string  diff;

    if (rst_n && rows > 0 && valid && first && ctx[`AGC_REC_ERROR] == `AGC_ERR_NONE) begin
      for (int r = 0; r < rows; r++) begin
        if (frame[r] == longint'(ctx[`AGC_REC_FRAME_NUM])) begin
          diff = "";
          for (int c = 0; c < 4; c++) begin
            seen = longint'(nvar[24*c +: 24]);
            if ($isunknown(nvar[24*c +: 24]) || seen < low[r][c] || seen > high[r][c])
              diff = {diff, $sformatf(" chain %0d %0d/%0d..%0d", c, seen, low[r][c], high[r][c])};
          end
          if (diff != "")
            tb_error("nvar", $sformatf("frame %0d noise variance (seen/expected):%s", frame[r], diff));
          nvar_compared++;
        end
      end
    end
  end

endmodule

bind agc_denoise agc_nvar_monitor u_agc_nvar_monitor (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_cir_valid),
    .first(s_cir_first),
    .ctx  (s_cir_ctx),
    .nvar (96'(s_cir_nvar))
);

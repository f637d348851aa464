// Random traffic through the flop and RAM variants of the common FIFO.
module tb_fifo;

  localparam int SMALL_W = 16;
  localparam int LARGE_W = 384;
  localparam int NUM_WORDS = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // FLOP VARIANT
  logic               small_s_valid;
  logic               small_s_ready;
  logic [SMALL_W-1:0] small_s_data;
  logic               small_m_valid;
  logic               small_m_ready;
  logic [SMALL_W-1:0] small_m_data;
  logic [        4:0] small_count;

  agc_fifo #(
      .DATA_W    (SMALL_W),
      .DEPTH_LOG2(4)
  ) u_small (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(small_s_valid),
      .s_ready(small_s_ready),
      .s_data (small_s_data),
      .m_valid(small_m_valid),
      .m_ready(small_m_ready),
      .m_data (small_m_data),
      .count  (small_count)
  );

  // RAM VARIANT
  logic               large_s_valid;
  logic               large_s_ready;
  logic [LARGE_W-1:0] large_s_data;
  logic               large_m_valid;
  logic               large_m_ready;
  logic [LARGE_W-1:0] large_m_data;
  logic [        5:0] large_count;

  agc_fifo #(
      .DATA_W    (LARGE_W),
      .DEPTH_LOG2(5)
  ) u_large (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(large_s_valid),
      .s_ready(large_s_ready),
      .s_data (large_s_data),
      .m_valid(large_m_valid),
      .m_ready(large_m_ready),
      .m_data (large_m_data),
      .count  (large_count)
  );

  int small_sent, small_got, large_sent, large_got, errors, cycles;
  int phase_in, phase_out;

  function automatic logic [LARGE_W-1:0] large_word(input int index);
    large_word = {12{index}};
  endfunction

  // STIMULUS AND CHECK
  always @(posedge clk) begin
    if (rst_n) begin
      cycles <= cycles + 1;
      if (small_s_valid && small_s_ready) small_sent <= small_sent + 1;
      if (large_s_valid && large_s_ready) large_sent <= large_sent + 1;
      if (small_m_valid && small_m_ready) begin
        if (small_m_data !== SMALL_W'(small_got * 7)) begin
          errors <= errors + 1;
          $error("flop FIFO word %0d: got %h", small_got, small_m_data);
        end
        small_got <= small_got + 1;
      end
      if (large_m_valid && large_m_ready) begin
        if (large_m_data !== large_word(large_got)) begin
          errors <= errors + 1;
          $error("RAM FIFO word %0d: got %h", large_got, large_m_data[31:0]);
        end
        large_got <= large_got + 1;
      end
    end
  end

  // Traffic phases: bursty producer, bursty consumer, both full rate.
  always @(negedge clk) begin
    phase_in  = (cycles >> 9) % 3;
    phase_out = (cycles >> 8) % 4;
    small_s_valid = (small_sent < NUM_WORDS) && ((phase_in == 2) || ($urandom % 4 != 0));
    large_s_valid = (large_sent < NUM_WORDS) && ((phase_in == 2) || ($urandom % 3 != 0));
    small_s_data  = SMALL_W'(small_sent * 7);
    large_s_data  = large_word(large_sent);
    small_m_ready = (phase_out == 3) || ($urandom % 3 != 0);
    large_m_ready = (phase_out == 3) || ($urandom % 5 > 1);
  end

  initial begin
    small_sent = 0;
    small_got = 0;
    large_sent = 0;
    large_got = 0;
    errors = 0;
    cycles = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while ((small_got < NUM_WORDS || large_got < NUM_WORDS) && cycles < 100000) @(posedge clk);
    if (errors == 0 && small_got == NUM_WORDS && large_got == NUM_WORDS) begin
      $display("PASS fifo %0d words each, %0d cycles", NUM_WORDS, cycles);
    end else begin
      $fatal(1, "FAIL fifo errors=%0d flop=%0d ram=%0d", errors, small_got, large_got);
    end
    $finish;
  end

endmodule

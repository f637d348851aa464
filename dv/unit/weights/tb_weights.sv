// Back-end unit test of both builds against NumPy.
`timescale 1ns / 1ps

module tb_weights;

  localparam WATCHDOG = 8000;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  wire small_done;
  wire small_passed;
  wire large_done;
  wire large_passed;

  tb_weights_case #(
      .NC  (2),
      .NS  (2),
      .NAME("small")
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .passed(small_passed)
  );

  tb_weights_case #(
      .NC  (4),
      .NS  (4),
      .NAME("large")
  ) u_large (
      .clk   (clk),
      .done  (large_done),
      .passed(large_passed)
  );

  initial begin
    wait (small_done === 1'b1 && large_done === 1'b1);
    if (small_passed && large_passed) $display("PASS: tb_weights");
    else $display("FAIL: tb_weights");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("FAIL: watchdog, small done %b, large done %b", small_done, large_done);
    $finish;
  end

endmodule

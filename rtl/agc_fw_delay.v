// Fixed delay line for datapath values, no reset.
module agc_fw_delay #(
    parameter WIDTH = 8,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  reg     [WIDTH-1:0] line_reg[0:DEPTH-1];
  integer             step;

  always @(posedge clk) begin
    line_reg[0] <= in_data;
    for (step = 1; step < DEPTH; step = step + 1) begin
      line_reg[step] <= line_reg[step-1];
    end
  end

  assign out_data = line_reg[DEPTH-1];

endmodule

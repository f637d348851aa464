// Pipelined CORDIC, vectoring for the GI angle or rotation for cos and sin.
module agc_eq_cordic #(
    parameter VECTORING = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [15:0] in_x,
    input  wire [15:0] in_y,
    input  wire [15:0] in_z,       // one turn is 2^16
    output wire        out_valid,
    output wire [15:0] out_x,
    output wire [15:0] out_y,
    output wire [15:0] out_z
);

  localparam W = 20;
  localparam GUARD = 3;
  localparam ITERATIONS = 14;
  localparam STAGES = ITERATIONS / 2;
  localparam [15:0] HALF_TURN = 16'h8000;

  reg        [STAGES:0] valid_reg;
  reg signed [   W-1:0] x_reg     [0:STAGES];
  reg signed [   W-1:0] y_reg     [0:STAGES];
  reg        [    15:0] z_reg     [0:STAGES];

  function [15:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 16'd8192;
        1: atan_step = 16'd4836;
        2: atan_step = 16'd2555;
        3: atan_step = 16'd1297;
        4: atan_step = 16'd651;
        5: atan_step = 16'd326;
        6: atan_step = 16'd163;
        7: atan_step = 16'd81;
        8: atan_step = 16'd41;
        9: atan_step = 16'd20;
        10: atan_step = 16'd10;
        11: atan_step = 16'd5;
        12: atan_step = 16'd3;
        default: atan_step = 16'd1;
      endcase
    end
  endfunction

  function [W-1:0] round_out;
    input [W-1:0] value;
    reg [W-1:0] sum;
    begin
      sum = value + {{(W - GUARD) {1'b0}}, 1'b1, {(GUARD - 1) {1'b0}}};
      round_out = $signed(sum) >>> GUARD;
    end
  endfunction

  // INPUT AND HALF-TURN FOLD
  wire [W-1:0] x_ext = {{(W - 16 - GUARD) {in_x[15]}}, in_x, {GUARD{1'b0}}};
  wire [W-1:0] y_ext = {{(W - 16 - GUARD) {in_y[15]}}, in_y, {GUARD{1'b0}}};
  wire fold = VECTORING ? in_x[15] : (in_z[15] ^ in_z[14]);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg[0] <= 1'b0;
    end else begin
      valid_reg[0] <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      x_reg[0] <= fold ? (~x_ext + 1'b1) : x_ext;
      y_reg[0] <= fold ? (~y_ext + 1'b1) : y_ext;
      if (VECTORING) begin
        z_reg[0] <= fold ? HALF_TURN : 16'd0;
      end else begin
        z_reg[0] <= fold ? (in_z - HALF_TURN) : in_z;
      end
    end
  end

  // ITERATIONS, TWO PER STAGE
  genvar s;
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      reg signed [W-1:0] x_mid;
      reg signed [W-1:0] y_mid;
      reg        [ 15:0] z_mid;
      reg signed [W-1:0] x_end;
      reg signed [W-1:0] y_end;
      reg        [ 15:0] z_end;
      reg                turn_mid;
      reg                turn_end;

      always @(*) begin
        turn_mid = VECTORING ? !y_reg[s][W-1] : z_reg[s][15];
        if (turn_mid) begin
          x_mid = x_reg[s] + (y_reg[s] >>> (2 * s));
          y_mid = y_reg[s] - (x_reg[s] >>> (2 * s));
          z_mid = z_reg[s] + atan_step(2 * s);
        end else begin
          x_mid = x_reg[s] - (y_reg[s] >>> (2 * s));
          y_mid = y_reg[s] + (x_reg[s] >>> (2 * s));
          z_mid = z_reg[s] - atan_step(2 * s);
        end
        turn_end = VECTORING ? !y_mid[W-1] : z_mid[15];
        if (turn_end) begin
          x_end = x_mid + (y_mid >>> (2 * s + 1));
          y_end = y_mid - (x_mid >>> (2 * s + 1));
          z_end = z_mid + atan_step(2 * s + 1);
        end else begin
          x_end = x_mid - (y_mid >>> (2 * s + 1));
          y_end = y_mid + (x_mid >>> (2 * s + 1));
          z_end = z_mid - atan_step(2 * s + 1);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[s+1] <= 1'b0;
        end else begin
          valid_reg[s+1] <= valid_reg[s];
        end
      end

      always @(posedge clk) begin
        if (valid_reg[s]) begin
          x_reg[s+1] <= x_end;
          y_reg[s+1] <= y_end;
          z_reg[s+1] <= z_end;
        end
      end
    end
  endgenerate

  // OUTPUT
  // Results fit in 16 bits, so the guard and growth bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [W-1:0] x_round = round_out(x_reg[STAGES]);
  wire [W-1:0] y_round = round_out(y_reg[STAGES]);

  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid = valid_reg[STAGES];
  assign out_x = x_round[15:0];
  assign out_y = y_round[15:0];
  assign out_z = z_reg[STAGES];

endmodule

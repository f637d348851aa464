// Pipelined vectoring CORDIC giving the angle of a complex value in 2^-24 cycle.
module agc_cordic #(
    parameter IN_W = 20
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            s_valid,
    input  wire [IN_W-1:0] s_x,
    input  wire [IN_W-1:0] s_y,
    output wire            m_valid,
    output wire [    23:0] m_angle
);

  localparam ITERATIONS = 20;
  localparam PER_STAGE = 2;
  localparam STAGES = ITERATIONS / PER_STAGE;
  localparam GUARD = 6;
  localparam IW = IN_W + 2 + GUARD;  // gain of 1.65 and the half-plane fold
  localparam ANGLE_W = 24;
  localparam [ANGLE_W-1:0] HALF_TURN = 24'h800000;

  function [ANGLE_W-1:0] arctan;
    input integer index;
    begin
      case (index)
        0: arctan = 24'd2097152;
        1: arctan = 24'd1238021;
        2: arctan = 24'd654136;
        3: arctan = 24'd332050;
        4: arctan = 24'd166669;
        5: arctan = 24'd83416;
        6: arctan = 24'd41718;
        7: arctan = 24'd20860;
        8: arctan = 24'd10430;
        9: arctan = 24'd5215;
        10: arctan = 24'd2608;
        11: arctan = 24'd1304;
        12: arctan = 24'd652;
        13: arctan = 24'd326;
        14: arctan = 24'd163;
        15: arctan = 24'd81;
        16: arctan = 24'd41;
        17: arctan = 24'd20;
        18: arctan = 24'd10;
        19: arctan = 24'd5;
        default: arctan = 24'd0;
      endcase
    end
  endfunction

  // HALF-PLANE FOLD
  wire signed [IW-1:0] x_in = {{(IW - IN_W - GUARD) {s_x[IN_W-1]}}, s_x, {GUARD{1'b0}}};
  wire signed [IW-1:0] y_in = {{(IW - IN_W - GUARD) {s_y[IN_W-1]}}, s_y, {GUARD{1'b0}}};

  reg [STAGES:0] valid_reg;
  reg signed [IW-1:0] x_reg[0:STAGES];
  reg signed [IW-1:0] y_reg[0:STAGES];
  reg [ANGLE_W-1:0] z_reg[0:STAGES];

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {(STAGES + 1) {1'b0}};
    else valid_reg <= {valid_reg[STAGES-1:0], s_valid};
  end

  always @(posedge clk) begin
    if (x_in < 0) begin
      x_reg[0] <= -x_in;
      y_reg[0] <= -y_in;
      z_reg[0] <= HALF_TURN;
    end else begin
      x_reg[0] <= x_in;
      y_reg[0] <= y_in;
      z_reg[0] <= {ANGLE_W{1'b0}};
    end
  end

  // MICRO-ROTATIONS
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      reg signed [     IW-1:0] x_mid;
      reg signed [     IW-1:0] y_mid;
      reg        [ANGLE_W-1:0] z_mid;
      reg signed [     IW-1:0] x_out;
      reg signed [     IW-1:0] y_out;
      reg        [ANGLE_W-1:0] z_out;

      always @(*) begin
        if (!y_reg[stage][IW-1]) begin
          x_mid = x_reg[stage] + (y_reg[stage] >>> (PER_STAGE * stage));
          y_mid = y_reg[stage] - (x_reg[stage] >>> (PER_STAGE * stage));
          z_mid = z_reg[stage] + arctan(PER_STAGE * stage);
        end else begin
          x_mid = x_reg[stage] - (y_reg[stage] >>> (PER_STAGE * stage));
          y_mid = y_reg[stage] + (x_reg[stage] >>> (PER_STAGE * stage));
          z_mid = z_reg[stage] - arctan(PER_STAGE * stage);
        end
        if (!y_mid[IW-1]) begin
          x_out = x_mid + (y_mid >>> (PER_STAGE * stage + 1));
          y_out = y_mid - (x_mid >>> (PER_STAGE * stage + 1));
          z_out = z_mid + arctan(PER_STAGE * stage + 1);
        end else begin
          x_out = x_mid - (y_mid >>> (PER_STAGE * stage + 1));
          y_out = y_mid + (x_mid >>> (PER_STAGE * stage + 1));
          z_out = z_mid - arctan(PER_STAGE * stage + 1);
        end
      end

      always @(posedge clk) begin
        x_reg[stage+1] <= x_out;
        y_reg[stage+1] <= y_out;
        z_reg[stage+1] <= z_out;
      end
    end
  endgenerate

  assign m_valid = valid_reg[STAGES];
  assign m_angle = z_reg[STAGES];

endmodule

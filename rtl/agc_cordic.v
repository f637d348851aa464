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

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {(STAGES + 1) {1'b0}};
    else valid_reg <= {valid_reg[STAGES-1:0], s_valid};
  end

  // The registers sit after the first rotation, after every second one up to the 19th, and
  // after the last. Each middle stage keeps both signs of its second rotation and the next
  // stage picks one, so a sign found late never waits in front of an add/sub.
  reg signed [IW-1:0] x_reg[0:STAGES-1];  // second rotation positive
  reg signed [IW-1:0] y_reg[0:STAGES-1];
  reg [ANGLE_W-1:0] z_reg[0:STAGES];
  reg signed [IW-1:0] x_down_reg[1:STAGES-1];  // second rotation negative
  reg signed [IW-1:0] y_down_reg[1:STAGES-1];
  reg [ANGLE_W-1:0] z_down_reg[1:STAGES-1];

  // The pick and the sign of the picked y are kept as one copy per datapath. A single
  // pick register drove 73 loads in the top and missed the clock, so the copies must not
  // be merged back.
  (* keep *) reg [STAGES-2:1] pick_x_reg;  // take the negative candidate
  (* keep *) reg [STAGES-2:1] pick_y_reg;
  (* keep *) reg [STAGES-1:1] pick_z_reg;
  (* keep *) reg [STAGES-2:1] sign_x_reg;  // sign of the picked y
  (* keep *) reg [STAGES-2:1] sign_y_reg;
  (* keep *) reg [STAGES-1:1] sign_z_reg;

  // HALF-PLANE FOLD AND FIRST ROTATION
  wire fold = x_in[IW-1];
  wire signed [IW-1:0] x_fold = fold ? -x_in : x_in;
  wire signed [IW-1:0] y_fold = fold ? -y_in : y_in;
  wire [ANGLE_W-1:0] z_fold = fold ? HALF_TURN : {ANGLE_W{1'b0}};
  wire fold_down = fold ? ((y_in != 0) && !y_in[IW-1]) : y_in[IW-1];

  always @(posedge clk) begin
    if (!fold_down) begin
      x_reg[0] <= x_fold + y_fold;
      y_reg[0] <= y_fold - x_fold;
      z_reg[0] <= z_fold + arctan(0);
    end else begin
      x_reg[0] <= x_fold - y_fold;
      y_reg[0] <= y_fold + x_fold;
      z_reg[0] <= z_fold - arctan(0);
    end
  end

  // MICRO-ROTATIONS
  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam FIRST = PER_STAGE * stage - 1;
      localparam SECOND = FIRST + 1;

      wire signed [     IW-1:0] x_now;
      wire signed [     IW-1:0] y_now;
      wire        [ANGLE_W-1:0] z_now;
      wire                      x_sign;
      wire                      y_sign;
      wire                      z_sign;
      reg signed  [     IW-1:0] x_mid;
      reg signed  [     IW-1:0] y_mid;
      reg         [ANGLE_W-1:0] z_mid;
      wire signed [     IW-1:0] y_up;
      wire signed [     IW-1:0] y_down;

      if (stage == 1) begin : g_single
        assign x_now  = x_reg[0];
        assign y_now  = y_reg[0];
        assign z_now  = z_reg[0];
        assign x_sign = y_reg[0][IW-1];
        assign y_sign = y_reg[0][IW-1];
        assign z_sign = y_reg[0][IW-1];
      end else begin : g_pick
        assign x_now  = pick_x_reg[stage-1] ? x_down_reg[stage-1] : x_reg[stage-1];
        assign y_now  = pick_y_reg[stage-1] ? y_down_reg[stage-1] : y_reg[stage-1];
        assign z_now  = pick_z_reg[stage-1] ? z_down_reg[stage-1] : z_reg[stage-1];
        assign x_sign = sign_x_reg[stage-1];
        assign y_sign = sign_y_reg[stage-1];
        assign z_sign = sign_z_reg[stage-1];
      end

      always @(*) begin
        if (!x_sign) x_mid = x_now + (y_now >>> FIRST);
        else x_mid = x_now - (y_now >>> FIRST);

        if (!y_sign) y_mid = y_now - (x_now >>> FIRST);
        else y_mid = y_now + (x_now >>> FIRST);

        if (!z_sign) z_mid = z_now + arctan(FIRST);
        else z_mid = z_now - arctan(FIRST);
      end

      // The sign of the picked y is formed here from both candidate signs, so the next
      // stage reads its first direction straight from a register.
      assign y_up   = y_mid - (x_mid >>> SECOND);
      assign y_down = y_mid + (x_mid >>> SECOND);

      always @(posedge clk) begin
        x_reg[stage]      <= x_mid + (y_mid >>> SECOND);
        y_reg[stage]      <= y_up;
        z_reg[stage]      <= z_mid + arctan(SECOND);
        x_down_reg[stage] <= x_mid - (y_mid >>> SECOND);
        y_down_reg[stage] <= y_down;
        z_down_reg[stage] <= z_mid - arctan(SECOND);
        pick_z_reg[stage] <= y_mid[IW-1];
        sign_z_reg[stage] <= y_mid[IW-1] ? y_down[IW-1] : y_up[IW-1];
      end

      // The last rotation only turns the angle, so it needs the z copies alone.
      if (stage < STAGES - 1) begin : g_copies
        always @(posedge clk) begin
          pick_x_reg[stage] <= y_mid[IW-1];
          pick_y_reg[stage] <= y_mid[IW-1];
          sign_x_reg[stage] <= y_mid[IW-1] ? y_down[IW-1] : y_up[IW-1];
          sign_y_reg[stage] <= y_mid[IW-1] ? y_down[IW-1] : y_up[IW-1];
        end
      end
    end
  endgenerate

  // LAST ROTATION
  wire last_down = sign_z_reg[STAGES-1];
  wire [ANGLE_W-1:0] z_last = pick_z_reg[STAGES-1] ? z_down_reg[STAGES-1] : z_reg[STAGES-1];

  always @(posedge clk) begin
    if (!last_down) begin
      z_reg[STAGES] <= z_last + arctan(ITERATIONS - 1);
    end else begin
      z_reg[STAGES] <= z_last - arctan(ITERATIONS - 1);
    end
  end

  assign m_valid = valid_reg[STAGES];
  assign m_angle = z_reg[STAGES];

endmodule

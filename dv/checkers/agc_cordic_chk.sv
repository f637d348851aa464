// Copies of the pick and sign registers of the vectoring CORDIC.
module agc_cordic_chk #(
    parameter int STAGES = 10,
    parameter int IW     = 28
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic        [  STAGES:0] valid_reg,
    input logic        [STAGES-2:1] pick_x_reg,
    input logic        [STAGES-2:1] pick_y_reg,
    input logic        [STAGES-1:1] pick_z_reg,
    input logic        [STAGES-2:1] sign_x_reg,
    input logic        [STAGES-2:1] sign_y_reg,
    input logic        [STAGES-1:1] sign_z_reg,
    input logic signed [    IW-1:0] y_reg     [0:STAGES-1],
    input logic signed [    IW-1:0] y_down_reg[1:STAGES-1]
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // A stage is checked only while it holds a valid operand, because the pipeline
  // carries unknown values until the first input has passed.
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_stage

    // EARLY SIGN MATCHES THE PICKED CANDIDATE
    a_sign :
    assert property (@(posedge clk) disable iff (!rst_n || in_reset)
        valid_reg[stage] |->
        sign_z_reg[stage] == (pick_z_reg[stage] ? y_down_reg[stage][IW-1] : y_reg[stage][IW-1]));

    // COPIES AGREE
    if (stage < STAGES - 1) begin : g_copies
      a_pick :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          valid_reg[stage] |->
          pick_x_reg[stage] == pick_z_reg[stage] && pick_y_reg[stage] == pick_z_reg[stage]);
      a_sign_copy :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          valid_reg[stage] |->
          sign_x_reg[stage] == sign_z_reg[stage] && sign_y_reg[stage] == sign_z_reg[stage]);
    end
  end

endmodule

bind agc_cordic agc_cordic_chk #(
    .STAGES(STAGES),
    .IW    (IW)
) u_agc_cordic_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_reg (valid_reg),
    .pick_x_reg(pick_x_reg),
    .pick_y_reg(pick_y_reg),
    .pick_z_reg(pick_z_reg),
    .sign_x_reg(sign_x_reg),
    .sign_y_reg(sign_y_reg),
    .sign_z_reg(sign_z_reg),
    .y_reg     (y_reg),
    .y_down_reg(y_down_reg)
);

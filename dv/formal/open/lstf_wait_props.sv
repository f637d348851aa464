// Probe of the estimator's boundary wait: a passed period test whose coarse angle never comes.
`include "agc_defs.vh"

module lstf_wait_props #(
    parameter bit SKIP = 1  // the reference chain may miss a period's report
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] pk_valid,
    input logic [63:0] pk_idx,
    input logic [71:0] pk_xc
);

  logic         per_valid;
  logic [  9:0] per_num;
  logic         per_bnd;
  logic         bnd_valid;
  logic [ 31:0] bnd_idx;
  logic [ 23:0] coarse_cfo;
  logic         coarse_range;
  logic [ 11:0] chain_off;
  logic         fine_valid;
  logic [ 23:0] fine_cfo;
  logic         fine_range;
  logic [ 15:0] sco;
  logic [  1:0] stf_pass;
  logic [ 63:0] stf_power;
  logic [  1:0] s2_valid;
  logic [215:0] s2_xc3;
  logic         s2_close;

  agc_cfo_sco_est #(
      .NUM_CHAINS(2)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (1'b0),
      .coarse_en    (1'b1),
      .start_idx    (32'd0),
      .ref_chain    (2'd0),
      .member       (2'b11),
      .short_lstf   (1'b0),
      .cfg_ks       (4'd7),
      .cfg_rs       (8'd14),
      .cfg_sco_k    (24'd0),
      .cfg_cfo_limit(24'hFFFFFF),
      .cfg_stf_th   (16'd0),
      .pk_valid     (pk_valid),
      .pk_idx       (pk_idx),
      .pk_xc        (pk_xc),
      .det_pwr      ('0),
      .stf_start    (1'b0),
      .stf_pb       (32'd0),
      .slot_valid   (1'b0),
      .slot_tag     (32'd0),
      .slot_xc      ('0),
      .per_valid    (per_valid),
      .per_num      (per_num),
      .per_bnd      (per_bnd),
      .bnd_valid    (bnd_valid),
      .bnd_idx      (bnd_idx),
      .coarse_cfo   (coarse_cfo),
      .coarse_range (coarse_range),
      .chain_off    (chain_off),
      .fine_valid   (fine_valid),
      .fine_cfo     (fine_cfo),
      .fine_range   (fine_range),
      .sco          (sco),
      .stf_pass     (stf_pass),
      .stf_power    (stf_power),
      .s2_valid     (s2_valid),
      .s2_xc3       (s2_xc3),
      .s2_close     (s2_close)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // REPORTS
  // Both chains report on the period grid of N_L = 64, at least 8 cycles apart. Chain 1
  // reports every period from period 0. The reference chain does too, or with SKIP it may
  // also move on by two periods.
  logic [9:0] reference_period;
  logic [9:0] member_period;
  logic       reference_seen;
  logic       member_seen;
  logic [4:0] reference_gap;
  logic [4:0] member_gap;

  wire  [9:0] new_reference = pk_idx[6+:10];
  wire  [9:0] new_member = pk_idx[38+:10];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference_seen <= 1'b0;
      member_seen    <= 1'b0;
      reference_gap  <= 5'd0;
      member_gap     <= 5'd0;
    end else begin
      reference_gap <= pk_valid[0] ? 5'd0 : reference_gap + 5'(reference_gap != 5'd31);
      member_gap    <= pk_valid[1] ? 5'd0 : member_gap + 5'(member_gap != 5'd31);
      if (pk_valid[0]) begin
        reference_seen   <= 1'b1;
        reference_period <= new_reference;
      end
      if (pk_valid[1]) begin
        member_seen   <= 1'b1;
        member_period <= new_member;
      end
    end
  end

  always_comb begin
    assume (!rst_n || reset_seen);
    if (rst_n) begin
      assume (pk_idx[5:0] == 6'd32 && pk_idx[16+:16] == 16'd0);
      assume (pk_idx[32+:6] == 6'd32 && pk_idx[48+:16] == 16'd0);
      if (pk_valid[0]) begin
        assume (reference_gap >= 5'd8);
        assume (!reference_seen ? new_reference == 10'd0 : (new_reference == reference_period + 10'd1 ||
                                                            (SKIP && new_reference == reference_period + 10'd2)));
      end
      if (pk_valid[1]) begin
        assume (member_gap >= 5'd8);
        assume (!member_seen ? new_member == 10'd0 : new_member == member_period + 10'd1);
      end
    end
  end

  // TARGET
  // The estimator waits for the angle of the passed period while the angle of the next
  // period has already come, so the boundary report can never be sent.
  always_comb begin
    if (reset_seen && rst_n) begin
      cover (dut.bnd_wait_reg && dut.angle_seen_reg && dut.angle_per_reg == dut.bnd_per_reg + 10'd1);
    end
  end

endmodule

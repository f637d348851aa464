// Reciprocal of a stream's mean bias, 1/beta in UQ2.14.
`include "agc_defs.vh"

module agc_fw_beta_inv #(
    parameter SUM_W = 40
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    input  wire [      SUM_W-1:0] s_sum,      // sum of 512 bias terms
    output wire                   m_valid,
    output reg  [`AGC_BETA_W-1:0] m_beta_inv
);

  // MEAN, SATURATED TO THE RECIPROCAL INPUT
  wire [SUM_W-1:0] mean = s_sum >> 9;
  wire [17:0] mean_clamped = (mean[SUM_W-1:18] != 0) ? 18'h3FFFF :
      (mean[17:0] == 18'd0) ? 18'd1 : mean[17:0];

  wire [15:0] recip_mant;
  wire [5:0] recip_exp;

  agc_recip #(
      .IN_W (18),
      .OUT_W(16)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_data (mean_clamped),
      .m_valid(m_valid),
      .m_mant (recip_mant),
      .m_exp  (recip_exp)
  );

  // 1/beta in UQ2.14 is m 2^(15 - e), saturated where beta is below 1/4.
  always @(posedge clk) begin
    if (m_valid) begin
      if (recip_exp < 6'd15) begin
        m_beta_inv <= {`AGC_BETA_W{1'b1}};
      end else begin
        m_beta_inv <= recip_mant >> (recip_exp - 6'd15);
      end
    end
  end

endmodule

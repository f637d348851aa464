`include "agc_defs.vh"

module agc_derot_resamp_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_valid,
    input logic [`AGC_IDX_W-1:0] s_tag,
    input logic                  align_load,
    input logic [           2:0] align_phase,
    input logic                  m_valid,
    input logic [`AGC_IDX_W-1:0] m_tag
);

  localparam int LATENCY = 6;
  localparam int LANES = `AGC_LANES;

  // REFERENCE STATE
  int          settled;
  logic [ 2:0] align_held;
  logic [31:0] align_epoch;
  logic [31:0] last_input_tag;
  logic        have_input;
  logic [31:0] last_output_tag;
  logic [31:0] last_output_epoch;
  logic        have_output;

  wire  [ 2:0] align_now = align_load ? align_phase : align_held;
  wire  [31:0] epoch_now = align_load ? align_epoch + 1 : align_epoch;

  always @(posedge clk) begin
    if (!rst_n) begin
      settled     <= 0;
      align_held  <= '0;
      align_epoch <= '0;
      have_input  <= 1'b0;
      have_output <= 1'b0;
    end else begin
      if (settled < LATENCY) begin
        settled <= settled + 1;
      end
      align_held  <= align_now;
      align_epoch <= epoch_now;
      if (s_valid) begin
        have_input     <= 1'b1;
        last_input_tag <= s_tag;
      end
      if (m_valid) begin
        have_output       <= 1'b1;
        last_output_tag   <= m_tag;
        last_output_epoch <= $past(epoch_now, LATENCY);
      end
    end
  end

  // INPUT CONTRACT
  a_input_tags_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_valid && have_input) |-> s_tag == last_input_tag + LANES);

  // FIXED LATENCY
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled >= LATENCY |-> m_valid == $past(
      s_valid, LATENCY
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_valid));

  // ALIGNMENT
  a_tag_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled >= LATENCY && m_valid) |-> m_tag[2:0] == $past(
      align_now, LATENCY
  ));

  a_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled >= LATENCY && m_valid && have_output &&
       $past(
      epoch_now, LATENCY
  ) == last_output_epoch) |-> m_tag == last_output_tag + LANES);

  c_realign :
  cover property (@(posedge clk) disable iff (!rst_n)
      settled >= LATENCY && m_valid && have_output &&
      $past(
      epoch_now, LATENCY
  ) != last_output_epoch);

endmodule

bind agc_derot_resamp agc_derot_resamp_chk u_agc_derot_resamp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_tag      (s_tag),
    .align_load (align_load),
    .align_phase(align_phase),
    .m_valid    (m_valid),
    .m_tag      (m_tag)
);

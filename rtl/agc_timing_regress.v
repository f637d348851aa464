// Two-stage quadratic-regression timing of every chain.
`include "agc_defs.vh"

module agc_timing_regress #(
    parameter NUM_CHAINS = 2
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 clear,
    input  wire [                         15:0] cfg_w,
    input  wire [               NUM_CHAINS-1:0] s1_valid,
    input  wire [ NUM_CHAINS*`AGC_TR_XC3_W-1:0] s1_xc3,
    input  wire                                 s1_close,
    input  wire [               NUM_CHAINS-1:0] s2_valid,
    input  wire [ NUM_CHAINS*`AGC_TR_XC3_W-1:0] s2_xc3,
    input  wire                                 s2_close,
    output wire                                 frac_valid,
    output wire                                 frac_stage,
    output wire [NUM_CHAINS*`AGC_TR_FRAC_W-1:0] frac
);

  localparam STAGE_W = `AGC_TR_STAGE_W;
  localparam FRAC_W = `AGC_TR_FRAC_W;
  localparam READ_DELAY = 7;  // close to the filter states that hold its own cycle's reports
  localparam VALUE_DELAY = 9;  // read to the stage value
  localparam PIPE = READ_DELAY + VALUE_DELAY;

  // CLOSE PIPELINE
  reg [PIPE-1:0] close_pipe_reg;
  reg [PIPE-1:0] stage_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      close_pipe_reg <= {PIPE{1'b0}};
    end else begin
      close_pipe_reg <= {close_pipe_reg[PIPE-2:0], s1_close | s2_close};
    end
  end

  always @(posedge clk) begin
    stage_pipe_reg <= {stage_pipe_reg[PIPE-2:0], s2_close};
  end

  wire read = close_pipe_reg[READ_DELAY-1];
  wire read_stage = stage_pipe_reg[READ_DELAY-1];
  wire done = close_pipe_reg[PIPE-1];
  wire done_stage = stage_pipe_reg[PIPE-1];

  // PER CHAIN
  reg  frac_valid_reg;
  reg  frac_stage_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      frac_valid_reg <= 1'b0;
      frac_stage_reg <= 1'b0;
    end else begin
      frac_valid_reg <= done;
      if (done) begin
        frac_stage_reg <= done_stage;
      end
    end
  end

  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      wire signed [STAGE_W-1:0] value;

      agc_timing_regress_fit u_fit (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .cfg_w1    (cfg_w[7:0]),
          .cfg_w2    (cfg_w[15:8]),
          .s1_valid  (s1_valid[chain]),
          .s1_xc3    (s1_xc3[chain*`AGC_TR_XC3_W+:`AGC_TR_XC3_W]),
          .s2_valid  (s2_valid[chain]),
          .s2_xc3    (s2_xc3[chain*`AGC_TR_XC3_W+:`AGC_TR_XC3_W]),
          .read      (read),
          .read_stage(read_stage),
          .value     (value)
      );

      // TOTAL OF BOTH STAGES
      reg signed [STAGE_W-1:0] stage1_reg;
      reg signed [FRAC_W-1:0] frac_reg;

      wire signed [FRAC_W-1:0] value_wide = {{(FRAC_W - STAGE_W) {value[STAGE_W-1]}}, value};
      wire signed [FRAC_W-1:0] stage1_wide = {
        {(FRAC_W - STAGE_W) {stage1_reg[STAGE_W-1]}}, stage1_reg
      };

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          stage1_reg <= {STAGE_W{1'b0}};
          frac_reg   <= {FRAC_W{1'b0}};
        end else if (done) begin
          if (done_stage) begin
            frac_reg <= stage1_wide + value_wide;
          end else begin
            stage1_reg <= value;
            frac_reg   <= value_wide;
          end
        end
      end

      assign frac[chain*FRAC_W+:FRAC_W] = frac_reg;
    end
  endgenerate

  assign frac_valid = frac_valid_reg;
  assign frac_stage = frac_stage_reg;

endmodule

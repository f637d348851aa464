// Synchronous first-word fall-through FIFO, in flops or behind the RAM wrapper.
module agc_fifo #(
    parameter DATA_W     = 32,
    parameter DEPTH_LOG2 = 4
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                s_valid,
    output wire                s_ready,
    input  wire [  DATA_W-1:0] s_data,
    output wire                m_valid,
    input  wire                m_ready,
    output wire [  DATA_W-1:0] m_data,
    output wire [DEPTH_LOG2:0] count
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam USE_RAM = (DATA_W * DEPTH) > 4096;

  generate
    if (USE_RAM) begin : g_ram
      agc_fifo_ram #(
          .DATA_W    (DATA_W),
          .DEPTH_LOG2(DEPTH_LOG2)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .flush  (1'b0),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (count)
      );
    end else begin : g_flop
      agc_fifo_flop #(
          .DATA_W    (DATA_W),
          .DEPTH_LOG2(DEPTH_LOG2)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (count)
      );
    end
  endgenerate

endmodule

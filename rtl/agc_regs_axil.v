// AXI4-Lite slave with one write and one read in flight.
`include "agc_defs.vh"

module agc_regs_axil (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite
    input  wire [`AGC_AXIL_AW-1:0] s_axil_awaddr,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [            31:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`AGC_AXIL_AW-1:0] s_axil_araddr,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [            31:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    // Register file side
    output wire                    wr_valid,
    output wire [`AGC_AXIL_AW-1:0] wr_addr,
    output wire [            31:0] wr_data,
    output wire [             3:0] wr_strb,
    output wire [`AGC_AXIL_AW-1:0] rd_addr,
    input  wire [            31:0] rd_data
);

  localparam AW = `AGC_AXIL_AW;
  localparam [1:0] RESP_OKAY = 2'b00;

  // WRITE CHANNELS
  reg           awready_reg;
  reg           aw_busy_reg;  // AW taken, response not yet accepted
  reg           aw_full_reg;  // address held, write not yet done
  reg  [AW-1:0] aw_addr_reg;
  reg           wready_reg;
  reg           w_busy_reg;
  reg           w_full_reg;
  reg  [  31:0] w_data_reg;
  reg  [   3:0] w_strb_reg;
  reg           bvalid_reg;

  wire          aw_fire = s_axil_awvalid & awready_reg;
  wire          w_fire = s_axil_wvalid & wready_reg;
  wire          b_fire = bvalid_reg & s_axil_bready;

  wire          aw_have = aw_full_reg | aw_fire;
  wire          w_have = w_full_reg | w_fire;
  wire          accept = aw_have & w_have;

  wire          aw_busy_next = aw_fire | (aw_busy_reg & ~b_fire);
  wire          w_busy_next = w_fire | (w_busy_reg & ~b_fire);

  // The register file sees the write one cycle after its last handshake, keeping the bus
  // ports off the decode and counter paths.
  reg           wr_valid_reg;
  reg  [AW-1:0] wr_addr_reg;
  reg  [  31:0] wr_data_reg;
  reg  [   3:0] wr_strb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready_reg  <= 1'b0;
      aw_busy_reg  <= 1'b0;
      aw_full_reg  <= 1'b0;
      aw_addr_reg  <= {AW{1'b0}};
      wready_reg   <= 1'b0;
      w_busy_reg   <= 1'b0;
      w_full_reg   <= 1'b0;
      w_data_reg   <= 32'd0;
      w_strb_reg   <= 4'd0;
      bvalid_reg   <= 1'b0;
      wr_valid_reg <= 1'b0;
      wr_addr_reg  <= {AW{1'b0}};
      wr_data_reg  <= 32'd0;
      wr_strb_reg  <= 4'd0;
    end else begin
      aw_busy_reg  <= aw_busy_next;
      awready_reg  <= ~aw_busy_next;
      w_busy_reg   <= w_busy_next;
      wready_reg   <= ~w_busy_next;
      wr_valid_reg <= accept;

      if (accept) begin
        aw_full_reg <= 1'b0;
      end else if (aw_fire) begin
        aw_full_reg <= 1'b1;
      end

      if (aw_fire) begin
        aw_addr_reg <= s_axil_awaddr;
      end

      if (accept) begin
        w_full_reg <= 1'b0;
      end else if (w_fire) begin
        w_full_reg <= 1'b1;
      end

      if (w_fire) begin
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end

      if (accept) begin
        wr_addr_reg <= aw_full_reg ? aw_addr_reg : s_axil_awaddr;
        wr_data_reg <= w_full_reg ? w_data_reg : s_axil_wdata;
        wr_strb_reg <= w_full_reg ? w_strb_reg : s_axil_wstrb;
      end

      if (accept) begin
        bvalid_reg <= 1'b1;
      end else if (b_fire) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  assign wr_valid = wr_valid_reg;
  assign wr_addr = wr_addr_reg;
  assign wr_data = wr_data_reg;
  assign wr_strb = wr_strb_reg;

  assign s_axil_awready = awready_reg;
  assign s_axil_wready = wready_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = RESP_OKAY;

  // READ CHANNELS
  reg           arready_reg;
  reg           ar_busy_reg;
  reg           rd_req_reg;
  reg  [AW-1:0] rd_addr_reg;
  reg           rvalid_reg;
  reg  [  31:0] rdata_reg;

  wire          ar_fire = s_axil_arvalid & arready_reg;
  wire          r_fire = rvalid_reg & s_axil_rready;
  wire          ar_busy_next = ar_fire | (ar_busy_reg & ~r_fire);

  always @(posedge clk) begin
    if (!rst_n) begin
      arready_reg <= 1'b0;
      ar_busy_reg <= 1'b0;
      rd_req_reg  <= 1'b0;
      rd_addr_reg <= {AW{1'b0}};
      rvalid_reg  <= 1'b0;
      rdata_reg   <= 32'd0;
    end else begin
      ar_busy_reg <= ar_busy_next;
      arready_reg <= ~ar_busy_next;
      rd_req_reg  <= ar_fire;

      if (ar_fire) begin
        rd_addr_reg <= s_axil_araddr;
      end

      // Read data is sampled in the cycle after the address handshake
      if (rd_req_reg) begin
        rdata_reg  <= rd_data;
        rvalid_reg <= 1'b1;
      end else if (r_fire) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  assign rd_addr        = rd_addr_reg;
  assign s_axil_arready = arready_reg;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = RESP_OKAY;

endmodule

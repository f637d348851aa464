// One response per request, held outputs and fixed latency of the AXI4-Lite slave.
`include "agc_defs.vh"

module axil_props (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`AGC_AXIL_AW-1:0] s_axil_awaddr,
    input logic                    s_axil_awvalid,
    input logic [            31:0] s_axil_wdata,
    input logic [             3:0] s_axil_wstrb,
    input logic                    s_axil_wvalid,
    input logic                    s_axil_bready,
    input logic [`AGC_AXIL_AW-1:0] s_axil_araddr,
    input logic                    s_axil_arvalid,
    input logic                    s_axil_rready,
    input logic [            31:0] rd_data
);

  localparam int AW = `AGC_AXIL_AW;

  logic          s_axil_awready;
  logic          s_axil_wready;
  logic [   1:0] s_axil_bresp;
  logic          s_axil_bvalid;
  logic          s_axil_arready;
  logic [  31:0] s_axil_rdata;
  logic [   1:0] s_axil_rresp;
  logic          s_axil_rvalid;
  logic          wr_valid;
  logic [AW-1:0] wr_addr;
  logic [  31:0] wr_data;
  logic [   3:0] wr_strb;
  logic [AW-1:0] rd_addr;

  agc_regs_axil dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .wr_valid      (wr_valid),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data)
  );

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // RESET STATE
  // in_reset is high in the cycles after an edge that sampled rst_n low.
  logic reset_seen = 1'b0;
  logic in_reset;

  always_ff @(posedge clk) begin
    in_reset <= !rst_n;
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // MASTER RULES
  // A valid stays up with stable payload until its handshake, as AXI4 requires.
  logic                 prev_awvalid;
  logic                 prev_wvalid;
  logic                 prev_arvalid;
  logic [AW-1:0]        prev_awaddr;
  logic [AW-1:0]        prev_araddr;
  logic [31:0]          prev_wdata;
  logic [3:0]           prev_wstrb;
  logic                 prev_awready;
  logic                 prev_wready;
  logic                 prev_arready;

  always_ff @(posedge clk) begin
    prev_awvalid <= rst_n && s_axil_awvalid && !s_axil_awready;
    prev_wvalid  <= rst_n && s_axil_wvalid && !s_axil_wready;
    prev_arvalid <= rst_n && s_axil_arvalid && !s_axil_arready;
    prev_awaddr  <= s_axil_awaddr;
    prev_araddr  <= s_axil_araddr;
    prev_wdata   <= s_axil_wdata;
    prev_wstrb   <= s_axil_wstrb;
  end

  always_comb begin
    if (rst_n) begin
      if (prev_awvalid) assume (s_axil_awvalid && s_axil_awaddr == prev_awaddr);
      if (prev_wvalid) assume (s_axil_wvalid && s_axil_wdata == prev_wdata && s_axil_wstrb == prev_wstrb);
      if (prev_arvalid) assume (s_axil_arvalid && s_axil_araddr == prev_araddr);
    end
  end

  // SHADOW TRANSACTIONS
  logic          aw_open;  // address taken, response not yet accepted
  logic          w_open;
  logic          write_done;  // both taken, response issued or due
  logic [AW-1:0] aw_addr;
  logic [  31:0] w_data;
  logic [   3:0] w_strb;
  logic          write_due;  // write takes effect in this cycle
  logic          ar_open;
  logic [   1:0] ar_age;
  logic [AW-1:0] ar_addr;
  logic [  31:0] r_data;
  logic [   7:0] writes_accepted;
  logic [   7:0] responses_b;
  logic [   7:0] reads_accepted;
  logic [   7:0] responses_r;

  wire aw_have = aw_open || aw_fire;
  wire w_have = w_open || w_fire;
  wire accept_now = aw_have && w_have && !write_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open         <= 1'b0;
      w_open          <= 1'b0;
      write_done      <= 1'b0;
      write_due       <= 1'b0;
      ar_open         <= 1'b0;
      ar_age          <= 2'd0;
      writes_accepted <= 8'd0;
      responses_b     <= 8'd0;
      reads_accepted  <= 8'd0;
      responses_r     <= 8'd0;
    end else begin
      write_due <= accept_now;
      if (aw_fire) aw_addr <= s_axil_awaddr;
      if (w_fire) begin
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
      if (b_fire) begin
        aw_open    <= 1'b0;
        w_open     <= 1'b0;
        write_done <= 1'b0;
      end else begin
        aw_open    <= aw_have;
        w_open     <= w_have;
        write_done <= write_done || accept_now;
      end
      if (accept_now) writes_accepted <= writes_accepted + 8'd1;
      if (b_fire) responses_b <= responses_b + 8'd1;

      if (ar_fire) begin
        ar_open <= 1'b1;
        ar_age  <= 2'd1;
        ar_addr <= s_axil_araddr;
        reads_accepted <= reads_accepted + 8'd1;
      end else if (r_fire) begin
        ar_open <= 1'b0;
        ar_age  <= 2'd0;
      end else if (ar_open && ar_age != 2'd3) begin
        ar_age <= ar_age + 2'd1;
      end
      if (ar_open && ar_age == 2'd1) r_data <= rd_data;
      if (r_fire) responses_r <= responses_r + 8'd1;
    end
  end

  // STALL HOLD
  logic          b_stalled;
  logic          r_stalled;
  logic [   1:0] held_bresp;
  logic [   1:0] held_rresp;
  logic [  31:0] held_rdata;

  always_ff @(posedge clk) begin
    b_stalled  <= rst_n && s_axil_bvalid && !s_axil_bready;
    r_stalled  <= rst_n && s_axil_rvalid && !s_axil_rready;
    held_bresp <= s_axil_bresp;
    held_rresp <= s_axil_rresp;
    held_rdata <= s_axil_rdata;
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen && in_reset) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready);
      assert (!s_axil_bvalid && !s_axil_rvalid && !wr_valid);
    end
    if (reset_seen && !in_reset) begin
      // ready while nothing of that kind is open
      assert (s_axil_awready == !aw_open);
      assert (s_axil_wready == !w_open);
      assert (s_axil_arready == !ar_open);

      // write takes effect once, the cycle after its later handshake, with its payload
      assert (wr_valid == write_due);
      if (wr_valid) begin
        assert (wr_addr == aw_addr && wr_data == w_data && wr_strb == w_strb);
      end

      // one response per write, from the effect cycle on, in order
      assert (s_axil_bvalid == write_done);
      assert (writes_accepted == responses_b + 8'(write_done));
      assert (s_axil_bresp == 2'b00);

      // one response per read, from cycle 2 after AR, with the word sampled in cycle 1
      assert (rd_addr == ar_addr || !ar_open);
      assert (s_axil_rvalid == (ar_open && ar_age >= 2'd2));
      if (s_axil_rvalid) begin
        assert (s_axil_rdata == r_data);
      end
      assert (reads_accepted == responses_r + 8'(ar_open));
      assert (s_axil_rresp == 2'b00);

      // held while stalled
      if (b_stalled) assert (s_axil_bvalid && s_axil_bresp == held_bresp);
      if (r_stalled) assert (s_axil_rvalid && s_axil_rdata == held_rdata && s_axil_rresp == held_rresp);
    end
  end

  // INDUCTION HELPERS
  always_comb begin
    if (reset_seen && !in_reset) begin
      assert (!write_done || (aw_open && w_open));
      assert (!write_due || write_done);
      assert (dut.aw_full_reg == (aw_open && !write_done));
      assert (dut.w_full_reg == (w_open && !write_done));
      assert (!dut.aw_full_reg || dut.aw_addr_reg == aw_addr);
      assert (!dut.w_full_reg || (dut.w_data_reg == w_data && dut.w_strb_reg == w_strb));
      assert (dut.aw_busy_reg == aw_open && dut.w_busy_reg == w_open);
      assert (dut.ar_busy_reg == ar_open);
      assert (dut.rd_req_reg == (ar_open && ar_age == 2'd1));
      assert (ar_age != 2'd0 || !ar_open);
      assert (ar_age == 2'd0 || ar_open);
      assert (dut.awready_reg == !dut.aw_busy_reg && dut.wready_reg == !dut.w_busy_reg);
      assert (dut.arready_reg == !dut.ar_busy_reg);
      assert (dut.rvalid_reg == (ar_open && ar_age >= 2'd2));
    end
    if (reset_seen && in_reset) begin
      assert (!aw_open && !w_open && !write_done && !write_due && !ar_open);
      assert (!dut.aw_busy_reg && !dut.w_busy_reg && !dut.ar_busy_reg && !dut.rd_req_reg);
      assert (!dut.aw_full_reg && !dut.w_full_reg);
    end
  end

endmodule

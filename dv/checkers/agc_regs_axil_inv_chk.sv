`include "agc_defs.vh"

module agc_regs_axil_inv_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`AGC_AXIL_AW-1:0] s_axil_awaddr,
    input logic                    s_axil_awvalid,
    input logic                    s_axil_awready,
    input logic [            31:0] s_axil_wdata,
    input logic [             3:0] s_axil_wstrb,
    input logic                    s_axil_wvalid,
    input logic                    s_axil_wready,
    input logic [             1:0] s_axil_bresp,
    input logic                    s_axil_bvalid,
    input logic                    s_axil_bready,
    input logic [`AGC_AXIL_AW-1:0] s_axil_araddr,
    input logic                    s_axil_arvalid,
    input logic                    s_axil_arready,
    input logic [            31:0] s_axil_rdata,
    input logic [             1:0] s_axil_rresp,
    input logic                    s_axil_rvalid,
    input logic                    s_axil_rready,
    input logic                    wr_valid,
    input logic [`AGC_AXIL_AW-1:0] wr_addr,
    input logic [            31:0] wr_data,
    input logic [             3:0] wr_strb,
    input logic [`AGC_AXIL_AW-1:0] rd_addr,
    input logic [            31:0] rd_data
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int AW = `AGC_AXIL_AW;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // SHADOW TRANSACTIONS
  // One write and one read can be open. A write is done once both its handshakes are
  // in, and it takes effect in the cycle after the later one.
  logic          aw_open;
  logic          w_open;
  logic          write_done;
  logic          write_due;
  logic [AW-1:0] aw_addr;
  logic [  31:0] w_data;
  logic [   3:0] w_strb;
  logic          ar_open;
  logic [   1:0] ar_age;
  logic [AW-1:0] ar_addr;
  logic [  31:0] r_data;
  int            writes_done;
  int            write_responses;
  int            reads_taken;
  int            read_responses;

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
      writes_done     <= 0;
      write_responses <= 0;
      reads_taken     <= 0;
      read_responses  <= 0;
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
      if (accept_now) writes_done <= writes_done + 1;
      if (b_fire) write_responses <= write_responses + 1;

      if (ar_fire) begin
        ar_open     <= 1'b1;
        ar_age      <= 2'd1;
        ar_addr     <= s_axil_araddr;
        reads_taken <= reads_taken + 1;
      end else if (r_fire) begin
        ar_open <= 1'b0;
        ar_age  <= 2'd0;
      end else if (ar_open && ar_age != 2'd3) begin
        ar_age <= ar_age + 2'd1;
      end
      if (ar_open && ar_age == 2'd1) r_data <= rd_data;
      if (r_fire) read_responses <= read_responses + 1;
    end
  end

  // READY WHILE NOTHING OPEN
  a_aw_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(rst_n) |-> s_axil_awready == !aw_open);
  a_w_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(rst_n) |-> s_axil_wready == !w_open);
  a_ar_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(rst_n) |-> s_axil_arready == !ar_open);

  // ONE RESPONSE PER REQUEST, IN ORDER, AT A FIXED LATENCY
  a_write_effect :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(rst_n) |-> wr_valid == write_due);
  a_write_payload :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      wr_valid |-> (wr_addr == aw_addr && wr_data == w_data && wr_strb == w_strb));
  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(rst_n) |-> s_axil_bvalid == write_done);
  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      writes_done == write_responses + int'(write_done));
  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ar_open |-> rd_addr == ar_addr);
  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(rst_n) |-> s_axil_rvalid == (ar_open && ar_age >= 2'd2));
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_axil_rvalid |-> s_axil_rdata == r_data);
  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      reads_taken == read_responses + int'(ar_open));
  a_okay :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_axil_bresp == 2'b00 && s_axil_rresp == 2'b00);

  // HELD WHILE STALLED
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk) in_reset |->
      !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid || wr_valid));

endmodule

bind agc_regs_axil agc_regs_axil_inv_chk u_agc_regs_axil_inv_chk (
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

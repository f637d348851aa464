`timescale 1ns / 1ps
`include "agc_defs.vh"
`include "agc_cfg_defaults.vh"

module agc_axil_bfm #(
    parameter int NUM_CHAINS  = 2,
    parameter int NUM_STREAMS = 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     rst_n_next,    // rst_n after this edge
    input  logic                     in_reset,      // the last edge sampled rst_n low
    input  logic                     enable,
    input  int                       seed,
    input  int                       gap_max,       // longest random delay in cycles
    input  int                       writes,        // lines in axil.hex
    input  int                       line,          // ADC line presented this cycle
    input  int                       reset_read,    // counter read in the first cycle after a mid-run reset, -1 for ID

    output logic [`AGC_AXIL_AW-1:0]  awaddr,
    output logic [2:0]               awprot,
    output logic                     awvalid,
    input  logic                     awready,
    output logic [31:0]              wdata,
    output logic [3:0]               wstrb,
    output logic                     wvalid,
    input  logic                     wready,
    input  logic [1:0]               bresp,
    input  logic                     bvalid,
    output logic                     bready,
    output logic [`AGC_AXIL_AW-1:0]  araddr,
    output logic [2:0]               arprot,
    output logic                     arvalid,
    input  logic                     arready,
    input  logic [31:0]              rdata,
    input  logic [1:0]               rresp,
    input  logic                     rvalid,
    output logic                     rready,

    input  logic                     final_reads,   // read the counters once every write is done
    output logic                     final_done,
    output logic [31:0]              final_values [`AGC_CNT_NUM + 2],   // counters, IRQ_STATUS, STATUS

    output logic                     setup_done,    // beat 0 writes and read-back finished
    output int                       writes_done,
    output int                       writes_dropped,
    output int                       reads_done,
    output int                       first_accesses     // accesses made in a first cycle after reset
);
  import agc_tb_pkg::*;

  localparam logic [`AGC_AXIL_AW-1:0] FRAME0_ADDR = `AGC_REG_CFG_BASE + 4 * `AGC_CW_FRAME0;
  localparam logic [31:0]             ID_VALUE    = {16'hA6C0, 4'(NUM_STREAMS), 4'(NUM_CHAINS), 8'h01};

  int unsigned  prng;
  logic [79:0]  queue [$];      // {beat, addr, data} of axil.hex
  logic [31:0]  shadow [`AGC_CFG_WORDS];
  logic         shadow_written [`AGC_CFG_WORDS];
  logic         aborted;        // reset met the transaction in flight

  function automatic int draw(int low, int high);
    prng = prng_step(prng);
    return low + int'(prng % (high - low + 1));
  endfunction

  // BUS IDLE
  task automatic drive_idle();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
  endtask

  // Every wait below ends at a clock edge. A reset that starts at that edge abandons the
  // transaction, because the master must drop its valid signals for the whole reset.
  task automatic next_edge();
    @(posedge clk);
    if (!rst_n_next)
      aborted = 1'b1;
  endtask

  // SINGLE WRITE
  // AW and W go out in a random order with random gaps, and bready comes late at random.
  task automatic axil_write(input logic [`AGC_AXIL_AW-1:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    int  aw_delay, w_delay, b_delay;
    bit  aw_done, w_done;

    aw_delay = draw(0, gap_max);
    w_delay  = draw(0, gap_max);
    case (draw(0, 2))
      0: w_delay = aw_delay;
      1: w_delay = aw_delay + 1 + w_delay;
      default: aw_delay = w_delay + 1 + aw_delay;
    endcase
    b_delay = draw(0, gap_max < 2 ? gap_max : 2);
    aw_done = 1'b0;
    w_done  = 1'b0;
    resp    = 2'b11;

    awaddr <= addr;
    awprot <= 3'b000;
    wdata  <= data;
    wstrb  <= 4'hF;

    // Valid signals are driven from the current edge and sampled with ready at the next.
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_delay == 0)
        awvalid <= 1'b1;
      if (!w_done && w_delay == 0)
        wvalid <= 1'b1;
      next_edge();
      if (aborted)
        return;
      if (awvalid && awready === 1'b1) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready === 1'b1) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (aw_delay > 0)
        aw_delay--;
      if (w_delay > 0)
        w_delay--;
    end

    forever begin
      if (b_delay == 0)
        bready <= 1'b1;
      else
        b_delay--;
      next_edge();
      if (aborted)
        return;
      if (bready && bvalid === 1'b1) begin
        resp = bresp;
        bready <= 1'b0;
        break;
      end
    end
    writes_done++;
  endtask

  // SINGLE READ
  task automatic axil_read(input logic [`AGC_AXIL_AW-1:0] addr, input int ar_delay,
                           output logic [31:0] data, output logic [1:0] resp);
    int r_delay;

    r_delay = draw(0, 2);
    data    = 'x;
    resp    = 2'b11;
    araddr <= addr;
    arprot <= 3'b000;

    forever begin
      if (ar_delay == 0)
        arvalid <= 1'b1;
      else
        ar_delay--;
      next_edge();
      if (aborted)
        return;
      if (arvalid && arready === 1'b1) begin
        arvalid <= 1'b0;
        break;
      end
    end

    forever begin
      if (r_delay == 0)
        rready <= 1'b1;
      else
        r_delay--;
      next_edge();
      if (aborted)
        return;
      if (rready && rvalid === 1'b1) begin
        data = rdata;
        resp = rresp;
        rready <= 1'b0;
        break;
      end
    end
    reads_done++;
  endtask

  // READ-BACK CHECK
  task automatic axil_check(input logic [`AGC_AXIL_AW-1:0] addr, input logic [31:0] expected,
                            input int ar_delay);
    logic [31:0] data;
    logic [1:0]  resp;

    axil_read(addr, ar_delay, data, resp);
    if (aborted)
      return;
    if (resp !== 2'b00)
      tb_error("axil", $sformatf("read of %h answered %b", addr, resp));
    else if (data !== expected)
      tb_error("axil", $sformatf("read of %h gave %h, expected %h", addr, data, expected));
  endtask

  // WRITE FROM THE CASE
  task automatic issue(input logic [79:0] entry);
    logic [`AGC_AXIL_AW-1:0] addr;
    logic [1:0]              resp;
    int                      word;

    addr = entry[32 +: `AGC_AXIL_AW];
    axil_write(addr, entry[31:0], resp);
    if (aborted)
      return;
    if (resp !== 2'b00)
      tb_error("axil", $sformatf("write of %h to %h answered %b", entry[31:0], addr, resp));
    if (addr >= `AGC_REG_CFG_BASE && addr < `AGC_REG_CFG_BASE + 4 * `AGC_CFG_WORDS) begin
      word                 = (int'(addr) - int'(`AGC_REG_CFG_BASE)) / 4;
      shadow[word]         = entry[31:0];
      shadow_written[word] = 1'b1;
    end
  endtask

  // FIRST CYCLE AFTER RESET
  // A write of FRAME0's reset value and a read of ID are both offered in the first cycle
  // after reset, and all three handshakes must complete in that cycle. The write changes
  // nothing because both configuration sets hold their reset values then. After a reset
  // with the ADC running, a case may read a counter there instead, which must be 0.
  task automatic post_reset_access();
    bit b_done, r_done;
    bit first;
    logic [`AGC_AXIL_AW-1:0] read_addr;
    logic [31:0]             read_value;

    read_addr  = `AGC_REG_ID;
    read_value = ID_VALUE;
    if (reset_read >= 0 && line >= 0) begin
      read_addr  = `AGC_AXIL_AW'(`AGC_REG_CNT_BASE + 4 * reset_read);
      read_value = '0;
    end
    aborted = 1'b0;
    b_done  = 1'b0;
    r_done  = 1'b0;
    first   = 1'b1;
    awaddr  <= FRAME0_ADDR;
    awprot  <= 3'b000;
    wdata   <= `AGC_DEF_FRAME0;
    wstrb   <= 4'hF;
    araddr  <= read_addr;
    arprot  <= 3'b000;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    arvalid <= 1'b1;
    bready  <= 1'b1;
    rready  <= 1'b1;

    while (!(b_done && r_done)) begin
      next_edge();
      if (aborted)
        return;
      if (first && !(awready === 1'b1 && wready === 1'b1 && arready === 1'b1))
        tb_error("axil", $sformatf("awready %b wready %b arready %b in the first cycle after reset",
                                   awready, wready, arready));
      first = 1'b0;
      if (awvalid && awready === 1'b1)
        awvalid <= 1'b0;
      if (wvalid && wready === 1'b1)
        wvalid <= 1'b0;
      if (arvalid && arready === 1'b1)
        arvalid <= 1'b0;
      if (bready && bvalid === 1'b1) begin
        b_done = 1'b1;
        bready <= 1'b0;
        if (bresp !== 2'b00)
          tb_error("axil", $sformatf("first write after reset answered %b", bresp));
      end
      if (rready && rvalid === 1'b1) begin
        r_done = 1'b1;
        rready <= 1'b0;
        if (rresp !== 2'b00 || rdata !== read_value)
          tb_error("axil", $sformatf("read of %h after reset gave %h (%b), expected %h", read_addr, rdata, rresp,
                                     read_value));
      end
    end
    writes_done++;
    reads_done++;
    first_accesses++;

    axil_check(FRAME0_ADDR, `AGC_DEF_FRAME0, 0);
  endtask

  // END-OF-CASE READS
  task automatic read_final();
    logic [31:0] data;
    logic [1:0]  resp;
    logic [`AGC_AXIL_AW-1:0] addr;

    for (int k = 0; k < `AGC_CNT_NUM + 2; k++) begin
      if (k < `AGC_CNT_NUM)
        addr = `AGC_AXIL_AW'(`AGC_REG_CNT_BASE + 4 * k);
      else
        addr = k == `AGC_CNT_NUM ? `AGC_REG_IRQ_STATUS : `AGC_REG_STATUS;
      axil_read(addr, draw(0, 2), data, resp);
      if (aborted)
        return;
      if (resp !== 2'b00)
        tb_error("axil", $sformatf("read of %h answered %b", addr, resp));
      final_values[k] = data;
    end
    final_done <= 1'b1;
  endtask

  function automatic logic queue_due();
    if (queue.size() == 0)
      return 1'b0;
    return int'(queue[0][79:48]) <= line;
  endfunction

  // CASE WRITES
  // The queue is kept in beat order, and writes of one beat stay in file order.
  task automatic load_writes();
    int          fd;
    logic [79:0] entry;
    int          position;

    fd = $fopen(case_path("axil.hex"), "r");
    if (fd == 0) begin
      if (writes > 0)
        $fatal(1, "cannot open %s", case_path("axil.hex"));
      return;
    end
    for (int i = 0; i < writes; i++) begin
      entry = '0;
      if ($fscanf(fd, "%h", entry) != 1) begin
        tb_error("axil", $sformatf("axil.hex ends at line %0d of %0d", i, writes));
        break;
      end
      position = queue.size();
      while (position > 0 && queue[position-1][79:48] > entry[79:48])
        position--;
      queue.insert(position, entry);
    end
    $fclose(fd);
  endtask

  // MAIN LOOP
  initial begin
    awaddr            = '0;
    awprot            = '0;
    awvalid           = 1'b0;
    wdata             = '0;
    wstrb             = '0;
    wvalid            = 1'b0;
    bready            = 1'b0;
    araddr            = '0;
    arprot            = '0;
    arvalid           = 1'b0;
    rready            = 1'b0;
    setup_done        = 1'b0;
    final_done        = 1'b0;
    foreach (final_values[k])
      final_values[k] = '0;
    writes_done       = 0;
    writes_dropped    = 0;
    reads_done        = 0;
    first_accesses    = 0;
    aborted           = 1'b0;
    foreach (shadow[i]) begin
      shadow[i]         = '0;
      shadow_written[i] = 1'b0;
    end

    do
      @(posedge clk);
    while (enable !== 1'b1);
    prng = prng_seed(seed, 3);
    load_writes();

    forever begin
      if (!rst_n_next || !rst_n || in_reset) begin
        if (in_reset && rst_n && rst_n_next) begin
          post_reset_access();
          continue;
        end
        drive_idle();
        while (queue_due()) begin
          void'(queue.pop_front());
          writes_dropped++;
        end
        @(posedge clk);
        continue;
      end

      aborted = 1'b0;
      if (!setup_done) begin
        while (!aborted && queue.size() != 0 && queue[0][79:48] == 0)
          issue(queue.pop_front());
        foreach (shadow[i])
          if (!aborted && shadow_written[i])
            axil_check(`AGC_AXIL_AW'(`AGC_REG_CFG_BASE + 4 * i), shadow[i], draw(0, 2));
        if (!aborted)
          setup_done <= 1'b1;
        else
          continue;
      end

      if (queue_due()) begin
        issue(queue.pop_front());
        if (aborted)
          writes_dropped++;
        continue;
      end
      if (final_reads && !final_done && queue.size() == 0) begin
        read_final();
        continue;
      end
      @(posedge clk);
    end
  end

endmodule

`timescale 1ns / 1ps
`include "agc_defs.vh"

module agc_irq_monitor (
    input  logic                     clk,
    input  logic                     in_reset,
    input  logic                     enable,

    input  logic [`AGC_AXIL_AW-1:0]  awaddr,
    input  logic                     awvalid,
    input  logic                     awready,
    input  logic [31:0]              wdata,
    input  logic [3:0]               wstrb,
    input  logic                     wvalid,
    input  logic                     wready,
    input  logic [`AGC_AXIL_AW-1:0]  araddr,
    input  logic                     arvalid,
    input  logic                     arready,
    input  logic [31:0]              rdata,
    input  logic                     rvalid,
    input  logic                     rready,

    input  logic [63:0]              status_tdata,
    input  logic                     status_tvalid,
    input  logic                     status_tready,
    input  logic                     status_tlast,

    input  logic                     irq,

    output int                       compared_cycles,
    output int                       skipped_cycles,
    output int                       irq_high_cycles,
    output int                       collisions,        // a W1C met the set of the same bit
    output int                       status_reads
);
  import agc_tb_pkg::*;

  localparam int IRQ_BITS  = 3;
  localparam int ERROR_LSB = 96 - 64;         // in record beat 1
  localparam int WARN_LSB  = 104 - 64;

  typedef struct {
    longint           cycle;
    logic [IRQ_BITS-1:0] value;
  } event_t;

  typedef struct {
    longint           low;       // earliest possible push cycle
    longint           high;      // latest possible push cycle
    logic [IRQ_BITS-1:0] bits;
    logic             complete;  // beat 1 seen, so bits are known
  } push_t;

  longint    cycle;
  longint    epoch_start;
  logic      irq_trace [$];
  event_t    enables [$];
  event_t    clears [$];
  push_t     pushes [$];
  event_t    reads [$];          // AR handshake cycle and the data returned

  // AXI4-LITE WRITES
  // A write takes effect at the end of the cycle after its later handshake.
  logic                    aw_open;
  logic                    w_open;
  longint                  aw_cycle;
  longint                  w_cycle;
  logic [`AGC_AXIL_AW-1:0] write_addr;
  logic [31:0]             write_data;
  logic [3:0]              write_strb;

  // READS OF IRQ_STATUS
  logic                    read_open;
  longint                  read_cycle;

  // STATUS STREAM
  int                      beat;
  logic                    record_waiting;  // a first beat has been offered and not taken
  longint                  last_tlast;

  function automatic logic [`AGC_AXIL_AW-3:0] word(logic [`AGC_AXIL_AW-1:0] addr);
    return addr[`AGC_AXIL_AW-1:2];
  endfunction

  task automatic start_epoch();
    irq_trace.delete();
    enables.delete();
    clears.delete();
    pushes.delete();
    reads.delete();
    aw_open        = 1'b0;
    w_open         = 1'b0;
    read_open      = 1'b0;
    beat           = 0;
    record_waiting = 1'b0;
    last_tlast     = -1000;
    epoch_start    = cycle + 1;
  endtask

  initial begin
    cycle           = 0;
    compared_cycles = 0;
    skipped_cycles  = 0;
    irq_high_cycles = 0;
    collisions      = 0;
    status_reads    = 0;
    start_epoch();
  end

  // EPOCH REPLAY
  // Pushes are seen only when their first beat appears, and their bits only with beat 1,
  // so the expected irq is replayed over the stored trace at the end of each epoch.
  task automatic evaluate();
    logic [IRQ_BITS-1:0] state;
    logic [IRQ_BITS-1:0] mask;
    logic                skip;
    int                  enable_index, clear_index, push_index, read_index;
    longint              now;

    state        = '0;
    mask         = '0;
    enable_index = 0;
    clear_index  = 0;
    push_index   = 0;
    read_index   = 0;
    // A reset can cut a record off before its beat 1, which leaves that push's bits unknown
    foreach (pushes[p])
      if (!pushes[p].complete && !in_reset)
        tb_error("irq", $sformatf("record pushed near cycle %0d never showed its beat 1", pushes[p].high));

    for (int i = 0; i < irq_trace.size(); i++) begin
      now  = epoch_start + i;

      // An uncertain push leaves its window unchecked while one of its bits is enabled
      skip = 1'b0;
      foreach (pushes[p])
        if ((pushes[p].low != pushes[p].high && now > pushes[p].low && now <= pushes[p].high + 1 &&
             (pushes[p].bits & mask) != '0) || (!pushes[p].complete && now > pushes[p].low))
          skip = 1'b1;

      if (skip) begin
        skipped_cycles++;
      end else begin
        compared_cycles++;
        if (irq_trace[i] !== |(state & mask))
          tb_error("irq", $sformatf("irq %b in cycle %0d, expected %b (IRQ_STATUS %b, IRQ_ENABLE %b)",
                                    irq_trace[i], now, |(state & mask), state, mask));
      end
      if (irq_trace[i] === 1'b1)
        irq_high_cycles++;

      // The read samples the register in the cycle after its AR handshake
      while (read_index < reads.size() && reads[read_index].cycle + 1 == now) begin
        if (!skip && reads[read_index].value !== state)
          tb_error("irq", $sformatf("IRQ_STATUS read in cycle %0d gave %b, expected %b",
                                    reads[read_index].cycle, reads[read_index].value, state));
        read_index++;
      end

      // Updates at the end of this cycle, where a set wins over a clear of the same bit
      while (enable_index < enables.size() && enables[enable_index].cycle == now) begin
        mask = enables[enable_index].value;
        enable_index++;
      end
      while (clear_index < clears.size() && clears[clear_index].cycle == now) begin
        state &= ~clears[clear_index].value;
        foreach (pushes[p])
          if (pushes[p].high == now && pushes[p].low == now && (pushes[p].bits & clears[clear_index].value) != '0)
            collisions++;
        clear_index++;
      end
      while (push_index < pushes.size() && pushes[push_index].high == now) begin
        state |= pushes[push_index].bits;
        push_index++;
      end
    end
  endtask

  // MONITOR
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (in_reset || !enable) begin
      if (irq_trace.size() != 0)
        evaluate();
      start_epoch();
    end else begin
      irq_trace.push_back(irq);

      if (awvalid && awready === 1'b1) begin
        aw_open    = 1'b1;
        aw_cycle   = cycle;
        write_addr = awaddr;
      end
      if (wvalid && wready === 1'b1) begin
        w_open     = 1'b1;
        w_cycle    = cycle;
        write_data = wdata;
        write_strb = wstrb;
      end
      if (aw_open && w_open) begin
        aw_open = 1'b0;
        w_open  = 1'b0;
        if (write_strb[0] && word(write_addr) == word(`AGC_REG_IRQ_ENABLE))
          enables.push_back('{(aw_cycle > w_cycle ? aw_cycle : w_cycle) + 1, write_data[IRQ_BITS-1:0]});
        if (write_strb[0] && word(write_addr) == word(`AGC_REG_IRQ_STATUS))
          clears.push_back('{(aw_cycle > w_cycle ? aw_cycle : w_cycle) + 1, write_data[IRQ_BITS-1:0]});
      end

      if (arvalid && arready === 1'b1 && word(araddr) == word(`AGC_REG_IRQ_STATUS)) begin
        read_open  = 1'b1;
        read_cycle = cycle;
      end
      if (read_open && rvalid === 1'b1 && rready) begin
        read_open = 1'b0;
        status_reads++;
        reads.push_back('{read_cycle, rdata[IRQ_BITS-1:0]});
      end

      // A record pushed into an empty FIFO shows its first beat two cycles later. If the
      // previous record left less than three cycles before, the push time is not known.
      if (status_tvalid === 1'b1 && beat == 0 && !record_waiting) begin
        record_waiting = 1'b1;
        if (cycle >= last_tlast + 3)
          pushes.push_back('{cycle - 2, cycle - 2, '0, 1'b0});
        else
          pushes.push_back('{pushes.size() != 0 ? pushes[$].high : epoch_start, cycle - 2, '0, 1'b0});
      end
      if (status_tvalid === 1'b1 && status_tready === 1'b1) begin
        record_waiting = 1'b0;
        if (beat == 1 && pushes.size() != 0) begin
          pushes[$].bits     = {status_tdata[WARN_LSB +: 8] != '0, status_tdata[ERROR_LSB +: 8] != '0, 1'b1};
          pushes[$].complete = 1'b1;
        end
        if (status_tlast === 1'b1) begin
          beat       = 0;
          last_tlast = cycle;
        end else begin
          beat++;
        end
      end
    end
  end

endmodule

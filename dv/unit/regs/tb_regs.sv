`timescale 1ns / 1ps
`include "agc_defs.vh"
`include "agc_cfg_defaults.vh"
`include "agc_fold_ratio.vh"

module tb_regs #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
);

  localparam int NC = NUM_CHAINS;
  localparam int CFG_WORDS = 24;
  localparam int CNT_WORDS = 24;
  localparam int FOLD_WORDS = 26;
  localparam logic [`AGC_FOLD_W-1:0] FOLD_RESET = `AGC_DEF_FOLD_TABLE;
  localparam int DEPTH = 8;
  localparam int BEATS = 7;
  localparam int WATCHDOG_CYCLES = 300000;

  // MAP
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] A_CFG = 12'h040;
  localparam logic [11:0] A_CNT = 12'h100;
  localparam logic [11:0] A_ACT = 12'h200;
  localparam logic [11:0] A_FOLD = 12'h300;
  localparam logic [11:0] A_FOLD_ACT = 12'h380;
  localparam int W_ID = 0;
  localparam int W_CTRL = 1;
  localparam int W_STATUS = 2;
  localparam int W_IRQ_STATUS = 3;
  localparam int W_IRQ_ENABLE = 4;
  localparam int W_CFG = 16;
  localparam int W_CNT = 64;
  localparam int W_ACT = 128;
  localparam int W_FOLD = 192;
  localparam int W_FOLD_ACT = 224;
  localparam logic [31:0] ID_EXPECTED = {16'hA6C0, 4'(NUM_STREAMS), 4'(NUM_CHAINS), 8'h01};

  localparam logic [31:0] CTRL_RUN = 32'h1;
  localparam logic [31:0] CTRL_APPLY = 32'h2;
  localparam logic [31:0] CTRL_CLEAR = 32'h4;

  // Sink modes
  localparam int SINK_READY = 0;
  localparam int SINK_RANDOM = 1;
  localparam int SINK_STALL = 2;
  localparam int SINK_MANUAL = 3;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [11:0] awaddr = '0;
  logic awvalid = 1'b0;
  wire awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  wire wready;
  wire [1:0] bresp;
  wire bvalid;
  logic bready = 1'b0;
  logic [11:0] araddr = '0;
  logic arvalid = 1'b0;
  wire arready;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire rvalid;
  logic rready = 1'b0;

  wire [63:0] st_tdata;
  wire st_tvalid;
  logic st_tready = 1'b0;
  wire st_tlast;
  wire irq;

  wire [`AGC_CFG_W-1:0] cfg_active;
  wire cfg_apply;
  wire run;
  logic frame_active = 1'b0;
  wire rec_slot_free;
  logic frame_reserve = 1'b0;
  logic rec_valid = 1'b0;
  logic [`AGC_REC_W-1:0] rec_data = '0;
  logic ev_false_start = 1'b0;
  logic ev_preempt = 1'b0;
  logic ev_missed_det = 1'b0;
  logic ev_slip = 1'b0;
  logic ev_dropped_cycle = 1'b0;
  logic [NC-1:0] ev_clip = '0;
  logic [NC-1:0] ev_dropout = '0;
  wire [`AGC_FOLD_W-1:0] fold_table = dut.fold_active;
  wire [`AGC_FOLD_W-1:0] fold_frame;
  wire [`AGC_FOLD_W-1:0] fold_edge;
  logic fold_take = 1'b0;
  logic fold_manual = 1'b0;  // the test drives the releases itself
  logic fold_release_manual = 1'b0;
  int fold_held = 0;  // frames in the snapshot queue
  // Outside the snapshot test every record releases its frame's snapshot, as the band-edge
  // side releases a frame before the frame's record is written
  wire fold_release = fold_manual ? fold_release_manual : (rec_valid && fold_held > 0);

  always #2.2725 clk = ~clk;

  agc_regs #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awaddr       (awaddr),
      .s_axil_awprot       (3'b000),
      .s_axil_awvalid      (awvalid),
      .s_axil_awready      (awready),
      .s_axil_wdata        (wdata),
      .s_axil_wstrb        (wstrb),
      .s_axil_wvalid       (wvalid),
      .s_axil_wready       (wready),
      .s_axil_bresp        (bresp),
      .s_axil_bvalid       (bvalid),
      .s_axil_bready       (bready),
      .s_axil_araddr       (araddr),
      .s_axil_arprot       (3'b000),
      .s_axil_arvalid      (arvalid),
      .s_axil_arready      (arready),
      .s_axil_rdata        (rdata),
      .s_axil_rresp        (rresp),
      .s_axil_rvalid       (rvalid),
      .s_axil_rready       (rready),
      .m_axis_status_tdata (st_tdata),
      .m_axis_status_tvalid(st_tvalid),
      .m_axis_status_tready(st_tready),
      .m_axis_status_tlast (st_tlast),
      .irq                 (irq),
      .cfg_active          (cfg_active),
      .cfg_apply           (cfg_apply),
      .run                 (run),
      .frame_active        (frame_active),
      .rec_slot_free       (rec_slot_free),
      .frame_reserve       (frame_reserve),
      .rec_valid           (rec_valid),
      .rec_data            (rec_data),
      .ev_false_start      (ev_false_start),
      .ev_preempt          (ev_preempt),
      .ev_missed_det       (ev_missed_det),
      .ev_slip             (ev_slip),
      .ev_dropped_cycle    (ev_dropped_cycle),
      .ev_clip             (ev_clip),
      .ev_dropout          (ev_dropout),
      .fold_frame          (fold_frame),
      .fold_edge           (fold_edge),
      .fold_take           (fold_take),
      .fold_release        (fold_release)
  );

  always @(posedge clk) begin
    if (!rst_n) fold_held <= 0;
    else fold_held <= fold_held + int'(frame_reserve) - int'(fold_release);
  end

  // BOOKKEEPING
  int errors = 0;
  int cycle = 0;
  int apply_pulses = 0;
  int reserves = 0;
  int pushes = 0;
  int records_out = 0;
  int full_cycles = 0;
  int push_pop_cycles = 0;
  bit done = 1'b0;

  task automatic fail(input string msg);
    errors++;
    $error("%0t cycle %0d: %s", $time, cycle, msg);
  endtask

  // REFERENCE MODEL
  logic m_ready;  // a reset has been seen
  logic m_first;  // the edge that ends a reset
  logic m_run;
  logic m_apply;
  logic [31:0] m_pending[CFG_WORDS];
  logic [31:0] m_fold_pending[FOLD_WORDS];
  logic [31:0] m_fold_active[FOLD_WORDS];
  logic [31:0] m_active[CFG_WORDS];
  logic [2:0] m_irq_status;
  logic [2:0] m_irq_enable;
  logic [31:0] m_cnt[CNT_WORDS];
  int m_count;
  int m_reserved;
  logic [`AGC_REC_W-1:0] m_rec_q[$];
  int m_beat;
  logic m_aw_have;
  logic m_w_have;
  logic [11:0] m_aw_addr;
  logic [31:0] m_w_data;
  logic [3:0] m_w_strb;
  logic m_wr_pend;
  logic [11:0] m_wr_addr;
  logic [31:0] m_wr_data;
  logic [3:0] m_wr_strb;
  logic m_rd_pend;
  logic [11:0] m_rd_addr;
  logic [31:0] m_rd_q[$];
  int m_commit_cycle;
  int m_ar_cycle;

  function automatic logic [31:0] cfg_default(input int k);
    case (k)
      0: return `AGC_DEF_FRAME0;
      1: return `AGC_DEF_FRAME1;
      2: return `AGC_DEF_FRAME2;
      3: return `AGC_DEF_DET0;
      4: return `AGC_DEF_DET1;
      5: return `AGC_DEF_SYNC0;
      6: return `AGC_DEF_CFO_LIMIT;
      7: return `AGC_DEF_SCO_K;
      8: return `AGC_DEF_CE0;
      9: return `AGC_DEF_IN0;
      10: return `AGC_DEF_IN1;
      11: return `AGC_DEF_EQ0;
      12: return `AGC_DEF_TIMING0;
      16: return `AGC_DEF_GOLAY_L;
      17: return `AGC_DEF_GOLAY_S1;
      18: return `AGC_DEF_GOLAY_S2;
      19: return `AGC_DEF_GOLAY_S3;
      20: return `AGC_DEF_GOLAY_S4;
      21: return `AGC_DEF_GOLAY_CEF;
      22: return `AGC_DEF_GOLAY_MATE;
      23: return `AGC_DEF_GOLAY_GI;
      default: return 32'd0;
    endcase
  endfunction

  // Frame fields outside their range reach the active set clamped to the nearest bound
  function automatic logic [31:0] clamp_field(input logic [31:0] value, input int low,
                                              input int width, input int min, input int max);
    logic [31:0] mask;
    int field;
    mask  = ((32'd1 << width) - 1) << low;
    field = int'((value & mask) >> low);
    if (field < min) field = min;
    if (field > max) field = max;
    return (value & ~mask) | ((32'(field) << low) & mask);
  endfunction

  function automatic logic [31:0] active_value(input int k, input logic [31:0] value);
    case (k)
      0: begin
        value = clamp_field(value, 0, 4, 5, 6);
        value = clamp_field(value, 4, 4, 7, 8);
        value = clamp_field(value, 8, 4, 7, 8);
        return clamp_field(value, 12, 2, 0, 2);
      end
      1: return clamp_field(clamp_field(value, 0, 8, 8, 255), 8, 8, 14, 255);
      2: begin
        value = clamp_field(value, 0, 13, 1, 4096);
        value = clamp_field(value, 16, 7, 1, 64);
        return clamp_field(value, 24, 6, 0, 32);
      end
      default: return value;
    endcase
  endfunction

  function automatic bit cfg_word_exists(input int k);
    return (k >= 0) && (k < CFG_WORDS) && !((k >= 13) && (k <= 15));
  endfunction

  function automatic bit counter_exists(input int k);
    if (k < 16) return 1'b1;
    if ((k >= 16) && (k < 20)) return (k - 16) < NC;
    if ((k >= 20) && (k < 24)) return (k - 20) < NC;
    return 1'b0;
  endfunction

  function automatic void model_reset();
    m_ready = 1'b1;
    m_first = 1'b1;
    m_run   = 1'b0;
    m_apply = 1'b0;
    for (int k = 0; k < CFG_WORDS; k++) begin
      m_pending[k] = cfg_default(k);
      m_active[k]  = cfg_default(k);
    end
    for (int j = 0; j < FOLD_WORDS; j++) begin
      m_fold_pending[j] = FOLD_RESET[32*j+:32];
      m_fold_active[j]  = FOLD_RESET[32*j+:32];
    end
    m_irq_status = '0;
    m_irq_enable = '0;
    for (int k = 0; k < CNT_WORDS; k++) m_cnt[k] = '0;
    m_count = 0;
    m_reserved = 0;
    m_rec_q.delete();
    m_beat = 0;
    m_aw_have = 1'b0;
    m_w_have = 1'b0;
    m_wr_pend = 1'b0;
    m_rd_pend = 1'b0;
    m_rd_q.delete();
    m_commit_cycle = -10;
    m_ar_cycle = -10;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    int   word;
    logic differs;
    word = int'(addr[11:2]);
    differs = 1'b0;
    for (int k = 0; k < CFG_WORDS; k++)
    if (active_value(k, m_pending[k]) !== m_active[k]) differs = 1'b1;
    for (int j = 0; j < FOLD_WORDS; j++) if (m_fold_pending[j] !== m_fold_active[j]) differs = 1'b1;
    if (word == W_ID) return ID_EXPECTED;
    if (word == W_CTRL) return {31'd0, m_run};
    if (word == W_STATUS)
      return {16'd0, 4'(m_reserved), 4'(m_count), 5'd0, differs, frame_active, m_run};
    if (word == W_IRQ_STATUS) return {29'd0, m_irq_status};
    if (word == W_IRQ_ENABLE) return {29'd0, m_irq_enable};
    if ((word >= W_CFG) && (word < W_CFG + CFG_WORDS))
      return cfg_word_exists(word - W_CFG) ? m_pending[word-W_CFG] : 32'd0;
    if ((word >= W_CNT) && (word < W_CNT + CNT_WORDS)) return m_cnt[word-W_CNT];
    if ((word >= W_ACT) && (word < W_ACT + CFG_WORDS))
      return cfg_word_exists(word - W_ACT) ? m_active[word-W_ACT] : 32'd0;
    if ((word >= W_FOLD) && (word < W_FOLD + FOLD_WORDS)) return m_fold_pending[word-W_FOLD];
    if ((word >= W_FOLD_ACT) && (word < W_FOLD_ACT + FOLD_WORDS))
      return m_fold_active[word-W_FOLD_ACT];
    return 32'd0;
  endfunction

  // The model advances on every rising edge, from the values sampled at that edge
  always @(posedge clk) begin
    logic commit;
    logic [11:0] c_addr;
    logic [31:0] c_data;
    logic [3:0] c_strb;
    logic copy;
    logic clear;
    logic [2:0] irq_clear;
    logic [2:0] irq_set;
    logic [31:0] mask;
    logic [7:0] err;
    logic [7:0] warn;
    logic pop;
    int word;

    cycle++;
    if (!rst_n) begin
      model_reset();
    end else if (m_ready) begin
      // Outputs hold the state left by the previous edge
      for (int k = 0; k < CFG_WORDS; k++) begin
        if (cfg_active[32*k+:32] !== m_active[k])
          fail($sformatf(
               "cfg_active word %0d is %h, expected %h", k, cfg_active[32*k+:32], m_active[k]));
      end
      for (int j = 0; j < FOLD_WORDS; j++) begin
        if (fold_table[32*j+:32] !== m_fold_active[j])
          fail($sformatf(
               "fold_table word %0d is %h, expected %h", j, fold_table[32*j+:32], m_fold_active[j]
               ));
      end
      if (run !== m_run) fail($sformatf("run is %b, expected %b", run, m_run));
      if (cfg_apply !== m_apply)
        fail($sformatf("cfg_apply is %b, expected %b", cfg_apply, m_apply));
      if (cfg_apply === 1'b1) apply_pulses++;
      if (irq !== |(m_irq_status & m_irq_enable)) fail($sformatf("irq is %b", irq));
      if (rec_slot_free !== (!m_first && (m_count + m_reserved < DEPTH)))
        fail($sformatf(
             "rec_slot_free is %b with %0d records and %0d reserved",
             rec_slot_free,
             m_count,
             m_reserved
             ));
      if (!rec_slot_free && !m_first) full_cycles++;
      m_first = 1'b0;
      if (cycle == m_commit_cycle + 1 && bvalid !== 1'b1)
        fail("BVALID not in the cycle after the write");
      if (cycle == m_ar_cycle + 1 && rvalid !== 1'b0) fail("RVALID one cycle after AR");
      if (cycle == m_ar_cycle + 2 && rvalid !== 1'b1) fail("RVALID not two cycles after AR");

      // Read data is taken in the cycle after the address handshake
      if (m_rd_pend) begin
        m_rd_q.push_back(model_read(m_rd_addr));
        m_rd_pend = 1'b0;
      end
      if (rvalid && rready) begin
        if (m_rd_q.size() == 0) fail("read data with no read open");
        else begin
          logic [31:0] expected;
          expected = m_rd_q.pop_front();
          if (rdata !== expected) fail($sformatf("read data %h, expected %h", rdata, expected));
          if (rresp !== 2'b00) fail("RRESP not OKAY");
        end
      end
      if (bvalid && bready && bresp !== 2'b00) fail("BRESP not OKAY");

      // A write takes effect at the end of the cycle after its later handshake
      commit = m_wr_pend;
      c_addr = m_wr_addr;
      c_data = m_wr_data;
      c_strb = m_wr_strb;
      m_wr_pend = 1'b0;
      if (awvalid && awready) begin
        m_aw_have = 1'b1;
        m_aw_addr = awaddr;
      end
      if (wvalid && wready) begin
        m_w_have = 1'b1;
        m_w_data = wdata;
        m_w_strb = wstrb;
      end
      if (m_aw_have && m_w_have) begin
        m_wr_pend = 1'b1;
        m_wr_addr = m_aw_addr;
        m_wr_data = m_w_data;
        m_wr_strb = m_w_strb;
        m_aw_have = 1'b0;
        m_w_have = 1'b0;
        m_commit_cycle = cycle;
      end
      if (arvalid && arready) begin
        m_rd_pend  = 1'b1;
        m_rd_addr  = araddr;
        m_ar_cycle = cycle;
      end

      // Record stream against the pushed records
      pop = 1'b0;
      if (st_tvalid && st_tready) begin
        if (m_rec_q.size() == 0) fail("status beat with no record pushed");
        else begin
          if (st_tdata !== m_rec_q[0][64*m_beat+:64])
            fail($sformatf(
                 "record beat %0d is %h, expected %h", m_beat, st_tdata, m_rec_q[0][64*m_beat+:64]
                 ));
          if (st_tlast !== (m_beat == BEATS - 1))
            fail($sformatf("TLAST %b on beat %0d", st_tlast, m_beat));
          if (m_beat == BEATS - 1) begin
            void'(m_rec_q.pop_front());
            m_beat = 0;
            pop = 1'b1;
            records_out++;
          end else begin
            m_beat++;
          end
        end
      end

      // Register updates
      copy = 1'b0;
      clear = 1'b0;
      irq_clear = '0;
      if (commit) begin
        word = int'(c_addr[11:2]);
        mask = {{8{c_strb[3]}}, {8{c_strb[2]}}, {8{c_strb[1]}}, {8{c_strb[0]}}};
        if (word == W_CTRL && c_strb[0]) begin
          copy  = c_data[1] | (c_data[0] & ~m_run);
          clear = c_data[2];
          m_run = c_data[0];
        end
        if (word == W_IRQ_STATUS && c_strb[0]) irq_clear = c_data[2:0];
        if (word == W_IRQ_ENABLE && c_strb[0]) m_irq_enable = c_data[2:0];
        if ((word >= W_CFG) && (word < W_CFG + CFG_WORDS) && cfg_word_exists(word - W_CFG))
          m_pending[word-W_CFG] = (m_pending[word-W_CFG] & ~mask) | (c_data & mask);
        if ((word >= W_FOLD) && (word < W_FOLD + FOLD_WORDS))
          m_fold_pending[word-W_FOLD] = (m_fold_pending[word-W_FOLD] & ~mask) | (c_data & mask);
      end
      if (copy) begin
        for (int k = 0; k < CFG_WORDS; k++) m_active[k] = active_value(k, m_pending[k]);
        for (int j = 0; j < FOLD_WORDS; j++) m_fold_active[j] = m_fold_pending[j];
      end
      m_apply = copy;

      err = rec_data[`AGC_REC_ERROR];
      warn = rec_data[`AGC_REC_WARN];
      if (clear) begin
        for (int k = 0; k < CNT_WORDS; k++) m_cnt[k] = '0;
      end else begin
        if (frame_reserve) m_cnt[0]++;
        if (rec_valid && err == 0) m_cnt[1]++;
        if (rec_valid && err >= 1 && err <= 8) m_cnt[1+err]++;
        if (ev_false_start) m_cnt[10]++;
        if (ev_preempt) m_cnt[11]++;
        if (ev_slip) m_cnt[12]++;
        if (ev_missed_det) m_cnt[13]++;
        if (ev_dropped_cycle) m_cnt[14]++;
        if (rec_valid && warn != 0) m_cnt[15]++;
        for (int c = 0; c < NC; c++) begin
          if (ev_clip[c]) m_cnt[16+c]++;
          if (ev_dropout[c]) m_cnt[20+c]++;
        end
      end

      irq_set = {rec_valid && warn != 0, rec_valid && err != 0, rec_valid};
      m_irq_status = (m_irq_status & ~irq_clear) | irq_set;

      if (rec_valid) begin
        m_rec_q.push_back(rec_data);
        if (pop) push_pop_cycles++;
      end
      m_count = m_count + int'(rec_valid) - int'(pop);
      m_reserved = m_reserved + int'(frame_reserve) - int'(rec_valid);
    end
  end

  // AXI4-LITE MASTER
  // Every task starts and ends just after a falling edge, so ready and valid are stable there.
  bit random_ready = 1'b0;
  int aw_wait;
  int w_wait;

  // order: 0 address and data together, 1 address first, 2 data first
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF, input int order = 0);
    int aw_delay;
    int w_delay;
    aw_delay = 0;
    w_delay  = 0;
    if (order == 1) w_delay = 1 + $urandom_range(3);
    if (order == 2) aw_delay = 1 + $urandom_range(3);
    aw_wait = 0;
    w_wait  = 0;
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awaddr  = addr;
        awvalid = 1'b1;
        while (!awready) begin
          @(negedge clk);
          aw_wait++;
        end
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 12'($urandom);
      end
      begin
        repeat (w_delay) @(negedge clk);
        wdata  = data;
        wstrb  = strb;
        wvalid = 1'b1;
        while (!wready) begin
          @(negedge clk);
          w_wait++;
        end
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = $urandom;
      end
    join
    forever begin
      bready = random_ready ? 1'($urandom_range(1)) : 1'b1;
      if (bvalid && bready) break;
      @(negedge clk);
    end
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 12'($urandom);
    forever begin
      rready = random_ready ? 1'($urandom_range(1)) : 1'b1;
      if (rvalid && rready) break;
      @(negedge clk);
    end
    data = rdata;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] value;
    axil_read(addr, value);
    if (value !== expected)
      fail($sformatf("%s: read %h at %h, expected %h", what, value, addr, expected));
  endtask

  // TRAFFIC
  // Events, reservations, pushes and the status sink, driven after each falling edge.
  bit events_on = 1'b0;
  bit reserve_on = 1'b0;
  bit push_on = 1'b0;
  int sink_mode = SINK_READY;
  int outstanding = 0;  // reservations made and not yet pushed
  bit push_driven = 1'b0;
  bit reserve_driven = 1'b0;
  int stall_left = 0;

  function automatic logic [`AGC_REC_W-1:0] random_record();
    logic [`AGC_REC_W-1:0] record;
    for (int i = 0; i < `AGC_REC_W / 32; i++) record[32*i+:32] = $urandom;
    record[`AGC_REC_ERROR] = ($urandom_range(3) == 0) ? 8'($urandom_range(1, 8)) : 8'd0;
    record[`AGC_REC_WARN]  = ($urandom_range(3) == 0) ? 8'($urandom_range(1, 31)) : 8'd0;
    return record;
  endfunction

  task automatic traffic_loop();
    while (!done) begin
      @(negedge clk);
      if (events_on) begin
        ev_false_start   = ($urandom_range(7) == 0);
        ev_preempt       = ($urandom_range(7) == 0);
        ev_missed_det    = ($urandom_range(7) == 0);
        ev_slip          = ($urandom_range(3) == 0);
        ev_dropped_cycle = ($urandom_range(7) == 0);
        for (int c = 0; c < NC; c++) begin
          ev_clip[c]    = ($urandom_range(5) == 0);
          ev_dropout[c] = ($urandom_range(5) == 0);
        end
        frame_active = ($urandom_range(15) == 0) ? ~frame_active : frame_active;
      end
      // A flag switched off by the test thread in this same step leaves the last value
      // driven; drop it once so that no pulse outlives its flag.
      if (!push_on && push_driven) rec_valid = 1'b0;
      if (!reserve_on && reserve_driven) frame_reserve = 1'b0;
      push_driven = push_on;
      reserve_driven = reserve_on;
      if (push_on) begin
        rec_valid = (outstanding > 0) && ($urandom_range(3) == 0);
        if (rec_valid) begin
          rec_data = random_record();
          outstanding--;
          pushes++;
        end
      end
      if (reserve_on) begin
        frame_reserve = rec_slot_free && ($urandom_range(2) == 0);
        if (frame_reserve) begin
          outstanding++;
          reserves++;
        end
      end
      case (sink_mode)
        SINK_READY: st_tready = 1'b1;
        SINK_RANDOM: st_tready = 1'($urandom_range(1));
        SINK_STALL: begin
          if (stall_left > 0) begin
            stall_left--;
            st_tready = 1'b0;
          end else begin
            st_tready = 1'b1;
            if ($urandom_range(20) == 0) stall_left = $urandom_range(50, 300);
          end
        end
        default: ;
      endcase
    end
  endtask

  task automatic quiet_inputs();
    ev_false_start   = 1'b0;
    ev_preempt       = 1'b0;
    ev_missed_det    = 1'b0;
    ev_slip          = 1'b0;
    ev_dropped_cycle = 1'b0;
    ev_clip          = '0;
    ev_dropout       = '0;
    frame_reserve    = 1'b0;
    rec_valid        = 1'b0;
  endtask

  task automatic traffic_off();
    events_on  = 1'b0;
    reserve_on = 1'b0;
    push_on    = 1'b0;
    @(negedge clk);
    quiet_inputs();
  endtask

  // Push every open reservation and wait until the sink has taken every record
  task automatic drain_records();
    int guard;
    events_on  = 1'b0;
    reserve_on = 1'b0;
    push_on    = 1'b1;
    sink_mode  = SINK_READY;
    guard      = 0;
    while ((outstanding > 0 || m_count > 0 || m_reserved > 0) && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    traffic_off();
    repeat (4) @(negedge clk);
    if (m_count != 0 || m_reserved != 0 || st_tvalid) fail("record FIFO did not drain");
  endtask

  task automatic reserve_one();
    frame_reserve = 1'b1;
    outstanding++;
    reserves++;
    @(negedge clk);
    frame_reserve = 1'b0;
  endtask

  task automatic push_one(input logic [7:0] err, input logic [7:0] warn);
    rec_data = random_record();
    rec_data[`AGC_REC_ERROR] = err;
    rec_data[`AGC_REC_WARN] = warn;
    rec_valid = 1'b1;
    outstanding--;
    pushes++;
    @(negedge clk);
    rec_valid = 1'b0;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    outstanding = 0;
    @(negedge clk);
  endtask

  // TESTS
  task automatic test_reset_values();
    logic [31:0] value;
    for (int k = 0; k < CFG_WORDS; k++) begin
      expect_read(A_CFG + 12'(4 * k), cfg_default(k), "pending reset value");
      expect_read(A_ACT + 12'(4 * k), cfg_default(k), "active reset value");
    end
    expect_read(A_ID, ID_EXPECTED, "ID");
    expect_read(A_CTRL, 32'd0, "CTRL reset");
    expect_read(A_STATUS, 32'd0, "STATUS reset");
    expect_read(A_IRQ_STATUS, 32'd0, "IRQ_STATUS reset");
    expect_read(A_IRQ_ENABLE, 32'd0, "IRQ_ENABLE reset");
    for (int k = 0; k < CNT_WORDS; k++) expect_read(A_CNT + 12'(4 * k), 32'd0, "counter reset");
    for (int j = 0; j < FOLD_WORDS; j++) begin
      expect_read(A_FOLD + 12'(4 * j), FOLD_RESET[32*j+:32], "pending fold reset value");
      expect_read(A_FOLD_ACT + 12'(4 * j), FOLD_RESET[32*j+:32], "active fold reset value");
    end
    if (fold_table !== FOLD_RESET) fail("fold_table is not the raised cosine after reset");

    // Every word of the map, unmapped words included
    for (int a = 0; a < 4096; a += 4) axil_read(12'(a), value);
    $display("PASS-CHECK reset values and full map sweep done");
  endtask

  task automatic test_access();
    logic [31:0] value;
    logic [31:0] data;
    logic [11:0] addr;

    // Pending words take every bit, words 13 to 15 keep nothing
    for (int k = 0; k < CFG_WORDS; k++) begin
      data = $urandom;
      axil_write(A_CFG + 12'(4 * k), data, 4'hF, k % 3);
      expect_read(A_CFG + 12'(4 * k), cfg_word_exists(k) ? data : 32'd0, "pending write");
      expect_read(A_ACT + 12'(4 * k), cfg_default(k), "active unchanged by pending write");
    end

    // Read-only words ignore writes
    axil_write(A_ID, 32'h1234_5678);
    expect_read(A_ID, ID_EXPECTED, "ID after write");
    axil_write(A_STATUS, 32'hFFFF_FFFF);
    expect_read(A_STATUS, {16'd0, 8'd0, 5'd0, 1'b1, frame_active, 1'b0}, "STATUS after write");
    axil_write(A_ACT + 12'd4, 32'hDEAD_BEEF);
    expect_read(A_ACT + 12'd4, cfg_default(1), "active word after write");
    axil_write(A_CNT + 12'd8, 32'hDEAD_BEEF);
    expect_read(A_CNT + 12'd8, 32'd0, "counter after write");

    // Unmapped words read 0, byte offsets are ignored
    addr = 12'h014;
    axil_write(addr, 32'hFFFF_FFFF);
    expect_read(addr, 32'd0, "unmapped 0x014");
    expect_read(12'h0A0, 32'd0, "unmapped 0x0A0");
    expect_read(12'h160, 32'd0, "unmapped 0x160");
    expect_read(12'h260, 32'd0, "unmapped 0x260");
    expect_read(12'hFFC, 32'd0, "unmapped 0xFFC");
    axil_write(A_CFG + 12'd2, 32'h0BAD_F00D);
    expect_read(A_CFG + 12'd1, 32'h0BAD_F00D, "byte offset ignored");

    // IRQ_ENABLE keeps three bits
    axil_write(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read(A_IRQ_ENABLE, 32'h7, "IRQ_ENABLE");
    axil_write(A_IRQ_ENABLE, 32'h0);

    // Address and data in either order, no wait state on an idle bus
    for (int order = 0; order < 3; order++) begin
      data = $urandom;
      axil_write(A_CFG + 12'd16, data, 4'hF, order);
      if (aw_wait != 0 || w_wait != 0) fail($sformatf("write order %0d waited", order));
      expect_read(A_CFG + 12'd16, data, "write order");
    end
    $display("PASS-CHECK access rules done");
  endtask

  task automatic test_wstrb();
    logic [31:0] old_value;
    logic [31:0] data;
    logic [31:0] mask;
    for (int s = 0; s < 16; s++) begin
      axil_read(A_CFG + 12'd12, old_value);
      data = $urandom;
      mask = {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
      axil_write(A_CFG + 12'd12, data, 4'(s));
      expect_read(A_CFG + 12'd12, (old_value & ~mask) | (data & mask), "wstrb merge");
    end

    // Control bits live in byte 0
    axil_write(A_CTRL, CTRL_RUN | CTRL_APPLY, 4'b1110);
    expect_read(A_CTRL, 32'd0, "CTRL without byte 0 strobe");
    axil_write(A_IRQ_ENABLE, 32'h7, 4'b1110);
    expect_read(A_IRQ_ENABLE, 32'd0, "IRQ_ENABLE without byte 0 strobe");
    $display("PASS-CHECK wstrb done");
  endtask

  // cfg_apply pulses in the cycle after the write takes effect
  task automatic ctrl_write(input logic [31:0] data);
    axil_write(A_CTRL, data);
    repeat (2) @(negedge clk);
  endtask

  task automatic test_apply_run();
    int pulses;
    logic [31:0] data;

    // APPLY copies, pending differs until then
    ctrl_write(CTRL_APPLY);
    data   = $urandom;
    pulses = apply_pulses;
    axil_write(A_CFG + 12'd24, data);
    expect_read(A_STATUS, {16'd0, 8'd0, 5'd0, 1'b1, frame_active, 1'b0}, "STATUS pending differs");
    repeat (20) @(negedge clk);
    if (cfg_active[32*6+:32] === data) fail("active set changed by itself");
    ctrl_write(CTRL_APPLY);
    if (apply_pulses != pulses + 1) fail("APPLY did not pulse cfg_apply once");
    expect_read(A_ACT + 12'd24, data, "APPLY copy");
    expect_read(A_CTRL, 32'd0, "APPLY reads 0");
    expect_read(A_STATUS, {16'd0, 8'd0, 5'd0, 1'b0, frame_active, 1'b0}, "STATUS sets equal");

    // RUN rising copies, RUN held or cleared does not
    data = $urandom;
    axil_write(A_CFG + 12'd28, data);
    pulses = apply_pulses;
    ctrl_write(CTRL_RUN);
    if (apply_pulses != pulses + 1) fail("RUN rising did not copy once");
    if (run !== 1'b1) fail("run not set");
    expect_read(A_ACT + 12'd28, data, "RUN copy");
    expect_read(A_CTRL, 32'd1, "CTRL RUN");
    axil_write(A_CFG + 12'd28, ~data);
    ctrl_write(CTRL_RUN);
    if (apply_pulses != pulses + 1) fail("RUN written 1 again copied");
    expect_read(A_ACT + 12'd28, data, "no copy on RUN held");
    ctrl_write(32'd0);
    if (run !== 1'b0) fail("run not cleared");
    if (apply_pulses != pulses + 1) fail("RUN cleared copied");

    // APPLY and RUN rising in one write copy once
    ctrl_write(CTRL_RUN | CTRL_APPLY);
    if (apply_pulses != pulses + 2) fail("APPLY with RUN rising did not copy exactly once");
    expect_read(A_ACT + 12'd28, ~data, "APPLY with RUN copy");
    ctrl_write(32'd0);
    $display("PASS-CHECK APPLY and RUN done");
  endtask

  // The fold table is written, read back and copied with the configuration set
  task automatic test_fold();
    logic [31:0] table_words[FOLD_WORDS];
    logic [31:0] data;
    int pulses;

    for (int j = 0; j < FOLD_WORDS; j++) begin
      table_words[j] = $urandom;
      axil_write(A_FOLD + 12'(4 * j), table_words[j]);
    end
    for (int j = 0; j < FOLD_WORDS; j++) begin
      expect_read(A_FOLD + 12'(4 * j), table_words[j], "fold write read back");
      expect_read(A_FOLD_ACT + 12'(4 * j), FOLD_RESET[32*j+:32], "fold active before APPLY");
    end
    expect_read(A_STATUS, {16'd0, 8'd0, 5'd0, 1'b1, frame_active, 1'b0}, "STATUS fold pending");
    repeat (20) @(negedge clk);
    if (fold_table !== FOLD_RESET) fail("active fold table changed by itself");

    // APPLY copies the whole table in one cycle
    pulses = apply_pulses;
    ctrl_write(CTRL_APPLY);
    if (apply_pulses != pulses + 1) fail("APPLY did not pulse cfg_apply once");
    for (int j = 0; j < FOLD_WORDS; j++) begin
      expect_read(A_FOLD_ACT + 12'(4 * j), table_words[j], "fold APPLY copy");
      if (fold_table[32*j+:32] !== table_words[j]) fail("fold_table misses the APPLY copy");
    end
    expect_read(A_STATUS, {16'd0, 8'd0, 5'd0, 1'b0, frame_active, 1'b0}, "STATUS fold equal");

    // Byte strobes, and a RUN rise copies as APPLY does
    data = $urandom;
    axil_write(A_FOLD + 12'd100, data, 4'b0011);
    expect_read(A_FOLD + 12'd100, {table_words[25][31:16], data[15:0]}, "fold wstrb");
    expect_read(A_FOLD_ACT + 12'd100, table_words[25], "fold no copy without APPLY");
    ctrl_write(CTRL_RUN);
    expect_read(A_FOLD_ACT + 12'd100, {table_words[25][31:16], data[15:0]}, "fold RUN copy");
    ctrl_write(32'd0);

    // All zeros, as a full-band pulse loads
    for (int j = 0; j < FOLD_WORDS; j++) axil_write(A_FOLD + 12'(4 * j), 32'd0);
    ctrl_write(CTRL_APPLY);
    if (fold_table !== '0) fail("zero fold table not active after APPLY");
    expect_read(A_FOLD_ACT, 32'd0, "zero fold table");
    $display("PASS-CHECK fold table done");
  endtask

  // SNAPSHOTS OF THE FOLD TABLE
  task automatic fold_load(input logic [`AGC_FOLD_W-1:0] value);
    for (int j = 0; j < FOLD_WORDS; j++) axil_write(A_FOLD + 12'(4 * j), value[32*j+:32]);
  endtask

  task automatic fold_check(input logic [`AGC_FOLD_W-1:0] frame_expected,
                            input logic [`AGC_FOLD_W-1:0] edge_expected, input string what);
    if (fold_frame !== frame_expected) fail($sformatf("fold_frame: %s", what));
    if (fold_edge !== edge_expected) fail($sformatf("fold_edge: %s", what));
  endtask

  function automatic logic [`AGC_FOLD_W-1:0] random_table();
    logic [`AGC_FOLD_W-1:0] value;
    for (int j = 0; j < FOLD_WORDS; j++) value[32*j+:32] = $urandom;
    return value;
  endfunction

  // A frame keeps the table of the cycle before its frame_reserve, in which the sequencer
  // took its configuration set. The band-edge table follows the takes in frame order and
  // holds between them, whatever is copied meanwhile.
  task automatic test_fold_snapshots();
    logic [`AGC_FOLD_W-1:0] tables[DEPTH];
    logic [`AGC_FOLD_W-1:0] edge_value;

    if (fold_held != 0) fail("snapshot queue not empty before its test");
    fold_manual = 1'b1;
    tables[0]   = random_table();
    fold_load(tables[0]);
    ctrl_write(CTRL_APPLY);

    // A copy at the end of the start cycle belongs to the next frame
    tables[1] = random_table();
    fold_load(tables[1]);
    fork
      axil_write(A_CTRL, CTRL_APPLY);
      begin
        while (cfg_apply !== 1'b1) @(negedge clk);
        frame_reserve = 1'b1;
        @(negedge clk);
        if (fold_frame !== tables[0])
          fail("a frame started in the cycle of the copy took the new table");
        @(negedge clk);
        frame_reserve = 1'b0;
        if (fold_frame !== tables[1])
          fail("a frame started in the cycle of cfg_apply kept the old table");
      end
    join
    outstanding += 2;
    reserves += 2;

    // Six more frames, each with a table of its own
    for (int f = 2; f < DEPTH; f++) begin
      tables[f] = random_table();
      fold_load(tables[f]);
      ctrl_write(CTRL_APPLY);
      reserve_one();
      @(negedge clk);
      if (fold_frame !== tables[f]) fail($sformatf("fold_frame misses the table of frame %0d", f));
    end
    if (fold_held != DEPTH) fail($sformatf("%0d snapshots held, expected %0d", fold_held, DEPTH));

    // The first take, then a copy that reaches neither port
    fold_take = 1'b1;
    @(negedge clk);
    fold_take = 1'b0;
    fold_check(tables[DEPTH-1], tables[0], "first take");
    edge_value = random_table();
    fold_load(edge_value);
    ctrl_write(CTRL_APPLY);
    repeat (30) @(negedge clk);
    fold_check(tables[DEPTH-1], tables[0], "held through a copy");

    // A release and a take in one cycle take the next frame
    fold_release_manual = 1'b1;
    fold_take = 1'b1;
    @(negedge clk);
    fold_release_manual = 1'b0;
    fold_take = 1'b0;
    fold_check(tables[DEPTH-1], tables[1], "release and take in one cycle");

    // The table stays after its frame's release, and a frame started meanwhile does not
    // move it. Frame 2 has no blocks, so the loop below releases it without a take.
    fold_release_manual = 1'b1;
    @(negedge clk);
    fold_release_manual = 1'b0;
    repeat (3) @(negedge clk);
    fold_check(tables[DEPTH-1], tables[1], "held after its release");
    push_one(8'd0, 8'd0);
    push_one(8'd0, 8'd0);
    while (rec_slot_free !== 1'b1) @(negedge clk);
    reserve_one();
    @(negedge clk);
    fold_check(edge_value, tables[1], "frame started after a release");
    for (int f = 3; f < DEPTH; f++) begin
      fold_release_manual = 1'b1;
      @(negedge clk);
      fold_release_manual = 1'b0;
      @(negedge clk);
      fold_take = 1'b1;
      @(negedge clk);
      fold_take = 1'b0;
      fold_check(edge_value, tables[f], $sformatf("take of frame %0d", f));
    end
    fold_release_manual = 1'b1;
    @(negedge clk);
    fold_release_manual = 1'b0;
    fold_take = 1'b1;
    @(negedge clk);
    fold_take = 1'b0;
    fold_check(edge_value, edge_value, "take of the frame started last");
    fold_release_manual = 1'b1;
    @(negedge clk);
    fold_release_manual = 1'b0;
    if (fold_held != 0) fail($sformatf("%0d snapshots left after the last release", fold_held));
    fold_manual = 1'b0;
    drain_records();
    $display("PASS-CHECK fold snapshots done");
  endtask

  // Out-of-range frame fields are clamped at APPLY, the pending word keeps what was written
  task automatic range_case(input int k, input logic [31:0] written, input logic [31:0] active,
                            input string what);
    axil_write(A_CFG + 12'(4 * k), written);
    ctrl_write(CTRL_APPLY);
    expect_read(A_CFG + 12'(4 * k), written, {what, ", pending"});
    expect_read(A_ACT + 12'(4 * k), active, {what, ", active"});
    if (cfg_active[32*k+:32] !== active) fail({what, ": cfg_active"});
    expect_read(A_STATUS, {16'd0, 8'd0, 5'd0, 1'b0, frame_active, 1'b0}, {what, ", STATUS"});
  endtask

  task automatic test_ranges();
    for (int k = 0; k < 3; k++) axil_write(A_CFG + 12'(4 * k), cfg_default(k));
    ctrl_write(CTRL_APPLY);

    range_case(0, 32'h0000_3000, 32'h0000_2775, "FRAME0 all low, modulation 3");
    range_case(0, 32'hFFFF_FFFF, 32'hFFFF_E886, "FRAME0 all high");
    range_case(0, 32'h0000_1885, 32'h0000_1885, "FRAME0 N_L 32, N_S and N_C 256");
    range_case(0, 32'h0000_0776, 32'h0000_0776, "FRAME0 defaults, QPSK");
    range_case(1, 32'h1234_0D07, 32'h1234_0E08, "FRAME1 R_L 7, R_S 13");
    range_case(1, 32'h00FF_0000, 32'h00FF_0E08, "FRAME1 R_L and R_S 0");
    range_case(1, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "FRAME1 all high");
    range_case(2, 32'h0000_0000, 32'h0001_0001, "FRAME2 all zero");
    range_case(2, 32'hFFFF_FFFF, 32'hE0C0_F000, "FRAME2 all high");
    range_case(2, 32'h2040_1000, 32'h2040_1000, "FRAME2 upper bounds");
    range_case(2, 32'h2141_1001, 32'h2040_1000, "FRAME2 one above the bounds");

    // A pending value that clamps to the active one is not a pending change
    range_case(0, 32'h0000_3000, 32'h0000_2775, "FRAME0 low again");
    axil_write(A_CFG, 32'h0000_2663);
    expect_read(A_STATUS, {16'd0, 8'd0, 5'd0, 1'b0, frame_active, 1'b0}, "clamped pending same");
    axil_write(A_CFG, 32'h0000_2776);
    expect_read(A_STATUS, {16'd0, 8'd0, 5'd0, 1'b1, frame_active, 1'b0}, "in-range pending");

    for (int k = 0; k < 3; k++) axil_write(A_CFG + 12'(4 * k), cfg_default(k));
    ctrl_write(CTRL_APPLY);
    $display("PASS-CHECK frame field ranges done");
  endtask

  task automatic test_counters();
    logic [31:0] value;
    events_on  = 1'b1;
    reserve_on = 1'b1;
    push_on    = 1'b1;
    sink_mode  = SINK_RANDOM;
    repeat (3000) @(negedge clk);
    for (int k = 0; k < CNT_WORDS; k++) axil_read(A_CNT + 12'(4 * k), value);
    axil_write(A_CTRL, CTRL_CLEAR);
    for (int k = 0; k < CNT_WORDS; k++) axil_read(A_CNT + 12'(4 * k), value);
    repeat (500) @(negedge clk);
    drain_records();
    for (int k = 0; k < CNT_WORDS; k++) begin
      axil_read(A_CNT + 12'(4 * k), value);
      if (!counter_exists(k) && value != 0)
        fail($sformatf("counter %0d of an absent chain counts", k));
    end

    // A clear and events in the cycle the clear takes effect: the clear wins
    axil_write(A_IRQ_ENABLE, 32'h0);
    @(negedge clk);
    awaddr  = A_CTRL;
    awvalid = 1'b1;
    wdata   = CTRL_CLEAR;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    bready  = 1'b1;
    if (!(awready && wready)) fail("bus not idle for the clear collision");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    ev_false_start = 1'b1;
    ev_preempt = 1'b1;
    ev_missed_det = 1'b1;
    ev_slip = 1'b1;
    ev_dropped_cycle = 1'b1;
    ev_clip = '1;
    ev_dropout = '1;
    frame_reserve = 1'b1;
    outstanding++;
    reserves++;
    if (!bvalid) fail("BVALID not in the cycle the write takes effect");
    @(negedge clk);
    quiet_inputs();
    bready = 1'b0;
    for (int k = 0; k < CNT_WORDS; k++)
      expect_read(A_CNT + 12'(4 * k), 32'd0, "clear wins over increment");

    // One event of each kind counts one
    ev_false_start = 1'b1;
    ev_dropped_cycle = 1'b1;
    ev_clip[NC-1] = 1'b1;
    @(negedge clk);
    quiet_inputs();
    push_one(8'd0, 8'd0);
    reserve_one();
    push_one(`AGC_ERR_STOPPED, 8'h04);
    expect_read(A_CNT + 12'(4 * `AGC_CNT_STARTED), 32'd1, "started");
    expect_read(A_CNT + 12'(4 * `AGC_CNT_COMPLETED), 32'd1, "completed");
    expect_read(A_CNT + 12'(4 * (`AGC_CNT_ABORT_BASE + 7)), 32'd1, "aborted STOPPED");
    expect_read(A_CNT + 12'(4 * `AGC_CNT_WARN), 32'd1, "warning records");
    expect_read(A_CNT + 12'(4 * `AGC_CNT_FALSE_START), 32'd1, "false starts");
    expect_read(A_CNT + 12'(4 * `AGC_CNT_DROPPED_CYCLE), 32'd1, "dropped cycles");
    expect_read(A_CNT + 12'(4 * (`AGC_CNT_CLIP_BASE + NC - 1)), 32'd1, "clip of the last chain");
    drain_records();
    $display("PASS-CHECK counters done");
  endtask

  task automatic test_fifo();
    logic [31:0] value;
    int start_reserves;
    int start_out;
    start_reserves = reserves;
    start_out = records_out;
    events_on = 1'b1;
    reserve_on = 1'b1;
    push_on = 1'b1;
    sink_mode = SINK_STALL;
    while (reserves - start_reserves < 300) begin
      axil_read(A_STATUS, value);
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
    drain_records();
    if (records_out - start_out != reserves - start_reserves)
      fail(
          $sformatf(
          "%0d records out for %0d reservations", records_out - start_out, reserves - start_reserves
          ));
    if (full_cycles == 0) fail("record FIFO never filled");
    $display("PASS-CHECK status FIFO: %0d records in order, %0d cycles without a free slot",
             records_out - start_out, full_cycles);
  endtask

  task automatic test_irq();
    axil_write(A_IRQ_STATUS, 32'h7);
    expect_read(A_IRQ_STATUS, 32'd0, "IRQ_STATUS cleared");
    axil_write(A_IRQ_ENABLE, 32'h1);
    reserve_one();
    push_one(8'd0, 8'd0);
    if (irq !== 1'b1) fail("irq not raised by a record");
    expect_read(A_IRQ_STATUS, 32'h1, "record available");
    axil_write(A_IRQ_STATUS, 32'h1, 4'b1110);
    if (irq !== 1'b1) fail("W1C without byte 0 strobe cleared");
    axil_write(A_IRQ_STATUS, 32'h1);
    if (irq !== 1'b0) fail("irq not cleared");
    reserve_one();
    push_one(`AGC_ERR_NO_CEF, 8'd0);
    expect_read(A_IRQ_STATUS, 32'h3, "error record");
    if (irq !== 1'b1) fail("irq from record bit");
    axil_write(A_IRQ_ENABLE, 32'h4);
    if (irq !== 1'b0) fail("irq with warning bit only enabled");
    reserve_one();
    push_one(8'd0, 8'h10);
    if (irq !== 1'b1) fail("irq from warning bit");

    // Clear and set of the same bits in one cycle: the set wins
    reserve_one();
    awaddr  = A_IRQ_STATUS;
    awvalid = 1'b1;
    wdata   = 32'h7;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    bready  = 1'b1;
    if (!(awready && wready)) fail("bus not idle for the W1C collision");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    rec_data = random_record();
    rec_data[`AGC_REC_ERROR] = `AGC_ERR_INPUT;
    rec_data[`AGC_REC_WARN] = 8'h01;
    rec_valid = 1'b1;
    outstanding--;
    pushes++;
    @(negedge clk);
    rec_valid = 1'b0;
    bready = 1'b0;
    expect_read(A_IRQ_STATUS, 32'h7, "set wins over W1C");
    axil_write(A_IRQ_STATUS, 32'h7);
    expect_read(A_IRQ_STATUS, 32'h0, "W1C");
    if (irq !== 1'b0) fail("irq after clear");
    axil_write(A_IRQ_ENABLE, 32'h0);
    drain_records();
    $display("PASS-CHECK interrupt done");
  endtask

  task automatic test_same_cycle();
    logic [31:0] old_data;
    logic [31:0] data;
    logic [31:0] value;
    old_data = $urandom;
    axil_write(A_CFG + 12'd36, old_data);
    data = ~old_data;
    fork
      axil_write(A_CFG + 12'd36, data);
      axil_read(A_CFG + 12'd36, value);
    join
    if (value !== old_data)
      fail("read with the write's last handshake did not return the old value");
    fork
      axil_write(A_CFG + 12'd36, old_data);
      begin
        @(negedge clk);
        axil_read(A_CFG + 12'd36, value);
      end
    join
    if (value !== old_data)
      fail("read one cycle after the write's handshake did not return the new value");

    // Random mix of reads and writes over the whole map under traffic
    events_on  = 1'b1;
    reserve_on = 1'b1;
    push_on    = 1'b1;
    sink_mode  = SINK_RANDOM;
    random_ready = 1'b1;
    for (int i = 0; i < 1500; i++) begin
      logic [11:0] addr;
      case ($urandom_range(
          5
      ))
        0: addr = A_CTRL;
        1: addr = A_IRQ_STATUS + 12'(4 * $urandom_range(1));
        2: addr = A_CFG + 12'(4 * $urandom_range(CFG_WORDS - 1));
        3: addr = A_CNT + 12'(4 * $urandom_range(CNT_WORDS - 1));
        4: addr = A_ACT + 12'(4 * $urandom_range(CFG_WORDS - 1));
        default: addr = 12'($urandom);
      endcase
      if ($urandom_range(1) == 1) begin
        // Keep CLEAR rare so that the counters grow
        data = $urandom;
        if (addr == A_CTRL && $urandom_range(7) != 0) data[2] = 1'b0;
        fork
          axil_write(addr, data, 4'($urandom), $urandom_range(2));
          if ($urandom_range(3) == 0) axil_read(12'($urandom), value);
        join
      end else begin
        axil_read(addr, value);
      end
    end
    random_ready = 1'b0;
    axil_write(A_CTRL, 32'd0);
    drain_records();
    $display("PASS-CHECK random access done");
  endtask

  task automatic test_reset_mid();
    logic [31:0] value;
    bit seen_b;
    bit seen_r;
    int i;

    // Records waiting, a run, a write half given and a read unanswered
    axil_write(A_CTRL, CTRL_RUN);
    axil_write(A_IRQ_ENABLE, 32'h7);
    axil_write(A_CFG + 12'd4, 32'h5555_AAAA);
    sink_mode = SINK_MANUAL;
    st_tready = 1'b0;
    for (i = 0; i < 3; i++) reserve_one();
    push_one(8'd0, 8'd0);
    push_one(8'd2, 8'd0);
    awaddr  = A_CFG + 12'd8;
    awvalid = 1'b1;
    araddr  = A_CFG + 12'd4;
    arvalid = 1'b1;
    rready  = 1'b0;
    repeat (4) @(negedge clk);
    if (!rvalid) fail("read not answered before the reset");

    // In reset nothing is accepted and no valid is shown
    rst_n  = 1'b0;
    wdata  = 32'hCAFE_0001;
    wstrb  = 4'hF;
    wvalid = 1'b1;
    araddr = A_ID;
    repeat (4) begin
      @(negedge clk);
      if (awready || wready || arready || bvalid || rvalid || st_tvalid || rec_slot_free || irq || run || cfg_apply)
        fail("an output is active in reset");
    end
    outstanding = 0;
    rst_n = 1'b1;

    // The edge that samples rst_n high ends the reset; the next cycle must accept the access
    @(negedge clk);
    if (!(awready && wready && arready)) fail("not ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    seen_b  = 1'b0;
    seen_r  = 1'b0;
    for (i = 0; i < 10 && !(seen_b && seen_r); i++) begin
      if (bvalid) seen_b = 1'b1;
      if (rvalid) begin
        seen_r = 1'b1;
        value  = rdata;
      end
      @(negedge clk);
    end
    bready = 1'b0;
    rready = 1'b0;
    if (!(seen_b && seen_r)) fail("no response after reset");
    if (value !== ID_EXPECTED) fail("read in the first cycle after reset");
    expect_read(A_CFG + 12'd8, 32'hCAFE_0001, "write in the first cycle after reset");
    expect_read(A_CFG + 12'd4, cfg_default(1), "pending set reset");
    expect_read(A_CTRL, 32'd0, "RUN reset");
    expect_read(A_STATUS, {16'd0, 8'd0, 5'd0, 1'b1, frame_active, 1'b0}, "FIFO reset");
    expect_read(A_IRQ_ENABLE, 32'd0, "IRQ_ENABLE reset");
    sink_mode = SINK_READY;
    repeat (20) @(negedge clk);
    if (st_tvalid) fail("record after reset");
    axil_write(A_CFG + 12'd8, cfg_default(2));
    $display("PASS-CHECK reset in mid-transaction done");
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
    $display("FAIL tb_regs watchdog");
    $finish;
  end

  // MAIN
  initial begin
    m_ready = 1'b0;
    rst_n   = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    fork
      begin
        test_reset_values();
        test_access();
        test_wstrb();
        test_apply_run();
        test_fold();
        test_fold_snapshots();
        test_ranges();
        test_counters();
        test_fifo();
        test_irq();
        test_same_cycle();
        test_reset_mid();
        repeat (10) @(negedge clk);
        done = 1'b1;
      end
      traffic_loop();
    join
    if (m_rec_q.size() != 0) fail("records left in the model");
    if (push_pop_cycles == 0) $display("note: no push met a pop in one cycle");
    if (errors == 0)
      $display(
          "PASS tb_regs (%0d chains, %0d streams, %0d cycles)", NUM_CHAINS, NUM_STREAMS, cycle
      );
    else $display("FAIL tb_regs: %0d errors", errors);
    $finish;
  end

endmodule

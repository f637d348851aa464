// Control registers, configuration sets, event counters, interrupt and status records.
`include "agc_defs.vh"
`include "agc_cfg_defaults.vh"

module agc_regs #(
    parameter NUM_CHAINS  = 2,
    parameter NUM_STREAMS = 2
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite
    input  wire [`AGC_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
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
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [            31:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    // Status records
    output wire [63:0] m_axis_status_tdata,
    output wire        m_axis_status_tvalid,
    input  wire        m_axis_status_tready,
    output wire        m_axis_status_tlast,

    output wire irq,

    // Configuration and frame control
    output wire [`AGC_CFG_W-1:0] cfg_active,
    output wire                  cfg_apply,
    output wire                  run,
    input  wire                  frame_active,
    output wire                  rec_slot_free,
    input  wire                  frame_reserve,
    input  wire                  rec_valid,
    input  wire [`AGC_REC_W-1:0] rec_data,

    // Events
    input wire                  ev_false_start,
    input wire                  ev_preempt,
    input wire                  ev_missed_det,
    input wire                  ev_slip,
    input wire                  ev_dropped_cycle,
    input wire [NUM_CHAINS-1:0] ev_clip,
    input wire [NUM_CHAINS-1:0] ev_dropout,

    // Fold-ratio tables of the frames
    output wire [`AGC_FOLD_W-1:0] fold_frame,
    output wire [`AGC_FOLD_W-1:0] fold_edge,
    input  wire                   fold_take,
    input  wire                   fold_release
);

  localparam AW = `AGC_AXIL_AW;
  localparam WAW = AW - 2;  // word address width
  localparam NCFG = `AGC_CFG_WORDS;
  localparam NCNT = `AGC_CNT_NUM;
  localparam FIFO_DEPTH_LOG2 = 3;
  localparam LEVEL_W = FIFO_DEPTH_LOG2 + 1;
  localparam IRQ_W = 3;

  // ID word
  localparam [15:0] ID_MAGIC = 16'hA6C0;
  localparam [7:0] ID_VERSION = 8'h01;
  localparam [3:0] ID_CHAINS = NUM_CHAINS[3:0];
  localparam [3:0] ID_STREAMS = NUM_STREAMS[3:0];
  localparam [31:0] ID_VALUE = {ID_MAGIC, ID_STREAMS, ID_CHAINS, ID_VERSION};

  // Word addresses
  localparam [AW-1:0] ID_ADDR = `AGC_REG_ID;
  localparam [AW-1:0] CTRL_ADDR = `AGC_REG_CTRL;
  localparam [AW-1:0] STATUS_ADDR = `AGC_REG_STATUS;
  localparam [AW-1:0] IRQ_STATUS_ADDR = `AGC_REG_IRQ_STATUS;
  localparam [AW-1:0] IRQ_ENABLE_ADDR = `AGC_REG_IRQ_ENABLE;
  localparam [AW-1:0] CFG_BASE_ADDR = `AGC_REG_CFG_BASE;
  localparam [AW-1:0] CNT_BASE_ADDR = `AGC_REG_CNT_BASE;
  localparam [AW-1:0] ACT_BASE_ADDR = `AGC_REG_ACT_BASE;
  localparam [WAW-1:0] ID_WORD = ID_ADDR[AW-1:2];
  localparam [WAW-1:0] CTRL_WORD = CTRL_ADDR[AW-1:2];
  localparam [WAW-1:0] STATUS_WORD = STATUS_ADDR[AW-1:2];
  localparam [WAW-1:0] IRQ_STATUS_WORD = IRQ_STATUS_ADDR[AW-1:2];
  localparam [WAW-1:0] IRQ_ENABLE_WORD = IRQ_ENABLE_ADDR[AW-1:2];
  localparam [WAW-1:0] CFG_BASE_WORD = CFG_BASE_ADDR[AW-1:2];
  localparam [WAW-1:0] CNT_BASE_WORD = CNT_BASE_ADDR[AW-1:2];
  localparam [WAW-1:0] ACT_BASE_WORD = ACT_BASE_ADDR[AW-1:2];
  localparam [WAW-1:0] NCFG_WORDS = NCFG;
  localparam [WAW-1:0] NCNT_WORDS = NCNT;

  // CTRL fields
  localparam CTRL_RUN = 0;
  localparam CTRL_APPLY = 1;
  localparam CTRL_CLEAR = 2;

  // IRQ fields
  localparam IRQ_REC = 0;
  localparam IRQ_ERR = 1;
  localparam IRQ_WARN = 2;

  // Configuration words 13 to 15 have no storage
  localparam [NCFG-1:0] CFG_USED = 24'hFF_1FFF;
  localparam [`AGC_CFG_W-1:0] CFG_RESET = {
    `AGC_DEF_GOLAY_GI,
    `AGC_DEF_GOLAY_MATE,
    `AGC_DEF_GOLAY_CEF,
    `AGC_DEF_GOLAY_S4,
    `AGC_DEF_GOLAY_S3,
    `AGC_DEF_GOLAY_S2,
    `AGC_DEF_GOLAY_S1,
    `AGC_DEF_GOLAY_L,
    32'd0,
    32'd0,
    32'd0,
    `AGC_DEF_TIMING0,
    `AGC_DEF_EQ0,
    `AGC_DEF_IN1,
    `AGC_DEF_IN0,
    `AGC_DEF_CE0,
    `AGC_DEF_SCO_K,
    `AGC_DEF_CFO_LIMIT,
    `AGC_DEF_SYNC0,
    `AGC_DEF_DET1,
    `AGC_DEF_DET0,
    `AGC_DEF_FRAME2,
    `AGC_DEF_FRAME1,
    `AGC_DEF_FRAME0
  };

  // BUS SLAVE
  wire          wr_valid;
  wire [AW-1:0] wr_addr;
  wire [  31:0] wr_data;
  wire [   3:0] wr_strb;
  wire [AW-1:0] rd_addr;
  reg  [  31:0] rd_data;

  agc_regs_axil u_axil (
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

  // Protection bits carry no meaning here and byte offsets within a word are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_prot = s_axil_awprot | s_axil_arprot;
  wire [1:0] unused_offset = wr_addr[1:0] | rd_addr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE DECODE
  wire [WAW-1:0] wr_word = wr_addr[AW-1:2];
  wire [WAW-1:0] rd_word = rd_addr[AW-1:2];
  wire [31:0] wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire ctrl_write = wr_valid & (wr_word == CTRL_WORD) & wr_strb[0];
  wire irq_status_write = wr_valid & (wr_word == IRQ_STATUS_WORD) & wr_strb[0];
  wire irq_enable_write = wr_valid & (wr_word == IRQ_ENABLE_WORD) & wr_strb[0];

  // RUN AND APPLY
  reg run_reg;
  reg cfg_apply_reg;

  wire run_rise = ctrl_write & wr_data[CTRL_RUN] & ~run_reg;
  wire cfg_copy = (ctrl_write & wr_data[CTRL_APPLY]) | run_rise;
  wire counter_clear = ctrl_write & wr_data[CTRL_CLEAR];

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg       <= 1'b0;
      cfg_apply_reg <= 1'b0;
    end else begin
      cfg_apply_reg <= cfg_copy;
      if (ctrl_write) begin
        run_reg <= wr_data[CTRL_RUN];
      end
    end
  end

  // FRAME FIELD RANGES
  // A frame field outside its range is clamped on the copy to the active set, so a frame
  // never runs with a length or count that the front end does not support. The pending
  // word keeps the value that was written.
  function [3:0] clamp_log2;
    input [3:0] value;
    input [3:0] low;
    input [3:0] high;
    begin
      if (value < low) clamp_log2 = low;
      else if (value > high) clamp_log2 = high;
      else clamp_log2 = value;
    end
  endfunction

  function [31:0] clamp_word;
    input integer index;
    input [31:0] value;
    reg [31:0] word;
    begin
      word = value;
      case (index)
        `AGC_CW_FRAME0: begin
          word[3:0]   = clamp_log2(value[3:0], `AGC_KL_MIN, `AGC_KL_MAX);
          word[7:4]   = clamp_log2(value[7:4], `AGC_KS_MIN, `AGC_KS_MAX);
          word[11:8]  = clamp_log2(value[11:8], `AGC_KS_MIN, `AGC_KS_MAX);
          word[13:12] = (value[13:12] > `AGC_MOD_MAX) ? `AGC_MOD_MAX : value[13:12];
        end
        `AGC_CW_FRAME1: begin
          if (value[7:0] < `AGC_RL_MIN) word[7:0] = `AGC_RL_MIN;
          if (value[15:8] < `AGC_RS_MIN) word[15:8] = `AGC_RS_MIN;
        end
        `AGC_CW_FRAME2: begin
          if (value[12:0] == 13'd0) word[12:0] = 13'd1;
          else if (value[12:0] > `AGC_NB_MAX) word[12:0] = `AGC_NB_MAX;
          if (value[22:16] == 7'd0) word[22:16] = 7'd1;
          else if (value[22:16] > `AGC_LCIR_MAX) word[22:16] = `AGC_LCIR_MAX;
          if (value[29:24] > `AGC_WP_MAX) word[29:24] = `AGC_WP_MAX;
        end
        default: ;
      endcase
      clamp_word = word;
    end
  endfunction

  // CONFIGURATION SETS
  wire [`AGC_CFG_W-1:0] cfg_pending;
  wire [`AGC_CFG_W-1:0] cfg_copy_value;
  wire [`AGC_CFG_W-1:0] cfg_active_set;

  genvar k;
  generate
    for (k = 0; k < NCFG; k = k + 1) begin : g_cfg
      if (CFG_USED[k]) begin : g_word
        localparam [WAW-1:0] WORD = CFG_BASE_WORD + k;
        reg  [31:0] pending_reg;
        reg  [31:0] active_reg;
        wire        word_write = wr_valid & (wr_word == WORD);
        wire [31:0] copy_value = clamp_word(k, pending_reg);

        always @(posedge clk) begin
          if (!rst_n) begin
            pending_reg <= CFG_RESET[32*k+:32];
            active_reg  <= CFG_RESET[32*k+:32];
          end else begin
            if (word_write) begin
              pending_reg <= (pending_reg & ~wr_mask) | (wr_data & wr_mask);
            end
            if (cfg_copy) begin
              active_reg <= copy_value;
            end
          end
        end

        assign cfg_pending[32*k+:32]    = pending_reg;
        assign cfg_copy_value[32*k+:32] = copy_value;
        assign cfg_active_set[32*k+:32] = active_reg;
      end else begin : g_none
        assign cfg_pending[32*k+:32]    = 32'd0;
        assign cfg_copy_value[32*k+:32] = 32'd0;
        assign cfg_active_set[32*k+:32] = 32'd0;
      end
    end
  endgenerate

  // FOLD-RATIO TABLE
  // The table is copied with the configuration set, so APPLY and a rising RUN take both.
  wire                   fold_hit;
  wire [           31:0] fold_value;
  wire                   fold_differs;
  wire [`AGC_FOLD_W-1:0] fold_active;

  agc_regs_fold #(
      .WORD_W(WAW)
  ) u_fold (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (wr_valid),
      .wr_word     (wr_word),
      .wr_data     (wr_data),
      .wr_mask     (wr_mask),
      .copy        (cfg_copy),
      .rd_word     (rd_word),
      .rd_hit      (fold_hit),
      .rd_value    (fold_value),
      .differs     (fold_differs),
      .table_active(fold_active)
  );

  // Every frame keeps the table that was active when it started, like its configuration set
  agc_fold_queue u_fold_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .table_active (fold_active),
      .frame_reserve(frame_reserve),
      .edge_take    (fold_take),
      .edge_release (fold_release),
      .frame_table  (fold_frame),
      .edge_table   (fold_edge)
  );

  assign cfg_active = cfg_active_set;
  assign cfg_apply  = cfg_apply_reg;
  assign run        = run_reg;

  // STATUS RECORDS
  wire [LEVEL_W-1:0] rec_count;
  wire [LEVEL_W-1:0] rec_reserved;

  agc_regs_status_fifo #(
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_status_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_reserve(frame_reserve),
      .rec_slot_free(rec_slot_free),
      .rec_valid    (rec_valid),
      .rec_data     (rec_data),
      .rec_count    (rec_count),
      .rec_reserved (rec_reserved),
      .m_axis_tdata (m_axis_status_tdata),
      .m_axis_tvalid(m_axis_status_tvalid),
      .m_axis_tready(m_axis_status_tready),
      .m_axis_tlast (m_axis_status_tlast)
  );

  wire [`AGC_ERR_W-1:0] rec_error = rec_data[`AGC_REC_ERROR];
  wire [           7:0] rec_warn = rec_data[`AGC_REC_WARN];
  wire                  rec_has_error = rec_error != `AGC_ERR_NONE;
  wire                  rec_has_warn = rec_warn != 8'd0;

  // Record fields outside the error and warning bytes are not looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  unused_rec = ^{rec_data[`AGC_REC_W-1:112], rec_data[95:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // INTERRUPT
  reg  [     IRQ_W-1:0] irq_status_reg;
  reg  [     IRQ_W-1:0] irq_enable_reg;
  reg                   irq_reg;

  reg  [     IRQ_W-1:0] irq_set;
  always @(*) begin
    irq_set           = {IRQ_W{1'b0}};
    irq_set[IRQ_REC]  = rec_valid;
    irq_set[IRQ_ERR]  = rec_valid & rec_has_error;
    irq_set[IRQ_WARN] = rec_valid & rec_has_warn;
  end

  wire [IRQ_W-1:0] irq_clear = irq_status_write ? wr_data[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;
  wire [IRQ_W-1:0] irq_enable_next = irq_enable_write ? wr_data[IRQ_W-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_reg;

  // EVENT COUNTERS
  // Events of chains absent from the small build have no counter
  /* verilator lint_off UNUSEDSIGNAL */
  reg [NCNT-1:0] count_event;
  /* verilator lint_on UNUSEDSIGNAL */
  integer e;
  always @(*) begin
    count_event = {NCNT{1'b0}};
    count_event[`AGC_CNT_STARTED] = frame_reserve;
    count_event[`AGC_CNT_COMPLETED] = rec_valid & ~rec_has_error;
    for (e = 1; e <= 8; e = e + 1) begin
      count_event[`AGC_CNT_ABORT_BASE+e-1] = rec_valid & (rec_error == e[`AGC_ERR_W-1:0]);
    end
    count_event[`AGC_CNT_FALSE_START] = ev_false_start;
    count_event[`AGC_CNT_PREEMPT] = ev_preempt;
    count_event[`AGC_CNT_SLIP] = ev_slip;
    count_event[`AGC_CNT_MISSED_DET] = ev_missed_det;
    count_event[`AGC_CNT_DROPPED_CYCLE] = ev_dropped_cycle;
    count_event[`AGC_CNT_WARN] = rec_valid & rec_has_warn;
    for (e = 0; e < NUM_CHAINS; e = e + 1) begin
      count_event[`AGC_CNT_CLIP_BASE+e] = ev_clip[e];
      count_event[`AGC_CNT_DROPOUT_BASE+e] = ev_dropout[e];
    end
  end

  wire [32*NCNT-1:0] counters;

  generate
    for (k = 0; k < NCNT; k = k + 1) begin : g_cnt
      localparam HAS_COUNTER = (k < `AGC_CNT_CLIP_BASE) ||
          ((k >= `AGC_CNT_CLIP_BASE) && (k < `AGC_CNT_CLIP_BASE + NUM_CHAINS)) ||
          ((k >= `AGC_CNT_DROPOUT_BASE) && (k < `AGC_CNT_DROPOUT_BASE + NUM_CHAINS));
      if (HAS_COUNTER) begin : g_word
        reg [31:0] count_reg;

        // A clear written in the same cycle as an event wins
        always @(posedge clk) begin
          if (!rst_n || counter_clear) begin
            count_reg <= 32'd0;
          end else if (count_event[k]) begin
            count_reg <= count_reg + 32'd1;
          end
        end

        assign counters[32*k+:32] = count_reg;
      end else begin : g_none
        assign counters[32*k+:32] = 32'd0;
      end
    end
  endgenerate

  // READ MUX
  wire [WAW-1:0] cfg_offset = rd_word - CFG_BASE_WORD;
  wire [WAW-1:0] cnt_offset = rd_word - CNT_BASE_WORD;
  wire [WAW-1:0] act_offset = rd_word - ACT_BASE_WORD;
  wire cfg_hit = cfg_offset < NCFG_WORDS;
  wire cnt_hit = cnt_offset < NCNT_WORDS;
  wire act_hit = act_offset < NCFG_WORDS;
  wire cfg_differs = (|(cfg_copy_value ^ cfg_active_set)) | fold_differs;

  wire [31:0] ctrl_value = {29'd0, 2'b00, run_reg};
  wire [31:0] status_value = {
    16'd0, rec_reserved, rec_count, 5'd0, cfg_differs, frame_active, run_reg
  };

  reg [31:0] misc_value;
  reg [31:0] cfg_value;
  reg [31:0] cnt_value;
  reg [31:0] act_value;
  integer w;

  always @(*) begin
    case (rd_word)
      ID_WORD:         misc_value = ID_VALUE;
      CTRL_WORD:       misc_value = ctrl_value;
      STATUS_WORD:     misc_value = status_value;
      IRQ_STATUS_WORD: misc_value = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      IRQ_ENABLE_WORD: misc_value = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      default:         misc_value = 32'd0;
    endcase

    cfg_value = 32'd0;
    act_value = 32'd0;
    for (w = 0; w < NCFG; w = w + 1) begin
      if (cfg_offset[4:0] == w[4:0]) begin
        cfg_value = cfg_pending[32*w+:32];
      end
      if (act_offset[4:0] == w[4:0]) begin
        act_value = cfg_active_set[32*w+:32];
      end
    end

    cnt_value = 32'd0;
    for (w = 0; w < NCNT; w = w + 1) begin
      if (cnt_offset[4:0] == w[4:0]) begin
        cnt_value = counters[32*w+:32];
      end
    end

    if (cfg_hit) begin
      rd_data = cfg_value;
    end else if (cnt_hit) begin
      rd_data = cnt_value;
    end else if (act_hit) begin
      rd_data = act_value;
    end else if (fold_hit) begin
      rd_data = fold_value;
    end else begin
      rd_data = misc_value;
    end
  end

endmodule

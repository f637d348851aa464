// Bus, record FIFO and configuration rules of the register block.
`include "agc_defs.vh"

module agc_regs_chk #(
    parameter CFG_W      = 768,
    parameter FOLD_W     = 832,
    parameter DEPTH_LOG2 = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                s_axil_awvalid,
    input logic                s_axil_awready,
    input logic                s_axil_wvalid,
    input logic                s_axil_wready,
    input logic [         1:0] s_axil_bresp,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic [        31:0] s_axil_rdata,
    input logic [         1:0] s_axil_rresp,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready,
    input logic [        63:0] m_axis_status_tdata,
    input logic                m_axis_status_tvalid,
    input logic                m_axis_status_tready,
    input logic                m_axis_status_tlast,
    input logic                irq,
    input logic [   CFG_W-1:0] cfg_active,
    input logic                cfg_apply,
    input logic [  FOLD_W-1:0] fold_table,
    input logic                run,
    input logic                rec_slot_free,
    input logic                frame_reserve,
    input logic                rec_valid,
    input logic [DEPTH_LOG2:0] rec_count,
    input logic [DEPTH_LOG2:0] rec_reserved,
    input logic [         2:0] irq_status_reg,
    input logic [         2:0] irq_enable_reg
);

  // Properties are also off after an edge that sampled rst_n low, because a reset of one
  // cycle has already released rst_n when that edge's attempts start.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int REC_BEATS = 7;

  // OPEN TRANSFERS
  int aw_open;
  int w_open;
  int ar_open;
  int beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
      beat    <= 0;
    end else begin
      aw_open <= aw_open + int'(s_axil_awvalid && s_axil_awready) - int'(s_axil_bvalid && s_axil_bready);
      w_open  <= w_open + int'(s_axil_wvalid && s_axil_wready) - int'(s_axil_bvalid && s_axil_bready);
      ar_open <= ar_open + int'(s_axil_arvalid && s_axil_arready) - int'(s_axil_rvalid && s_axil_rready);
      if (m_axis_status_tvalid && m_axis_status_tready) begin
        beat <= m_axis_status_tlast ? 0 : beat + 1;
      end
    end
  end

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |=> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
                 !s_axil_rvalid && !m_axis_status_tvalid && !rec_slot_free && !irq &&
                 !cfg_apply && !run);

  // AXI4-LITE
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) aw_open <= 1 && w_open <= 1);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ar_open <= 1);
  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      s_axil_bvalid |-> aw_open == 1 && w_open == 1);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_axil_rvalid |-> ar_open == 1);
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_axil_bvalid |-> s_axil_bresp == 2'b00);
  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // RECORD FIFO AND RESERVATIONS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      int'(rec_count) + int'(rec_reserved) <= DEPTH);
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) |-> rec_slot_free == (int'(rec_count) + int'(rec_reserved) < DEPTH));
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) frame_reserve |-> rec_slot_free);
  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) rec_valid |-> rec_reserved != 0);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) rec_valid |-> int'(rec_count) < DEPTH);
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      m_axis_status_tvalid && !m_axis_status_tready |=> m_axis_status_tvalid &&
      $stable(
      m_axis_status_tdata
  ) && $stable(
      m_axis_status_tlast
  ));
  a_valid_stored :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) m_axis_status_tvalid |-> rec_count != 0);
  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      m_axis_status_tvalid |-> m_axis_status_tlast == (beat == REC_BEATS - 1));

  // CONFIGURATION AND INTERRUPT
  logic [ 3:0] active_kl;
  logic [ 3:0] active_ks;
  logic [ 3:0] active_kc;
  logic [ 1:0] active_mod;
  logic [ 7:0] active_rl;
  logic [ 7:0] active_rs;
  logic [12:0] active_nb;
  logic [ 6:0] active_lcir;
  logic [ 5:0] active_wp;

  assign active_kl   = `AGC_CFG(cfg_active, `AGC_CW_FRAME0, 3, 0);
  assign active_ks   = `AGC_CFG(cfg_active, `AGC_CW_FRAME0, 7, 4);
  assign active_kc   = `AGC_CFG(cfg_active, `AGC_CW_FRAME0, 11, 8);
  assign active_mod  = `AGC_CFG(cfg_active, `AGC_CW_FRAME0, 13, 12);
  assign active_rl   = `AGC_CFG(cfg_active, `AGC_CW_FRAME1, 7, 0);
  assign active_rs   = `AGC_CFG(cfg_active, `AGC_CW_FRAME1, 15, 8);
  assign active_nb   = `AGC_CFG(cfg_active, `AGC_CW_FRAME2, 12, 0);
  assign active_lcir = `AGC_CFG(cfg_active, `AGC_CW_FRAME2, 22, 16);
  assign active_wp   = `AGC_CFG(cfg_active, `AGC_CW_FRAME2, 29, 24);

  a_apply_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cfg_apply |=> !cfg_apply);
  a_active_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && !$stable(
      cfg_active
  ) |-> cfg_apply);
  a_fold_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) && !$stable(
      fold_table
  ) |-> cfg_apply);
  a_frame_lengths :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      active_kl inside {4'd5, 4'd6} && active_ks inside {4'd7, 4'd8} &&
      active_kc inside {4'd7, 4'd8} && active_mod != 2'd3);
  a_frame_counts :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      active_rl >= 8'd8 && active_rs >= 8'd14 && active_nb inside {[13'd1 : 13'd4096]} &&
      active_lcir inside {[7'd1 : 7'd64]} && active_wp <= 6'd32);
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) irq == |(irq_status_reg & irq_enable_reg));

  // COVERAGE
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset) !rec_slot_free);
  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset)
      rec_valid && m_axis_status_tvalid && m_axis_status_tready && m_axis_status_tlast);

endmodule

bind agc_regs agc_regs_chk #(
    .CFG_W     (`AGC_CFG_W),
    .FOLD_W    (`AGC_FOLD_W),
    .DEPTH_LOG2(FIFO_DEPTH_LOG2)
) u_agc_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_wvalid       (s_axil_wvalid),
    .s_axil_wready       (s_axil_wready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .m_axis_status_tdata (m_axis_status_tdata),
    .m_axis_status_tvalid(m_axis_status_tvalid),
    .m_axis_status_tready(m_axis_status_tready),
    .m_axis_status_tlast (m_axis_status_tlast),
    .irq                 (irq),
    .cfg_active          (cfg_active),
    .cfg_apply           (cfg_apply),
    .fold_table          (fold_active),
    .run                 (run),
    .rec_slot_free       (rec_slot_free),
    .frame_reserve       (frame_reserve),
    .rec_valid           (rec_valid),
    .rec_count           (rec_count),
    .rec_reserved        (rec_reserved),
    .irq_status_reg      (irq_status_reg),
    .irq_enable_reg      (irq_enable_reg)
);

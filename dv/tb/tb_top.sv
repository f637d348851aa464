`timescale 1ns / 1ps
`include "agc_defs.vh"

`ifndef AGC_NC
`define AGC_NC 2
`endif
`ifndef AGC_NS
`define AGC_NS 2
`endif

module tb_top #(
    parameter int NUM_CHAINS  = `AGC_NC,
    parameter int NUM_STREAMS = `AGC_NS
);
  import agc_tb_pkg::*;

  localparam realtime HALF_PERIOD  = 2.2727ns;   // 220 MHz
  localparam int      RESET_CYCLES = 16;
  localparam int      MAX_FRAMES   = 4096;
  localparam int      DROP_LATENCY = 8;          // input cycle to its DROPPED_CYCLE count, at most
  localparam int      READ_LIMIT   = 5000;       // cycles allowed for the end-of-case reads
  localparam int      LATENCY_LIMIT = NUM_STREAMS > 2 ? 700 : 300;

  // CASE SETTINGS
  int     meta_nc              = -1;
  int     meta_ns              = -1;
  int     meta_beats           = 0;
  int     meta_axil_writes     = 0;
  int     meta_llr_beats [NUM_STREAMS];
  int     meta_records         = 0;
  int     meta_exact           = 1;
  int     meta_max_ber_ppm     = 0;
  int     meta_ready_pct       = 100;
  int     meta_stall_period    = 0;
  int     meta_stall_len       = 0;
  int     meta_status_ready    = 100;
  int     meta_slip_edge       = 0;
  int     meta_reset_beat      = -1;
  int     meta_reset_len       = 0;
  int     meta_max_cycles      = 100000;
  int     meta_seed            = 1;
  int     meta_min_irq_collisions = 0;
  int     meta_axil_gap        = 3;
  int     meta_check_gain      = 0;
  int     meta_min_dropped     = 0;
  int     meta_reset_in_record = 0;
  int     meta_measure         = 0;
  int     meta_dropped_lines   = 0;
  int     meta_nvar_frames     = 0;
  int     stall_limit          = 20000;
  int     drain_cycles         = 2000;
  string  name;

  logic   clk;
  logic   rst_n;
  logic   rst_n_next;
  logic   in_reset;         // the last edge sampled rst_n low
  logic   enable;
  logic   compare;
  longint cycle;

  // DUT PORTS
  logic [NUM_CHAINS*`AGC_ADC_BEAT_W-1:0]   adc_tdata;
  logic [NUM_CHAINS-1:0]                   adc_tvalid;
  logic [NUM_CHAINS-1:0]                   adc_tready;
  logic [NUM_STREAMS*`AGC_LLR_BEAT_W-1:0]  llr_tdata;
  logic [NUM_STREAMS-1:0]                  llr_tvalid;
  logic [NUM_STREAMS-1:0]                  llr_tready;
  logic [NUM_STREAMS-1:0]                  llr_tlast;
  logic [NUM_STREAMS-1:0]                  llr_tuser;
  logic [63:0]                             status_tdata;
  logic                                    status_tvalid;
  logic                                    status_tready;
  logic                                    status_tlast;
  logic [`AGC_AXIL_AW-1:0]                 awaddr;
  logic [2:0]                              awprot;
  logic                                    awvalid;
  logic                                    awready;
  logic [31:0]                             wdata;
  logic [3:0]                              wstrb;
  logic                                    wvalid;
  logic                                    wready;
  logic [1:0]                              bresp;
  logic                                    bvalid;
  logic                                    bready;
  logic [`AGC_AXIL_AW-1:0]                 araddr;
  logic [2:0]                              arprot;
  logic                                    arvalid;
  logic                                    arready;
  logic [31:0]                             rdata;
  logic [1:0]                              rresp;
  logic                                    rvalid;
  logic                                    rready;
  logic [NUM_CHAINS-1:0]                   gain_req_valid;
  logic [NUM_CHAINS*5-1:0]                 gain_req_step;
  logic                                    irq;

  // CLOCK
  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  agc_top #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_adc_tdata    (adc_tdata),
      .s_axis_adc_tvalid   (adc_tvalid),
      .s_axis_adc_tready   (adc_tready),
      .m_axis_llr_tdata    (llr_tdata),
      .m_axis_llr_tvalid   (llr_tvalid),
      .m_axis_llr_tready   (llr_tready),
      .m_axis_llr_tlast    (llr_tlast),
      .m_axis_llr_tuser    (llr_tuser),
      .m_axis_status_tdata (status_tdata),
      .m_axis_status_tvalid(status_tvalid),
      .m_axis_status_tready(status_tready),
      .m_axis_status_tlast (status_tlast),
      .s_axil_awaddr       (awaddr),
      .s_axil_awprot       (awprot),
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
      .s_axil_arprot       (arprot),
      .s_axil_arvalid      (arvalid),
      .s_axil_arready      (arready),
      .s_axil_rdata        (rdata),
      .s_axil_rresp        (rresp),
      .s_axil_rvalid       (rvalid),
      .s_axil_rready       (rready),
      .gain_req_valid      (gain_req_valid),
      .gain_req_step       (gain_req_step),
      .irq                 (irq)
  );

  // ADC
  logic adc_go;
  int   adc_line;
  logic adc_done;
  int   adc_beats_presented;
  int   adc_beats_in_reset;
  int   adc_input_loss;
  int   adc_ready_low_cycles;
  int   adc_lines_dropped;

  agc_adc_bfm #(
      .NUM_CHAINS(NUM_CHAINS)
  ) adc (
      .clk             (clk),
      .in_reset        (in_reset),
      .enable          (adc_go),
      .beats           (meta_beats),
      .tdata           (adc_tdata),
      .tvalid          (adc_tvalid),
      .tready          (adc_tready),
      .line            (adc_line),
      .done            (adc_done),
      .beats_presented (adc_beats_presented),
      .beats_in_reset  (adc_beats_in_reset),
      .input_loss      (adc_input_loss),
      .ready_low_cycles(adc_ready_low_cycles),
      .lines_dropped   (adc_lines_dropped)
  );

  // AXI4-LITE
  logic        axil_setup_done;
  logic        final_reads;
  logic        final_done;
  logic [31:0] final_values [`AGC_CNT_NUM + 2];
  int   axil_writes_done;
  int   axil_writes_dropped;
  int   axil_reads_done;
  int   axil_first_accesses;

  agc_axil_bfm #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) axil (
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_n_next       (rst_n_next),
      .in_reset         (in_reset),
      .enable           (enable),
      .seed             (meta_seed),
      .gap_max          (meta_axil_gap),
      .writes           (meta_axil_writes),
      .line             (adc_line),
      .awaddr           (awaddr),
      .awprot           (awprot),
      .awvalid          (awvalid),
      .awready          (awready),
      .wdata            (wdata),
      .wstrb            (wstrb),
      .wvalid           (wvalid),
      .wready           (wready),
      .bresp            (bresp),
      .bvalid           (bvalid),
      .bready           (bready),
      .araddr           (araddr),
      .arprot           (arprot),
      .arvalid          (arvalid),
      .arready          (arready),
      .rdata            (rdata),
      .rresp            (rresp),
      .rvalid           (rvalid),
      .rready           (rready),
      .final_reads      (final_reads),
      .final_done       (final_done),
      .final_values     (final_values),
      .setup_done       (axil_setup_done),
      .writes_done      (axil_writes_done),
      .writes_dropped   (axil_writes_dropped),
      .reads_done       (axil_reads_done),
      .first_accesses   (axil_first_accesses)
  );

  // LLR SINKS
  int     llr_beats         [NUM_STREAMS];
  int     llr_beats_ignored [NUM_STREAMS];
  int     llr_frames        [NUM_STREAMS];
  longint llr_bit_errors    [NUM_STREAMS];
  longint llr_bits          [NUM_STREAMS];
  int     llr_mismatches    [NUM_STREAMS];
  longint llr_model_errors  [NUM_STREAMS];
  int     llr_bounded_blocks[NUM_STREAMS];
  longint llr_bounded_errors[NUM_STREAMS];
  int     llr_bound_misses  [NUM_STREAMS];
  int     llr_marginal_bits [NUM_STREAMS];
  longint llr_marginal_errors[NUM_STREAMS];
  int     llr_marginal_limit[NUM_STREAMS];
  logic   llr_moved         [NUM_STREAMS];

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_llr
    agc_llr_sink #(
        .STREAM(s)
    ) sink (
        .clk                (clk),
        .in_reset           (in_reset),
        .enable             (enable),
        .compare            (compare),
        .seed               (meta_seed),
        .ready_pct          (meta_ready_pct),
        .stall_period       (meta_stall_period),
        .stall_len          (meta_stall_len),
        .exact              (meta_exact),
        .expected_beats     (meta_llr_beats[s]),
        .tdata              (llr_tdata[s*`AGC_LLR_BEAT_W +: `AGC_LLR_BEAT_W]),
        .tvalid             (llr_tvalid[s]),
        .tready             (llr_tready[s]),
        .tlast              (llr_tlast[s]),
        .tuser              (llr_tuser[s]),
        .beats              (llr_beats[s]),
        .beats_ignored      (llr_beats_ignored[s]),
        .frames             (llr_frames[s]),
        .bit_errors         (llr_bit_errors[s]),
        .bits               (llr_bits[s]),
        .mismatches         (llr_mismatches[s]),
        .model_bit_errors   (llr_model_errors[s]),
        .bounded_blocks     (llr_bounded_blocks[s]),
        .bounded_bit_errors (llr_bounded_errors[s]),
        .bound_misses       (llr_bound_misses[s]),
        .marginal_bits      (llr_marginal_bits[s]),
        .marginal_errors    (llr_marginal_errors[s]),
        .marginal_limit     (llr_marginal_limit[s]),
        .moved              (llr_moved[s])
    );
  end

  // STATUS SINK
  int   status_records;
  int   status_records_ignored;
  int   status_mismatches;
  int   status_error_records [9];
  int   status_warn_records;
  logic status_moved;

  agc_status_sink #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) status (
      .clk             (clk),
      .in_reset        (in_reset),
      .enable          (enable),
      .compare         (compare),
      .seed            (meta_seed),
      .ready_pct       (meta_status_ready),
      .expected_records(meta_records),
      .tdata           (status_tdata),
      .tvalid          (status_tvalid),
      .tready          (status_tready),
      .tlast           (status_tlast),
      .records         (status_records),
      .records_ignored (status_records_ignored),
      .mismatches      (status_mismatches),
      .error_records   (status_error_records),
      .warn_records    (status_warn_records),
      .moved           (status_moved)
  );

  // INTERRUPT
  int irq_compared_cycles;
  int irq_skipped_cycles;
  int irq_high_cycles;
  int irq_collisions;
  int irq_status_reads;

  agc_irq_monitor irq_monitor (
      .clk            (clk),
      .in_reset       (in_reset),
      .enable         (enable),
      .awaddr         (awaddr),
      .awvalid        (awvalid),
      .awready        (awready),
      .wdata          (wdata),
      .wstrb          (wstrb),
      .wvalid         (wvalid),
      .wready         (wready),
      .araddr         (araddr),
      .arvalid        (arvalid),
      .arready        (arready),
      .rdata          (rdata),
      .rvalid         (rvalid),
      .rready         (rready),
      .status_tdata   (status_tdata),
      .status_tvalid  (status_tvalid),
      .status_tready  (status_tready),
      .status_tlast   (status_tlast),
      .irq            (irq),
      .compared_cycles(irq_compared_cycles),
      .skipped_cycles (irq_skipped_cycles),
      .irq_high_cycles(irq_high_cycles),
      .collisions     (irq_collisions),
      .status_reads   (irq_status_reads)
  );

  // SLIP MONITOR
  // The monitor reads signals inside the front end, which a netlist of the front end does
  // not have, so a gate-level run of that unit defines AGC_NO_FRONT_END_PROBES.
  int     slip_records;
  int     slip_mismatches;
  longint slip_count;
  int     slip_edge_hits;

`ifdef AGC_NO_FRONT_END_PROBES
  initial begin
    slip_records    = 0;
    slip_mismatches = 0;
    slip_count      = 0;
    slip_edge_hits  = 0;
    $display("slip monitor left out, the front end has no internal probes");
  end
`else
  assign slip_edge_hits = slip_monitor.edge_slips;

  agc_slip_monitor #(
      .NUM_CHAINS(NUM_CHAINS)
  ) slip_monitor (
      .clk         (clk),
      .in_reset    (in_reset),
      .enable      (enable),
      .compare     (compare),
      .tdata       (status_tdata),
      .tvalid      (status_tvalid),
      .tready      (status_tready),
      .tlast       (status_tlast),
      .frame_active(dut.u_front_end.frame_active),
      .frame_num   (dut.u_front_end.u_frame_seq.frame_num_reg),
      .est_valid   (dut.u_front_end.derot_valid[0]),
      .est_tag     (dut.u_front_end.derot_tag[31:0]),
      .data_idx    (dut.u_front_end.u_frame_seq.data_idx_reg),
      .data_blocks (dut.u_front_end.u_frame_seq.cfg_nb),
      .est_ins     (dut.u_front_end.derot_ins[0]),
      .est_del     (dut.u_front_end.derot_del[0]),
      .buf_restart (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.restart_now),
      .buf_written (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.s_valid &&
                    !dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.restart_now),
      .buf_dropped (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.push &&
                    !dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.fifo_s_ready),
      .emit        (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.emit_now),
      .skip        (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.skip_now),
      .emit_ins    (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.ins_now),
      .emit_del    (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.del_now),
      .shift       (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.shift),
      .fill        (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.fill_reg),
      .fifo_count  (dut.u_front_end.g_chain[0].u_derot_resamp.u_buffer.fifo_count),
      .records     (slip_records),
      .mismatches  (slip_mismatches),
      .slips       (slip_count)
  );
`endif

  // META.TXT
  task automatic read_meta();
    int    fd;
    string text;
    string key;
    int    value;
    int    stream;

    foreach (meta_llr_beats[s])
      meta_llr_beats[s] = 0;
    fd = $fopen(case_path("meta.txt"), "r");
    if (fd == 0)
      $fatal(1, "cannot open %s", case_path("meta.txt"));
    while (!$feof(fd)) begin
      text = "";
      void'($fgets(text, fd));
      if ($sscanf(text, "%s %d", key, value) != 2)
        continue;
      case (key)
        "nc":               meta_nc           = value;
        "ns":               meta_ns           = value;
        "beats":            meta_beats        = value;
        "axil_writes":      meta_axil_writes  = value;
        "records":          meta_records      = value;
        "exact":            meta_exact        = value;
        "max_ber_ppm":      meta_max_ber_ppm  = value;
        "ready_pct":        meta_ready_pct    = value;
        "stall_period":     meta_stall_period = value;
        "stall_len":        meta_stall_len    = value;
        "status_ready_pct": meta_status_ready = value;
        "slip_edge":        meta_slip_edge    = value;
        "reset_beat":       meta_reset_beat   = value;
        "reset_len":        meta_reset_len    = value;
        "max_cycles":       meta_max_cycles   = value;
        "seed":             meta_seed         = value;
        "min_irq_collisions": meta_min_irq_collisions = value;
        "axil_gap":         meta_axil_gap     = value;
        "check_gain":       meta_check_gain   = value;
        "min_writes_dropped": meta_min_dropped = value;
        "reset_in_record":  meta_reset_in_record = value;
        "measure":          meta_measure      = value;
        "dropped_lines":    meta_dropped_lines = value;
        "nvar_frames":      meta_nvar_frames  = value;
        default: begin
          if ($sscanf(key, "llr_beats_s%d", stream) == 1 && stream >= 0 && stream < NUM_STREAMS)
            meta_llr_beats[stream] = value;
          else if ($sscanf(key, "llr_beats_s%d", stream) != 1)
            $display("meta.txt: key %s ignored", key);
        end
      endcase
    end
    $fclose(fd);
  endtask

  // FRAMES.TXT
  int    frame_count;
  int    frame_cef_beat   [MAX_FRAMES];
  int    frame_latency    [MAX_FRAMES];

  task automatic read_frames();
    int fd;
    int first_beat;
    int cef_beat;

    frame_count = 0;
    fd = $fopen(case_path("frames.txt"), "r");
    if (fd == 0) begin
      $display("no frames.txt, latency is not measured");
      return;
    end
    while ($fscanf(fd, "%d %d", first_beat, cef_beat) == 2 && frame_count < MAX_FRAMES) begin
      frame_cef_beat[frame_count]   = cef_beat;
      frame_latency[frame_count]    = -1;
      frame_count++;
    end
    $fclose(fd);
  endtask

  // RESET SCHEDULE
  // rst_n_next is what rst_n becomes at the coming edge, so the AXI4-Lite master can drop
  // its valid signals on the edge where rst_n falls. The receiver counts as in reset from
  // the first edge that samples rst_n low up to the first edge that samples it high.
  int   reset_count;
  logic mid_reset_done;

  always_comb begin
    rst_n_next = 1'b1;
    if (reset_count < RESET_CYCLES)
      rst_n_next = 1'b0;
    if (meta_reset_beat >= 0 && adc_go && !adc_done &&
        adc_line + 1 >= meta_reset_beat && adc_line + 1 < meta_reset_beat + meta_reset_len)
      rst_n_next = 1'b0;
  end

  initial begin
    rst_n          = 1'b0;
    in_reset       = 1'b1;
    reset_count    = 0;
    cycle          = 0;
    enable         = 1'b0;
    adc_go         = 1'b0;
    final_reads    = 1'b0;
    mid_reset_done = 1'b0;
  end

  always @(posedge clk) begin
    cycle    <= cycle + 1;
    rst_n    <= rst_n_next;
    in_reset <= !rst_n;
    if (reset_count < RESET_CYCLES)
      reset_count <= reset_count + 1;
    if (meta_reset_beat >= 0 && adc_go && in_reset)
      mid_reset_done <= 1'b1;
  end

  assign compare = !meta_measure && (meta_reset_beat < 0 || mid_reset_done);

  // NOTHING MOVES IN RESET
  always @(posedge clk) begin
    if (enable && in_reset && reset_count > 0) begin
      if (adc_tready !== '0)
        tb_error("reset", $sformatf("ADC tready %b in reset", adc_tready));
      if (awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0)
        tb_error("reset", $sformatf("awready %b wready %b arready %b in reset", awready, wready, arready));
      if (bvalid !== 1'b0 || rvalid !== 1'b0)
        tb_error("reset", $sformatf("bvalid %b rvalid %b in reset", bvalid, rvalid));
      if (llr_tvalid !== '0 || status_tvalid !== 1'b0)
        tb_error("reset", $sformatf("LLR tvalid %b status tvalid %b in reset", llr_tvalid, status_tvalid));
      if (gain_req_valid !== '0 || irq !== 1'b0)
        tb_error("reset", $sformatf("gain_req_valid %b irq %b in reset", gain_req_valid, irq));
    end
  end

  // GAIN REQUESTS
  // gain.txt lists every window whose request is possible as "line chain step certain". A
  // request is matched to the ADC line accepted GAIN_DELAY edges before it.
  localparam int GAIN_DELAY = 9;
  localparam int MAX_GAIN   = 4096;

  int gain_count;
  int gain_line    [MAX_GAIN];
  int gain_chain   [MAX_GAIN];
  int gain_step    [MAX_GAIN];
  int gain_certain [MAX_GAIN];
  int gain_seen    [MAX_GAIN];
  int gain_requests_seen;
  int accepted_line [GAIN_DELAY+1];

  task automatic read_gain();
    int fd;
    int line_value;
    int chain_value;
    int step_value;
    int certain_value;

    gain_count = 0;
    if (!meta_check_gain)
      return;
    fd = $fopen(case_path("gain.txt"), "r");
    if (fd == 0)
      $fatal(1, "cannot open %s", case_path("gain.txt"));
    while ($fscanf(fd, "%d %d %d %d", line_value, chain_value, step_value, certain_value) == 4) begin
      if (gain_count == MAX_GAIN)
        $fatal(1, "gain.txt has more than %0d lines", MAX_GAIN);
      gain_line[gain_count]    = line_value;
      gain_chain[gain_count]   = chain_value;
      gain_step[gain_count]    = step_value;
      gain_certain[gain_count] = certain_value;
      gain_seen[gain_count]    = 0;
      gain_count++;
    end
    $fclose(fd);
  endtask

  initial begin
    gain_requests_seen = 0;
    foreach (accepted_line[i])
      accepted_line[i] = -1;
  end

  always @(posedge clk) begin
    int line_then;
    int found;

    for (int i = GAIN_DELAY; i > 0; i--)
      accepted_line[i] = accepted_line[i-1];
    accepted_line[0] = (!in_reset && adc_tvalid === '1 && adc_tready === '1) ? adc_line : -1;
    line_then = accepted_line[GAIN_DELAY];
    if (enable && !in_reset && meta_check_gain) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (gain_req_valid[c] === 1'b1) begin
          gain_requests_seen++;
          found = -1;
          for (int g = 0; g < gain_count; g++)
            if (gain_line[g] == line_then && gain_chain[g] == c)
              found = g;
          if (found < 0)
            tb_error("gain", $sformatf("chain %0d request of %0d dB after line %0d, none expected", c,
                                       $signed(gain_req_step[5*c +: 5]), line_then));
          else if ($signed(gain_req_step[5*c +: 5]) != gain_step[found])
            tb_error("gain", $sformatf("chain %0d request after line %0d has step %0d, expected %0d", c,
                                       line_then, $signed(gain_req_step[5*c +: 5]), gain_step[found]));
          else
            gain_seen[found]++;
        end else if (gain_req_valid[c] !== 1'b0) begin
          tb_error("gain", $sformatf("gain_req_valid[%0d] is %b", c, gain_req_valid[c]));
        end
      end
    end
  end

  task automatic check_gain();
    int missing;

    if (!meta_check_gain)
      return;
    missing = 0;
    for (int g = 0; g < gain_count; g++) begin
      if (gain_certain[g] != 0 && gain_seen[g] == 0 && gain_line[g] < meta_beats - GAIN_DELAY) begin
        if (missing < 5)
          tb_error("gain", $sformatf("no request of %0d dB on chain %0d after line %0d", gain_step[g],
                                     gain_chain[g], gain_line[g]));
        missing++;
      end
    end
  endtask

  // RECORD LOG
  // A measuring run compares nothing and logs every record as one hex line to records.txt.
  int                    record_log;
  int                    record_beat;
  logic [`AGC_REC_W-1:0] record_bits;

  initial begin
    record_log  = 0;
    record_beat = 0;
  end

  always @(posedge clk) begin
    if (in_reset || !meta_measure) begin
      record_beat = 0;
    end else if (status_tvalid === 1'b1 && status_tready === 1'b1) begin
      record_bits[64*record_beat +: 64] = status_tdata;
      if (status_tlast === 1'b1 || record_beat == `AGC_REC_BEATS - 1) begin
        if (record_log == 0)
          record_log = $fopen(case_path("records.txt"), "w");
        $fdisplay(record_log, "%h", record_bits);
        $fflush(record_log);
        record_beat = 0;
      end else begin
        record_beat++;
      end
    end
  end

  // RESET PREMISES
  // A case that resets inside a status record or an AXI4-Lite write fails when the reset
  // missed its target, so a later change of timing cannot turn it into a plain reset case.
  logic reset_hit_record;

  initial reset_hit_record = 1'b0;

  always @(posedge clk)
    if (enable && rst_n && !rst_n_next && adc_go && status.beat != 0)
      reset_hit_record <= 1'b1;

  task automatic check_premises();
    if (meta_reset_in_record && !reset_hit_record)
      tb_error("premise", "the reset did not fall inside a status record");
    if (adc_lines_dropped != meta_dropped_lines)
      tb_error("premise", $sformatf("%0d ADC lines presented with a chain not valid, the case has %0d",
                                    adc_lines_dropped, meta_dropped_lines));
    if (nvar_compared != meta_nvar_frames)
      tb_error("premise", $sformatf("noise variance of %0d CIR bursts compared, the case has %0d", nvar_compared,
                                    meta_nvar_frames));
    if (axil_writes_dropped < meta_min_dropped)
      tb_error("premise", $sformatf("%0d writes abandoned by the reset, expected at least %0d",
                                    axil_writes_dropped, meta_min_dropped));
  endtask

  // FIRST-LLR LATENCY
  // An output frame on stream 0 is matched to the latest transmitted frame whose last CEF
  // beat came before its first beat. A one-beat frame with the error flag is an abort and
  // leaves no latency.
  logic  llr0_in_frame;
  int    llr0_frame;
  int    llr0_frame_beats;
  int    next_unmatched;
  int    unmatched_starts;
  longint adc_start_cycle;

  initial begin
    llr0_in_frame    = 1'b0;
    llr0_frame       = -1;
    llr0_frame_beats = 0;
    next_unmatched   = 0;
    unmatched_starts = 0;
    adc_start_cycle  = 0;
  end

  always @(posedge clk) begin
    if (adc_go && adc_line == 0)
      adc_start_cycle = cycle;
    if (in_reset) begin
      llr0_in_frame    = 1'b0;
      llr0_frame_beats = 0;
    end else if (compare && llr_tvalid[0] === 1'b1) begin
      if (!llr0_in_frame) begin
        llr0_in_frame = 1'b1;
        llr0_frame    = -1;
        for (int f = next_unmatched; f < frame_count; f++)
          if (adc_start_cycle + longint'(frame_cef_beat[f]) <= cycle && frame_cef_beat[f] >= first_compared_line())
            llr0_frame = f;
        if (llr0_frame >= 0) begin
          frame_latency[llr0_frame] = int'(cycle - adc_start_cycle - longint'(frame_cef_beat[llr0_frame]));
          next_unmatched            = llr0_frame + 1;
        end else begin
          unmatched_starts++;
        end
      end
      if (llr_tready[0] === 1'b1) begin
        llr0_frame_beats++;
        if (llr_tlast[0] === 1'b1) begin
          if (llr0_frame_beats == 1 && llr_tuser[0] === 1'b1 && llr0_frame >= 0)
            frame_latency[llr0_frame] = -1;
          llr0_in_frame    = 1'b0;
          llr0_frame_beats = 0;
        end
      end
    end
  end

  function automatic int first_compared_line();
    return meta_reset_beat < 0 ? 0 : meta_reset_beat + meta_reset_len + 1;
  endfunction

  // DROPPED INPUT CYCLES
  // Every cycle out of reset with a chain not valid is dropped, whether or not a line was
  // presented, so the count is taken at the port up to the AR handshake of its counter read.
  longint dropped_cycles;
  longint dropped_at_read;

  initial begin
    dropped_cycles  = 0;
    dropped_at_read = -1;
  end

  always @(posedge clk) begin
    if (in_reset) begin
      dropped_cycles = 0;
    end else if (enable) begin
      if (adc_tvalid !== '1)
        dropped_cycles++;
      if (arvalid && arready === 1'b1 && araddr == `AGC_AXIL_AW'(`AGC_REG_CNT_BASE + 4 * `AGC_CNT_DROPPED_CYCLE))
        dropped_at_read = dropped_cycles;
    end
  end

  // EVENT COUNTERS AND REGISTERS
  // counters.txt: "cnt k low high", "irq_status value mask" and "status value mask"
  task automatic check_counters();
    int          fd;
    string       text;
    string       key;
    longint      first, second, third;
    longint      low, high, seen;
    int          count;
    int          lines;

    // A measuring run only reports the counters
    if (meta_measure)
      return;
    fd = $fopen(case_path("counters.txt"), "r");
    if (fd == 0) begin
      tb_error("counters", $sformatf("cannot open %s", case_path("counters.txt")));
      return;
    end
    lines = 0;
    while (!$feof(fd)) begin
      text = "";
      void'($fgets(text, fd));
      // The key decides how many numbers follow, because some simulators return -1
      // rather than the items read when a line ends before the format does.
      count = $sscanf(text, "%s", key);
      if (count <= 0)
        continue;
      if (key == "cnt")
        count = $sscanf(text, "%s %d %d %d", key, first, second, third);
      else
        count = $sscanf(text, "%s %d %d", key, first, second);
      lines++;
      if (key == "cnt" && count == 4 && first >= 0 && first < `AGC_CNT_NUM) begin
        low  = second;
        high = third;
        if (first == `AGC_CNT_DROPPED_CYCLE) begin
          low  += dropped_at_read - DROP_LATENCY;
          high += dropped_at_read;
          if (low < 0)
            low = 0;
        end
        seen = longint'(final_values[first]);
        if (seen < low || seen > high)
          tb_error("counters", $sformatf("counter %0d reads %0d, expected %0d to %0d", first, seen, low, high));
      end else if (key == "irq_status" && count == 3) begin
        if ((final_values[`AGC_CNT_NUM] & second[31:0]) != (first[31:0] & second[31:0]))
          tb_error("counters", $sformatf("IRQ_STATUS reads %h, expected %h in mask %h", final_values[`AGC_CNT_NUM],
                                         first[31:0], second[31:0]));
      end else if (key == "status" && count == 3) begin
        if ((final_values[`AGC_CNT_NUM+1] & second[31:0]) != (first[31:0] & second[31:0]))
          tb_error("counters", $sformatf("STATUS reads %h, expected %h in mask %h", final_values[`AGC_CNT_NUM+1],
                                         first[31:0], second[31:0]));
      end else begin
        tb_error("counters", $sformatf("counters.txt: cannot read line %s", text));
      end
    end
    $fclose(fd);
    if (lines != `AGC_CNT_NUM + 2)
      tb_error("counters", $sformatf("counters.txt has %0d lines, expected %0d", lines, `AGC_CNT_NUM + 2));

    // The record counters must also agree with the records seen on the port
    if (final_values[`AGC_CNT_STARTED] != status_records)
      tb_error("counters", $sformatf("STARTED %0d, %0d records seen", final_values[`AGC_CNT_STARTED], status_records));
    for (int e = 0; e < 9; e++)
      if (final_values[e == 0 ? `AGC_CNT_COMPLETED : `AGC_CNT_ABORT_BASE + e - 1] != status_error_records[e])
        tb_error("counters", $sformatf("counter of error code %0d reads %0d, %0d such records seen", e,
                                       final_values[e == 0 ? `AGC_CNT_COMPLETED : `AGC_CNT_ABORT_BASE + e - 1],
                                       status_error_records[e]));
    if (final_values[`AGC_CNT_WARN] != status_warn_records)
      tb_error("counters", $sformatf("WARN %0d, %0d records with a warning seen", final_values[`AGC_CNT_WARN],
                                     status_warn_records));
  endtask

  // WATCHDOGS AND END OF TEST
  longint idle_cycles;
  longint cycles_after_input;

  function automatic logic outputs_complete();
    logic complete = status_records >= meta_records;
    if (meta_measure)
      return 1'b1;
    for (int s = 0; s < NUM_STREAMS; s++)
      if (llr_beats[s] < meta_llr_beats[s])
        complete = 1'b0;
    return complete;
  endfunction

  function automatic logic any_output_moved();
    logic moved_any = status_moved;
    for (int s = 0; s < NUM_STREAMS; s++)
      moved_any |= llr_moved[s];
    return moved_any;
  endfunction

  task automatic check_results();
    longint errors_total;
    longint bits_total;
    real    ber_ppm;

    errors_total = 0;
    bits_total   = 0;
    if (meta_measure) begin
      check_premises();
      return;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      errors_total += llr_bit_errors[s];
      bits_total   += llr_bits[s];
      if (llr_beats[s] != meta_llr_beats[s])
        tb_error("end", $sformatf("stream %0d gave %0d LLR beats, expected %0d", s, llr_beats[s], meta_llr_beats[s]));
    end
    if (status_records != meta_records)
      tb_error("end", $sformatf("%0d status records, expected %0d", status_records, meta_records));
`ifndef AGC_NO_FRONT_END_PROBES
    if (slip_records != status_records)
      tb_error("end", $sformatf("slip monitor saw %0d records, the status sink %0d", slip_records, status_records));
    slip_monitor.check_balance();
    if (meta_slip_edge != 0 && slip_edge_hits == 0)
      tb_error("end", "no slip fell on the first or last beat of a data block");
`endif
    if (!adc_done)
      tb_error("end", $sformatf("ADC stopped at line %0d of %0d", adc_line, meta_beats));
    for (int f = 0; f < frame_count; f++)
      if (frame_latency[f] > LATENCY_LIMIT)
        tb_error("latency", $sformatf("first LLR of frame %0d came %0d cycles after its last CEF sample, the limit is %0d",
                                      f, frame_latency[f], LATENCY_LIMIT));
    ber_ppm = bits_total == 0 ? 0.0 : 1.0e6 * real'(errors_total) / real'(bits_total);
    if ((meta_exact == 0 || (meta_exact == 2 && meta_max_ber_ppm > 0)) && ber_ppm > real'(meta_max_ber_ppm))
      tb_error("end", $sformatf("BER %0.3f ppm above the limit of %0d ppm", ber_ppm, meta_max_ber_ppm));
    check_gain();
    check_premises();
  endtask

  task automatic write_result(string verdict);
    int     fd;
    string  path;
    longint errors_total;
    longint bits_total;
    int     latency_max;

    if (!$value$plusargs("result=%s", path))
      path = case_path("result.txt");
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("cannot write %s", path);
      return;
    end

    errors_total = 0;
    bits_total   = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      errors_total += llr_bit_errors[s];
      bits_total   += llr_bits[s];
    end
    latency_max = -1;
    for (int f = 0; f < frame_count; f++)
      if (frame_latency[f] > latency_max)
        latency_max = frame_latency[f];

    $fdisplay(fd, "verdict %s", verdict);
    $fdisplay(fd, "nc %0d", NUM_CHAINS);
    $fdisplay(fd, "ns %0d", NUM_STREAMS);
    $fdisplay(fd, "cycles %0d", cycle);
    $fdisplay(fd, "adc_beats %0d", adc_beats_presented);
    $fdisplay(fd, "adc_beats_in_reset %0d", adc_beats_in_reset);
    $fdisplay(fd, "input_loss %0d", adc_input_loss);
    $fdisplay(fd, "adc_tready_low_cycles %0d", adc_ready_low_cycles);
    $fdisplay(fd, "adc_lines_dropped %0d", adc_lines_dropped);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      $fdisplay(fd, "llr_beats_s%0d %0d", s, llr_beats[s]);
      $fdisplay(fd, "llr_frames_s%0d %0d", s, llr_frames[s]);
      $fdisplay(fd, "llr_beats_ignored_s%0d %0d", s, llr_beats_ignored[s]);
      $fdisplay(fd, "bit_errors_s%0d %0d", s, llr_bit_errors[s]);
      $fdisplay(fd, "llr_mismatches_s%0d %0d", s, llr_mismatches[s]);
      if (meta_exact == 2) begin
        $fdisplay(fd, "model_bit_errors_s%0d %0d", s, llr_model_errors[s]);
        $fdisplay(fd, "bounded_blocks_s%0d %0d", s, llr_bounded_blocks[s]);
        $fdisplay(fd, "bounded_bit_errors_s%0d %0d", s, llr_bounded_errors[s]);
        $fdisplay(fd, "bound_misses_s%0d %0d", s, llr_bound_misses[s]);
        $fdisplay(fd, "marginal_bits_s%0d %0d", s, llr_marginal_bits[s]);
        $fdisplay(fd, "marginal_errors_s%0d %0d", s, llr_marginal_errors[s]);
        $fdisplay(fd, "marginal_limit_s%0d %0d", s, llr_marginal_limit[s]);
      end
    end
    $fdisplay(fd, "bits %0d", bits_total);
    $fdisplay(fd, "bit_errors %0d", errors_total);
    $fdisplay(fd, "ber_ppm %0.3f", bits_total == 0 ? 0.0 : 1.0e6 * real'(errors_total) / real'(bits_total));
    $fdisplay(fd, "records %0d", status_records);
    $fdisplay(fd, "records_ignored %0d", status_records_ignored);
    $fdisplay(fd, "record_mismatches %0d", status_mismatches);
    $fdisplay(fd, "slips %0d", slip_count);
    $fdisplay(fd, "slip_mismatches %0d", slip_mismatches);
    $fdisplay(fd, "slip_edge_hits %0d", slip_edge_hits);
    $fdisplay(fd, "axil_writes %0d", axil_writes_done);
    $fdisplay(fd, "axil_reads %0d", axil_reads_done);
    $fdisplay(fd, "axil_writes_dropped %0d", axil_writes_dropped);
    $fdisplay(fd, "axil_first_accesses %0d", axil_first_accesses);
    $fdisplay(fd, "frames %0d", frame_count);
    for (int f = 0; f < frame_count; f++)
      $fdisplay(fd, "latency_f%0d %0d", f, frame_latency[f]);
    $fdisplay(fd, "latency_max %0d", latency_max);
    $fdisplay(fd, "latency_limit %0d", LATENCY_LIMIT);
    for (int k = 0; k < `AGC_CNT_NUM; k++)
      $fdisplay(fd, "cnt_%0d %0d", k, final_values[k]);
    $fdisplay(fd, "irq_status %0d", final_values[`AGC_CNT_NUM]);
    $fdisplay(fd, "status_reg %0d", final_values[`AGC_CNT_NUM+1]);
    $fdisplay(fd, "dropped_cycles_at_read %0d", dropped_at_read);
    $fdisplay(fd, "irq_compared_cycles %0d", irq_compared_cycles);
    $fdisplay(fd, "irq_skipped_cycles %0d", irq_skipped_cycles);
    $fdisplay(fd, "irq_high_cycles %0d", irq_high_cycles);
    $fdisplay(fd, "irq_collisions %0d", irq_collisions);
    $fdisplay(fd, "unmatched_llr_frames %0d", unmatched_starts);
    $fdisplay(fd, "gain_requests %0d", gain_requests_seen);
    $fdisplay(fd, "errors %0d", error_count);
    $fclose(fd);
  endtask

  task automatic finish_test(string reason);
    if (reason != "") begin
      tb_error("end", reason);
    end else begin
      check_results();
      irq_monitor.evaluate();
      if (irq_collisions < meta_min_irq_collisions)
        tb_error("irq", $sformatf("%0d W1C clears met a record push, the case needs %0d", irq_collisions,
                                  meta_min_irq_collisions));
      if (irq_status_reads == 0)
        tb_error("irq", "IRQ_STATUS was never read");
    end

    if (error_count == 0) begin
      write_result("pass");
      $display("PASS %s", name);
      $finish;
    end else begin
      write_result("fail");
      $display("FAIL %s %s", name, first_error);
      $fatal(1, "%0d errors", error_count);
    end
  endtask

  // MAIN SEQUENCE
  initial begin
    name = case_name();
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("drain_cycles=%d", drain_cycles));
    read_meta();
    read_frames();
    read_gain();
    if (meta_nc != NUM_CHAINS || meta_ns != NUM_STREAMS) begin
      $display("FAIL %s case is for nc %0d ns %0d, the DUT has %0d and %0d", name, meta_nc, meta_ns,
               NUM_CHAINS, NUM_STREAMS);
      $fatal(1, "build mismatch");
    end
    enable = 1'b1;

    idle_cycles = 0;
    do begin
      @(posedge clk);
      idle_cycles++;
      if (idle_cycles > longint'(stall_limit))
        finish_test($sformatf("register setup not finished after %0d cycles", stall_limit));
    end while (in_reset !== 1'b0 || axil_setup_done !== 1'b1);
    adc_go <= 1'b1;

    idle_cycles        = 0;
    cycles_after_input = 0;
    forever begin
      @(posedge clk);
      if (adc_done) begin
        cycles_after_input++;
        idle_cycles = any_output_moved() ? 0 : idle_cycles + 1;
        if (outputs_complete())
          break;
        if (cycles_after_input > longint'(meta_max_cycles))
          finish_test($sformatf("watchdog, %0d cycles after the last ADC beat", meta_max_cycles));
        if (idle_cycles > longint'(stall_limit))
          finish_test($sformatf("no output moved for %0d cycles with output outstanding", stall_limit));
      end
    end

    // Keep the sinks open a little longer to catch anything extra.
    repeat (drain_cycles) @(posedge clk);

    final_reads <= 1'b1;
    idle_cycles = 0;
    while (final_done !== 1'b1) begin
      @(posedge clk);
      idle_cycles++;
      if (idle_cycles > READ_LIMIT)
        finish_test($sformatf("counter reads not finished after %0d cycles", READ_LIMIT));
    end
    check_counters();
    finish_test("");
  end

endmodule

// Frame order behind the fold-ratio snapshot queue.
module agc_fold_order_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        frame_reserve,
    input logic [31:0] start_frame,
    input logic        edge_take,
    input logic        edge_release,
    input logic [31:0] head_frame
);

  logic [31:0] started[$];
  logic [31:0] head_before;

  always_ff @(posedge clk) begin
    head_before <= head_frame;
    if (!rst_n) begin
      started.delete();
    end else begin
      if (edge_release) begin
        if (started.size() == 0) begin
          $error("frame %0d released by the band-edge side without a start", head_before);
        end else begin
          if (started[0] != head_before) begin
            $error("band-edge side released frame %0d, oldest started frame is %0d", head_before,
                   started[0]);
          end
          void'(started.pop_front());
        end
      end
      // A release in the same cycle has already left the queue
      if (edge_take) begin
        if (started.size() == 0) begin
          $error("frame %0d taken by the band-edge side without a start", head_frame);
        end else if (started[0] != head_frame) begin
          $error("band-edge side took frame %0d, its queue entry is frame %0d", head_frame,
                 started[0]);
        end
      end
      if (frame_reserve) begin
        started.push_back(start_frame);
      end
    end
  end

endmodule

bind agc_top agc_fold_order_chk u_agc_fold_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_reserve(frame_reserve),
    .start_frame  (u_front_end.u_frame_seq.frame_num_reg),
    .edge_take    (fold_take),
    .edge_release (fold_release),
    .head_frame   (u_fft_weights.u_control.head_ctx[31:0])
);

// Formal harness for the IN rings' occupancy (mkv_pbuf_in_chan, two rings): free sys and
// utmi clocks, reset at the first step only, every dma and prot input free under the
// contract of architecture section 3 (assumptions in pbuf_in_env).
module pbuf_in_harness
  import mkv_pkg::*;
(
    input logic      sys_clk_i,
    input logic      utmi_clk_i,
    input logic      rst_ni,
    input commit_t   dma_pbuf_in_commit_i,
    input logic [1:0] dma_pbuf_in_flush_i,
    input ring_req_t prot_pbuf_in_release_i,
    input logic [1:0] prot_pbuf_in_busy_i,
    input logic [1:0] prot_take_i
);

  localparam int unsigned NumIn = 1;

  logic                 init;
  logic                 commit_ready;
  in_space_t [NumIn:0]  space;
  logic      [NumIn:0]  flush_done;
  in_head_t  [NumIn:0]  head;

  mkv_formal_init u_init (.init_o(init));

  always_comb begin
    assume (rst_ni == !init);
  end

  mkv_pbuf_in_chan #(
      .NumIn(NumIn)
  ) u_dut (
      .sys_clk_i                 (sys_clk_i),
      .sys_rst_ni                (rst_ni),
      .dma_pbuf_in_commit_i      (dma_pbuf_in_commit_i),
      .pbuf_dma_in_commit_ready_o(commit_ready),
      .dma_pbuf_in_flush_i       (dma_pbuf_in_flush_i),
      .pbuf_dma_in_space_o       (space),
      .pbuf_regs_in_flush_done_o (flush_done),
      .utmi_clk_i                (utmi_clk_i),
      .utmi_rst_ni               (rst_ni),
      .pbuf_prot_in_head_o       (head),
      .prot_pbuf_in_release_i    (prot_pbuf_in_release_i),
      .prot_pbuf_in_busy_i       (prot_pbuf_in_busy_i)
  );

  pbuf_in_env #(
      .NumIn(NumIn)
  ) u_env (
      .utmi_clk_i            (utmi_clk_i),
      .utmi_rst_ni           (rst_ni),
      .take_i                (prot_take_i),
      .dma_pbuf_in_commit_i  (dma_pbuf_in_commit_i),
      .dma_pbuf_in_flush_i   (dma_pbuf_in_flush_i),
      .pbuf_dma_in_space_o   (space),
      .pbuf_prot_in_head_o   (head),
      .prot_pbuf_in_release_i(prot_pbuf_in_release_i),
      .prot_pbuf_in_busy_i   (prot_pbuf_in_busy_i),
      .utmi_rcnt_gray_q      (u_dut.utmi_rcnt_gray_q),
      .utmi_wcnt_gray        (u_dut.utmi_wcnt_gray)
  );

`ifdef MKV_FORMAL_CLK_RATIO
  // Architecture section 1: sys_clk (400 MHz) runs faster than utmi_clk (60 MHz) while
  // both run. Assumed here as at least two sys_clk edges between utmi_clk edges.
  logic ratio_ok;

  mkv_formal_clk_ratio u_ratio (
      .fast_i(sys_clk_i),
      .slow_i(utmi_clk_i),
      .ok_o  (ratio_ok)
  );

  always_comb begin
    if (rst_ni) begin
      assume (ratio_ok);
    end
  end
`endif

  // Reachability: a flush applied with R jumping two Gray bits, then the ring used again.
  logic [NumIn:0] jumped_q;
  always_ff @(posedge utmi_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jumped_q <= '0;
    end else begin
      for (int r = 0; r <= NumIn; r++) begin
        if (u_dut.flush_apply && u_dut.chan_dst_word.ring == ring_idx_t'(r) &&
            (bin2gray(u_dut.chan_dst_word.wcnt) ^ u_dut.utmi_rcnt_gray_q[r]) == 2'b11) begin
          jumped_q[r] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cov_flush_done : cover (flush_done[1]);
      cov_two_full : cover (head[0].ready && u_dut.utmi_wcnt_gray[0] == 2'b11 &&
                            u_dut.utmi_rcnt_gray_q[0] == 2'b01);
`ifndef MKV_FORMAL_CLK_RATIO  // deeper than the ratio cover task's depth
      cov_jump : cover (jumped_q[1]);
      cov_jump_then_avail : cover (jumped_q[1] && space[1].avail);
`endif
    end
  end

endmodule

// Formal harness for the OUT rings' occupancy (mkv_pbuf_out_chan, EP0 and one data ring):
// free utmi and sys clocks, reset at the first step only, every prot and dma input free
// under the contract of architecture section 3 (assumptions in pbuf_out_env).
module pbuf_out_harness
  import mkv_pkg::*;
(
    input logic      utmi_clk_i,
    input logic      sys_clk_i,
    input logic      rst_ni,
    input commit_t   prot_pbuf_out_commit_i,
    input logic [1:0] prot_pbuf_out_flush_i,
    input setup_t    prot_pbuf_setup_i,
    input ring_req_t dma_pbuf_out_release_i,
    input logic [1:0] dma_pbuf_out_busy_i,
    input logic [1:0] dma_take_i
);

  localparam int unsigned NumOut = 1;

  logic                  init;
  logic                  commit_ready;
  logic                  setup_ready;
  out_free_t [NumOut:0]  free;
  out_head_t [NumOut:0]  head;
  logic                  ep0_abort;
  setup_t                setup_out;

  mkv_formal_init u_init (.init_o(init));

  always_comb begin
    assume (rst_ni == !init);
  end

  mkv_pbuf_out_chan #(
      .NumOut(NumOut)
  ) u_dut (
      .utmi_clk_i                  (utmi_clk_i),
      .utmi_rst_ni                 (rst_ni),
      .prot_pbuf_out_commit_i      (prot_pbuf_out_commit_i),
      .pbuf_prot_out_commit_ready_o(commit_ready),
      .prot_pbuf_out_flush_i       (prot_pbuf_out_flush_i),
      .prot_pbuf_setup_i           (prot_pbuf_setup_i),
      .pbuf_prot_setup_ready_o     (setup_ready),
      .pbuf_prot_out_free_o        (free),
      .sys_clk_i                   (sys_clk_i),
      .sys_rst_ni                  (rst_ni),
      .pbuf_dma_out_head_o         (head),
      .dma_pbuf_out_release_i      (dma_pbuf_out_release_i),
      .dma_pbuf_out_busy_i         (dma_pbuf_out_busy_i),
      .pbuf_dma_ep0_abort_o        (ep0_abort),
      .pbuf_regs_setup_o           (setup_out)
  );

  pbuf_out_env #(
      .NumOut(NumOut)
  ) u_env (
      .utmi_clk_i                  (utmi_clk_i),
      .sys_clk_i                   (sys_clk_i),
      .rst_ni                      (rst_ni),
      .take_i                      (dma_take_i),
      .prot_pbuf_out_commit_i      (prot_pbuf_out_commit_i),
      .pbuf_prot_out_commit_ready_o(commit_ready),
      .prot_pbuf_out_flush_i       (prot_pbuf_out_flush_i),
      .prot_pbuf_setup_i           (prot_pbuf_setup_i),
      .pbuf_prot_setup_ready_o     (setup_ready),
      .pbuf_prot_out_free_o        (free),
      .pbuf_dma_out_head_o         (head),
      .dma_pbuf_out_release_i      (dma_pbuf_out_release_i),
      .dma_pbuf_out_busy_i         (dma_pbuf_out_busy_i),
      .sys_rcnt_gray_q             (u_dut.sys_rcnt_gray_q),
      .sys_wcnt_gray               (u_dut.sys_wcnt_gray)
  );

  // Reachability: both buffers of the data ring full, a SETUP delivered, a flush of the
  // data ring that moves R.
  logic flushed_q;
  always_ff @(posedge sys_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= 1'b0;
    end else if (u_dut.flush_apply && u_dut.chan_dst_word.ring == ring_idx_t'(1) &&
                 bin2gray(u_dut.chan_dst_word.wcnt) != u_dut.sys_rcnt_gray_q[1]) begin
      flushed_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cov_out_two_full : cover (u_dut.wcnt_gray_q[1] == 2'b11 && u_dut.sys_rcnt_gray_q[1] == 2'b01);
      cov_out_setup : cover (setup_out.valid);
      cov_out_flush : cover (flushed_q);
    end
  end

endmodule

// Formal harness for mkv_dma_obi: slot table, load pointer, dead flags, write data and the
// OBI subordinate all free, reset at the first step only. The one assumption is OBI's:
// a response comes only for a granted transaction.
module dma_obi_harness
  import mkv_pkg::*;
  import mkv_dma_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input job_t          [NumSlots-1:0] slots_i,
    input slot_ptr_t                    load_ptr_i,
    input logic          [NumSlots-1:0] slot_dead_i,
    input logic                         wdata_valid_i,
    input logic          [ObiDataW-1:0] wdata_i,
    input logic          [  ObiBeW-1:0] wbe_i,
    input obi_rsp_t                     obi_rsp_i
);

  logic                          init;
  slot_ptr_t                     gen_ptr;
  logic      [NumSlots-1:0]      outst_zero;
  logic                          wdata_pop;
  obi_req_t                      obi_req;
  logic                          rsp_valid;
  logic      [ObiDataW-1:0]      rsp_rdata;
  logic                          rsp_err;
  obi_tag_t                      rsp_tag;
  logic                          tag_push;
  logic                          tag_full;
  logic      [$clog2(MaxOutst+1)-1:0] tag_count;
  logic                          active;
  logic      [               2:0] granted_q;  // granted, not yet answered

  mkv_formal_init u_init (.init_o(init));

  mkv_dma_obi u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slots_i      (slots_i),
      .load_ptr_i   (load_ptr_i),
      .slot_dead_i  (slot_dead_i),
      .gen_ptr_o    (gen_ptr),
      .outst_zero_o (outst_zero),
      .wdata_valid_i(wdata_valid_i),
      .wdata_i      (wdata_i),
      .wbe_i        (wbe_i),
      .wdata_pop_o  (wdata_pop),
      .obi_req_o    (obi_req),
      .obi_rsp_i    (obi_rsp_i),
      .rsp_valid_o  (rsp_valid),
      .rsp_rdata_o  (rsp_rdata),
      .rsp_err_o    (rsp_err),
      .rsp_tag_o    (rsp_tag),
      .tag_push_o   (tag_push),
      .tag_full_o   (tag_full),
      .tag_count_o  (tag_count),
      .active_o     (active)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      granted_q <= granted_q + 3'(obi_req.req & obi_rsp_i.gnt) - 3'(obi_rsp_i.rvalid);
    end
  end

  always_comb begin
    assume (rst_ni == !init);
    if (rst_ni) begin
      assume (!obi_rsp_i.rvalid || granted_q != '0);
    end
  end

  // Strengthening for induction, proved like the rest: the tag FIFO's storage, pointers and
  // per-slot counts equal the checker's shadow queue (internal names of mkv_dma_obi and
  // mkv_dma_fifo).
  logic [1:0] entry_off;

  always_comb begin
    entry_off = '0;
    if (rst_ni) begin
      aux_granted : assert (granted_q == 3'(u_dut.u_dma_tag_checker.count_q));
      aux_rd_idx : assert (u_dut.u_tag_fifo.rd_idx_q == u_dut.u_dma_tag_checker.head_q);
      aux_wr_idx : assert (u_dut.u_tag_fifo.wr_idx_q ==
                           2'(u_dut.u_dma_tag_checker.head_q + 2'(u_dut.u_dma_tag_checker.count_q)));
      for (int i = 0; i < MaxOutst; i++) begin
        entry_off = 2'(i) - u_dut.u_dma_tag_checker.head_q;  // place from the head
        if (3'(entry_off) < u_dut.u_dma_tag_checker.count_q) begin
          assert (u_dut.u_tag_fifo.u_view.entries[i] == u_dut.u_dma_tag_checker.queue_q[i]);
        end
      end
      for (int s = 0; s < NumSlots; s++) begin
        assert (u_dut.outst_q[s] == u_dut.u_dma_tag_checker.ref_count[s]);
      end
      aux_rsp_valid : assert (u_dut.rsp_valid_q == u_dut.u_dma_tag_checker.exp_valid_q);
    end
  end

  // Reachability: four outstanding, an err response in the response stage behind another.
  always_comb begin
    if (rst_ni) begin
      cov_four : cover (granted_q == 3'd4);
      cov_err_second : cover (rsp_valid && rsp_err && granted_q == 3'd2);
      cov_two_slots : cover (!outst_zero[0] && !outst_zero[1] && rsp_valid);
    end
  end

endmodule

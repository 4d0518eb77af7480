// Formal environment of mkv_pbuf_in_chan: assumptions from the contract of
// architecture section 3 on the dma (producer) and prot (consumer) inputs.
//   dma: a commit only for a ring whose space view shows a free buffer, into that buffer,
//        never in the cycle it requests a flush of the same ring; payload fields fixed.
//   prot: takes the head buffer only when it is ready, raises busy at most BusyLag utmi cycles
//        after the cycle it takes it in until its release; a release is for the buffer it holds, or
//        for one already flushed (the consumer holds nothing: R = W).
module pbuf_in_env
  import mkv_pkg::*;
#(
    parameter int unsigned NumIn = 1,
    parameter int unsigned BusyLag = 1
) (
    input logic                utmi_clk_i,
    input logic                utmi_rst_ni,
    input logic      [NumIn:0] take_i,           // free: prot takes the head if ready
    input commit_t             dma_pbuf_in_commit_i,
    input logic      [NumIn:0] dma_pbuf_in_flush_i,
    input in_space_t [NumIn:0] pbuf_dma_in_space_o,
    input in_head_t  [NumIn:0] pbuf_prot_in_head_o,
    input ring_req_t           prot_pbuf_in_release_i,
    input logic      [NumIn:0] prot_pbuf_in_busy_i,
    input ring_cnt_t [NumIn:0] utmi_rcnt_gray_q,
    input ring_cnt_t [NumIn:0] utmi_wcnt_gray
);

  logic [NumIn:0] held_q;
  logic [NumIn:0][BusyLag:0] held_age_q;  // held_age_q[r][k]: held for more than k cycles

  for (genvar r = 0; r <= NumIn; r++) begin : g_ring
    logic release_here;
    logic need_busy;
    assign release_here = prot_pbuf_in_release_i.valid &
                          (prot_pbuf_in_release_i.ring == ring_idx_t'(r));

    always_ff @(posedge utmi_clk_i or negedge utmi_rst_ni) begin
      if (!utmi_rst_ni) begin
        held_q[r] <= 1'b0;
      end else if (release_here) begin
        held_q[r] <= 1'b0;
      end else if (take_i[r] && pbuf_prot_in_head_o[r].ready) begin
        held_q[r] <= 1'b1;
      end
    end

    always_ff @(posedge utmi_clk_i or negedge utmi_rst_ni) begin
      if (!utmi_rst_ni) begin
        held_age_q[r] <= '0;
      end else begin
        held_age_q[r] <= {held_age_q[r][BusyLag-1:0], held_q[r] & ~release_here} &
                         {(BusyLag + 1) {held_q[r] & ~release_here}};
      end
    end

    if (BusyLag == 0) begin : g_lag0
      assign need_busy = held_q[r];
    end else begin : g_lag
      assign need_busy = held_age_q[r][BusyLag-1];
    end

    always_comb begin
      if (utmi_rst_ni) begin
        assume (!need_busy || prot_pbuf_in_busy_i[r]);
        assume (!release_here || held_q[r] || utmi_rcnt_gray_q[r] == utmi_wcnt_gray[r]);
        assume (!dma_pbuf_in_commit_i.valid || dma_pbuf_in_commit_i.ring != ring_idx_t'(r) ||
                (pbuf_dma_in_space_o[r].avail &&
                 dma_pbuf_in_commit_i.buf_idx == pbuf_dma_in_space_o[r].buf_idx &&
                 !dma_pbuf_in_flush_i[r]));
      end
    end
  end

  always_comb begin
    if (utmi_rst_ni) begin
      assume (!dma_pbuf_in_commit_i.valid || dma_pbuf_in_commit_i.ring <= ring_idx_t'(NumIn));
      // Payload fields are fixed: they do not steer occupancy, and the crossing that
      // carries them is proven on its own (cdc_hs); this keeps the state small.
      assume (dma_pbuf_in_commit_i.len == '0 && dma_pbuf_in_commit_i.pid == PidData0 &&
              !dma_pbuf_in_commit_i.first);
      assume (!prot_pbuf_in_release_i.valid ||
              prot_pbuf_in_release_i.ring <= ring_idx_t'(NumIn));
    end
  end

endmodule

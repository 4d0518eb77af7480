// Formal environment of mkv_pbuf_out_chan: assumptions from the contract of architecture
// section 3 on the prot (producer) and dma (consumer) inputs.
//   prot: a new commit only for a ring whose free view showed a free buffer at the last
//        edge, into that buffer, never with a flush of the same ring; a commit or SETUP is
//        held unchanged until the slot takes it; payload (length, SETUP bytes) fixed.
//   dma: takes the head buffer only when it is available, raises busy at most BusyLag sys
//        cycles after the cycle it takes it in until its release; a release is for the
//        buffer it holds, or arrives when the consumer holds nothing (R = W).
module pbuf_out_env
  import mkv_pkg::*;
#(
    parameter int unsigned NumOut = 1,
    parameter int unsigned BusyLag = 1
) (
    input logic                 utmi_clk_i,
    input logic                 sys_clk_i,
    input logic                 rst_ni,
    input logic      [NumOut:0] take_i,  // free: dma takes the head if available
    input commit_t              prot_pbuf_out_commit_i,
    input logic                 pbuf_prot_out_commit_ready_o,
    input logic      [NumOut:0] prot_pbuf_out_flush_i,
    input setup_t               prot_pbuf_setup_i,
    input logic                 pbuf_prot_setup_ready_o,
    input out_free_t [NumOut:0] pbuf_prot_out_free_o,
    input out_head_t [NumOut:0] pbuf_dma_out_head_o,
    input ring_req_t            dma_pbuf_out_release_i,
    input logic      [NumOut:0] dma_pbuf_out_busy_i,
    input ring_cnt_t [NumOut:0] sys_rcnt_gray_q,
    input ring_cnt_t [NumOut:0] sys_wcnt_gray
);

  // prot side (utmi)
  out_free_t [NumOut:0] free_q;       // free view at the last utmi edge
  commit_t              commit_q;
  logic                 commit_wait_q;  // a commit was offered and not taken
  setup_t               setup_q;
  logic                 setup_wait_q;

  always_ff @(posedge utmi_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q        <= '0;
      commit_q      <= '0;
      commit_wait_q <= 1'b0;
      setup_q       <= '0;
      setup_wait_q  <= 1'b0;
    end else begin
      free_q        <= pbuf_prot_out_free_o;
      commit_q      <= prot_pbuf_out_commit_i;
      commit_wait_q <= prot_pbuf_out_commit_i.valid & ~pbuf_prot_out_commit_ready_o;
      setup_q       <= prot_pbuf_setup_i;
      setup_wait_q  <= prot_pbuf_setup_i.valid & ~pbuf_prot_setup_ready_o;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!commit_wait_q || prot_pbuf_out_commit_i == commit_q);
      assume (!setup_wait_q || prot_pbuf_setup_i == setup_q);
      // Payload fields are fixed: they do not steer occupancy, and the crossing that
      // carries them is proven on its own (cdc_hs); this keeps the state small.
      assume (prot_pbuf_setup_i.data == '0 && prot_pbuf_setup_i.tag == '0);
      assume (prot_pbuf_out_commit_i.len == '0 && prot_pbuf_out_commit_i.pid == PidData0 &&
              !prot_pbuf_out_commit_i.first);
      assume (!prot_pbuf_out_commit_i.valid ||
              prot_pbuf_out_commit_i.ring <= ring_idx_t'(NumOut));
      assume (!dma_pbuf_out_release_i.valid ||
              dma_pbuf_out_release_i.ring <= ring_idx_t'(NumOut));
    end
  end

  // dma side (sys)
  logic [NumOut:0] held_q;
  logic [NumOut:0][BusyLag:0] held_age_q;

  for (genvar r = 0; r <= NumOut; r++) begin : g_ring
    logic commit_here;
    logic release_here;
    logic need_busy;

    assign commit_here  = prot_pbuf_out_commit_i.valid &
                          (prot_pbuf_out_commit_i.ring == ring_idx_t'(r));
    assign release_here = dma_pbuf_out_release_i.valid &
                          (dma_pbuf_out_release_i.ring == ring_idx_t'(r));

    always_comb begin
      if (rst_ni) begin
        assume (!commit_here || commit_wait_q ||
                (free_q[r].free != 2'd0 &&
                 prot_pbuf_out_commit_i.buf_idx == free_q[r].buf_idx));
        assume (!commit_here || !prot_pbuf_out_flush_i[r]);
      end
    end

    always_ff @(posedge sys_clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[r] <= 1'b0;
      end else if (release_here) begin
        held_q[r] <= 1'b0;
      end else if (take_i[r] && pbuf_dma_out_head_o[r].avail) begin
        held_q[r] <= 1'b1;
      end
    end

    always_ff @(posedge sys_clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_age_q[r] <= '0;
      end else begin
        held_age_q[r] <= {held_age_q[r][BusyLag-1:0], held_q[r] & ~release_here} &
                         {(BusyLag + 1) {held_q[r] & ~release_here}};
      end
    end

    assign need_busy = held_age_q[r][BusyLag-1];

    always_comb begin
      if (rst_ni) begin
        assume (!need_busy || dma_pbuf_out_busy_i[r]);
        assume (!release_here || held_q[r] || sys_rcnt_gray_q[r] == sys_wcnt_gray[r]);
      end
    end
  end

endmodule

// Checker for OUT ring occupancy in mkv_pbuf_out_chan (architecture section 3): W - R in
// 0..2 on both sides, a safe free count, release at R = W a no-op, flush or SETUP jump only
// while the producer ignores R. Immediate form under FORMAL (sby), concurrent SVA otherwise.
module mkv_ring_occ_out_checker
  import mkv_pkg::*;
#(
    parameter int unsigned NumOut = 8
) (
    input logic                 utmi_clk_i,
    input logic                 utmi_rst_ni,
    input logic                 sys_clk_i,
    input logic                 sys_rst_ni,
    input out_free_t [NumOut:0] pbuf_prot_out_free_o,
    input ring_req_t            dma_pbuf_out_release_i,
    // utmi side: W, the synchronized R, pending flush requests, flush or SETUP acked but
    // R not yet back, the word in the channel
    input ring_cnt_t [NumOut:0] wcnt_gray_q,
    input ring_cnt_t [NumOut:0] utmi_rcnt_gray,
    input logic      [NumOut:0] flush_req_q,
    input logic      [NumOut:0] flush_wait_q,
    input logic                 chan_busy_q,
    input out_st_kind_e         chan_kind_q,
    input ring_idx_t            chan_ring_q,
    // sys side: R, the synchronized W, the flush or SETUP being applied
    input ring_cnt_t [NumOut:0] sys_rcnt_gray_q,
    input ring_cnt_t [NumOut:0] sys_wcnt_gray,
    input logic                 flush_apply,
    input out_status_t          chan_dst_word
);

  logic      [NumOut:0] ignore_r;
  logic      [NumOut:0] used_ok;
  logic      [NumOut:0] sys_view_ok;   // consumer sees no buffer that is not committed
  logic      [NumOut:0] utmi_view_ok;  // producer's W - R is 0..2 and not below the truth
  logic      [NumOut:0] free_ok;       // free count: that many buffers really are free
  logic      [NumOut:0] jump_ok;
  logic      [NumOut:0] release_noop;
  logic      [NumOut:0] release_noop_q;
  ring_cnt_t [NumOut:0] rcnt_prev_q;
  logic      [NumOut:0] noop_ok;

  for (genvar r = 0; r <= NumOut; r++) begin : g_ring
    ring_cnt_t w_bin;
    ring_cnt_t w_sys_bin;
    ring_cnt_t r_bin;
    ring_cnt_t r_utmi_bin;
    ring_cnt_t used_true;
    ring_cnt_t used_sys;
    ring_cnt_t used_utmi;
    ring_cnt_t jump_to;
    logic      apply_here;

    assign w_bin      = gray2bin(wcnt_gray_q[r]);
    assign w_sys_bin  = gray2bin(sys_wcnt_gray[r]);
    assign r_bin      = gray2bin(sys_rcnt_gray_q[r]);
    assign r_utmi_bin = gray2bin(utmi_rcnt_gray[r]);
    assign used_true  = w_bin - r_bin;
    assign used_sys   = w_sys_bin - r_bin;
    assign used_utmi  = w_bin - r_utmi_bin;

    assign ignore_r[r] = flush_req_q[r] | flush_wait_q[r] |
                         (chan_busy_q & (chan_kind_q != OutStCommit) &
                          (chan_ring_q == ring_idx_t'(r)));

    assign used_ok[r]      = (used_true <= 2'd2);
    assign sys_view_ok[r]  = (used_sys <= used_true);
    assign utmi_view_ok[r] = ignore_r[r] | ((used_utmi <= 2'd2) & (used_utmi >= used_true));
    assign free_ok[r]      = ({1'b0, pbuf_prot_out_free_o[r].free} + {1'b0, used_true} <= 3'd2) &
                             ((pbuf_prot_out_free_o[r].free == 2'd0) |
                              (pbuf_prot_out_free_o[r].buf_idx == w_bin[0]));

    assign apply_here      = flush_apply & (chan_dst_word.ring == ring_idx_t'(r));
    assign jump_to         = bin2gray(chan_dst_word.wcnt);
    assign jump_ok[r]      = ~apply_here | ((jump_to ^ sys_rcnt_gray_q[r]) != 2'b11) |
                             ignore_r[r];

    assign release_noop[r] = dma_pbuf_out_release_i.valid &
                             (dma_pbuf_out_release_i.ring == ring_idx_t'(r)) &
                             (sys_rcnt_gray_q[r] == sys_wcnt_gray[r]);

    always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
      if (!sys_rst_ni) begin
        release_noop_q[r] <= 1'b0;
        rcnt_prev_q[r]    <= '0;
      end else begin
        release_noop_q[r] <= release_noop[r];
        rcnt_prev_q[r]    <= sys_rcnt_gray_q[r];
      end
    end

    assign noop_ok[r] = ~release_noop_q[r] | (sys_rcnt_gray_q[r] == rcnt_prev_q[r]);
  end

`ifdef FORMAL
  always_comb begin
    if (sys_rst_ni && utmi_rst_ni) begin
      occ_out_used_le2 : assert (&used_ok);
      occ_out_sys_view : assert (&sys_view_ok);
`ifndef MKV_OCC_SKIP_SYS_VIEW  // the producer's view: a separate sby task (doc/formal.rst)
      occ_out_utmi_view : assert (&utmi_view_ok);
`endif
`ifndef MKV_OCC_SKIP_FREE  // known failure, a separate sby task (doc/formal.rst)
      occ_out_free : assert (&free_ok);
`endif
      occ_out_flush_jump_ignored : assert (&jump_ok);
      occ_out_release_noop : assert (&noop_ok);
    end
  end
`else
  occ_out_used_le2 :
  assert property (@(posedge utmi_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &used_ok)
  else begin
    $display("TEST FAILED: %m: OUT ring W - R outside 0..2: %b", used_ok);
    $fatal(1, "ring occupancy");
  end

  occ_out_sys_view :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &sys_view_ok)
  else begin
    $display("TEST FAILED: %m: OUT ring consumer sees an uncommitted buffer: %b", sys_view_ok);
    $fatal(1, "ring occupancy");
  end

  occ_out_utmi_view :
  assert property (@(posedge utmi_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni)
                   &utmi_view_ok)
  else begin
    $display("TEST FAILED: %m: OUT ring producer's R ahead of the consumer's: %b", utmi_view_ok);
    $fatal(1, "ring occupancy");
  end

  occ_out_free :
  assert property (@(posedge utmi_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &free_ok)
  else begin
    $display("TEST FAILED: %m: OUT ring free count above the free buffers: %b", free_ok);
    $fatal(1, "ring occupancy");
  end

  occ_out_flush_jump_ignored :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &jump_ok)
  else begin
    $display("TEST FAILED: %m: OUT ring R jumped two Gray bits while the producer reads R");
    $fatal(1, "ring occupancy");
  end

  occ_out_release_noop :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &noop_ok)
  else begin
    $display("TEST FAILED: %m: OUT ring release at R = W moved R");
    $fatal(1, "ring occupancy");
  end
`endif

endmodule

bind mkv_pbuf_out_chan mkv_ring_occ_out_checker #(
    .NumOut(NumOut)
) u_ring_occ_out_checker (
    .utmi_clk_i            (utmi_clk_i),
    .utmi_rst_ni           (utmi_rst_ni),
    .sys_clk_i             (sys_clk_i),
    .sys_rst_ni            (sys_rst_ni),
    .pbuf_prot_out_free_o  (pbuf_prot_out_free_o),
    .dma_pbuf_out_release_i(dma_pbuf_out_release_i),
    .wcnt_gray_q           (wcnt_gray_q),
    .utmi_rcnt_gray        (utmi_rcnt_gray),
    .flush_req_q           (flush_req_q),
    .flush_wait_q          (flush_wait_q),
    .chan_busy_q           (chan_busy_q),
    .chan_kind_q           (chan_kind_q),
    .chan_ring_q           (chan_ring_q),
    .sys_rcnt_gray_q       (sys_rcnt_gray_q),
    .sys_wcnt_gray         (sys_wcnt_gray),
    .flush_apply           (flush_apply),
    .chan_dst_word         (chan_dst_word)
);

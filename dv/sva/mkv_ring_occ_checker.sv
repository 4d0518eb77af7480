// Checker for IN ring occupancy in mkv_pbuf_in_chan (architecture section 3): W - R in
// 0..2 on both sides, a safe space view, release at R = W a no-op, flush jump only while the
// producer ignores R. Immediate form under FORMAL (sby), concurrent SVA otherwise.
module mkv_ring_occ_checker
  import mkv_pkg::*;
#(
    parameter int unsigned NumIn = 8
) (
    input logic                 sys_clk_i,
    input logic                 sys_rst_ni,
    input logic                 utmi_clk_i,
    input logic                 utmi_rst_ni,
    input in_space_t [NumIn:0]  pbuf_dma_in_space_o,
    input ring_req_t            prot_pbuf_in_release_i,
    // sys side: W, the synchronized R, pending flush requests, flush acked but R not
    // yet back, the word in the channel
    input ring_cnt_t [NumIn:0]  wcnt_gray_q,
    input ring_cnt_t [NumIn:0]  sys_rcnt_gray,
    input logic      [NumIn:0]  flush_req_q,
    input logic      [NumIn:0]  flush_wait_q,
    input logic                 chan_busy_q,
    input in_st_kind_e          chan_kind_q,
    input ring_idx_t            chan_ring_q,
    // utmi side: R, the synchronized W, the flush being applied
    input ring_cnt_t [NumIn:0]  utmi_rcnt_gray_q,
    input ring_cnt_t [NumIn:0]  utmi_wcnt_gray,
    input logic                 flush_apply,
    input in_status_t           chan_dst_word
);

  logic      [NumIn:0] ignore_r;        // producer does not use R: flush in progress
  logic      [NumIn:0] used_ok;         // true occupancy W - R within 0..2
  logic      [NumIn:0] utmi_view_ok;    // consumer sees no buffer that is not committed
  logic      [NumIn:0] sys_view_ok;     // producer's W - R is 0..2 and not below the truth
  logic      [NumIn:0] avail_ok;        // space.avail: a buffer really is free
  logic      [NumIn:0] empty_ok;        // space.empty: every commit really released
  logic      [NumIn:0] jump_ok;         // a flush changing two Gray bits: producer ignores R
  logic      [NumIn:0] release_noop;    // release at R = W this utmi edge
  logic      [NumIn:0] release_noop_q;
  ring_cnt_t [NumIn:0] rcnt_prev_q;
  logic      [NumIn:0] noop_ok;

  for (genvar r = 0; r <= NumIn; r++) begin : g_ring
    ring_cnt_t w_bin;
    ring_cnt_t w_utmi_bin;
    ring_cnt_t r_bin;
    ring_cnt_t r_sys_bin;
    ring_cnt_t used_true;
    ring_cnt_t used_utmi;
    ring_cnt_t used_sys;
    ring_cnt_t jump_to;
    logic      apply_here;

    assign w_bin      = gray2bin(wcnt_gray_q[r]);
    assign w_utmi_bin = gray2bin(utmi_wcnt_gray[r]);
    assign r_bin      = gray2bin(utmi_rcnt_gray_q[r]);
    assign r_sys_bin  = gray2bin(sys_rcnt_gray[r]);
    assign used_true  = w_bin - r_bin;
    assign used_utmi  = w_utmi_bin - r_bin;
    assign used_sys   = w_bin - r_sys_bin;

    assign ignore_r[r] = flush_req_q[r] | flush_wait_q[r] |
                         (chan_busy_q & (chan_kind_q == InStFlush) &
                          (chan_ring_q == ring_idx_t'(r)));

    assign used_ok[r]      = (used_true <= 2'd2);
    assign utmi_view_ok[r] = (used_utmi <= used_true);
    assign sys_view_ok[r]  = ignore_r[r] | ((used_sys <= 2'd2) & (used_sys >= used_true));
    assign avail_ok[r]     = ~pbuf_dma_in_space_o[r].avail |
                             ((used_true <= 2'd1) & (pbuf_dma_in_space_o[r].buf_idx == w_bin[0]));
    assign empty_ok[r]     = ~pbuf_dma_in_space_o[r].empty | (used_true == 2'd0);

    assign apply_here      = flush_apply & (chan_dst_word.ring == ring_idx_t'(r));
    assign jump_to         = bin2gray(chan_dst_word.wcnt);
    assign jump_ok[r]      = ~apply_here | ((jump_to ^ utmi_rcnt_gray_q[r]) != 2'b11) |
                             ignore_r[r];

    assign release_noop[r] = prot_pbuf_in_release_i.valid &
                             (prot_pbuf_in_release_i.ring == ring_idx_t'(r)) &
                             (utmi_rcnt_gray_q[r] == utmi_wcnt_gray[r]);

    always_ff @(posedge utmi_clk_i or negedge utmi_rst_ni) begin
      if (!utmi_rst_ni) begin
        release_noop_q[r] <= 1'b0;
        rcnt_prev_q[r]    <= '0;
      end else begin
        release_noop_q[r] <= release_noop[r];
        rcnt_prev_q[r]    <= utmi_rcnt_gray_q[r];
      end
    end

    assign noop_ok[r] = ~release_noop_q[r] | (utmi_rcnt_gray_q[r] == rcnt_prev_q[r]);
  end

`ifdef FORMAL
  always_comb begin
    if (sys_rst_ni && utmi_rst_ni) begin
      occ_used_le2 : assert (&used_ok);
      occ_utmi_view : assert (&utmi_view_ok);
`ifndef MKV_OCC_SKIP_SYS_VIEW  // a separate sby task proves it (doc/formal.rst)
      occ_sys_view : assert (&sys_view_ok);
`endif
      occ_avail_free : assert (&avail_ok);
      occ_empty_released : assert (&empty_ok);
      occ_flush_jump_ignored : assert (&jump_ok);
      occ_release_noop : assert (&noop_ok);
    end
  end
`else
  occ_used_le2 :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &used_ok)
  else begin
    $display("TEST FAILED: %m: IN ring W - R outside 0..2: %b", used_ok);
    $fatal(1, "ring occupancy");
  end

  occ_utmi_view :
  assert property (@(posedge utmi_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni)
                   &utmi_view_ok)
  else begin
    $display("TEST FAILED: %m: IN ring consumer sees an uncommitted buffer: %b", utmi_view_ok);
    $fatal(1, "ring occupancy");
  end

  occ_sys_view :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni)
                   &sys_view_ok)
  else begin
    $display("TEST FAILED: %m: IN ring producer's R ahead of the consumer's: %b", sys_view_ok);
    $fatal(1, "ring occupancy");
  end

  occ_avail_free :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &avail_ok)
  else begin
    $display("TEST FAILED: %m: IN ring space.avail with no free buffer: %b", avail_ok);
    $fatal(1, "ring occupancy");
  end

  occ_empty_released :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &empty_ok)
  else begin
    $display("TEST FAILED: %m: IN ring space.empty with a buffer held: %b", empty_ok);
    $fatal(1, "ring occupancy");
  end

  occ_flush_jump_ignored :
  assert property (@(posedge utmi_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &jump_ok)
  else begin
    $display("TEST FAILED: %m: IN ring R jumped two Gray bits while the producer reads R");
    $fatal(1, "ring occupancy");
  end

  occ_release_noop :
  assert property (@(posedge utmi_clk_i) disable iff (!sys_rst_ni || !utmi_rst_ni) &noop_ok)
  else begin
    $display("TEST FAILED: %m: IN ring release at R = W moved R");
    $fatal(1, "ring occupancy");
  end
`endif

endmodule

bind mkv_pbuf_in_chan mkv_ring_occ_checker #(
    .NumIn(NumIn)
) u_ring_occ_checker (
    .sys_clk_i             (sys_clk_i),
    .sys_rst_ni            (sys_rst_ni),
    .utmi_clk_i            (utmi_clk_i),
    .utmi_rst_ni           (utmi_rst_ni),
    .pbuf_dma_in_space_o   (pbuf_dma_in_space_o),
    .prot_pbuf_in_release_i(prot_pbuf_in_release_i),
    .wcnt_gray_q           (wcnt_gray_q),
    .sys_rcnt_gray         (sys_rcnt_gray),
    .flush_req_q           (flush_req_q),
    .flush_wait_q          (flush_wait_q),
    .chan_busy_q           (chan_busy_q),
    .chan_kind_q           (chan_kind_q),
    .chan_ring_q           (chan_ring_q),
    .utmi_rcnt_gray_q      (utmi_rcnt_gray_q),
    .utmi_wcnt_gray        (utmi_wcnt_gray),
    .flush_apply           (flush_apply),
    .chan_dst_word         (chan_dst_word)
);

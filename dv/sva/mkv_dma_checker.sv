// Bound checker for mkv_dma: OBI manager protocol, outstanding limit, tag
// FIFO, one job per ring (DR-6), commit hold and OUT busy/release rules.
module mkv_dma_checker
  import mkv_pkg::*;
  import mkv_dma_pkg::*;
#(
    parameter  int unsigned NumIn   = 8,
    parameter  int unsigned NumOut  = 8,
    localparam int unsigned TagCntW = $clog2(MaxOutst + 1)
) (
    input logic                     clk_i,
    /* verilator lint_off SYNCASYNCNET */  // RTL resets asynchronously; checks disable on it
    input logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input obi_req_t                 obi_req,
    input obi_rsp_t                 obi_rsp,
    input commit_t                  commit,
    input logic                     commit_ready,
    input logic                     commit_cancel,    // withdrawn: its ring was aborted
    input ring_req_t                out_release,
    input logic      [    NumOut:0] out_busy,
    input logic                     grant_valid,
    input flat_t                    grant_flat,
    input logic      [NumSlots-1:0] slot_valid,
    input flat_t     [NumSlots-1:0] slot_flat,
    input logic                     tag_push,
    input logic                     tag_full,
    input logic      [ TagCntW-1:0] tag_count,
    input logic                     tag_pop,
    input logic                     rsp_valid,        // response stage to ctx and aligner
    input logic                     tx_skid_overflow
);

  int unsigned outst_q;
  logic        stray_rsp;
  logic        unused_rsp;

  assign unused_rsp = ^{obi_rsp.rdata, obi_rsp.err};

  // Independent count of granted transactions awaiting their response; a
  // response with none outstanding (a faulty subordinate) consumes nothing.
  assign stray_rsp  = obi_rsp.rvalid && outst_q == 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outst_q <= 0;
    end else begin
      outst_q <= outst_q + ((obi_req.req && obi_rsp.gnt) ? 1 : 0) -
          ((obi_rsp.rvalid && !stray_rsp) ? 1 : 0);
    end
  end

  // ------------------------------------------------------------------------
  // OBI manager
  // ------------------------------------------------------------------------
  a_obi_addr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    obi_req.req && !obi_rsp.gnt |=> obi_req.req && $stable(
      obi_req.addr
  ) && $stable(
      obi_req.we
  ) && $stable(
      obi_req.be
  ) && $stable(
      obi_req.wdata
  ))
  else $error("OBI address phase changed before gnt");

  a_obi_outst_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outst_q <= MaxOutst)
  else $error("more than %0d OBI transactions outstanding", MaxOutst);

  // A stray response is dropped: no tag pop, no response to ctx or the
  // aligner (so no slot count, err flag or RX word), tag count moved only by a push.
  a_stray_rsp_no_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stray_rsp |-> !tag_pop)
  else $error("OBI response without an outstanding transaction popped the tag FIFO");

  a_stray_rsp_no_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stray_rsp |=> !rsp_valid)
  else $error("OBI response without an outstanding transaction reached the response stage");

  a_stray_rsp_tag_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stray_rsp |=> tag_count == $past(
      tag_count
  ) + TagCntW'($past(
      tag_push
  )))
  else $error("OBI response without an outstanding transaction changed the tag count");

  a_obi_word_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    obi_req.req |-> obi_req.addr[1:0] == 2'b00 && obi_req.be != '0)
  else $error("OBI request not word aligned or without byte enables");

  a_obi_read_be :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    obi_req.req && !obi_req.we |-> obi_req.be == '1)
  else $error("OBI read without whole-word byte enables");

  // ------------------------------------------------------------------------
  // Tag FIFO and aligner
  // ------------------------------------------------------------------------
  a_tag_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_push |-> !tag_full)
  else $error("tag FIFO push while full");

  a_tag_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_count == TagCntW'(outst_q))
  else $error("tag FIFO occupancy %0d != outstanding %0d", tag_count, outst_q);

  a_tx_skid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tx_skid_overflow)
  else $error("TX write skid overflow");

  // ------------------------------------------------------------------------
  // One job per ring in flight (DR-6)
  // ------------------------------------------------------------------------
  for (genvar i = 0; i < NumSlots; i++) begin : g_slot_i
    a_pick_not_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid |-> !(slot_valid[i] && slot_flat[i] == grant_flat))
    else $error("ring %0d picked while its job is in slot %0d", grant_flat, i);

    for (genvar j = i + 1; j < NumSlots; j++) begin : g_slot_j
      a_one_job_per_ring :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(slot_valid[i] && slot_valid[j] && slot_flat[i] == slot_flat[j]))
      else $error("slots %0d and %0d hold jobs of ring %0d", i, j, slot_flat[i]);
    end
  end

  // ------------------------------------------------------------------------
  // pbuf handshakes
  // ------------------------------------------------------------------------
  a_commit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid && !commit_ready && !commit_cancel |=> commit.valid && $stable(
      commit
  ))
  else $error("IN commit dropped or changed before ready, not withdrawn");

  a_release_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_release.valid |-> out_busy[out_release.ring])
  else $error("OUT release for ring %0d without busy", out_release.ring);

  for (genvar r = 0; r <= NumOut; r++) begin : g_out
    a_busy_from_pick :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid && grant_flat == flat_t'(NumIn + 1 + r) |=> out_busy[r])
    else $error("OUT ring %0d picked without raising busy", r);

    a_busy_after_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_release.valid && out_release.ring == ring_idx_t'(r) |=> out_busy[r])
    else $error("OUT ring %0d busy fell with its release", r);
  end

endmodule

bind mkv_dma mkv_dma_checker #(
    .NumIn (NumIn),
    .NumOut(NumOut)
) u_dma_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .obi_req         (dma_obi_req_o),
    .obi_rsp         (dma_obi_rsp_i),
    .commit          (dma_pbuf_in_commit_o),
    .commit_ready    (pbuf_dma_in_commit_ready_i),
    .commit_cancel   (commit_cancel),
    .out_release     (dma_pbuf_out_release_o),
    .out_busy        (dma_pbuf_out_busy_o),
    .grant_valid     (grant_valid),
    .grant_flat      (grant_flat),
    .slot_valid      (u_ctx.valid_q),
    .slot_flat       (u_ctx.slot_flat_q),
    .tag_push        (tag_push),
    .tag_full        (tag_full),
    .tag_count       (tag_count),
    .tag_pop         (u_obi.tag_pop),
    .rsp_valid       (u_obi.rsp_valid_q),
    .tx_skid_overflow(tx_skid_overflow)
);

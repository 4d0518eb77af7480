// DMA OBI manager: request generator over the slot table (one request per
// cycle, address + 4 per request), the held address phase, the in-order tag
// FIFO (<= 4 outstanding, reads and writes together) and the response stage.
module mkv_dma_obi
  import mkv_pkg::*;
  import mkv_dma_pkg::*;
#(
    localparam int unsigned TagCntW = $clog2(MaxOutst + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  job_t      [NumSlots-1:0] slots_i,
    input  slot_ptr_t                load_ptr_i,
    input  logic      [NumSlots-1:0] slot_dead_i,
    output slot_ptr_t                gen_ptr_o,
    output logic      [NumSlots-1:0] outst_zero_o,

    // Write data from the OUT feeder (req rises only with its data, DR-11)
    input  logic                wdata_valid_i,
    input  logic [ObiDataW-1:0] wdata_i,
    input  logic [  ObiBeW-1:0] wbe_i,
    output logic                wdata_pop_o,

    output obi_req_t obi_req_o,
    input  obi_rsp_t obi_rsp_i,

    // Response stage, one cycle after rvalid
    output logic                    rsp_valid_o,
    output logic     [ObiDataW-1:0] rsp_rdata_o,
    output logic                    rsp_err_o,
    output obi_tag_t                rsp_tag_o,

    // Tag FIFO status for the bound checker
    output logic               tag_push_o,
    output logic               tag_full_o,
    output logic [TagCntW-1:0] tag_count_o,
    output logic               active_o
);

  // Generator
  slot_ptr_t                            gen_ptr_q;
  slot_t                                gen_slot;
  logic                                 gen_act_q;
  logic                                 gen_in_q;
  logic      [ ReqCntW-1:0]             gen_left_q;
  logic      [ObiAddrW-3:0]             gen_word_q;
  logic                                 gen_first_q;
  logic                                 gen_last_q;
  logic      [         1:0]             gen_off_q;
  logic      [         1:0]             gen_end_q;
  job_t                                 gen_job;
  logic                                 gen_pending;
  logic                                 gen_start;
  logic                                 gen_skip;
  logic                                 gen_dead;
  logic                                 gen_issue;
  logic                                 gen_drop;
  logic                                 gen_step;
  logic                                 gen_done;

  // OBI request register and tag FIFO
  obi_req_t                             req_q;
  obi_tag_t                             req_tag_q;
  obi_tag_t                             issue_tag;
  logic                                 addr_free;
  logic                                 tag_push;
  logic                                 tag_pop;
  obi_tag_t                             tag_head;
  logic                                 tag_empty;
  logic                                 tag_full;
  logic      [ TagCntW-1:0]             tag_count;
  logic      [ TagCntW-1:0]             outst_next;
  logic                                 outst_ok;

  // Response stage
  logic                                 rsp_valid_q;
  logic      [ObiDataW-1:0]             rsp_rdata_q;
  logic                                 rsp_err_q;
  obi_tag_t                             rsp_tag_q;

  logic      [NumSlots-1:0][OutstW-1:0] outst_q;
  logic      [NumSlots-1:0]             outst_en;

  // ------------------------------------------------------------------------
  // Job start: take the next loaded slot; a job with no transfer is passed on
  // ------------------------------------------------------------------------
  assign gen_slot    = gen_ptr_q[SlotW-1:0];
  assign gen_job     = slots_i[gen_slot];
  assign gen_pending = ~gen_act_q & (gen_ptr_q != load_ptr_i);
  assign gen_skip    = gen_pending & (gen_job.n_obi == '0);
  assign gen_start   = gen_pending & (gen_job.n_obi != '0);
  assign gen_dead    = slot_dead_i[gen_slot];

  // ------------------------------------------------------------------------
  // Issue: address phase free (or granted now) and room for one more
  // transaction once this cycle's grant and response are counted.
  // ------------------------------------------------------------------------
  assign addr_free   = ~req_q.req | obi_rsp_i.gnt;
  assign tag_push    = req_q.req & obi_rsp_i.gnt;
  // A response with no transaction outstanding (one left over from before a reset of this
  // block alone) has no owner: it is dropped rather than popping an empty tag FIFO.
  assign tag_pop     = obi_rsp_i.rvalid & ~tag_empty;
  assign outst_next  = tag_count + TagCntW'(tag_push) - TagCntW'(tag_pop);
  assign outst_ok    = (outst_next < TagCntW'(MaxOutst));

  assign gen_issue   = gen_act_q & ~gen_dead & addr_free & outst_ok & (gen_in_q | wdata_valid_i);
  // A dead OUT job still takes its write data off the FIFO.
  assign gen_drop    = gen_act_q & gen_dead & ~gen_in_q & wdata_valid_i;
  assign gen_step    = gen_issue | gen_drop;
  assign gen_done    = (gen_act_q & gen_dead & gen_in_q) | (gen_step & gen_last_q);

  assign wdata_pop_o = (gen_issue & ~gen_in_q) | gen_drop;

  logic gen_ptr_en;
  assign gen_ptr_en = gen_skip | gen_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_ptr_q <= '0;
    end else if (gen_ptr_en) begin
      gen_ptr_q <= gen_ptr_q + 1'b1;
    end
  end

  logic gen_act_en;
  assign gen_act_en = gen_start | gen_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_act_q <= 1'b0;
    end else if (gen_act_en) begin
      gen_act_q <= gen_start;
    end
  end

  logic gen_en;
  assign gen_en = gen_start | gen_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_in_q    <= 1'b0;
      gen_left_q  <= '0;
      gen_word_q  <= '0;
      gen_first_q <= 1'b0;
      gen_last_q  <= 1'b0;
      gen_off_q   <= '0;
      gen_end_q   <= '0;
    end else if (gen_en) begin
      if (gen_start) begin
        gen_in_q    <= gen_job.dir_in;
        gen_left_q  <= gen_job.n_obi;
        gen_word_q  <= gen_job.addr[ObiAddrW-1:2];
        gen_first_q <= 1'b1;
        gen_last_q  <= (gen_job.n_obi == ReqCntW'(1));
        gen_off_q   <= gen_job.off;
        gen_end_q   <= gen_job.end_lane;
      end else begin
        gen_left_q  <= gen_left_q - 1'b1;
        gen_word_q  <= gen_word_q + 1'b1;
        gen_first_q <= 1'b0;
        gen_last_q  <= (gen_left_q == ReqCntW'(2));
      end
    end
  end

  // Per-word byte accounting for the IN packer.
  always_comb begin
    logic [2:0] top;
    issue_tag        = '0;
    issue_tag.slot   = gen_slot;
    issue_tag.dir_in = gen_in_q;
    issue_tag.first  = gen_first_q;
    issue_tag.last   = gen_last_q;
    issue_tag.drop   = gen_first_q ? gen_off_q : 2'd0;
    top              = gen_last_q ? 3'(gen_end_q) + 3'd1 : 3'd4;
    issue_tag.cnt    = top - 3'(issue_tag.drop);
  end

  // ------------------------------------------------------------------------
  // Address phase: req/addr/we/be/wdata held from req until gnt
  // ------------------------------------------------------------------------
  logic req_valid_en;
  assign req_valid_en = gen_issue | tag_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q.req <= 1'b0;
    end else if (req_valid_en) begin
      req_q.req <= gen_issue;
    end
  end

  logic req_en;
  assign req_en = gen_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q.addr  <= '0;
      req_q.we    <= 1'b0;
      req_q.be    <= '0;
      req_q.wdata <= '0;
      req_tag_q   <= '0;
    end else if (req_en) begin
      req_q.addr  <= {gen_word_q, 2'b00};
      req_q.we    <= ~gen_in_q;
      req_q.be    <= gen_in_q ? '1 : wbe_i;
      req_q.wdata <= gen_in_q ? '0 : wdata_i;
      req_tag_q   <= issue_tag;
    end
  end

  assign obi_req_o = req_q;

  mkv_dma_fifo #(
      .Width($bits(obi_tag_t)),
      .Depth(MaxOutst)
  ) u_tag_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (tag_push),
      .wdata_i(req_tag_q),
      .pop_i  (tag_pop),
      .rdata_o(tag_head),
      .empty_o(tag_empty),
      .full_o (tag_full),
      .count_o(tag_count)
  );

  // ------------------------------------------------------------------------
  // Response stage: every response is taken; the tag says whose it is
  // ------------------------------------------------------------------------
  logic rsp_valid_en;
  assign rsp_valid_en = tag_pop | rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_valid_en) begin
      rsp_valid_q <= tag_pop;
    end
  end

  logic rsp_en;
  assign rsp_en = tag_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_rdata_q <= '0;
      rsp_err_q   <= 1'b0;
      rsp_tag_q   <= '0;
    end else if (rsp_en) begin
      rsp_rdata_q <= obi_rsp_i.rdata;
      rsp_err_q   <= obi_rsp_i.err;
      rsp_tag_q   <= tag_head;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_rdata_o = rsp_rdata_q;
  assign rsp_err_o   = rsp_err_q;
  assign rsp_tag_o   = rsp_tag_q;

  // Per-slot transactions from issue to response: retire waits for zero.
  for (genvar s = 0; s < NumSlots; s++) begin : g_outst
    logic inc;
    logic dec;
    assign inc = gen_issue & (gen_slot == slot_t'(s));
    assign dec = rsp_valid_q & (rsp_tag_q.slot == slot_t'(s));
    assign outst_en[s] = inc ^ dec;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outst_q[s] <= '0;
      end else if (outst_en[s]) begin
        outst_q[s] <= inc ? outst_q[s] + 1'b1 : outst_q[s] - 1'b1;
      end
    end

    assign outst_zero_o[s] = (outst_q[s] == '0);
  end

  assign gen_ptr_o   = gen_ptr_q;
  assign tag_push_o  = tag_push;
  assign tag_full_o  = tag_full;
  assign tag_count_o = tag_count;
  assign active_o    = gen_act_q | (gen_ptr_q != load_ptr_i) | req_q.req | ~tag_empty |
                       rsp_valid_q;

  logic unused_job;
  assign unused_job = ^{gen_job.ring, gen_job.flat, gen_job.buf_idx, gen_job.len, gen_job.pid,
                        gen_job.first,
                        gen_job.addr[1:0], gen_job.n_q, gen_job.n_rx, gen_job.pbuf_start,
                        gen_job.new_done, gen_job.more, gen_job.zlp_owed, gen_job.grp_left,
                        gen_job.out_end, gen_job.out_short, gen_job.out_overrun};

endmodule

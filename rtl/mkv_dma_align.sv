// DMA aligner. IN: drops leading bytes of unaligned reads and packs the byte
// stream into 64-bit TX buffer words (last word zero-padded). OUT: reads the
// RX buffer ahead, rotates packet words onto memory byte lanes with byte
// enables and queues them in the write-data FIFO.
module mkv_dma_align
  import mkv_pkg::*;
  import mkv_dma_pkg::*;
#(
    localparam int unsigned WfDepth = 4,  // write data queued ahead of the OBI port
    localparam int unsigned RxDepth = 2   // RX buffer words read ahead
) (
    input logic clk_i,
    input logic rst_ni,

    input job_t      [NumSlots-1:0] slots_i,
    input slot_ptr_t                load_ptr_i,
    input logic      [NumSlots-1:0] slot_dead_i,

    // IN: read responses to the TX buffer
    input  logic                    rsp_valid_i,
    input  logic     [ObiDataW-1:0] rsp_rdata_i,
    input  logic                    rsp_err_i,
    input  obi_tag_t                rsp_tag_i,
    output ram_wr_t                 tx_wr_o,
    output logic                    tx_busy_o,
    output logic                    tx_skid_overflow_o,

    // OUT: RX buffer reads to the write-data FIFO
    output ram_rd_t                   rx_rd_o,
    input  pbuf_word_t                rx_rdata_i,
    output logic                      wdata_valid_o,
    output logic       [ObiDataW-1:0] wdata_o,
    output logic       [  ObiBeW-1:0] wbe_o,
    input  logic                      wdata_pop_i,
    output logic                      active_o
);

  localparam int unsigned WfW = ObiDataW + ObiBeW;
  localparam int unsigned RxCntW = $clog2(RxDepth + 1);

  // Word address step inside the buffer's RAM (EP0 select bit untouched).
  function automatic pbuf_addr_t step_word(pbuf_addr_t addr, logic [1:0] words);
    return {addr[PbufAddrW-1], addr[PbufAddrW-2:0] + (PbufAddrW - 1)'(words)};
  endfunction

  // ==========================================================================
  // IN packer
  // ==========================================================================
  logic                            pk_live;
  logic       [      ObiDataW-1:0] pk_shifted;
  logic       [      ObiDataW-1:0] pk_bytes_in;
  logic       [               2:0] pk_base_cnt;
  logic       [         WordW-1:0] pk_base_bytes;
  logic       [WordW+ObiDataW-1:0] pk_acc;
  logic       [               3:0] pk_total;
  logic                            pk_full;
  logic       [               2:0] pk_rem_cnt;
  logic       [         WordW-1:0] pk_rest;
  logic       [         WordW-1:0] pk_bytes_q;
  logic       [               2:0] pk_cnt_q;
  pbuf_addr_t                      pk_addr_q;
  pbuf_addr_t                      pk_addr0;
  pbuf_addr_t                      pk_addr1;
  pbuf_addr_t                      pk_addr2;
  ram_wr_t                         emit0;
  ram_wr_t                         emit1;
  ram_wr_t                         tx_out_d;
  ram_wr_t                         tx_out_q;
  ram_wr_t                         skid_d;
  ram_wr_t                         skid_q;

  assign pk_live = rsp_valid_i & rsp_tag_i.dir_in & ~rsp_err_i & ~slot_dead_i[rsp_tag_i.slot];

  // Packet bytes of this word, low-justified, the rest zero.
  always_comb begin
    pk_shifted = rsp_rdata_i >> (8 * rsp_tag_i.drop);
    for (int unsigned b = 0; b < ObiBeW; b++) begin
      pk_bytes_in[8*b+:8] = (3'(b) < rsp_tag_i.cnt) ? pk_shifted[8*b+:8] : 8'h00;
    end
  end

  assign pk_base_cnt = rsp_tag_i.first ? 3'd0 : pk_cnt_q;
  assign pk_base_bytes = rsp_tag_i.first ? '0 : pk_bytes_q;
  assign pk_acc        = {{ObiDataW{1'b0}}, pk_base_bytes} |
                         ((WordW + ObiDataW)'(pk_bytes_in) << (8 * pk_base_cnt));
  assign pk_total = 4'(pk_base_cnt) + 4'(rsp_tag_i.cnt);
  assign pk_full = pk_total[3];  // eight bytes gathered
  assign pk_rem_cnt = pk_total[2:0];  // bytes left over, with or without a full word
  assign pk_rest = pk_full ? WordW'(pk_acc[WordW+:ObiDataW]) : pk_acc[WordW-1:0];

  assign pk_addr0 = rsp_tag_i.first ? slots_i[rsp_tag_i.slot].pbuf_start : pk_addr_q;
  assign pk_addr1 = step_word(pk_addr0, 2'd1);
  assign pk_addr2 = step_word(pk_addr0, 2'd2);

  // A full word goes out; on the job's last word so does any remainder, which
  // can make two words from one response.
  always_comb begin
    emit0       = '0;
    emit1       = '0;
    emit0.addr  = pk_addr0;
    emit1.addr  = pk_addr1;
    emit0.data  = pk_full ? pk_acc[WordW-1:0] : pk_rest;
    emit1.data  = pk_rest;
    emit0.valid = pk_live & (pk_full | (rsp_tag_i.last & (pk_rem_cnt != '0)));
    emit1.valid = pk_live & pk_full & rsp_tag_i.last & (pk_rem_cnt != '0);
  end

  logic pk_en;
  assign pk_en = pk_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_bytes_q <= '0;
      pk_cnt_q   <= '0;
      pk_addr_q  <= '0;
    end else if (pk_en) begin
      pk_bytes_q <= pk_rest;
      pk_cnt_q   <= pk_rem_cnt;
      pk_addr_q  <= emit1.valid ? pk_addr2 : (emit0.valid ? pk_addr1 : pk_addr0);
    end
  end

  // TX write register with a one-word skid for the double emission. The skid
  // drains before the next double: a job's first response never emits twice.
  always_comb begin
    tx_out_d = '0;
    skid_d   = '0;
    if (skid_q.valid) begin
      tx_out_d = skid_q;
      skid_d   = emit0;
    end else if (emit0.valid) begin
      tx_out_d = emit0;
      skid_d   = emit1;
    end
  end

  assign tx_skid_overflow_o = skid_q.valid & emit1.valid;

  logic tx_out_valid_en;
  assign tx_out_valid_en = tx_out_d.valid | tx_out_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_out_q.valid <= 1'b0;
    end else if (tx_out_valid_en) begin
      tx_out_q.valid <= tx_out_d.valid;
    end
  end

  logic tx_out_en;
  assign tx_out_en = tx_out_d.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_out_q.addr <= '0;
      tx_out_q.data <= '0;
    end else if (tx_out_en) begin
      tx_out_q.addr <= tx_out_d.addr;
      tx_out_q.data <= tx_out_d.data;
    end
  end

  logic skid_valid_en;
  assign skid_valid_en = skid_d.valid | skid_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_q.valid <= 1'b0;
    end else if (skid_valid_en) begin
      skid_q.valid <= skid_d.valid;
    end
  end

  logic skid_en;
  assign skid_en = skid_d.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_q.addr <= '0;
      skid_q.data <= '0;
    end else if (skid_en) begin
      skid_q.addr <= skid_d.addr;
      skid_q.data <= skid_d.data;
    end
  end

  assign tx_wr_o   = tx_out_q;
  // Retire holds the commit until the job's last word has left for the RAM.
  assign tx_busy_o = tx_out_q.valid | skid_q.valid;

  // ==========================================================================
  // OUT feeder
  // ==========================================================================
  slot_ptr_t                 fd_ptr_q;
  slot_t                     fd_slot;
  job_t                      fd_job;
  logic                      fd_pending;
  logic                      fd_skip;
  logic                      fd_start;
  logic                      fd_act_q;
  logic                      fd_done;
  logic       [WordCntW-1:0] rd_left_q;
  pbuf_addr_t                rd_addr_q;
  logic       [ ReqCntW-1:0] wr_left_q;
  logic       [   QCntW-1:0] q_left_q;
  logic                      half_q;
  logic                      first_q;
  logic       [         1:0] off_q;
  logic       [         1:0] end_q;
  logic       [ObiDataW-1:0] prev_q;
  ram_rd_t                   rd_q;
  logic                      rd_v1_q;
  logic                      rd_v2_q;
  logic                      rd_issue;
  logic       [  RxCntW+1:0] rd_inflight;

  logic                      rxf_pop;
  pbuf_word_t                rxf_head;
  logic                      rxf_empty;
  logic                      rxf_full;
  logic       [  RxCntW-1:0] rxf_count;

  logic                      rot_go;
  logic                      q_need;
  logic       [ObiDataW-1:0] q_cur;
  logic       [ObiDataW-1:0] rot_data;
  logic       [  ObiBeW-1:0] rot_be;

  logic                      wf_full;
  logic                      wf_empty;
  logic       [     WfW-1:0] wf_head;

  assign fd_slot = fd_ptr_q[SlotW-1:0];
  assign fd_job = slots_i[fd_slot];
  assign fd_pending = ~fd_act_q & (fd_ptr_q != load_ptr_i);
  assign fd_skip = fd_pending & (fd_job.dir_in | (fd_job.n_obi == '0));
  assign fd_start = fd_pending & ~fd_job.dir_in & (fd_job.n_obi != '0);

  // Reads that have left but not yet landed in the RX FIFO.
  assign rd_inflight = (RxCntW + 2)'(rd_q.valid) + (RxCntW + 2)'(rd_v1_q) + (RxCntW + 2)'(rd_v2_q);
  assign rd_issue    = fd_act_q & (rd_left_q != '0) &
                       ((rd_inflight + (RxCntW + 2)'(rxf_count)) < (RxCntW + 2)'(RxDepth));

  // Every OUT job is fed in full, also when aborted: the request generator
  // drops the words of a dead job, so the FIFO stays in step with it.
  assign q_need = (q_left_q != '0);
  assign q_cur = !q_need ? '0 : (half_q ? rxf_head[WordW-1:ObiDataW] : rxf_head[ObiDataW-1:0]);
  assign rot_go = fd_act_q & ~wf_full & (~q_need | ~rxf_empty);
  assign rxf_pop = rot_go & q_need & (half_q | (q_left_q == QCntW'(1)));
  assign fd_done = rot_go & (wr_left_q == ReqCntW'(1));

  // Memory lane l takes packet byte 4i + l - off: the top of the previous
  // packet word fills the lanes below off.
  always_comb begin
    rot_data = ObiDataW'({q_cur, prev_q} >> (8 * (3'd4 - 3'(off_q))));
    rot_be   = first_q ? (4'hF << off_q) : 4'hF;
    if (wr_left_q == ReqCntW'(1)) begin
      rot_be &= (4'hF >> (2'd3 - end_q));
    end
  end

  logic fd_ptr_en;
  assign fd_ptr_en = fd_skip | fd_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fd_ptr_q <= '0;
    end else if (fd_ptr_en) begin
      fd_ptr_q <= fd_ptr_q + 1'b1;
    end
  end

  logic fd_act_en;
  assign fd_act_en = fd_start | fd_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fd_act_q <= 1'b0;
    end else if (fd_act_en) begin
      fd_act_q <= fd_start;
    end
  end

  logic rd_ptr_en;
  assign rd_ptr_en = fd_start | rd_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_left_q <= '0;
      rd_addr_q <= '0;
    end else if (rd_ptr_en) begin
      if (fd_start) begin
        rd_left_q <= fd_job.n_rx;
        rd_addr_q <= fd_job.pbuf_start;
      end else begin
        rd_left_q <= rd_left_q - 1'b1;
        rd_addr_q <= step_word(rd_addr_q, 2'd1);
      end
    end
  end

  logic rot_en;
  assign rot_en = fd_start | rot_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_left_q <= '0;
      q_left_q  <= '0;
      half_q    <= 1'b0;
      first_q   <= 1'b0;
      off_q     <= '0;
      end_q     <= '0;
      prev_q    <= '0;
    end else if (rot_en) begin
      if (fd_start) begin
        wr_left_q <= fd_job.n_obi;
        q_left_q  <= fd_job.n_q;
        half_q    <= 1'b0;
        first_q   <= 1'b1;
        off_q     <= fd_job.off;
        end_q     <= fd_job.end_lane;
        prev_q    <= '0;
      end else begin
        wr_left_q <= wr_left_q - 1'b1;
        q_left_q  <= q_need ? q_left_q - 1'b1 : q_left_q;
        half_q    <= q_need ? ~half_q : half_q;
        first_q   <= 1'b0;
        prev_q    <= q_cur;
      end
    end
  end

  // RX read: address out now, data RamRdLat (2) cycles later.
  logic rd_valid_en;
  assign rd_valid_en = rd_issue | rd_q.valid | rd_v1_q | rd_v2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.valid <= 1'b0;
      rd_v1_q    <= 1'b0;
      rd_v2_q    <= 1'b0;
    end else if (rd_valid_en) begin
      rd_q.valid <= rd_issue;
      rd_v1_q    <= rd_q.valid;
      rd_v2_q    <= rd_v1_q;
    end
  end

  logic rd_req_en;
  assign rd_req_en = rd_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.addr <= '0;
    end else if (rd_req_en) begin
      rd_q.addr <= rd_addr_q;
    end
  end

  assign rx_rd_o = rd_q;

  mkv_dma_fifo #(
      .Width(WordW),
      .Depth(RxDepth)
  ) u_rx_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rd_v2_q),
      .wdata_i(rx_rdata_i),
      .pop_i  (rxf_pop),
      .rdata_o(rxf_head),
      .empty_o(rxf_empty),
      .full_o (rxf_full),
      .count_o(rxf_count)
  );

  mkv_dma_fifo #(
      .Width(WfW),
      .Depth(WfDepth)
  ) u_wdata_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rot_go),
      .wdata_i({rot_be, rot_data}),
      .pop_i  (wdata_pop_i),
      .rdata_o(wf_head),
      .empty_o(wf_empty),
      .full_o (wf_full),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, full/empty suffice
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign wdata_valid_o = ~wf_empty;
  assign wdata_o = wf_head[ObiDataW-1:0];
  assign wbe_o = wf_head[WfW-1:ObiDataW];

  assign active_o = tx_out_q.valid | skid_q.valid | fd_act_q | (fd_ptr_q != load_ptr_i) |
                    rd_q.valid | rd_v1_q | rd_v2_q | ~rxf_empty | ~wf_empty;

  logic unused_align;
  assign unused_align = ^{rxf_full, fd_job.ring, fd_job.flat, fd_job.buf_idx, fd_job.len,
                          fd_job.pid, fd_job.first, fd_job.addr, fd_job.new_done, fd_job.more,
                          fd_job.zlp_owed, fd_job.grp_left, fd_job.out_end, fd_job.out_short,
                          fd_job.out_overrun};

endmodule

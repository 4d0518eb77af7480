// Checker for mkv_dma_obi's tag FIFO (architecture section 5): <= 4 outstanding, response
// stage results in grant order with their own tag, err and data, exact per-slot counts.
// Immediate form under FORMAL (sby), concurrent SVA otherwise.
module mkv_dma_tag_checker
  import mkv_pkg::*;
  import mkv_dma_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input obi_req_t                     obi_req_o,
    input obi_rsp_t                     obi_rsp_i,
    input obi_tag_t                     req_tag_q,    // tag of the presented request
    input logic                         rsp_valid_o,
    input logic          [ObiDataW-1:0] rsp_rdata_o,
    input logic                         rsp_err_o,
    input obi_tag_t                     rsp_tag_o,
    input logic          [NumSlots-1:0] outst_zero_o,
    input logic [$clog2(MaxOutst+1)-1:0] tag_count_o
);

  localparam int unsigned CountW = $clog2(MaxOutst + 1);
  localparam int unsigned IdxW = $clog2(MaxOutst);

  // Shadow queue of granted transactions' tags, in grant order.
  obi_tag_t    [MaxOutst-1:0] queue_q;
  logic        [  CountW-1:0] count_q;
  logic        [    IdxW-1:0] head_q;
  logic                       grant;
  logic                       answer;
  logic                       exp_valid_q;
  obi_tag_t                   exp_tag_q;
  logic                       exp_err_q;
  logic        [ObiDataW-1:0] exp_rdata_q;
  logic        [NumSlots-1:0] ref_zero;     // per slot: nothing issued and unanswered
  logic [NumSlots-1:0][OutstW-1:0] ref_count;  // per slot: issued and unanswered

  assign grant  = obi_req_o.req & obi_rsp_i.gnt;
  assign answer = obi_rsp_i.rvalid & (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
    end else begin
      count_q <= count_q + CountW'(grant) - CountW'(answer);
      head_q  <= head_q + IdxW'(answer);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
    end else if (grant) begin
      queue_q[head_q+IdxW'(count_q)] <= req_tag_q;  // tail; a pop this cycle moves only the head
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_valid_q <= 1'b0;
      exp_tag_q   <= '0;
      exp_err_q   <= 1'b0;
      exp_rdata_q <= '0;
    end else begin
      exp_valid_q <= answer;
      if (answer) begin
        exp_tag_q   <= queue_q[head_q];
        exp_err_q   <= obi_rsp_i.err;
        exp_rdata_q <= obi_rsp_i.rdata;
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic [MaxOutst-1:0] in_queue;
    for (genvar i = 0; i < MaxOutst; i++) begin : g_entry
      // entry i of the queue, counted from the head
      assign in_queue[i] = (CountW'(i) < count_q) &
                           (queue_q[head_q+IdxW'(i)].slot == slot_t'(s));
    end
    assign ref_count[s] = OutstW'(obi_req_o.req & (req_tag_q.slot == slot_t'(s))) +
                          OutstW'($countones(in_queue)) +
                          OutstW'(rsp_valid_o & (rsp_tag_o.slot == slot_t'(s)));
    assign ref_zero[s]  = (ref_count[s] == '0);
  end

  logic outst_ok;
  logic count_ok;
  logic dir_ok;
  logic rsp_ok;
  logic slot_ok;

  assign outst_ok = (count_q + CountW'(obi_req_o.req) <= CountW'(MaxOutst)) &
                    (count_q <= CountW'(MaxOutst));
  assign count_ok = (tag_count_o == count_q);
  assign dir_ok   = ~obi_req_o.req | (req_tag_q.dir_in == ~obi_req_o.we);
  assign rsp_ok   = (rsp_valid_o == exp_valid_q) &
                    (~rsp_valid_o | ((rsp_tag_o == exp_tag_q) & (rsp_err_o == exp_err_q) &
                                     (rsp_rdata_o == exp_rdata_q)));
  assign slot_ok  = (outst_zero_o == ref_zero);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      tag_outst_le4 : assert (outst_ok);
      tag_count_match : assert (count_ok);
      tag_dir_match : assert (dir_ok);
      tag_rsp_in_order : assert (rsp_ok);
      tag_slot_outst : assert (slot_ok);
    end
  end
`else
  tag_outst_le4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outst_ok)
  else begin
    $display("TEST FAILED: %m: dma OBI more than %0d outstanding", MaxOutst);
    $fatal(1, "dma tags");
  end

  tag_count_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok)
  else begin
    $display("TEST FAILED: %m: dma tag FIFO count %0d, outstanding %0d", tag_count_o, count_q);
    $fatal(1, "dma tags");
  end

  tag_dir_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dir_ok)
  else begin
    $display("TEST FAILED: %m: dma request tag direction differs from we");
    $fatal(1, "dma tags");
  end

  tag_rsp_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ok)
  else begin
    $display("TEST FAILED: %m: dma response stage not the oldest granted transaction's");
    $fatal(1, "dma tags");
  end

  tag_slot_outst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok)
  else begin
    $display("TEST FAILED: %m: dma per-slot outstanding %b, expected zero %b", outst_zero_o,
             ref_zero);
    $fatal(1, "dma tags");
  end
`endif

endmodule

bind mkv_dma_obi mkv_dma_tag_checker u_dma_tag_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .obi_req_o   (obi_req_o),
    .obi_rsp_i   (obi_rsp_i),
    .req_tag_q   (req_tag_q),
    .rsp_valid_o (rsp_valid_o),
    .rsp_rdata_o (rsp_rdata_o),
    .rsp_err_o   (rsp_err_o),
    .rsp_tag_o   (rsp_tag_o),
    .outst_zero_o(outst_zero_o),
    .tag_count_o (tag_count_o)
);

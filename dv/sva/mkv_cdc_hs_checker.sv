// Checker for mkv_cdc_hs: every accepted source word is delivered exactly once, in order,
// and the word is stable while it crosses. Immediate form under FORMAL (sby, every solver
// step), concurrent SVA otherwise; a violation prints TEST FAILED and stops the run.
module mkv_cdc_hs_checker #(
    parameter int unsigned Width = 8
) (
    input logic             src_clk_i,
    input logic             src_rst_ni,
    input logic             src_valid_i,
    input logic             src_ready_o,
    input logic [Width-1:0] src_data_i,
    input logic             dst_clk_i,
    input logic             dst_rst_ni,
    input logic             dst_valid_o,
    input logic             dst_ready_i,
    input logic [Width-1:0] dst_data_o
);

  // Words accepted by the source and by the destination, mod 4 (at most one in flight),
  // and the word last accepted by the source.
  logic [1:0]       src_count_q;
  logic [1:0]       dst_count_q;
  logic [Width-1:0] sent_word_q;
  logic [1:0]       in_flight;
  logic             src_accept;
  logic             dst_accept;

  assign src_accept = src_valid_i & src_ready_o;
  assign dst_accept = dst_valid_o & dst_ready_i;
  assign in_flight  = src_count_q - dst_count_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_count_q <= '0;
    end else if (src_accept) begin
      src_count_q <= src_count_q + 1'b1;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      sent_word_q <= '0;
    end else if (src_accept) begin
      sent_word_q <= src_data_i;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_count_q <= '0;
    end else if (dst_accept) begin
      dst_count_q <= dst_count_q + 1'b1;
    end
  end

`ifdef FORMAL
  // Checked at every step of the solver clock, between the two clocks' edges too.
  always_comb begin
    if (src_rst_ni && dst_rst_ni) begin
      cdc_at_most_one : assert (in_flight <= 2'd1);
      cdc_valid_owed : assert (!dst_valid_o || in_flight == 2'd1);
      cdc_ready_idle : assert (!src_ready_o || in_flight == 2'd0);
      cdc_word_held : assert (!dst_valid_o || dst_data_o == sent_word_q);
    end
  end
`else
  cdc_at_most_one :
  assert property (@(posedge dst_clk_i) disable iff (!src_rst_ni || !dst_rst_ni)
                   in_flight <= 2'd1)
  else begin
    $display("TEST FAILED: %m: mkv_cdc_hs delivered a word twice or lost one");
    $fatal(1, "cdc handshake");
  end

  cdc_valid_owed :
  assert property (@(posedge dst_clk_i) disable iff (!src_rst_ni || !dst_rst_ni)
                   dst_valid_o |-> in_flight == 2'd1)
  else begin
    $display("TEST FAILED: %m: mkv_cdc_hs destination valid with no word in flight");
    $fatal(1, "cdc handshake");
  end

  cdc_ready_idle :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !dst_rst_ni)
                   src_ready_o |-> in_flight == 2'd0)
  else begin
    $display("TEST FAILED: %m: mkv_cdc_hs source ready before its word was taken");
    $fatal(1, "cdc handshake");
  end

  cdc_word_held :
  assert property (@(posedge dst_clk_i) disable iff (!src_rst_ni || !dst_rst_ni)
                   dst_valid_o |-> dst_data_o == sent_word_q)
  else begin
    $display("TEST FAILED: %m: mkv_cdc_hs word changed while crossing");
    $fatal(1, "cdc handshake");
  end
`endif

endmodule

bind mkv_cdc_hs mkv_cdc_hs_checker #(
    .Width($bits(data_t))
) u_cdc_hs_checker (
    .src_clk_i  (src_clk_i),
    .src_rst_ni (src_rst_ni),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .src_data_i (src_data_i),
    .dst_clk_i  (dst_clk_i),
    .dst_rst_ni (dst_rst_ni),
    .dst_valid_o(dst_valid_o),
    .dst_ready_i(dst_ready_i),
    .dst_data_o (dst_data_o)
);

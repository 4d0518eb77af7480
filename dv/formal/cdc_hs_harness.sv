// Formal harness for mkv_cdc_hs: two free-running clocks (free inputs under multiclock),
// reset at the first step only, free valid and ready; the source sends its own accept
// count as data, so the destination must see 0, 1, 2, ... with none missing or repeated.
module cdc_hs_harness (
    input logic src_clk_i,
    input logic dst_clk_i,
    input logic src_valid_i,
    input logic dst_ready_i,
    input logic rst_ni
);

  typedef logic [7:0] word_t;

  logic  init;
  logic  src_ready;
  logic  dst_valid;
  word_t dst_data;
  word_t src_seq_q;  // words accepted by the source
  word_t dst_seq_q;  // words accepted by the destination

  mkv_formal_init u_init (.init_o(init));

  always_comb begin
    assume (rst_ni == !init);
  end

  mkv_cdc_hs #(
      .data_t(word_t)
  ) u_dut (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready),
      .src_data_i (src_seq_q),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready_i),
      .dst_data_o (dst_data)
  );

  always_ff @(posedge src_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_seq_q <= '0;
    end else if (src_valid_i && src_ready) begin
      src_seq_q <= src_seq_q + 1'b1;
    end
  end

  always_ff @(posedge dst_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_seq_q <= '0;
    end else if (dst_valid && dst_ready_i) begin
      dst_seq_q <= dst_seq_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // The word on offer is the next one in the sequence, and it is on offer only
      // while the source has sent exactly one more than the destination took.
      seq_next_word : assert (!dst_valid || dst_data == dst_seq_q);
      seq_one_ahead : assert (!dst_valid || src_seq_q == dst_seq_q + 1'b1);
      seq_no_loss : assert (src_seq_q == dst_seq_q || src_seq_q == dst_seq_q + 1'b1);
      seq_ready_idle : assert (!src_ready || src_seq_q == dst_seq_q);
    end
  end

  // Reachability: three words delivered, and a word offered while the source is busy.
  always_comb begin
    if (rst_ni) begin
      cov_three_words : cover (dst_seq_q == 8'd3);
      cov_offer : cover (dst_valid && !dst_ready_i && src_valid_i);
    end
  end

endmodule

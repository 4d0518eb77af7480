// Small first-word-fall-through FIFO in flops for the DMA engine's tag,
// RX-word and write-data queues.
module mkv_dma_fifo #(
    parameter  int unsigned Width = 8,
    parameter  int unsigned Depth = 4,
    localparam int unsigned IdxW  = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             pop_i,
    output logic [Width-1:0] rdata_o,
    output logic             empty_o,
    output logic             full_o,
    output logic [ CntW-1:0] count_o
);

  logic [Width-1:0] mem_q    [Depth];
  logic [ IdxW-1:0] wr_idx_q;
  logic [ IdxW-1:0] rd_idx_q;
  logic [ CntW-1:0] count_q;
  logic             push;
  logic             pop;

  // Pushing into a full or popping an empty FIFO is a caller error (checked
  // in dv/sva); guard here so the pointers stay consistent regardless.
  assign push = push_i & ~full_o;
  assign pop  = pop_i & ~empty_o;

  function automatic logic [IdxW-1:0] next_idx(logic [IdxW-1:0] idx);
    return (idx == IdxW'(Depth - 1)) ? '0 : idx + 1'b1;
  endfunction

  logic wr_idx_en;
  assign wr_idx_en = push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_idx_q <= '0;
    end else if (wr_idx_en) begin
      wr_idx_q <= next_idx(wr_idx_q);
    end
  end

  logic rd_idx_en;
  assign rd_idx_en = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idx_q <= '0;
    end else if (rd_idx_en) begin
      rd_idx_q <= next_idx(rd_idx_q);
    end
  end

  logic count_en;
  assign count_en = push ^ pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Storage is reset too: tag entries carry control (slot, first/last, byte counts).
  logic mem_en;
  assign mem_en = push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q <= '{default: '0};
    end else if (mem_en) begin
      mem_q[wr_idx_q] <= wdata_i;
    end
  end

  assign rdata_o = mem_q[rd_idx_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CntW'(Depth));
  assign count_o = count_q;

endmodule

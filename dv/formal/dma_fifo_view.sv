// Formal-only view of mkv_dma_fifo's storage as one packed vector, bound into the FIFO
// so that the dma harness can state its induction invariants on the entries.
module dma_fifo_view #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input logic [Width-1:0] mem_q[Depth]
);
  logic [Depth-1:0][Width-1:0] entries;
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    assign entries[i] = mem_q[i];
  end
endmodule

bind mkv_dma_fifo dma_fifo_view #(
    .Width(Width),
    .Depth(Depth)
) u_view (
    .mem_q(mem_q)
);

// Formal model of mkv_sync with metastability: at each clock edge the first flop may
// take the value its input had at the previous edge instead of the current one, so a
// change crosses in 2 or 3 cycles and the bits of a Gray count may land a cycle apart.
module mkv_sync #(
    parameter bit ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic async_i,
    output logic sync_o
);

  logic prev_q;
  logic meta_q;
  logic sync_q;
  logic take_old;

  mkv_formal_any u_any (.any_o(take_old));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_q <= ResetValue;
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      prev_q <= async_i;
      meta_q <= take_old ? prev_q : async_i;
      sync_q <= meta_q;
    end
  end

  assign sync_o = sync_q;

endmodule

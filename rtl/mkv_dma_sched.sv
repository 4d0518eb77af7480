// DMA job picker: periodic rings (iso, interrupt) before bulk and control,
// round robin within each class, at most one pick per cycle (one-hot grant).
module mkv_dma_sched
  import mkv_dma_pkg::*;
#(
    parameter int unsigned NumRings = 18
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 en_i,           // a slot is free and picks are allowed
    input  logic  [NumRings-1:0] req_i,          // ring eligible for a job
    input  logic  [NumRings-1:0] periodic_i,
    output logic  [NumRings-1:0] grant_o,
    output logic                 grant_valid_o,
    output flat_t                grant_flat_o
);

  logic [NumRings-1:0] req_per;
  logic [NumRings-1:0] req_aper;
  logic [NumRings-1:0] mask_per_q;  // rings after the last periodic grant
  logic [NumRings-1:0] mask_aper_q;  // rings after the last bulk/control grant
  logic [NumRings-1:0] grant_per;
  logic [NumRings-1:0] grant_aper;
  logic [NumRings-1:0] grant;
  logic                pick_per;
  logic                pick_aper;

  // Lowest set bit, one-hot.
  function automatic logic [NumRings-1:0] first_one(logic [NumRings-1:0] vec);
    logic [NumRings-1:0] below;
    below[0] = 1'b0;
    for (int unsigned i = 1; i < NumRings; i++) begin
      below[i] = below[i-1] | vec[i-1];
    end
    return vec & ~below;
  endfunction

  // Thermometer of the bits above a one-hot vector: the next round-robin mask.
  function automatic logic [NumRings-1:0] above(logic [NumRings-1:0] onehot);
    logic [NumRings-1:0] therm;
    therm[0] = 1'b0;
    for (int unsigned i = 1; i < NumRings; i++) begin
      therm[i] = therm[i-1] | onehot[i-1];
    end
    return therm;
  endfunction

  function automatic logic [NumRings-1:0] rr_pick(logic [NumRings-1:0] req,
                                                  logic [NumRings-1:0] mask);
    logic [NumRings-1:0] masked;
    masked = req & mask;
    return (masked != '0) ? first_one(masked) : first_one(req);
  endfunction

  assign req_per    = en_i ? (req_i & periodic_i) : '0;
  assign req_aper   = en_i ? (req_i & ~periodic_i) : '0;
  assign grant_per  = rr_pick(req_per, mask_per_q);
  assign grant_aper = rr_pick(req_aper, mask_aper_q);
  assign pick_per   = (req_per != '0);
  assign pick_aper  = ~pick_per & (req_aper != '0);
  assign grant      = pick_per ? grant_per : grant_aper;

  logic mask_per_en;
  assign mask_per_en = pick_per;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_per_q <= '0;
    end else if (mask_per_en) begin
      mask_per_q <= above(grant_per);
    end
  end

  logic mask_aper_en;
  assign mask_aper_en = pick_aper;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_aper_q <= '0;
    end else if (mask_aper_en) begin
      mask_aper_q <= above(grant_aper);
    end
  end

  always_comb begin
    grant_flat_o = '0;
    for (int unsigned i = 0; i < NumRings; i++) begin
      grant_flat_o |= grant[i] ? flat_t'(i) : '0;
    end
  end

  assign grant_o       = grant;
  assign grant_valid_o = pick_per | pick_aper;

endmodule

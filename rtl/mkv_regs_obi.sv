// OBI subordinate front end of the register block: one access at a time, a
// registered decode stage (s1) and a registered response; accesses forwarded
// to dma answer one cycle later, after dma's read data.
module mkv_regs_obi
  import mkv_pkg::*;
  import mkv_regs_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  obi_req_t reg_obi_req_i,
    output obi_rsp_t reg_obi_rsp_o,

    // Decode stage: the granted access, valid for exactly one cycle
    output logic      obi_acc_valid_s1_o,
    output reg_off_t  obi_acc_off_s1_o,    // word-aligned offset in the window
    output logic      obi_acc_we_s1_o,
    output reg_be_t   obi_acc_be_s1_o,
    output reg_data_t obi_acc_wdata_s1_o,
    input  logic      acc_obi_err_s1_i,    // no register at the offset
    input  reg_data_t acc_obi_rdata_s1_i,  // read data, 0 on writes
    input  logic      acc_obi_fwd_s1_i,    // forwarded to dma: wait for its read data
    input  reg_data_t dma_regs_rdata_i,

    input  logic lpm_regs_stop_i,  // lpm_aon closes the port before sys_clk may stop
    output logic obi_busy_o        // granted, response not yet given (access wake, DR-3)
);

  logic      acc_take;
  logic      gnt_q;
  logic      busy_q;
  logic      acc_valid_q;
  reg_off_t  acc_off_q;
  logic      acc_we_q;
  reg_be_t   acc_be_q;
  reg_data_t acc_wdata_q;
  logic      fwd_wait_q;
  logic      rsp_valid_d;
  logic      rsp_valid_q;
  logic      rsp_err_q;
  logic      rsp_data_en;
  reg_data_t rsp_rdata_d;
  reg_data_t rsp_rdata_q;
  logic      addr_unused;

  // gnt is a flop, raised for one cycle on a sys_clk edge that saw req with nothing
  // in flight: a stopped sys_clk never shows gnt to a manager whose clock still runs
  // (access wake raises the clock first). No grant while lpm_aon closes the port, so the
  // last sys_clk edge before a stop cannot raise a gnt that nobody answers.
  assign acc_take = reg_obi_req_i.req & gnt_q;

  logic gnt_en;
  assign gnt_en = reg_obi_req_i.req | gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q <= 1'b0;
    end else if (gnt_en) begin
      gnt_q <= reg_obi_req_i.req & ~gnt_q & ~busy_q & ~lpm_regs_stop_i;
    end
  end

  logic busy_en;
  assign busy_en = acc_take | rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (busy_en) begin
      busy_q <= acc_take;
    end
  end

  logic acc_valid_en;
  assign acc_valid_en = acc_take | acc_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
    end else if (acc_valid_en) begin
      acc_valid_q <= acc_take;
    end
  end

  logic acc_en;
  assign acc_en = acc_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_off_q   <= '0;
      acc_we_q    <= 1'b0;
      acc_be_q    <= '0;
      acc_wdata_q <= '0;
    end else if (acc_en) begin
      acc_off_q   <= {reg_obi_req_i.addr[RegAddrW-1:2], 2'b00};
      acc_we_q    <= reg_obi_req_i.we;
      acc_be_q    <= reg_obi_req_i.be;
      acc_wdata_q <= reg_obi_req_i.wdata;
    end
  end

  // Upper address bits select the block outside; byte offset within a word is
  // covered by be.
  assign addr_unused = ^{reg_obi_req_i.addr[ObiAddrW-1:RegAddrW], reg_obi_req_i.addr[1:0]};

  // dma answers the cycle after its req, which is the decode stage.
  logic fwd_wait_en;
  assign fwd_wait_en = acc_valid_q | fwd_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_wait_q <= 1'b0;
    end else if (fwd_wait_en) begin
      fwd_wait_q <= acc_valid_q & acc_obi_fwd_s1_i;
    end
  end

  assign rsp_valid_d = (acc_valid_q & ~acc_obi_fwd_s1_i) | fwd_wait_q;
  assign rsp_data_en = rsp_valid_d;

  always_comb begin
    rsp_rdata_d = acc_obi_rdata_s1_i;
    if (fwd_wait_q) begin
      rsp_rdata_d = acc_we_q ? '0 : dma_regs_rdata_i;
    end
  end

  logic rsp_valid_en;
  assign rsp_valid_en = rsp_valid_d | rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_valid_en) begin
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else if (rsp_data_en) begin
      rsp_err_q   <= acc_valid_q & acc_obi_err_s1_i;
      rsp_rdata_q <= rsp_rdata_d;
    end
  end

  assign reg_obi_rsp_o.gnt    = gnt_q;
  assign reg_obi_rsp_o.rvalid = rsp_valid_q;
  assign reg_obi_rsp_o.rdata  = rsp_rdata_q;
  assign reg_obi_rsp_o.err    = rsp_valid_q & rsp_err_q;

  assign obi_busy_o           = busy_q | gnt_q;
  assign obi_acc_valid_s1_o   = acc_valid_q;
  assign obi_acc_off_s1_o     = acc_off_q;
  assign obi_acc_we_s1_o      = acc_we_q;
  assign obi_acc_be_s1_o      = acc_be_q;
  assign obi_acc_wdata_s1_o   = acc_wdata_q;

endmodule

// OBI protocol checker for a manager port: address phase held from req until gnt,
// rvalid only for granted requests, at most MaxOutstanding in flight, err only with
// rvalid; with CheckStopped, no req while stopped_i (suspended with the clock stopped).
// A violation prints TEST FAILED and stops the run.
module mkv_obi_mgr_checker #(
    parameter int unsigned MaxOutstanding = 4,
    parameter bit          CheckStopped   = 1'b0
) (
    input logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // async reset of the counter, also disable iff
    input logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic        req,
    input logic        gnt,
    input logic [31:0] addr,
    input logic        we,
    input logic [ 3:0] be,
    input logic [31:0] wdata,
    input logic        rvalid,
    input logic [31:0] rdata,
    input logic        err,
    // The manager's clock is stopped while stopped_i: sampled on a free-running clock.
    input logic        free_clk_i,
    input logic        stopped_i
);

  localparam int unsigned CountW = $clog2(MaxOutstanding + 2) + 1;

  logic [CountW-1:0] outstanding_q;
  logic [CountW-1:0] outstanding_d;

  always_comb begin
    outstanding_d = outstanding_q;
    if (req && gnt) outstanding_d = outstanding_d + 1'b1;
    if (rvalid && outstanding_q != '0) outstanding_d = outstanding_d - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  logic rdata_unused;
  assign rdata_unused = ^rdata;

  obi_mgr_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req && !gnt |=> req)
  else begin
    $display("TEST FAILED: %m: OBI manager: req dropped before gnt");
    $fatal(1, "OBI protocol");
  end

  obi_mgr_addr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req && !gnt |=> $stable({addr, we, be}))
  else begin
    $display("TEST FAILED: %m: OBI manager: address phase changed before gnt");
    $fatal(1, "OBI protocol");
  end

  obi_mgr_wdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req && !gnt && we |=> $stable(wdata))
  else begin
    $display("TEST FAILED: %m: OBI manager: wdata changed before gnt");
    $fatal(1, "OBI protocol");
  end

  obi_mgr_rvalid_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid |-> outstanding_q != '0)
  else begin
    $display("TEST FAILED: %m: OBI manager port: rvalid without an outstanding request");
    $fatal(1, "OBI protocol");
  end

  obi_mgr_max_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_d <= CountW'(MaxOutstanding))
  else begin
    $display("TEST FAILED: %m: OBI manager: more than %0d outstanding", MaxOutstanding);
    $fatal(1, "OBI protocol");
  end

  obi_mgr_err_with_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err |-> rvalid)
  else begin
    $display("TEST FAILED: %m: OBI manager port: err without rvalid");
    $fatal(1, "OBI protocol");
  end

  // DR-7: no DMA request while the device is suspended and sys_clk is stopped; sampled on
  // the free-running clock and checked at every req rise (an edge between two samples).
  if (CheckStopped) begin : g_stopped
    obi_mgr_no_req_stopped :
    assert property (@(posedge free_clk_i) disable iff (!rst_ni) stopped_i |-> !req)
    else begin
      $display("TEST FAILED: %m: OBI manager: req while suspended with the clock stopped");
      $fatal(1, "DMA request in suspend");
    end

    always @(posedge req) begin
      if (rst_ni && stopped_i === 1'b1) begin
        $display("TEST FAILED: %m: OBI manager: req rose while suspended with the clock stopped");
        $fatal(1, "DMA request in suspend");
      end
    end

    obi_mgr_stopped_seen :
    cover property (@(posedge free_clk_i) disable iff (!rst_ni) stopped_i);
  end

endmodule

// Control-output trace of mkv_usbdev for the reset determinism check: +ctrl_trace=<file> writes
// each change of a control output (data only while qualified by its valid), stamped with its
// clock's edge count since reset and sampled on the falling edge.
module mkv_ctrl_trace;
  int fd = 0;
  longint unsigned utmi_edges = 0;
  longint unsigned sys_edges = 0;
  longint unsigned aon_edges = 0;
  string utmi_prev = "";
  string sys_prev = "";
  string aon_prev = "";
  bit reset_seen = 1'b0;  // rst_n starts high and falls at 1 ps: trace from its release

  always @(negedge tb_top.rst_n) reset_seen = 1'b1;

  initial begin
    string file;
    if ($value$plusargs("ctrl_trace=%s", file)) begin
      fd = $fopen(file, "w");
      if (fd == 0) mkv_tb_util_pkg::tb_fail($sformatf("cannot open control trace %s", file));
    end
  end

  function automatic string utmi_word();
    logic [7:0] data_out;
    data_out = tb_top.u_dut.u_usbdev.utmi_tx_valid_o ? tb_top.u_dut.u_usbdev.utmi_data_out_o : '0;
    return $sformatf(
        "txv %b data %h op %b xcvr %b term %b susp %b",
        tb_top.u_dut.u_usbdev.utmi_tx_valid_o,
        data_out,
        tb_top.u_dut.u_usbdev.utmi_op_mode_o,
        tb_top.u_dut.u_usbdev.utmi_xcvr_select_o,
        tb_top.u_dut.u_usbdev.utmi_term_select_o,
        tb_top.u_dut.u_usbdev.utmi_suspend_m_o
    );
  endfunction

  function automatic string sys_word();
    logic [31:0] rdata;
    logic [31:0] addr;
    logic [31:0] wdata;
    logic        we;
    logic [ 3:0] be;
    rdata = tb_top.u_dut.u_usbdev.reg_rvalid_o ? tb_top.u_dut.u_usbdev.reg_rdata_o : '0;
    addr  = '0;
    wdata = '0;
    we    = 1'b0;
    be    = '0;
    if (tb_top.u_dut.u_usbdev.dma_req_o) begin
      addr = tb_top.u_dut.u_usbdev.dma_addr_o;
      we   = tb_top.u_dut.u_usbdev.dma_we_o;
      be   = tb_top.u_dut.u_usbdev.dma_be_o;
      for (int b = 0; b < 4; b++)
        if (we && be[b]) wdata[8*b+:8] = tb_top.u_dut.u_usbdev.dma_wdata_o[8*b+:8];
    end
    return $sformatf(
        "clk_req %b irq %b wake_irq %b gnt %b rvalid %b rdata %h err %b dma_req %b addr %h we %b be %b wdata %h",
        tb_top.u_dut.u_usbdev.clk_req_o,
        tb_top.u_dut.u_usbdev.irq_o,
        tb_top.u_dut.u_usbdev.wake_irq_o,
        tb_top.u_dut.u_usbdev.reg_gnt_o,
        tb_top.u_dut.u_usbdev.reg_rvalid_o,
        rdata,
        tb_top.u_dut.u_usbdev.reg_rvalid_o & tb_top.u_dut.u_usbdev.reg_err_o,
        tb_top.u_dut.u_usbdev.dma_req_o,
        addr,
        we,
        be,
        wdata
    );
  endfunction

  // aon_clk runs in suspend, when the other two are stopped.
  function automatic string aon_word();
    return $sformatf(
        "clk_req %b wake_irq %b susp %b",
        tb_top.u_dut.u_usbdev.clk_req_o,
        tb_top.u_dut.u_usbdev.wake_irq_o,
        tb_top.u_dut.u_usbdev.utmi_suspend_m_o
    );
  endfunction

  always @(negedge tb_top.utmi_clk) begin
    if (fd != 0 && reset_seen && tb_top.rst_n) begin
      string word;
      word = utmi_word();
      if (utmi_edges == 0 || word != utmi_prev) $fdisplay(fd, "utmi %0d %s", utmi_edges, word);
      utmi_prev = word;
      utmi_edges++;
    end
  end

  always @(negedge tb_top.sys_clk) begin
    if (fd != 0 && reset_seen && tb_top.rst_n) begin
      string word;
      word = sys_word();
      if (sys_edges == 0 || word != sys_prev) $fdisplay(fd, "sys %0d %s", sys_edges, word);
      sys_prev = word;
      sys_edges++;
    end
  end

  always @(negedge tb_top.aon_clk) begin
    if (fd != 0 && reset_seen && tb_top.rst_n) begin
      string word;
      word = aon_word();
      if (aon_edges == 0 || word != aon_prev) $fdisplay(fd, "aon %0d %s", aon_edges, word);
      aon_prev = word;
      aon_edges++;
    end
  end

  final if (fd != 0) $fclose(fd);

endmodule

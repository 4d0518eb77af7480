// Control-output trace of mkv_usbdev for the reset determinism check: +ctrl_trace=<file> writes
// each change of a control output (data only while qualified by its valid), stamped with its
// clock's edge count since reset and sampled on the falling edge.
module mkv_ctrl_trace;
  int fd = 0;
  longint unsigned utmi_edges = 0;
  longint unsigned sys_edges = 0;
  longint unsigned aon_edges = 0;
  bit reset_seen = 1'b0;  // rst_n starts high and falls at 1 ps: trace from its release

  always @(negedge tb_top.rst_n) reset_seen = 1'b1;

  initial begin
    string file;
    if ($value$plusargs("ctrl_trace=%s", file)) begin
      fd = $fopen(file, "w");
      if (fd == 0) mkv_tb_util_pkg::tb_fail($sformatf("cannot open control trace %s", file));
    end
  end

  // Control outputs of each clock's domain, data masked by its qualifier.
  typedef struct packed {
    logic       tx_valid;
    logic [7:0] data_out;
    logic [1:0] op_mode;
    logic [1:0] xcvr_select;
    logic       term_select;
    logic       suspend_m;
  } utmi_word_t;

  typedef struct packed {
    logic        clk_req;
    logic        irq;
    logic        wake_irq;
    logic        reg_gnt;
    logic        reg_rvalid;
    logic [31:0] reg_rdata;
    logic        reg_err;
    logic        dma_req;
    logic [31:0] dma_addr;
    logic        dma_we;
    logic [3:0]  dma_be;
    logic [31:0] dma_wdata;
  } sys_word_t;

  typedef struct packed {
    logic clk_req;
    logic wake_irq;
    logic suspend_m;
  } aon_word_t;

  utmi_word_t utmi_prev = '0;
  sys_word_t  sys_prev = '0;
  aon_word_t  aon_prev = '0;

  function automatic utmi_word_t utmi_word();
    utmi_word_t w;
    w.tx_valid    = tb_top.u_dut.u_usbdev.utmi_tx_valid_o;
    w.data_out    = w.tx_valid ? tb_top.u_dut.u_usbdev.utmi_data_out_o : '0;
    w.op_mode     = tb_top.u_dut.u_usbdev.utmi_op_mode_o;
    w.xcvr_select = tb_top.u_dut.u_usbdev.utmi_xcvr_select_o;
    w.term_select = tb_top.u_dut.u_usbdev.utmi_term_select_o;
    w.suspend_m   = tb_top.u_dut.u_usbdev.utmi_suspend_m_o;
    return w;
  endfunction

  function automatic sys_word_t sys_word();
    sys_word_t w;
    w            = '0;
    w.clk_req    = tb_top.u_dut.u_usbdev.clk_req_o;
    w.irq        = tb_top.u_dut.u_usbdev.irq_o;
    w.wake_irq   = tb_top.u_dut.u_usbdev.wake_irq_o;
    w.reg_gnt    = tb_top.u_dut.u_usbdev.reg_gnt_o;
    w.reg_rvalid = tb_top.u_dut.u_usbdev.reg_rvalid_o;
    if (w.reg_rvalid) begin
      w.reg_rdata = tb_top.u_dut.u_usbdev.reg_rdata_o;
      w.reg_err   = tb_top.u_dut.u_usbdev.reg_err_o;
    end
    w.dma_req = tb_top.u_dut.u_usbdev.dma_req_o;
    if (w.dma_req) begin
      w.dma_addr = tb_top.u_dut.u_usbdev.dma_addr_o;
      w.dma_we   = tb_top.u_dut.u_usbdev.dma_we_o;
      w.dma_be   = tb_top.u_dut.u_usbdev.dma_be_o;
      for (int b = 0; b < 4; b++)
      if (w.dma_we && w.dma_be[b]) w.dma_wdata[8*b+:8] = tb_top.u_dut.u_usbdev.dma_wdata_o[8*b+:8];
    end
    return w;
  endfunction

  // aon_clk runs in suspend, when the other two are stopped.
  function automatic aon_word_t aon_word();
    aon_word_t w;
    w.clk_req   = tb_top.u_dut.u_usbdev.clk_req_o;
    w.wake_irq  = tb_top.u_dut.u_usbdev.wake_irq_o;
    w.suspend_m = tb_top.u_dut.u_usbdev.utmi_suspend_m_o;
    return w;
  endfunction

  function automatic string utmi_text(utmi_word_t w);
    return $sformatf(
        "txv %b data %h op %b xcvr %b term %b susp %b",
        w.tx_valid,
        w.data_out,
        w.op_mode,
        w.xcvr_select,
        w.term_select,
        w.suspend_m
    );
  endfunction

  function automatic string sys_text(sys_word_t w);
    return $sformatf(
        "clk_req %b irq %b wake_irq %b gnt %b rvalid %b rdata %h err %b dma_req %b addr %h we %b be %b wdata %h",
        w.clk_req,
        w.irq,
        w.wake_irq,
        w.reg_gnt,
        w.reg_rvalid,
        w.reg_rdata,
        w.reg_err,
        w.dma_req,
        w.dma_addr,
        w.dma_we,
        w.dma_be,
        w.dma_wdata
    );
  endfunction

  function automatic string aon_text(aon_word_t w);
    return $sformatf("clk_req %b wake_irq %b susp %b", w.clk_req, w.wake_irq, w.suspend_m);
  endfunction

  always @(negedge tb_top.utmi_clk) begin
    if (fd != 0 && reset_seen && tb_top.rst_n) begin
      utmi_word_t w;
      w = utmi_word();
      if (utmi_edges == 0 || w != utmi_prev) $fdisplay(fd, "utmi %0d %s", utmi_edges, utmi_text(w));
      utmi_prev = w;
      utmi_edges++;
    end
  end

  always @(negedge tb_top.sys_clk) begin
    if (fd != 0 && reset_seen && tb_top.rst_n) begin
      sys_word_t w;
      w = sys_word();
      if (sys_edges == 0 || w != sys_prev) $fdisplay(fd, "sys %0d %s", sys_edges, sys_text(w));
      sys_prev = w;
      sys_edges++;
    end
  end

  always @(negedge tb_top.aon_clk) begin
    if (fd != 0 && reset_seen && tb_top.rst_n) begin
      aon_word_t w;
      w = aon_word();
      if (aon_edges == 0 || w != aon_prev) $fdisplay(fd, "aon %0d %s", aon_edges, aon_text(w));
      aon_prev = w;
      aon_edges++;
    end
  end

  final if (fd != 0) $fclose(fd);

endmodule

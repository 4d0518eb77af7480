// Firmware model: programs mkv_usbdev through the OBI register port (offsets from the register
// map in doc/spec.rst) and services irq_o.
package mkv_fw_pkg;
  import mkv_pkg::*;
  import mkv_obi_pkg::*;
  import mkv_reg_map_pkg::*;
  import mkv_tb_util_pkg::*;

  // Scoreboard hook: register writes that change device state, and what the ISR saw.
  virtual class mkv_fw_observer;
    pure virtual function void on_cfg(bit dir_in, int unsigned ring, bit [31:0] value);
    pure virtual function void on_arm(bit dir_in, int unsigned ring, bit [31:0] addr,
                                      int unsigned len, bit zlp, bit irq);
    pure virtual function void on_abort(bit dir_in, int unsigned ring);
    pure virtual function void on_stall(bit dir_in, int unsigned ring, bit stall);
    pure virtual function void on_toggle_clr(bit dir_in, int unsigned ring);
    pure virtual function void on_dev_addr(bit [6:0] addr);
    pure virtual function void on_setup_ack();
    // read_cycle: utmi cycle when the SETUP_CTRL read that gave `tag` returned (0: now).
    pure virtual function void on_setup_seen(bit [63:0] data, bit [3:0] tag,
                                             longint unsigned read_cycle = 0);
    pure virtual function void on_xfer_end(bit dir_in, int unsigned ring, bit [31:0] xstat);
    // The acknowledge write with `tag` was issued at `issue` and had its response at `done`
    // (utmi cycles); whether it was accepted follows with on_setup_ack.
    virtual function void on_setup_ack_write(bit [3:0] tag, longint unsigned issue,
                                             longint unsigned done);
    endfunction
    // Returns once the bus side has reported every packet the device may already have acted
    // on: firmware reports what it read only after that, so it never gets ahead of the host.
    virtual task wait_host();
    endtask
  endclass

  // One endpoint descriptor (USB 2.0 section 9.6.6).
  typedef struct {
    bit          dir_in;
    int unsigned num;
    ep_type_e    ep_type;
    int unsigned mps;
    int unsigned mult;      // packets per microframe, 1-3
    int unsigned interval;
  } ep_desc_t;

  // Descriptor table read from a text file: hex bytes, '#' comments, descriptors split by their
  // bLength. Device, one configuration (with its interface and endpoint descriptors) and strings.
  class mkv_desc_table;
    string    file;
    bytes_t   device;
    bytes_t   cfg_desc;
    bytes_t   strings[$];
    ep_desc_t eps[$];

    function bit is_hex(byte c);
      return (c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F");
    endfunction

    function int unsigned hex_val(byte c);
      if (c >= "0" && c <= "9") return c - "0";
      if (c >= "a" && c <= "f") return c - "a" + 10;
      return c - "A" + 10;
    endfunction

    function void load(string file);
      int fd;
      string line;
      bytes_t all;
      int unsigned pos = 0;
      this.file = file;
      fd = $fopen(file, "r");
      if (fd == 0) tb_fail($sformatf("descriptor table %s not found", file));
      forever begin
        int unsigned value = 0;
        int unsigned digits = 0;
        if ($fgets(line, fd) == 0) break;
        for (int i = 0; i <= line.len(); i++) begin
          byte c = (i < line.len()) ? line.getc(i) : " ";
          if (c == "#") c = " ";
          if (is_hex(c)) begin
            value = value * 16 + hex_val(c);
            digits++;
          end else begin
            if (digits == 2) all.push_back(8'(value));
            else if (digits != 0) tb_fail($sformatf("%s: bad byte in line: %s", file, line));
            value  = 0;
            digits = 0;
          end
          if (line.getc(i) == "#") break;
        end
      end
      $fclose(fd);
      while (pos < all.size()) begin
        int unsigned len = all[pos];
        bytes_t desc;
        if (len < 2 || pos + len > all.size())
          tb_fail($sformatf("%s: descriptor at byte %0d has bLength %0d", file, pos, len));
        for (int unsigned i = 0; i < len; i++) desc.push_back(all[pos+i]);
        pos += len;
        case (desc[1])
          8'h01: device = desc;
          8'h02: cfg_desc = desc;
          8'h03: strings.push_back(desc);
          default: begin
            if (cfg_desc.size() == 0)
              tb_fail($sformatf("%s: descriptor outside a configuration", file));
            foreach (desc[i]) cfg_desc.push_back(desc[i]);
            if (desc[1] == 8'h05) begin
              ep_desc_t ep;
              ep.dir_in = desc[2][7];
              ep.num = desc[2][3:0];
              ep.ep_type = ep_type_e'(desc[3][1:0]);
              ep.mps = {desc[5][2:0], desc[4]};
              ep.mult = desc[5][4:3] + 1;
              ep.interval = desc[6];
              eps.push_back(ep);
            end
          end
        endcase
      end
      if (device.size() != 18) tb_fail($sformatf("%s: no device descriptor", file));
      if (cfg_desc.size() != {cfg_desc[3], cfg_desc[2]})
        tb_fail($sformatf(
                "%s: configuration has %0d bytes, wTotalLength %0d",
                file,
                cfg_desc.size(),
                {
                  cfg_desc[3], cfg_desc[2]
                }
                ));
    endfunction

    function bit [7:0] config_value();
      return cfg_desc[5];
    endfunction

    // GET_STATUS(device) bit 0: self-powered, from the configuration's bmAttributes.
    function bit self_powered();
      return cfg_desc[7][6];
    endfunction
  endclass

  class mkv_fw;
    mkv_obi_drv               drv;
    virtual mkv_irq_if        irq_vif;
    mkv_fw_observer           obs;
    semaphore                 lock;
    int unsigned              num_in;
    int unsigned              num_out;
    bit                [31:0] base;

    // interrupt service
    bit                       isr_on                      = 1'b1;
    bit                [31:0] int_enable;
    int unsigned              irq_count;
    int unsigned              in_done_cnt     [MaxRings];
    int unsigned              out_done_cnt    [MaxRings];
    int unsigned              in_err_cnt      [MaxRings];
    int unsigned              out_err_cnt     [MaxRings];
    bit                [31:0] in_xstat        [MaxRings];
    bit                [31:0] out_xstat       [MaxRings];
    int unsigned              bus_reset_cnt;
    int unsigned              setup_cnt;
    int unsigned              speed_cnt;
    bit                [31:0] int_status_acc;
    bit                [31:0] err_status_acc;
    bit                [31:0] cfg_err_in_acc;
    bit                [31:0] cfg_err_out_acc;
    bit                [31:0] underrun_acc;
    bit                [63:0] setup_data;
    bit                [ 3:0] setup_tag;
    longint unsigned          setup_read_cycle;  // when the SETUP_CTRL read of setup_tag returned
    int unsigned              reg_writes;
    int unsigned              reg_reads;

    function new(mkv_obi_drv drv, virtual mkv_irq_if irq_vif, int unsigned num_in,
                 int unsigned num_out);
      this.drv = drv;
      this.irq_vif = irq_vif;
      this.num_in = num_in;
      this.num_out = num_out;
      lock = new(1);
    endfunction

    function bit [31:0] ring_mask(bit dir_in);
      return (32'd1 << ((dir_in ? num_in : num_out) + 1)) - 1;
    endfunction

    task wait_sys(int unsigned n);
      repeat (n) @(posedge irq_vif.sys_clk);
    endtask

    // ---------------- register access ----------------
    task write(bit [31:0] offset, bit [31:0] data, bit expect_err = 1'b0);
      bit err;
      lock.get(1);
      @(posedge irq_vif.sys_clk);
      drv.write32(base + offset, data, err);
      lock.put(1);
      reg_writes++;
      if (err !== expect_err) begin
        tb_fail(
            $sformatf(
            "register write 0x%03x = 0x%08x: err %0b, expected %0b", offset, data, err, expect_err
            ));
      end
    endtask

    task read(bit [31:0] offset, output bit [31:0] data, input bit expect_err = 1'b0);
      bit err;
      lock.get(1);
      @(posedge irq_vif.sys_clk);
      drv.read32(base + offset, data, err);
      lock.put(1);
      reg_reads++;
      if (err !== expect_err) begin
        tb_fail($sformatf("register read 0x%03x: err %0b, expected %0b", offset, err, expect_err));
      end
    endtask

    // Access while sys_clk may be stopped (suspend): req rises without waiting for a clock
    // edge; the access wake (DR-3) has to start the clock for the grant.
    task wake_access(bit [31:0] offset, bit we, bit [31:0] wdata, output bit [31:0] rdata,
                     output bit err);
      lock.get(1);
      drv.access(base + offset, we, wdata, 4'hF, rdata, err);
      lock.put(1);
      if (we) reg_writes++;
      else reg_reads++;
    endtask

    // ---------------- bring-up and ring programming ----------------
    task check_id(int unsigned tx_kib, int unsigned rx_kib);
      bit [31:0] id;
      bit [31:0] expected = {8'(rx_kib), 8'(tx_kib), 4'(num_out), 4'(num_in), 8'h01};
      read(RegId, id);
      if (id !== expected) tb_fail($sformatf("ID 0x%08x, expected 0x%08x", id, expected));
    endtask

    task init(bit hs_en);
      int_enable = (32'd1 << IntBusReset) | (32'd1 << IntSetup) | (32'd1 << IntPktErr) |
          (32'd1 << IntCfgErr) | (32'd1 << IntSpeed);
      write(RegIntEnable, int_enable);
      write(RegInDoneEn, ring_mask(1'b1));
      write(RegOutDoneEn, ring_mask(1'b0));
      write(RegInErrEn, ring_mask(1'b1));
      write(RegOutErrEn, ring_mask(1'b0));
      write(RegCtrl, (32'd1 << CtrlRun) | (32'(hs_en) << CtrlHsEn));
    endtask

    task config_ring(bit dir_in, int unsigned ring, int unsigned mps, ep_type_e ep_type,
                     int unsigned base_word, bit enable = 1'b1, int unsigned mult = 0);
      bit [31:0] value = cfg_value(enable, ep_type, 11'(mps), 9'(base_word), 2'(mult));
      write(reg_cfg(dir_in, ring), value);
      if (obs != null) obs.on_cfg(dir_in, ring, value);
    endtask

    task config_ep0();
      config_ring(1'b1, 0, 64, EpCtrl, 0);
      config_ring(1'b0, 0, 64, EpCtrl, 0);
    endtask

    task arm(bit dir_in, int unsigned ring, bit [31:0] addr, int unsigned len, bit zlp = 1'b0,
             bit irq = 1'b1);
      arm_raw(dir_in, ring, addr, len, zlp, irq);
      if (obs != null) obs.on_arm(dir_in, ring, addr, len, zlp, irq);
    endtask

    // ARM without telling the scoreboard (the caller decides whether the device took it).
    task arm_raw(bit dir_in, int unsigned ring, bit [31:0] addr, int unsigned len, bit zlp = 1'b0,
                 bit irq = 1'b1);
      write(reg_xaddr(dir_in, ring), addr);
      write(reg_xlen(dir_in, ring), len);
      write(reg_xctrl(dir_in, ring),
            (32'd1 << XctrlArm) | (32'(zlp) << XctrlZlp) | (32'(irq) << XctrlIrq));
    endtask

    task abort(bit dir_in, int unsigned ring);
      write(reg_xctrl(dir_in, ring), 32'd1 << XctrlAbort);
      if (obs != null) obs.on_abort(dir_in, ring);
    endtask

    task set_stall(bit dir_in, int unsigned ring, bit stall);
      write(reg_ctrl(dir_in, ring), 32'(stall) << RingCtrlStall);
      if (obs != null) obs.on_stall(dir_in, ring, stall);
    endtask

    task toggle_clr(bit dir_in, int unsigned ring);
      write(reg_ctrl(dir_in, ring), 32'd1 << RingCtrlToggleClr);
      if (obs != null) obs.on_toggle_clr(dir_in, ring);
    endtask

    task set_dev_addr(bit [6:0] addr);
      write(RegDevAddr, 32'(addr));
      if (obs != null) obs.on_dev_addr(addr);
    endtask

    // Acknowledge the SETUP and wait until PENDING is clear, so that EP0 arm and stall
    // writes are taken.
    task setup_ack();
      bit [31:0] value;
      bit accepted;
      // The acknowledge names the tag of the SETUP it answers.
      read(RegSetupCtrl, value);
      setup_ack_tag(value[SetupTagLsb+:4], accepted);
      if (!accepted) tb_fail($sformatf("SETUP acknowledge with tag %0d refused", value[7:4]));
    endtask

    // Acknowledge of the SETUP read with `tag`. Not accepted when a newer SETUP has landed
    // (ACK_ERR, or a newer TAG pending): firmware drops the request and serves the new one.
    task setup_ack_tag(bit [3:0] tag, output bit accepted);
      bit [31:0] value;
      longint unsigned deadline;
      longint unsigned issue = irq_vif.utmi_cycle;
      write(RegSetupCtrl, (32'd1 << SetupAck) | (32'(tag) << SetupTagLsb));
      if (obs != null) obs.on_setup_ack_write(tag, issue, irq_vif.utmi_cycle);
      deadline = irq_vif.utmi_cycle + 20 * 60;
      forever begin
        read(RegSetupCtrl, value);
        if (value[SetupAckErr]) begin
          write(RegSetupCtrl, 32'd1 << SetupAckErr);
          accepted = 1'b0;
          return;
        end
        if (value[SetupTagLsb+:4] != tag) begin
          accepted = 1'b0;
          return;
        end
        if (!value[SetupPending]) break;
        if (irq_vif.utmi_cycle > deadline) begin
          tb_fail($sformatf(
                  "SETUP_CTRL PENDING still set 20 us after the acknowledge (0x%08x)", value));
        end
      end
      accepted = 1'b1;
      if (obs != null) obs.on_setup_ack();
    endtask

    task read_xstat(bit dir_in, int unsigned ring, output bit [31:0] xstat);
      read(reg_xstat(dir_in, ring), xstat);
    endtask

    // For transfers armed without IRQ: poll XSTAT until DONE or ERR, report it.
    task poll_end(bit dir_in, int unsigned ring, int unsigned timeout_us, output bit [31:0] xstat);
      longint unsigned deadline = irq_vif.utmi_cycle + longint'(timeout_us) * 60;
      do begin
        wait_sys(20);
        read_xstat(dir_in, ring, xstat);
        if (irq_vif.utmi_cycle > deadline) begin
          tb_fail(
              $sformatf(
              "%s ring %0d transfer does not end, XSTAT 0x%08x", dir_in ? "IN" : "OUT", ring, xstat
              ));
        end
      end while (!xstat[XstatDone] && !xstat[XstatErr]);
      host_sync();
      if (obs != null) obs.on_xfer_end(dir_in, ring, xstat);
    endtask

    // What a register read showed is reported only after the host has reported the packets
    // that caused it (a full-speed handshake takes longer than dma and this ISR).
    task host_sync();
      if (obs != null) obs.wait_host();
    endtask

    // Waits until the ISR has counted done for the ring `count` times in total.
    task wait_done(bit dir_in, int unsigned ring, int unsigned count, int unsigned timeout_us);
      longint unsigned deadline = irq_vif.utmi_cycle + longint'(timeout_us) * 60;
      while ((dir_in ? in_done_cnt[ring] : out_done_cnt[ring]) < count) begin
        if (irq_vif.utmi_cycle > deadline) begin
          bit [31:0] xstat;
          read_xstat(dir_in, ring, xstat);
          tb_fail($sformatf(
                  "no DONE interrupt on %s ring %0d within %0d us, XSTAT 0x%08x",
                  dir_in ? "IN" : "OUT",
                  ring,
                  timeout_us,
                  xstat
                  ));
        end
        wait_sys(16);
      end
    endtask

    task wait_bus_reset(int unsigned count, int unsigned timeout_us);
      longint unsigned deadline = irq_vif.utmi_cycle + longint'(timeout_us) * 60;
      while (bus_reset_cnt < count) begin
        if (irq_vif.utmi_cycle > deadline) tb_fail("no BUS_RESET interrupt");
        wait_sys(16);
      end
    endtask

    task wait_setup(int unsigned count, int unsigned timeout_us);
      longint unsigned deadline = irq_vif.utmi_cycle + longint'(timeout_us) * 60;
      while (setup_cnt < count) begin
        if (irq_vif.utmi_cycle > deadline) tb_fail("no SETUP interrupt");
        wait_sys(16);
      end
    endtask

    // ---------------- interrupt service ----------------
    task service_rings(bit dir_in, bit err);
      bit [31:0] offset = dir_in ? (err ? RegInErr : RegInDone) : (err ? RegOutErr : RegOutDone);
      bit [31:0] bits;
      read(offset, bits);
      if (bits == 0) return;
      write(offset, bits);
      for (int unsigned n = 0; n <= (dir_in ? num_in : num_out); n++) begin
        bit [31:0] xstat;
        if (!bits[n]) continue;
        read_xstat(dir_in, n, xstat);
        host_sync();
        if (dir_in) in_xstat[n] = xstat;
        else out_xstat[n] = xstat;
        if (obs != null) obs.on_xfer_end(dir_in, n, xstat);
        if (dir_in && err) in_err_cnt[n]++;
        else if (dir_in) in_done_cnt[n]++;
        else if (err) out_err_cnt[n]++;
        else out_done_cnt[n]++;
      end
    endtask

    task service();
      bit [31:0] status;
      bit [31:0] value;
      irq_count++;
      read(RegIntStatus, status);
      if (status != 0) write(RegIntStatus, status);
      int_status_acc |= status;
      host_sync();
      if (status[IntBusReset]) bus_reset_cnt++;
      if (status[IntSpeed]) speed_cnt++;
      if (status[IntSetup]) begin
        bit [31:0] lo;
        bit [31:0] hi;
        // SETUP_CTRL first: a SETUP that lands during the data reads then fails the acknowledge.
        longint unsigned read_at;
        read(RegSetupCtrl, value);
        read_at = irq_vif.utmi_cycle;
        read(RegSetupLo, lo);
        read(RegSetupHi, hi);
        host_sync();
        setup_data = {hi, lo};
        setup_tag  = value[SetupTagLsb+:4];
        setup_read_cycle = read_at;
        if (obs != null) obs.on_setup_seen(setup_data, setup_tag, read_at);
        setup_cnt++;
      end
      if (status[IntPktErr]) begin
        read(RegErrStatus, value);
        if (value != 0) write(RegErrStatus, value);
        err_status_acc |= value;
      end
      if (status[IntCfgErr]) begin
        read(RegCfgErrIn, value);
        if (value != 0) write(RegCfgErrIn, value);
        cfg_err_in_acc |= value;
        read(RegCfgErrOut, value);
        if (value != 0) write(RegCfgErrOut, value);
        cfg_err_out_acc |= value;
      end
      service_rings(1'b1, 1'b0);
      service_rings(1'b0, 1'b0);
      service_rings(1'b1, 1'b1);
      service_rings(1'b0, 1'b1);
    endtask

    task isr_loop();
      forever begin
        @(posedge irq_vif.sys_clk);
        if (isr_on && irq_vif.irq === 1'b1) begin
          service();
          wait_sys(4);  // irq_o is registered: let it fall before looking again
        end
      end
    endtask
  endclass

endpackage

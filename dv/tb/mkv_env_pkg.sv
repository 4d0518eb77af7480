// Top-level bench environment of mkv_usbdev: host/PHY, firmware, OBI memory and scoreboard,
// with transfer helpers (host side and firmware side together) that the tests build on.
package mkv_env_pkg;
  import mkv_pkg::*;
  import mkv_tb_util_pkg::*;
  import mkv_obi_pkg::*;
  import mkv_reg_map_pkg::*;
  import mkv_usb_host_pkg::*;
  import mkv_fw_pkg::*;
  import mkv_tlm_pkg::*;

  typedef struct {
    bit [7:0]  request_type;
    bit [7:0]  request;
    bit [15:0] value;
    bit [15:0] index;
    bit [15:0] length;
  } setup_req_t;

  function automatic bytes_t setup_bytes(setup_req_t req);
    bytes_t b;
    b.push_back(req.request_type);
    b.push_back(req.request);
    b.push_back(req.value[7:0]);
    b.push_back(req.value[15:8]);
    b.push_back(req.index[7:0]);
    b.push_back(req.index[15:8]);
    b.push_back(req.length[7:0]);
    b.push_back(req.length[15:8]);
    return b;
  endfunction

  function automatic setup_req_t setup_decode(bit [63:0] word);
    setup_req_t req;
    req.request_type = word[7:0];
    req.request = word[15:8];
    req.value = word[31:16];
    req.index = word[47:32];
    req.length = word[63:48];
    return req;
  endfunction

  // Standard requests (USB 2.0 section 9.4) and one vendor request that the firmware stalls.
  localparam bit [7:0] ReqGetStatus = 8'd0;
  localparam bit [7:0] ReqClearFeature = 8'd1;
  localparam bit [7:0] ReqSetFeature = 8'd3;
  localparam bit [7:0] ReqGetDescriptor = 8'd6;
  localparam bit [7:0] ReqSetAddress = 8'd5;
  localparam bit [7:0] ReqGetConfiguration = 8'd8;
  localparam bit [7:0] ReqSetConfiguration = 8'd9;
  localparam bit [7:0] ReqGetInterface = 8'd10;
  localparam bit [7:0] DescDevice = 8'd1;
  localparam bit [7:0] DescConfig = 8'd2;
  localparam bit [7:0] DescString = 8'd3;
  localparam bit [15:0] FeatureEndpointHalt = 16'd0;
  localparam bit [7:0] ReqVendorWrite = 8'h40;
  localparam bit [7:0] ReqVendorStall = 8'hEE;

  class mkv_env;
    int unsigned num_in;
    int unsigned num_out;
    int unsigned tx_words;
    int unsigned rx_words;
    bit composite;
    virtual mkv_irq_if irq_vif;

    mkv_utmi_phy phy;
    mkv_usb_host host;
    mkv_obi_mem mem;
    mkv_dma_mem dma_mem;  // mem, reporting the DMA port to the scoreboard
    mkv_obi_drv drv;
    mkv_fw fw;
    mkv_scoreboard sb;
    mkv_host_pipe in_pipe[MaxRings];
    mkv_host_pipe out_pipe[MaxRings];

    longint unsigned next_addr = 64'h0001_0000;
    int unsigned tx_base_next;
    int unsigned rx_base_next;
    bit ctrl_on;  // firmware answers control requests
    int unsigned ctrl_handled;
    int unsigned ctrl_done;  // requests fully answered (EP0 armed or stalled)
    int unsigned ctrl_dropped;  // acknowledges refused: a newer SETUP had landed
    setup_req_t ctrl_last_req;
    longint unsigned ctrl_reply_addr;  // memory of the last vendor read or write
    bit [3:0] ctrl_tag;  // SETUP being answered: its tag, its bytes, its number in the model
    bit [63:0] ctrl_data;
    int unsigned ctrl_setup_n;
    // Test hook: the next vendor read or write reply gets an OBI err at this byte offset.
    int ctrl_err_offset = -1;
    longint unsigned ctrl_err_addr;
    bit [6:0] ctrl_new_addr;
    int unsigned setups_seen;
    // Chapter 9 firmware state: descriptor table, configuration, endpoint halts.
    mkv_desc_table desc;
    bit [7:0] ctrl_config;
    bit ep_halt_in[MaxRings];
    bit ep_halt_out[MaxRings];
    mkv_iso_pipe iso_in[MaxRings];  // host pipes of the configuration's iso rings
    mkv_iso_pipe iso_out[MaxRings];

    function new(virtual mkv_utmi_if utmi_vif, virtual mkv_obi_if reg_vif,
                 virtual mkv_obi_if dma_vif, virtual mkv_irq_if irq_vif, int unsigned num_in,
                 int unsigned num_out, int unsigned tx_words, int unsigned rx_words, bit composite);
      mkv_sb_host_port host_port;
      mkv_sb_fw_port   fw_port;
      this.num_in = num_in;
      this.num_out = num_out;
      this.tx_words = tx_words;
      this.rx_words = rx_words;
      this.composite = composite;
      this.irq_vif = irq_vif;
      phy = new(utmi_vif, irq_vif);
      host = new(phy);
      host.verbose = $test$plusargs("verbose");
      dma_mem = new(dma_vif);
      mem = dma_mem;
      mem.max_outstanding = 8;
      mem.check_reads = 1'b1;
      drv = new(reg_vif);
      fw = new(drv, irq_vif, num_in, num_out);
      sb = new(num_in, num_out, tx_words, rx_words, composite, mem, irq_vif);
      sb.verbose = $test$plusargs("verbose");
      sb.host = host;
      dma_mem.sb = sb;
      host_port = new(sb);
      fw_port = new(sb);
      host.obs = host_port;
      fw.obs = fw_port;
      in_pipe[0] = new(host, 0, 1'b1, EpCtrl, 64);
      out_pipe[0] = new(host, 0, 1'b0, EpCtrl, 64);
    endfunction

    function longint unsigned now();
      return irq_vif.utmi_cycle;
    endfunction

    function void note(string msg);
      $display("[%0t] %s", $realtime, msg);
    endfunction

    task start();
      fork
        phy.run();
        host.sof_loop();
        mem.run();
        dma_mem.busy_loop();
        fw.isr_loop();
        ctrl_loop();
      join_none
    endtask

    task wait_us(int unsigned us);
      phy.wait_cycles(us * CyclesPerUs);
    endtask

    // ---------------- memory ----------------
    function longint unsigned alloc(int unsigned len, int unsigned offset = 0);
      longint unsigned a = ((next_addr + 63) & ~64'd63) + offset;
      next_addr = a + len + 64;
      return a;
    endfunction

    function bytes_t fill_random(longint unsigned addr, int unsigned len);
      bytes_t data = random_bytes(len);
      foreach (data[i]) mem.write_byte(addr + i, data[i]);
      return data;
    endfunction

    function bytes_t mem_bytes(longint unsigned addr, int unsigned len);
      bytes_t data;
      for (int unsigned i = 0; i < len; i++) data.push_back(mem.read_byte(addr + i));
      return data;
    endfunction

    // ---------------- bring-up ----------------
    task bring_up(bit hs_en = 1'b1);
      int unsigned resets;
      fw.check_id(tx_words / 128, rx_words / 128);
      fw.init(hs_en);
      note("firmware init done");
      host.wait_connect(2000);
      note("device connected");
      wait_us($urandom_range(5, 1));
      resets = fw.bus_reset_cnt;
      host.bus_reset(hs_en);
      note($sformatf("bus reset done, %s", host.hs ? "high speed" : "full speed"));
      fw.wait_bus_reset(resets + 1, 1000);
      begin
        bit [31:0] status;
        fw.read(RegStatus, status);
        if (status[StatusHs] != hs_en)
          tb_fail($sformatf("STATUS 0x%08x after the bus reset", status));
      end
      fw.config_ep0();
      in_pipe[0].reset_state();
      out_pipe[0].reset_state();
      wait_us(2);
    endtask

    // Ring with its packet buffer region placed after the previous ones, and its host pipe.
    task setup_ring(bit dir_in, int unsigned ring, int unsigned mps, ep_type_e ep_type,
                    int unsigned mult = 0);
      int unsigned words = 2 * ((mps + 7) / 8);
      int unsigned base = dir_in ? tx_base_next : rx_base_next;
      if (base + words > (dir_in ? tx_words : rx_words)) begin
        tb_fail($sformatf(
                "bench: %s ring %0d MPS %0d does not fit the RAM", dir_in ? "IN" : "OUT", ring, mps
                ));
      end
      if (dir_in) tx_base_next += words;
      else rx_base_next += words;
      fw.config_ring(dir_in, ring, mps, ep_type, base, 1'b1, mult);
      fw.toggle_clr(dir_in, ring);
      if (dir_in) in_pipe[ring] = new(host, 4'(ring), 1'b1, ep_type, mps);
      else out_pipe[ring] = new(host, 4'(ring), 1'b0, ep_type, mps);
    endtask

    // Isochronous ring: region as setup_ring, the MULT field, and a host iso pipe that the
    // host serves every microframe once the test sets pipe.active (the host's EOF guard goes on).
    task setup_iso_ring(bit dir_in, int unsigned ring, int unsigned mps, int unsigned mult,
                        output mkv_iso_pipe pipe);
      int unsigned words = 2 * ((mps + 7) / 8);
      int unsigned base = dir_in ? tx_base_next : rx_base_next;
      if (base + words > (dir_in ? tx_words : rx_words)) begin
        tb_fail(
            $sformatf(
            "bench: iso %s ring %0d MPS %0d does not fit the RAM", dir_in ? "IN" : "OUT", ring, mps
            ));
      end
      if (dir_in) tx_base_next += words;
      else rx_base_next += words;
      fw.config_ring(dir_in, ring, mps, EpIso, base, 1'b1, mult);
      pipe = new(host, 4'(ring), dir_in, mps, mult);
      pipe.active = 1'b0;
      host.add_iso(pipe);
      host.eof_guard = 1'b1;
    endtask

    function void reset_regions();
      tx_base_next = 0;
      rx_base_next = 0;
    endfunction

    // After a bus reset: the host pipes restart at DATA0.
    function void pipes_reset();
      for (int unsigned n = 0; n < MaxRings; n++) begin
        if (in_pipe[n] != null) in_pipe[n].reset_state();
        if (out_pipe[n] != null) out_pipe[n].reset_state();
      end
    endfunction

    // ---------------- host traffic ----------------
    // Steps the given pipes in random order until none has work, or timeout.
    task run_pipes(mkv_host_pipe pipes[$], int unsigned timeout_us);
      longint unsigned deadline = now() + longint'(timeout_us) * CyclesPerUs;
      forever begin
        mkv_host_pipe ready[$];
        foreach (pipes[i]) if (pipes[i].busy()) ready.push_back(pipes[i]);
        if (ready.size() == 0) return;
        if (now() > deadline) begin
          tb_fail($sformatf(
                  "host transfers not finished within %0d us (ep %0d %s, %0d NAKs)",
                  timeout_us,
                  ready[0].ep,
                  ready[0].dir_in ? "IN" : "OUT",
                  ready[0].naks
                  ));
        end
        ready[$urandom_range(ready.size()-1)].step();
      end
    endtask

    task run_pipe(mkv_host_pipe pipe, int unsigned timeout_us);
      mkv_host_pipe pipes[$];
      pipes.push_back(pipe);
      run_pipes(pipes, timeout_us);
    endtask

    // OUT transfer length for the firmware so that it ends where the host's data ends.
    function int unsigned out_fw_len(int unsigned len, int unsigned mps, bit zlp);
      if (len != 0 && len % mps == 0 && !zlp) return len;  // ends on the length
      if (len % mps == 0) return len + $urandom_range(mps, 1);  // ends on the ZLP
      return len + $urandom_range(mps, 0);  // ends on the short packet
    endfunction

    // One IN transfer end to end: fill memory, arm, host reads, DONE.
    task in_xfer(int unsigned ring, int unsigned len, bit zlp, int unsigned offset,
                 int unsigned timeout_us = 2000);
      longint unsigned addr = alloc(len, offset);
      bytes_t src = fill_random(addr, len);
      bytes_t got;
      int unsigned first_idx = in_pipe[ring].in_data.size();
      int unsigned done = fw.in_done_cnt[ring];
      fw.arm(1'b1, ring, 32'(addr), len, zlp);
      in_pipe[ring].queue_in(len, zlp);
      run_pipe(in_pipe[ring], timeout_us);
      for (int unsigned i = first_idx; i < in_pipe[ring].in_data.size(); i++) begin
        foreach (in_pipe[ring].in_data[i][k]) got.push_back(in_pipe[ring].in_data[i][k]);
      end
      if (first_diff(got, src) >= 0) begin
        tb_fail($sformatf(
                "IN ring %0d: host got %s, memory has %s", ring, bytes_str(got), bytes_str(src)));
      end
      fw.wait_done(1'b1, ring, done + 1, timeout_us);
    endtask

    // One OUT transfer end to end: arm, host sends, DONE; the scoreboard checks memory.
    task out_xfer(int unsigned ring, int unsigned len, bit zlp, int unsigned offset,
                  int unsigned timeout_us = 2000);
      int unsigned fw_len = out_fw_len(len, out_pipe[ring].mps, zlp);
      longint unsigned addr = alloc(fw_len, offset);
      int unsigned done = fw.out_done_cnt[ring];
      fw.arm(1'b0, ring, 32'(addr), fw_len);
      out_pipe[ring].queue_out(random_bytes(len), zlp || len == 0);
      run_pipe(out_pipe[ring], timeout_us);
      fw.wait_done(1'b0, ring, done + 1, timeout_us);
    endtask

    // ---------------- control transfers ----------------
    // Host side of a control transfer on EP0: SETUP, optional data stage, status stage.
    // Returns 0 when the device stalled the data or status stage.
    task control(setup_req_t req, bytes_t out_data, output bytes_t in_data, output bit ok);
      host_setup(req);
      host_stages(req, out_data, in_data, ok);
    endtask

    // SETUP until ACKed (with ctrl_on, until firmware has seen it too); EP0 pipes restart at
    // DATA1 with nothing queued.
    task host_setup(setup_req_t req);
      mkv_usb_txn  t;
      int unsigned tries = 0;
      setups_seen = fw.setup_cnt;
      do begin
        t = new();
        t.addr = host.addr;
        t.ep = 0;
        t.data_pid = PidData0;
        t.data = setup_bytes(req);
        host.txn_out(t, 1'b1);
        if (++tries > 3) tb_fail("SETUP never ACKed");
      end while (!(t.rsp_got && t.rsp_pid == PidAck));
      if (ctrl_on) begin
        // The firmware must see the SETUP (SETUP interrupt) within 50 us.
        longint unsigned deadline = now() + 50 * CyclesPerUs;
        while (fw.setup_cnt == setups_seen) begin
          if (now() > deadline) begin
            bit [31:0] status;
            bit [31:0] setup_ctrl;
            fw.read(RegIntStatus, status);
            fw.read(RegSetupCtrl, setup_ctrl);
            tb_fail($sformatf(
                    "no SETUP interrupt within 50 us: INT_STATUS 0x%08x SETUP_CTRL 0x%08x irq %b",
                    status,
                    setup_ctrl,
                    irq_vif.irq
                    ));
          end
          phy.wait_cycles(16);
        end
        setups_seen = fw.setup_cnt;
      end
      ep0_pipes_restart();
    endtask

    function void ep0_pipes_restart();
      in_pipe[0].halted = 1'b0;
      out_pipe[0].halted = 1'b0;
      in_pipe[0].toggle = 1'b1;
      out_pipe[0].toggle = 1'b1;
      in_pipe[0].dup_owed = 1'b0;
      out_pipe[0].ping_needed = 1'b0;
      in_pipe[0].in_xfer_q.delete();
      in_pipe[0].in_xfer_bytes = 0;
      out_pipe[0].out_q.delete();
    endfunction

    // Data stage (if any) and status stage of the transfer whose SETUP was ACKed.
    task host_stages(setup_req_t req, bytes_t out_data, output bytes_t in_data, output bit ok);
      in_data.delete();
      ok = 1'b1;
      if (req.length != 0) begin
        if (req.request_type[7]) begin
          int unsigned first = in_pipe[0].in_data.size();
          in_pipe[0].queue_in(req.length, 1'b0);
          run_pipe(in_pipe[0], 500);
          for (int unsigned i = first; i < in_pipe[0].in_data.size(); i++) begin
            foreach (in_pipe[0].in_data[i][k]) in_data.push_back(in_pipe[0].in_data[i][k]);
          end
        end else begin
          out_pipe[0].queue_out(out_data, 1'b0);
          run_pipe(out_pipe[0], 500);
        end
      end
      if (in_pipe[0].halted || out_pipe[0].halted) begin
        ok = 1'b0;
        return;
      end
      // Status stage: DATA1 zero-length packet in the other direction.
      if (req.request_type[7] && req.length != 0) begin
        bytes_t empty;
        out_pipe[0].toggle = 1'b1;
        out_pipe[0].out_q.push_back(empty);
        run_pipe(out_pipe[0], 500);
      end else begin
        in_pipe[0].toggle = 1'b1;
        in_pipe[0].queue_in(0, 1'b0);
        run_pipe(in_pipe[0], 500);
      end
      ok = !(in_pipe[0].halted || out_pipe[0].halted);
    endtask

    // Firmware side: answers each SETUP while ctrl_on. The acknowledge names the tag read with
    // the request; when it is refused a newer SETUP has landed and the request is dropped.
    task ctrl_loop();
      int unsigned seen = 0;
      forever begin
        setup_req_t req;
        bit [3:0] tag;
        bit accepted;
        phy.wait_cycles(16);
        if (!ctrl_on || fw.setup_cnt == seen) continue;
        seen = fw.setup_cnt;
        req  = setup_decode(fw.setup_data);
        tag  = fw.setup_tag;
        ctrl_snapshot(tag, fw.setup_data, fw.setup_read_cycle);
        fw.setup_ack_tag(tag, accepted);
        if (!accepted) begin
          ctrl_dropped++;
          if (host.verbose) note($sformatf("fw: request 0x%02x dropped, newer SETUP", req.request));
          continue;
        end
        ctrl_handled++;
        ctrl_reply(req);
      end
    endtask

    // Acknowledge of the newest SETUP, then the answer.
    task ctrl_answer(setup_req_t req);
      bit [31:0] value;
      longint unsigned read_at;
      fw.read(RegSetupCtrl, value);
      read_at = now();
      ctrl_snapshot(value[SetupTagLsb+:4], fw.setup_data, read_at);
      fw.setup_ack();
      ctrl_handled++;
      ctrl_reply(req);
    endtask

    // The request being answered is stale when the host has sent a newer SETUP since the one
    // whose tag firmware read: the device refuses or flushes what firmware writes for it, so
    // the scoreboard must not hear of it. The tag names the SETUP (two may carry the same
    // bytes); firmware sees a newer one as a changed TAG or PENDING in SETUP_CTRL. The SETUP
    // is placed once the host has reported every packet before the read.
    task ctrl_snapshot(bit [3:0] tag, bit [63:0] data, longint unsigned read_cycle = 0);
      if (read_cycle == 0) read_cycle = now();
      host.wait_reported();
      ctrl_tag = tag;
      ctrl_data = data;
      ctrl_setup_n = sb.setup_of_tag(tag, read_cycle);
    endtask

    function bit ctrl_stale_model();
      return ctrl_setup_n == 0 || sb.setups != ctrl_setup_n;
    endfunction

    task ctrl_superseded(output bit superseded);
      bit [31:0] value;
      fw.read(RegSetupCtrl, value);
      if (value[SetupArmErr]) fw.write(RegSetupCtrl, 32'd1 << SetupArmErr);
      superseded = value[SetupPending] || value[SetupTagLsb+:4] != ctrl_tag || value[SetupArmErr];
    endtask

    // EP0 ARM for the request being answered; 0 when a newer SETUP superseded it.
    task ep0_arm(bit dir_in, bit [31:0] addr, int unsigned len, bit zlp, output bit taken);
      bit superseded;
      // dma may read before the scoreboard hears of the arm.
      if (dir_in && len != 0) mem.add_read_window(addr, addr + len - 1);
      fw.arm_raw(dir_in, 0, addr, len, zlp);
      ctrl_superseded(superseded);
      taken = !superseded && !ctrl_stale_model();
      if (taken) sb.on_arm(dir_in, 0, addr, len, zlp, 1'b1);
      else ctrl_dropped++;
      if (host.verbose && !taken)
        note($sformatf(
             "fw: EP0 %s arm for a superseded request (SETUP_CTRL %0b, model %0b)",
             dir_in ? "IN" : "OUT",
             superseded,
             ctrl_stale_model()
             ));
    endtask

    task ep0_stall(bit dir_in, output bit taken);
      bit superseded;
      fw.write(reg_ctrl(dir_in, 0), 32'd1 << RingCtrlStall);
      ctrl_superseded(superseded);
      taken = !superseded && !ctrl_stale_model();
      if (taken) sb.on_stall(dir_in, 0, 1'b1);
    endtask

    // Data-stage reply from a byte string: at most wLength bytes, a ZLP when shorter than
    // wLength and a multiple of MPS (USB 2.0 section 8.5.3.2); the status OUT armed too.
    task reply_in(bytes_t data, bit [15:0] length);
      int unsigned len = data.size() < length ? data.size() : length;
      longint unsigned addr = alloc(len);
      bit taken;
      for (int unsigned i = 0; i < len; i++) mem.write_byte(addr + i, data[i]);
      ep0_arm(1'b1, 32'(addr), len, len < length && len % 64 == 0, taken);
      if (taken) ep0_arm(1'b0, 32'(alloc(8)), 0, 1'b0, taken);
    endtask

    task reply_status();
      bit taken;
      ep0_arm(1'b1, 32'(alloc(0)), 0, 1'b0, taken);
    endtask

    // Protocol stall (USB 2.0 section 8.5.3.4): both EP0 directions until the next SETUP.
    task reply_stall();
      bit taken;
      ep0_stall(1'b1, taken);
      if (taken) ep0_stall(1'b0, taken);
    endtask

    function void ctrl_err_hook(longint unsigned addr, bit on_read);
      if (ctrl_err_offset < 0) return;
      ctrl_err_addr = addr + ctrl_err_offset;
      mem.add_err_range(ctrl_err_addr, ctrl_err_addr + 3, on_read, !on_read);
      ctrl_err_offset = -1;
    endfunction

    task ctrl_reply(setup_req_t req);
      bit taken;
      ctrl_last_req = req;
      if (desc != null && req.request_type[6:5] == 2'b00) chapter9_reply(req);
      else begin
        case (req.request)
          ReqSetAddress: begin
            fw.set_dev_addr(req.value[6:0]);
            ctrl_new_addr = req.value[6:0];
            reply_status();
          end
          ReqGetDescriptor: begin
            longint unsigned addr = alloc(req.length);
            void'(fill_random(addr, req.length));
            ctrl_reply_addr = addr;
            ctrl_err_hook(addr, 1'b1);
            if (host.verbose) note($sformatf("fw: read reply at 0x%08x", addr));
            ep0_arm(1'b1, 32'(addr), req.length, 1'b0, taken);
            if (taken) ep0_arm(1'b0, 32'(alloc(8)), 0, 1'b0, taken);
          end
          ReqVendorWrite: begin
            ctrl_reply_addr = alloc(req.length);
            ctrl_err_hook(ctrl_reply_addr, 1'b0);
            ep0_arm(1'b0, 32'(ctrl_reply_addr), req.length, 1'b0, taken);
            if (taken) ep0_arm(1'b1, 32'(alloc(0)), 0, 1'b0, taken);
          end
          ReqVendorStall: reply_stall();
          default: begin
            if (desc == null) tb_fail($sformatf("bench: request 0x%02x not handled", req.request));
            reply_stall();
          end
        endcase
      end
      ctrl_done++;
      if (host.verbose) note($sformatf("fw: request 0x%02x answered", req.request));
      if ($test$plusargs("verbose_fw")) begin
        bit [31:0] in_xstat;
        bit [31:0] out_xstat;
        bit [31:0] setup_ctrl;
        fw.read_xstat(1'b1, 0, in_xstat);
        fw.read_xstat(1'b0, 0, out_xstat);
        fw.read(RegSetupCtrl, setup_ctrl);
        note($sformatf(
             "fw: request 0x%02x answered: EP0 IN XSTAT 0x%08x OUT XSTAT 0x%08x SETUP_CTRL 0x%08x",
             req.request,
             in_xstat,
             out_xstat,
             setup_ctrl
             ));
      end
    endtask

    // ---------------- chapter 9 firmware (USB 2.0 section 9.4) ----------------
    function void load_descriptors();
      string file;
      if (!$value$plusargs("desc_file=%s", file))
        file = composite ? "dv/tests/cases/descriptors_composite.txt" :
            "dv/tests/cases/descriptors_single.txt";
      desc = new();
      desc.load(file);
      note($sformatf(
           "descriptor table %s: %0d endpoints, %0d strings",
           file,
           desc.eps.size(),
           desc.strings.size()
           ));
    endfunction

    // Endpoint named by wIndex (USB 2.0 figure 9-2); 0 when it is not configured.
    function bit ep_known(bit [15:0] index);
      int unsigned num = index[3:0];
      if (num == 0) return 1'b1;
      if (ctrl_config == 0) return 1'b0;
      foreach (desc.eps[i])
      if (desc.eps[i].num == num && desc.eps[i].dir_in == index[7]) return 1'b1;
      return 1'b0;
    endfunction

    task chapter9_reply(setup_req_t req);
      bytes_t data;
      bit [4:0] recipient = req.request_type[4:0];
      int unsigned ep_num = req.index[3:0];
      bit ep_in = req.index[7];
      case (req.request)
        ReqGetDescriptor: begin
          bit [7:0] index = req.value[7:0];
          case (req.value[15:8])
            DescDevice: reply_in(desc.device, req.length);
            DescConfig:
            if (index == 0) reply_in(desc.cfg_desc, req.length);
            else reply_stall();
            DescString:
            if (index < desc.strings.size()) reply_in(desc.strings[index], req.length);
            else reply_stall();
            default: reply_stall();
          endcase
        end
        ReqSetAddress: begin
          fw.set_dev_addr(req.value[6:0]);
          ctrl_new_addr = req.value[6:0];
          reply_status();
        end
        ReqSetConfiguration: begin
          if (req.value == 0) begin
            deconfigure();
            reply_status();
          end else if (req.value[7:0] == desc.config_value()) begin
            configure();
            reply_status();
          end else reply_stall();
        end
        ReqGetConfiguration: begin
          data.push_back(ctrl_config);
          reply_in(data, req.length);
        end
        ReqGetInterface: begin
          data.push_back(8'h00);
          if (ctrl_config != 0) reply_in(data, req.length);
          else reply_stall();
        end
        ReqGetStatus: begin
          if (recipient == 0) data = '{{7'd0, desc.self_powered()}, 8'h00};
          else if (recipient == 1) data = '{8'h00, 8'h00};
          else if (recipient == 2 && ep_known(req.index)) begin
            bit halt = ep_in ? ep_halt_in[ep_num] : ep_halt_out[ep_num];
            data = '{{7'd0, halt}, 8'h00};
          end
          if (data.size() != 0) reply_in(data, req.length);
          else reply_stall();
        end
        ReqClearFeature, ReqSetFeature: begin
          bit set = req.request == ReqSetFeature;
          if (recipient == 2 && req.value == FeatureEndpointHalt && ep_num != 0 && ep_known(
                  req.index
              )) begin
            fw.set_stall(ep_in, ep_num, set);
            // ClearFeature(ENDPOINT_HALT) also resets the data toggle (USB 2.0 section 9.4.5).
            if (!set) fw.toggle_clr(ep_in, ep_num);
            if (ep_in) ep_halt_in[ep_num] = set;
            else ep_halt_out[ep_num] = set;
            reply_status();
          end else reply_stall();
        end
        default: reply_stall();
      endcase
    endtask

    // SET_CONFIGURATION: every endpoint of the table gets a ring, regions packed from 0, toggles
    // at DATA0, halts clear.
    task configure();
      reset_regions();
      foreach (desc.eps[i]) begin
        ep_desc_t ep = desc.eps[i];
        if (ep.ep_type == EpIso) begin
          mkv_iso_pipe pipe;
          if (ep.dir_in && iso_in[ep.num] != null) iso_in[ep.num].active = 1'b0;
          if (!ep.dir_in && iso_out[ep.num] != null) iso_out[ep.num].active = 1'b0;
          setup_iso_ring(ep.dir_in, ep.num, ep.mps, ep.mult, pipe);
          if (ep.dir_in) iso_in[ep.num] = pipe;
          else iso_out[ep.num] = pipe;
        end else setup_ring(ep.dir_in, ep.num, ep.mps, ep.ep_type);
        if (ep.dir_in) ep_halt_in[ep.num] = 1'b0;
        else ep_halt_out[ep.num] = 1'b0;
      end
      ctrl_config = desc.config_value();
    endtask

    task deconfigure();
      foreach (desc.eps[i]) begin
        ep_desc_t ep = desc.eps[i];
        fw.config_ring(ep.dir_in, ep.num, ep.mps, ep.ep_type, 0, 1'b0);
        if (ep.ep_type == EpIso && ep.dir_in && iso_in[ep.num] != null)
          iso_in[ep.num].active = 1'b0;
        if (ep.ep_type == EpIso && !ep.dir_in && iso_out[ep.num] != null)
          iso_out[ep.num].active = 1'b0;
      end
      ctrl_config = 8'h00;
    endtask

    // Host side of enumeration (USB 2.0 chapter 9, the order a host uses): device descriptor
    // at address 0, bus reset, SET_ADDRESS, device, configuration (9 bytes, then all), string 0,
    // SET_CONFIGURATION. Every answer is compared with the descriptor table.
    task enumerate(bit [6:0] addr);
      setup_req_t req;
      bytes_t got;
      bytes_t none;
      bit ok;
      int unsigned total;
      ctrl_on = 1'b1;
      get_descriptor(DescDevice, 0, 64, desc.device, got);
      host_reset();
      set_address(addr);
      get_descriptor(DescDevice, 0, 18, desc.device, got);
      get_descriptor(DescConfig, 0, 9, desc.cfg_desc, got);
      total = {got[3], got[2]};
      get_descriptor(DescConfig, 0, 16'(total), desc.cfg_desc, got);
      get_descriptor(DescString, 0, 255, desc.strings[0], got);
      for (int unsigned i = 1; i < desc.strings.size(); i++)
        get_descriptor(DescString, 8'(i), 255, desc.strings[i], got);
      req = '{
          request_type: 8'h00,
          request: ReqSetConfiguration,
          value: 16'(desc.config_value()),
          index: 16'h0,
          length: 16'h0
      };
      control(req, none, got, ok);
      if (!ok) tb_fail("SET_CONFIGURATION stalled");
      wait_us(2);
      pipes_reset_data();
    endtask

    // GET_DESCRIPTOR; the answer must be the first wLength bytes of `expected`.
    task automatic get_descriptor(bit [7:0] desc_type, bit [7:0] index, bit [15:0] length,
                                  bytes_t expected, output bytes_t got);
      setup_req_t req = '{
          request_type: 8'h80,
          request: ReqGetDescriptor,
          value: {desc_type, index},
          index: desc_type == DescString && index != 0 ? 16'h0409 : 16'h0,
          length: length
      };
      bytes_t none;
      bytes_t want;
      bit ok;
      for (int unsigned i = 0; i < expected.size() && i < length; i++) want.push_back(expected[i]);
      control(req, none, got, ok);
      if (!ok) tb_fail($sformatf("GET_DESCRIPTOR type %0d index %0d stalled", desc_type, index));
      if (first_diff(got, want) >= 0)
        tb_fail($sformatf(
                "GET_DESCRIPTOR type %0d index %0d length %0d: got %s, table has %s",
                desc_type,
                index,
                length,
                bytes_str(
                    got, 80
                ),
                bytes_str(
                    want, 80
                )
                ));
    endtask

    // Standard request without a data stage; returns 0 when stalled.
    task std_request(bit [7:0] request_type, bit [7:0] request, bit [15:0] value, bit [15:0] index,
                     output bit ok);
      setup_req_t req = '{
          request_type: request_type,
          request: request,
          value: value,
          index: index,
          length: 16'h0
      };
      bytes_t none;
      bytes_t got;
      control(req, none, got, ok);
    endtask

    // GET_STATUS of the device (0), an interface (1) or an endpoint (2).
    task get_status(bit [4:0] recipient, bit [15:0] index, output bytes_t got, output bit ok);
      setup_req_t req = '{
          request_type: {3'b100, recipient},
          request: ReqGetStatus,
          value: 16'h0,
          index: index,
          length: 16'd2
      };
      bytes_t none;
      control(req, none, got, ok);
    endtask

    // Second bus reset of enumeration: the device returns to address 0, EP0 only.
    task host_reset();
      int unsigned resets = fw.bus_reset_cnt;
      host.bus_reset(host.hs);
      fw.wait_bus_reset(resets + 1, 1000);
      fw.config_ep0();
      ctrl_config = 8'h00;
      pipes_reset();
      wait_us(2);
    endtask

    // Pipes of data rings start at DATA0 after SET_CONFIGURATION.
    function void pipes_reset_data();
      for (int unsigned n = 1; n < MaxRings; n++) begin
        if (in_pipe[n] != null) in_pipe[n].reset_state();
        if (out_pipe[n] != null) out_pipe[n].reset_state();
      end
    endfunction

    task set_address(bit [6:0] addr);
      setup_req_t req = '{
          request_type: 8'h00,
          request: ReqSetAddress,
          value: 16'(addr),
          index: 16'h0,
          length: 16'h0
      };
      bytes_t none;
      bytes_t got;
      bit ok;
      bit was_on = ctrl_on;
      ctrl_on = 1'b1;
      control(req, none, got, ok);
      if (!ok) tb_fail("SET_ADDRESS stalled");
      host.addr = addr;
      ctrl_on   = was_on;
    endtask

    // New device address without a SETUP: DEV_ADDR, then an ACKed EP0 IN (a ZLP) applies it.
    task set_address_direct(bit [6:0] addr);
      int unsigned done = fw.in_done_cnt[0];
      fw.set_dev_addr(addr);
      fw.arm(1'b1, 0, 32'(alloc(0)), 0);
      in_pipe[0].queue_in(0, 1'b0);
      run_pipe(in_pipe[0], 200);
      fw.wait_done(1'b1, 0, done + 1, 200);
      host.addr = addr;
    endtask

    // ---------------- end of test ----------------
    task drain(int unsigned us = 5);
      wait_us(us);
    endtask

    // State of every active ring, printed when a run hangs.
    function void dump();
      for (int unsigned n = 0; n < MaxRings; n++) begin
        for (int d = 0; d < 2; d++) begin
          mkv_host_pipe p = d ? in_pipe[n] : out_pipe[n];
          mkv_ring_m r = d ? sb.in_r[n] : sb.out_r[n];
          if (p == null && !r.enabled) continue;
          $display(
              "  %s: enabled %0b busy %0b pkts %0d held %0d ends %0d | host %s | fw done %0d err %0d",
              r.name(), r.enabled, r.busy, r.pkts.size(), r.held.size(), r.end_q.size(),
              p == null ? "-" : $sformatf("queued %0d halted %0b naks %0d",
                                          d ? p.in_xfer_q.size() : p.out_q.size(), p.halted, p.naks
                                             ), d ? fw.in_done_cnt[n] : fw.out_done_cnt[n],
              d ? fw.in_err_cnt[n] : fw.out_err_cnt[n]);
        end
      end
    endfunction

    // End of a test: give firmware up to 50 us to see the DONEs the bus side has earned.
    task settle();
      for (int us = 0; us < 50; us++) begin
        bit pending = 1'b0;
        for (int unsigned n = 0; n < MaxRings; n++) begin
          if (sb.in_r[n].end_q.size() != 0 || sb.out_r[n].end_q.size() != 0) pending = 1'b1;
        end
        if (!pending) return;
        wait_us(1);
      end
    endtask

    // Answers of a class (names as in the MEASURE response_cycles lines) seen so far.
    function int unsigned response_count(string name);
      return sb.rsp_class_count(name);
    endfunction

    // Fails unless every named class has been answered at least once.
    function void require_responses(string names[$]);
      foreach (names[i])
      if (sb.rsp_class_count(names[i]) == 0)
        tb_fail($sformatf("no %s answer in this test", names[i]));
    endfunction

    function void report();
      for (int c = 0; c < RspClasses; c++)
        $display("MEASURE response_cycles %s worst %0d count %0d", RspClassName[c], sb.rsp_worst[c],
                 sb.rsp_count[c]);
      sb.report_crossings();
      sb.final_check();
      $display(
          "host: %0d transactions, %0d SOFs, %0d device NAKs, %0d NYETs; fw: %0d irqs, %0d register accesses; memory: %0d reads %0d writes %0d errs; %0d bytes checked",
          host.txn_count, host.sof_count, host.dev_naks, host.dev_nyets, fw.irq_count,
          fw.reg_writes + fw.reg_reads, mem.reads, mem.writes, mem.errs, sb.tracked_bytes());
    endfunction
  endclass

endpackage

// dma bench environment: register driver, OBI memory, packet buffer model, and the
// scoreboard that checks every OBI request, RAM access, commit, release, flush and
// interrupt against the transfer reference models.

localparam int unsigned Grace = 4;  // cycles for an abort, err or reset to reach every stage

localparam int unsigned XstatDone = 24;
localparam int unsigned XstatErr = 25;
localparam int unsigned XstatOverrun = 26;
localparam int unsigned XstatShort = 27;
localparam int unsigned XstatAborted = 28;
localparam int unsigned XstatArmErr = 29;
localparam int unsigned XstatBusy = 31;
localparam bit [31:0] XctrlArm = 32'h1;
localparam bit [31:0] XctrlZlp = 32'h2;
localparam bit [31:0] XctrlIrq = 32'h4;
localparam bit [31:0] XctrlAbort = 32'h8;

typedef struct {
  dma_xfer   owner;
  bit        we;
  bit [31:0] addr;
} obi_track_t;

typedef struct {
  bit          dir_in;
  int unsigned ring;
} job_start_t;

class dma_env;
  virtual mkv_dma_tb_if vif;
  virtual mkv_obi_if obi;
  mkv_obi_mem mem;
  dma_pbuf_model pbuf;
  int unsigned num_in;
  int unsigned num_out;
  int unsigned tx_words;
  int unsigned rx_words;
  semaphore reg_sem;

  dma_xfer cur_in[MaxRings];
  dma_xfer cur_out[MaxRings];
  dma_xfer xfers[$];
  ring_cfg_t in_cfg[MaxRings];
  ring_cfg_t out_cfg[MaxRings];
  int unsigned ram_next[2];
  bit [31:0] mem_next = 32'h1000_0000;
  out_pkt ring_order[MaxRings][$];  // OUT packets committed and not released, per ring
  epoch_t epoch;

  // OBI monitor
  bit prev_req;
  bit prev_gnt;
  obi_track_t track_q[$];
  int unsigned obi_reads;
  int unsigned obi_writes;
  int unsigned max_outstanding;
  longint unsigned first_gnt;
  longint unsigned last_rsp;

  // bus reset, suspend, flush and scheduling bookkeeping
  bit drain_active;
  longint unsigned reset_cycle;
  int unsigned resets;
  bit suspended;
  int unsigned quiet_cycles = 3000;  // after a suspend event the dma must be quiet by then
  longint unsigned quiet_from;
  bit flush_allowed[MaxRings];
  int unsigned in_flushes[MaxRings];
  bit ep0_abort_q;
  bit record_starts;
  job_start_t starts[$];
  bit out_job_open[MaxRings];
  bit evt_noise;  // random SOF and other events the dma must ignore
  bit verbose;  // +verbose: log every bench event
  logic [MaxRings-1:0] busy_seen;  // for the log only
  logic [MaxRings-1:0] head_seen;

  function new(virtual mkv_dma_tb_if vif, virtual mkv_obi_if obi, int unsigned num_in,
               int unsigned num_out, int unsigned tx_words, int unsigned rx_words);
    this.vif = vif;
    this.obi = obi;
    this.num_in = num_in;
    this.num_out = num_out;
    this.tx_words = tx_words;
    this.rx_words = rx_words;
    reg_sem = new(1);
    verbose = $test$plusargs("verbose");
    mem = new(obi);
    mem.check_writes = 1'b1;
    mem.check_reads = 1'b1;
    pbuf = new(vif, this, num_in, num_out);
    pbuf.reset_state();
  endfunction

  function void fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, vif.cycle);
    $fatal(1, "dma testbench");
  endfunction

  function void log(string msg);
    if (verbose) $display("[%0d] %s", vif.cycle, msg);
  endfunction

  function longint unsigned now();
    return vif.cycle;
  endfunction

  // ----------------------------------------------------------------------
  // Reset and background processes
  // ----------------------------------------------------------------------
  function void drive_idle();
    vif.reg_req <= '0;
    vif.in_cfg <= '0;
    vif.out_cfg <= '0;
    vif.evt <= '0;
    vif.ep0_abort <= 1'b0;
    vif.in_space <= '0;
    vif.out_head <= '0;
    vif.in_commit_ready <= 1'b0;
    vif.rx_rdata <= '0;
    obi.gnt <= 1'b0;
    obi.rvalid <= 1'b0;
    obi.err <= 1'b0;
    obi.rdata <= '0;
  endfunction

  task run();
    fork
      mem.run();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n === 1'b1) step();
      end
    join_none
  endtask

  function void step();
    longint unsigned t = now();
    logic [MaxRings-1:0] head_now;
    for (int r = 0; r < MaxRings; r++) head_now[r] = vif.out_head[r].avail;
    if (vif.out_busy !== busy_seen) log($sformatf("out_busy %b", vif.out_busy));
    if (head_now !== head_seen) log($sformatf("out_head avail %b", head_now));
    busy_seen = vif.out_busy;
    head_seen = head_now;
    obi_step(t);
    reg_step(t);
    evt_step(t);
    pbuf.step();
    irq_step(t);
    model_done_step(t);
    drain_step(t);
    if (mem.violations != 0) fail({"DR-11/OBI memory: ", mem.first_violation});
    if (evt_noise && !suspended && $urandom_range(999) == 0) noise_evt();
  endfunction

  function void noise_evt();
    evt_msg_t msg = '0;
    evt_kind_e kinds[4] = '{EvtSof, EvtSpeed, EvtStallClr, EvtError};
    msg.valid = 1'b1;
    msg.word.kind = kinds[$urandom_range(3)];
    msg.word.epoch = epoch;
    msg.word.frame = FrameW'($urandom());
    msg.word.in_mask = MaxRings'($urandom());
    msg.word.out_mask = MaxRings'($urandom());
    vif.evt <= msg;
  endfunction

  // ----------------------------------------------------------------------
  // OBI monitor and request rules
  // ----------------------------------------------------------------------
  function dma_xfer find_owner(bit [31:0] addr, bit we, bit [3:0] be);
    bit [31:0] word_addr = addr & 32'hFFFF_FFFC;
    for (int i = xfers.size() - 1; i >= 0; i--) begin
      dma_xfer x = xfers[i];
      if (x.dir_in == we || x.len == 0) continue;
      if (!we) begin
        if (word_addr >= (x.addr & 32'hFFFF_FFFC) && word_addr <= x.addr + x.len - 1) return x;
      end else begin
        for (int lane = 0; lane < 4; lane++) begin
          if (be[lane] && word_addr + lane >= x.addr && word_addr + lane < x.addr + x.len) return x;
        end
      end
    end
    return null;
  endfunction

  // Work for a transfer must stop Grace cycles after it ends. RX RAM reads of an aborted
  // or halted job (read-ahead with no write or release behind it) have no effect: allowed.
  function void check_activity(dma_xfer x, string what, longint unsigned t, bit aborted_ok = 1'b0);
    if (!x.live && !(aborted_ok && x.state inside {XferAborted, XferErr}) &&
        t > x.dead_cycle + Grace) begin
      fail(
          $sformatf(
          "%s for %s after it ended (%s at cycle %0d)", what, x.name(), x.state.name(), x.dead_cycle
          ));
    end
    if (x.wait_drain) begin
      fail($sformatf(
           "%s for %s, armed during the bus reset drain, before the drain ended", what, x.name()));
    end
    if (suspended && t > quiet_from) begin
      fail($sformatf("DR-7: %s for %s while suspended", what, x.name()));
    end
  endfunction

  function void obi_step(longint unsigned t);
    bit req = obi.req === 1'b1;
    bit gnt = obi.gnt === 1'b1;
    if (obi.rvalid === 1'b1 && obi.stray === 1'b1) begin
      // Unasked response injected by the memory: no transaction of ours may be outstanding.
      if (track_q.size() != 0) fail("stray response injected with a transaction outstanding");
      log($sformatf("OBI stray response, err %b", obi.err));
    end else if (obi.rvalid === 1'b1) begin
      obi_track_t track;
      if (track_q.size() == 0) fail("OBI rvalid with nothing outstanding");
      track = track_q.pop_front();
      last_rsp = t;
      if (obi.err === 1'b1) log($sformatf("OBI err response for 0x%08x", track.addr));
      if (obi.err === 1'b1 && track.owner != null) on_err_response(track.owner, t);
    end
    if (req && !(prev_req && !prev_gnt)) begin
      dma_xfer x = find_owner(obi.addr, obi.we, obi.be);
      string   kind = obi.we ? "write" : "read";
      if (x == null) begin
        fail($sformatf(
             "OBI %s of 0x%08x (be %b) belongs to no armed transfer", kind, obi.addr, obi.be));
      end
      check_activity(x, $sformatf("OBI %s of 0x%08x", kind, obi.addr), t);
      if (drain_active && t > reset_cycle + Grace) begin
        fail($sformatf("new OBI %s of 0x%08x during the bus reset drain", kind, obi.addr));
      end
      if (record_starts && x.dir_in) begin
        int unsigned pkt = ((obi.addr & 32'hFFFF_FFFC) - (x.addr & 32'hFFFF_FFFC)) / x.mps;
        if (!x.started.exists(pkt)) begin
          job_start_t start;
          x.started[pkt] = 1'b1;
          start.dir_in = 1'b1;
          start.ring = x.ring;
          starts.push_back(start);
        end
      end
    end
    if (req && gnt && obi.we && obi.be != 4'b1111) check_partial_write(obi.addr, obi.be);
    if (req && gnt) begin
      obi_track_t track;
      log($sformatf(
          "OBI %s 0x%08x be %b wdata 0x%08x", obi.we ? "write" : "read", obi.addr, obi.be, obi.wdata
          ));
      track.owner = find_owner(obi.addr, obi.we, obi.be);
      track.we = obi.we;
      track.addr = obi.addr;
      track_q.push_back(track);
      if (track_q.size() > max_outstanding) max_outstanding = track_q.size();
      if (obi_reads + obi_writes == 0) first_gnt = t;
      if (obi.we) obi_writes++;
      else obi_reads++;
    end
    prev_req = req;
    prev_gnt = gnt;
  endfunction

  // Byte enables only on the first and last word of a packet's destination.
  function void check_partial_write(bit [31:0] addr, bit [3:0] be);
    dma_xfer x = find_owner(addr, 1'b1, be);
    bit [31:0] first;
    bit [31:0] last;
    if (x == null || ring_order[x.ring].size() == 0) return;  // reported by the other checks
    first = x.addr + x.done_bytes;
    last  = first + x.out_take(ring_order[x.ring][0].data.size()) - 1;
    if ((addr & 32'hFFFF_FFFC) != (first & 32'hFFFF_FFFC) &&
        (addr & 32'hFFFF_FFFC) != (last & 32'hFFFF_FFFC)) begin
      fail($sformatf(
           "%s: partial write (be %b) at 0x%08x inside the packet 0x%08x..0x%08x",
           x.name(),
           be,
           addr,
           first,
           last
           ));
    end
  endfunction

  function void on_err_response(dma_xfer x, longint unsigned t);
    if (x.live && !x.wait_drain) begin
      x.err_seen = 1'b1;
      x.live = 1'b0;
      x.dead_cycle = t;
      x.state = XferErr;
    end else if (t <= x.dead_cycle + Grace && x.state == XferAborted) begin
      x.err_maybe = 1'b1;  // raced with the abort: ERR or ABORTED
    end
  endfunction

  function void drain_step(longint unsigned t);
    if (!drain_active || t <= reset_cycle + Grace) return;
    if (track_q.size() != 0 || obi.req === 1'b1) return;
    drain_active = 1'b0;
    foreach (xfers[i]) xfers[i].wait_drain = 1'b0;
  endfunction

  // ----------------------------------------------------------------------
  // Register writes as the dma sees them; events
  // ----------------------------------------------------------------------
  function void reg_step(longint unsigned t);
    dma_reg_req_t req = vif.reg_req;
    dma_xfer x;
    if (req.req !== 1'b1 || !req.we || req.reg_sel != DmaRegCtrl) return;
    x = req.dir_in ? cur_in[req.ring] : cur_out[req.ring];
    if (req.wdata & XctrlAbort) begin
      if (req.dir_in) flush_allowed[req.ring] = 1'b1;
      abort_xfer(x, t);
    end else if (req.wdata & XctrlArm) begin
      bit enabled = req.dir_in ? vif.in_cfg[req.ring].enable : vif.out_cfg[req.ring].enable;
      if (x != null && x.arm_cycle == 0 && !enabled) begin
        x.arm_cycle = t;  // disabled ring: refused with ARM_ERR
        x.live = 1'b0;
        x.dead_cycle = t;
        x.state = XferRefused;
        x.expect_arm_err = 1'b1;
      end else if (x != null && x.arm_cycle == 0) begin
        x.arm_cycle = t;
        x.wait_drain = drain_active;
        x.armed_in_drain = drain_active;
      end else if (x != null && x.live) begin
        x.expect_arm_err = 1'b1;  // ARM while busy
      end
    end
  endfunction

  function void evt_step(longint unsigned t);
    evt_msg_t msg = vif.evt;
    if (msg.valid === 1'b1) begin
      case (msg.word.kind)
        EvtBusReset: on_bus_reset(t);
        EvtSuspend: begin
          suspended  = 1'b1;
          quiet_from = t + quiet_cycles;
        end
        EvtResume: suspended = 1'b0;
        default: ;
      endcase
      vif.evt <= '0;
    end
    if (vif.ep0_abort === 1'b1 && !ep0_abort_q) on_ep0_abort(t);
    ep0_abort_q = vif.ep0_abort === 1'b1;
  endfunction

  // An abort within Grace of the reference's completion may land either way.
  function void abort_xfer(dma_xfer x, longint unsigned t);
    if (x == null || x.arm_cycle == 0) return;  // ARM not written yet: nothing to abort
    if (x.state == XferDone && t <= x.dead_cycle + Grace) x.end_either = 1'b1;
    // err seen but the ring not halted yet (no error interrupt): ERR or ABORTED.
    if (x.state == XferErr && x.err_pulses == 0) x.err_or_abort = 1'b1;
    if (!x.live) return;
    x.live = 1'b0;
    x.dead_cycle = t;
    x.state = XferAborted;
  endfunction

  function void on_bus_reset(longint unsigned t);
    log("bus reset event");
    resets++;
    reset_cycle  = t;
    drain_active = 1'b1;
    foreach (xfers[i]) abort_xfer(xfers[i], t);
    for (int r = 0; r <= num_in; r++) flush_allowed[r] = 1'b1;
    // prot: flush every OUT ring, data rings disabled (regs clears ENABLE).
    for (int r = 0; r <= num_out; r++) begin
      pbuf.out_pending[r].delete();
      pbuf.out_flush(r, 1'b0);
    end
    for (int r = 1; r < MaxRings; r++) begin
      in_cfg[r].enable  = 1'b0;
      out_cfg[r].enable = 1'b0;
    end
    drive_cfg();
  endfunction

  function void on_ep0_abort(longint unsigned t);
    log("ep0_abort rises");
    abort_xfer(cur_in[0], t);
    abort_xfer(cur_out[0], t);
    flush_allowed[0] = 1'b1;
  endfunction

  // ----------------------------------------------------------------------
  // Interrupts and reference completion
  // ----------------------------------------------------------------------
  function void irq_step(longint unsigned t);
    for (int r = 0; r < MaxRings; r++) begin
      if (vif.in_done[r] === 1'b1) on_done_pulse(1'b1, r, t);
      if (vif.out_done[r] === 1'b1) on_done_pulse(1'b0, r, t);
      if (vif.in_err[r] === 1'b1) on_err_pulse(1'b1, r, t);
      if (vif.out_err[r] === 1'b1) on_err_pulse(1'b0, r, t);
    end
  endfunction

  function void on_done_pulse(bit dir_in, int unsigned r, longint unsigned t);
    dma_xfer x = dir_in ? cur_in[r] : cur_out[r];
    string   dir = dir_in ? "IN" : "OUT";
    if (x == null) fail($sformatf("done interrupt on %s ring %0d with no transfer", dir, r));
    if (!x.irq) fail($sformatf("done interrupt for %s, armed without IRQ", x.name()));
    if (!x.model_done || t < x.min_done_cycle) begin
      fail($sformatf(
           "done interrupt for %s before the reference finished (%0d of %0d commits, %0d bytes)",
           x.name(),
           x.commits,
           x.pkts.size(),
           x.done_bytes
           ));
    end
    x.done_pulses++;
    if (x.done_pulses > 1) fail($sformatf("second done interrupt for %s", x.name()));
  endfunction

  function void on_err_pulse(bit dir_in, int unsigned r, longint unsigned t);
    dma_xfer x = dir_in ? cur_in[r] : cur_out[r];
    string   dir = dir_in ? "IN" : "OUT";
    if (x == null || !(x.err_seen || x.err_maybe)) begin
      fail($sformatf(
           "error interrupt on %s ring %0d without an err response to a live transfer", dir, r));
    end
    x.err_pulses++;
    log($sformatf(
        "error interrupt for %s, %0d cycles after the err response", x.name(), t - x.dead_cycle));
    if (x.err_pulses > 1) fail($sformatf("second error interrupt for %s", x.name()));
  endfunction

  function void model_done_step(longint unsigned t);
    for (int r = 0; r <= num_in; r++) begin
      dma_xfer x = cur_in[r];
      if (x == null || !x.live || x.model_done || x.arm_cycle == 0) continue;
      if (x.commits == x.pkts.size() && pbuf.in_empty_drv[r]) finish_model(x, t, t + 1);
    end
  endfunction

  function void finish_model(dma_xfer x, longint unsigned t, longint unsigned min_done);
    log($sformatf("reference done: %s", x.name()));
    if (x.state == XferAborted) begin  // completed inside the abort's Grace: either end
      x.model_done = 1'b1;
      x.min_done_cycle = min_done;
      x.end_either = 1'b1;
      return;
    end
    x.model_done = 1'b1;
    x.min_done_cycle = min_done;
    x.live = 1'b0;
    x.dead_cycle = t;
    x.state = XferDone;
  endfunction

  // ----------------------------------------------------------------------
  // Packet buffer callbacks
  // ----------------------------------------------------------------------
  function void on_tx_write(int unsigned r);
    dma_xfer x = cur_in[r];
    log($sformatf("TX RAM write, IN ring %0d", r));
    if (x == null) fail($sformatf("TX RAM write for IN ring %0d, which has no transfer", r));
    check_activity(x, "TX RAM write", now());
  endfunction

  function void on_in_commit(int unsigned r, int unsigned len, pid_e pid, bit first, byte data[$]);
    dma_xfer x = cur_in[r];
    in_pkt_t pkt;
    if (x == null) fail($sformatf("commit on IN ring %0d, which has no transfer", r));
    check_activity(x, "commit", now());
    if (x.commits >= x.pkts.size()) begin
      fail($sformatf(
           "extra commit (%0d bytes) for %s, which has %0d packets", len, x.name(), x.pkts.size()));
    end
    pkt = x.pkts[x.commits];
    if (len != pkt.len) begin
      fail($sformatf(
           "%s packet %0d: commit of %0d bytes, expected %0d", x.name(), x.commits, len, pkt.len));
    end
    if (x.ep_type == EpIso && pid != pkt.pid) begin
      fail($sformatf(
           "%s packet %0d: PID %s, expected %s (mult %0d)",
           x.name(),
           x.commits,
           pid.name(),
           pkt.pid.name(),
           x.mult
           ));
    end
    if (first != pkt.first) begin
      fail($sformatf(
           "%s packet %0d: first-of-group %0b, expected %0b (%s, mult %0d)",
           x.name(),
           x.commits,
           first,
           pkt.first,
           x.ep_type.name(),
           x.mult
           ));
    end
    foreach (data[i]) begin
      byte expected = mem.read_byte(x.addr + pkt.offset + i);
      if (data[i] != expected) begin
        fail($sformatf(
             "%s packet %0d byte %0d: 0x%02x, expected 0x%02x",
             x.name(),
             x.commits,
             i,
             data[i],
             expected
             ));
      end
    end
    x.commits++;
    log($sformatf("commit %s packet %0d len %0d", x.name(), x.commits - 1, len));
  endfunction

  // A flush may drop committed packets only of a transfer that is no longer live.
  function void on_in_discard(int unsigned r, int unsigned packets);
    dma_xfer x = cur_in[r];
    if (packets != 0 && x != null && x.live) begin
      fail($sformatf(
           "flush of IN ring %0d dropped %0d committed packets of live %s", r, packets, x.name()));
    end
  endfunction

  function void on_in_flush(int unsigned r);
    log($sformatf("flush of IN ring %0d", r));
    if (!flush_allowed[r]) fail($sformatf("flush of IN ring %0d without an abort or reset", r));
    in_flushes[r]++;
  endfunction

  function void on_rx_read(int unsigned r);
    dma_xfer x = cur_out[r];
    log($sformatf("RX RAM read, OUT ring %0d", r));
    if (x == null) fail($sformatf("RX RAM read for OUT ring %0d, which has no transfer", r));
    check_activity(x, "RX RAM read", now(), 1'b1);
    if (!out_job_open[r]) begin
      out_job_open[r] = 1'b1;
      if (record_starts) begin
        job_start_t start;
        start.dir_in = 1'b0;
        start.ring   = r;
        starts.push_back(start);
      end
    end
  endfunction

  function void on_out_commit(int unsigned r, out_pkt pkt);
    ring_order[r].push_back(pkt);
    if (ring_order[r].size() == 1) refresh_out_expect(r);
  endfunction

  function void on_out_flush(int unsigned r);
    ring_order[r].delete();
    out_job_open[r] = 1'b0;
  endfunction

  function void on_out_release(int unsigned r, int unsigned len);
    dma_xfer x = cur_out[r];
    out_pkt pkt;
    int unsigned taken;
    if (x == null) fail($sformatf("release on OUT ring %0d, which has no transfer", r));
    check_activity(x, "OUT release", now());
    if (ring_order[r].size() == 0) fail($sformatf("OUT ring %0d release with no packet held", r));
    pkt = ring_order[r].pop_front();
    log($sformatf("release %s packet of %0d bytes", x.name(), len));
    if (pkt.data.size() != len)
      fail($sformatf("OUT ring %0d head length mismatch in the bench", r));
    taken = x.out_take(len);
    for (int i = 0; i < taken; i++) begin
      longint unsigned a = x.addr + x.done_bytes + i;
      if (!mem.written(a) || mem.read_byte(a) != pkt.data[i]) begin
        fail($sformatf(
             "%s: packet of %0d bytes released before byte %0d (0x%08x) was written",
             x.name(),
             len,
             i,
             a
             ));
      end
    end
    out_job_open[r] = 1'b0;
    if (x.out_consume(len)) finish_model(x, now(), now());
    x.packets++;
    refresh_out_expect(r);
  endfunction

  // Expected bytes of the head packet for the ring's live transfer (DR-11 check).
  function void refresh_out_expect(int unsigned r);
    dma_xfer x = cur_out[r];
    out_pkt pkt;
    int unsigned taken;
    if (x == null || !x.live || x.model_done || ring_order[r].size() == 0) return;
    pkt   = ring_order[r][0];
    taken = x.out_take(pkt.data.size());
    for (int i = 0; i < taken; i++) mem.expect_write_byte(x.addr + x.done_bytes + i, pkt.data[i]);
  endfunction

  // ----------------------------------------------------------------------
  // Register driver: one access, rdata the cycle after.
  // ----------------------------------------------------------------------
  task reg_access(bit we, bit dir_in, int unsigned ring, dma_reg_e sel, bit [31:0] wdata,
                  output bit [31:0] rdata);
    dma_reg_req_t req = '0;
    reg_sem.get(1);
    @(posedge vif.clk);
    req.req = 1'b1;
    req.we = we;
    req.dir_in = dir_in;
    req.ring = ring_idx_t'(ring);
    req.reg_sel = sel;
    req.wdata = wdata;
    req.be = '1;
    vif.reg_req <= req;
    @(posedge vif.clk);
    vif.reg_req <= '0;
    @(posedge vif.clk);
    rdata = vif.reg_rdata;
    log($sformatf(
        "reg %s %s ring %0d %s 0x%08x",
        we ? "write" : "read",
        dir_in ? "IN" : "OUT",
        ring,
        sel.name(),
        we ? wdata : rdata
        ));
    reg_sem.put(1);
  endtask

  task reg_write(bit dir_in, int unsigned ring, dma_reg_e sel, bit [31:0] wdata);
    bit [31:0] unused;
    reg_access(1'b1, dir_in, ring, sel, wdata, unused);
  endtask

  task reg_read(bit dir_in, int unsigned ring, dma_reg_e sel, output bit [31:0] rdata);
    reg_access(1'b0, dir_in, ring, sel, 32'h0, rdata);
  endtask

  // ----------------------------------------------------------------------
  // Test helpers
  // ----------------------------------------------------------------------
  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  function void drive_cfg();
    ring_cfg_t [MaxRings-1:0] in_vec = '0;
    ring_cfg_t [MaxRings-1:0] out_vec = '0;
    for (int r = 0; r < MaxRings; r++) begin
      in_vec[r]  = in_cfg[r];
      out_vec[r] = out_cfg[r];
    end
    vif.in_cfg  <= in_vec;
    vif.out_cfg <= out_vec;
  endfunction

  function void set_obi(int unsigned lat_min, int unsigned lat_max, int unsigned stall_pct);
    mem.lat_min = lat_min;
    mem.lat_max = lat_max;
    mem.gnt_stall_pct = stall_pct;
  endfunction

  // Ring configuration; data rings get consecutive regions of their RAM.
  function void setup_ring(bit dir_in, int unsigned r, ep_type_e ep_type, int unsigned mps,
                           int unsigned mult = 1);
    int unsigned dir = dir_in ? 1 : 0;
    int unsigned ram_words = dir_in ? tx_words : rx_words;
    ring_cfg_t   cfg = '0;
    cfg.enable = 1'b1;
    cfg.ep_type = ep_type;
    cfg.mult = 2'(mult);
    cfg.mps = MpsW'(mps);
    if (r != 0) begin
      int unsigned words = (mps + 7) / 8;
      if (!pbuf.layout_set[dir][r]) begin
        pbuf.layout_base[dir][r]  = ram_next[dir];
        pbuf.layout_words[dir][r] = words;
        pbuf.layout_set[dir][r]   = 1'b1;
        ram_next[dir] += 2 * words;
      end else if (pbuf.layout_words[dir][r] < words) begin
        fail("bench: ring reconfigured with a larger MPS");
      end
      if (ram_next[dir] > ram_words) fail("bench: ring layout does not fit the RAM");
      cfg.base = RamAddrW'(pbuf.layout_base[dir][r]);
    end
    if (dir_in) in_cfg[r] = cfg;
    else out_cfg[r] = cfg;
    drive_cfg();
  endfunction

  function void set_enable(bit dir_in, int unsigned r, bit enable);
    if (dir_in) in_cfg[r].enable = enable;
    else out_cfg[r].enable = enable;
    drive_cfg();
  endfunction

  function bit [31:0] alloc_mem(int unsigned len);
    bit [31:0] addr = mem_next;
    mem_next = (mem_next + len + 64 + 255) & 32'hFFFF_FF00;
    return addr;
  endfunction

  // Arms a transfer; for IN the source bytes are random.
  task arm(bit dir_in, int unsigned r, int unsigned len, bit zlp, bit irq, int unsigned offset,
           output dma_xfer x);
    ring_cfg_t cfg = dir_in ? in_cfg[r] : out_cfg[r];
    bit [31:0] addr = alloc_mem(len) + offset;
    x = new(dir_in, r, addr, len, zlp, irq, cfg);
    if (dir_in) begin
      for (int i = 0; i < len; i++) mem.write_byte(addr + i, byte'($urandom()));
      if (len != 0) mem.add_read_window(addr & 32'hFFFF_FFFC, addr + len - 1);
    end
    reg_write(dir_in, r, DmaRegAddr, addr);
    reg_write(dir_in, r, DmaRegLen, len);
    xfers.push_back(x);
    if (dir_in) cur_in[r] = x;
    else begin
      cur_out[r] = x;
      refresh_out_expect(r);
    end
    reg_write(dir_in, r, DmaRegCtrl, XctrlArm | (zlp ? XctrlZlp : 0) | (irq ? XctrlIrq : 0));
  endtask

  function void send_out(int unsigned r, int unsigned len);
    out_pkt pkt = new(len);
    pbuf.out_pending[r].push_back(pkt);
  endfunction

  // OUT packet lengths for a transfer, ending exactly at the packet that ends it.
  // style 0: MPS packets until the length is used up (last one short if needed);
  // 1: ends early on a short packet; 2: ends early on a ZLP; 3: the last packet is
  // longer than the room left (overrun). Styles that cannot apply fall back to 0.
  function void out_plan(int unsigned len, int unsigned mps, int unsigned style,
                         ref int unsigned lens[$]);
    int unsigned full;
    int unsigned room;
    lens.delete();
    if ((style == 1 || style == 2) && len >= 1) begin
      full = $urandom_range((len - 1) / mps, 0);
      room = len - full * mps;
      repeat (full) lens.push_back(mps);
      lens.push_back(style == 2 ? 0 : $urandom_range(room - 1 < mps - 1 ? room - 1 : mps - 1, 0));
      return;
    end
    if (style == 3) begin
      full = len == 0 ? 0 : (len - 1) / mps;
      room = len - full * mps;
      if (room < mps) begin
        repeat (full) lens.push_back(mps);
        lens.push_back($urandom_range(mps, room + 1));
        return;
      end
    end
    room = len;
    while (room >= mps) begin
      lens.push_back(mps);
      room -= mps;
    end
    if (room != 0 || len == 0) lens.push_back(room);
  endfunction

  // Waits for the reference to finish, then for the dma's interrupt and status.
  task wait_done(dma_xfer x, int unsigned timeout = 200000);
    int unsigned waited = 0;
    while (!x.model_done && x.state == XferArmed && waited < timeout) begin
      @(posedge vif.clk);
      waited++;
    end
    if (x.state != XferDone) begin
      fail($sformatf(
           "%s did not complete: %s after %0d cycles (%0d of %0d commits, %0d bytes)",
           x.name(),
           x.state.name(),
           waited,
           x.commits,
           x.pkts.size(),
           x.done_bytes
           ));
    end
    check_end(x);
  endtask

  // Polls XSTAT until the dma reports the reference's end state, then checks every field.
  task check_end(dma_xfer x, int unsigned timeout = 2000);
    bit [31:0] stat;
    bit [31:0] ctrl;
    int unsigned waited = 0;
    bit reached;
    do begin
      reg_read(x.dir_in, x.ring, DmaRegStatus, stat);
      waited += 3;
      case (x.state)
        XferDone:
        reached = (stat[XstatDone] || x.end_either && stat[XstatAborted]) && !stat[XstatBusy];
        XferErr:
        reached = (stat[XstatErr] || x.err_or_abort && stat[XstatAborted]) && !stat[XstatBusy];
        XferAborted:
        reached = (stat[XstatAborted] || x.err_maybe && stat[XstatErr] ||
                   x.end_either && stat[XstatDone]) && !stat[XstatBusy];
        XferRefused: reached = stat[XstatArmErr] && !stat[XstatBusy];
        default: reached = 1'b0;
      endcase
      if (!reached) wait_cycles(7);
      waited += 7;
    end while (!reached && waited < timeout);
    if (!reached) begin
      fail(
          $sformatf(
          "%s: XSTAT 0x%08x, expected %s within %0d cycles", x.name(), stat, x.state.name(), timeout
          ));
    end
    if (x.state == XferDone && x.irq) begin
      waited = 0;
      while (x.done_pulses == 0 && waited < 200) begin
        @(posedge vif.clk);
        waited++;
      end
    end
    if (x.state == XferErr && stat[XstatErr]) begin
      waited = 0;
      while (x.err_pulses == 0 && waited < 200) begin
        @(posedge vif.clk);
        waited++;
      end
    end
    reg_read(x.dir_in, x.ring, DmaRegCtrl, ctrl);
    check_fields(x, stat, ctrl);
  endtask

  function void check_fields(dma_xfer x, bit [31:0] stat, bit [31:0] ctrl);
    string where = $sformatf("%s XSTAT 0x%08x", x.name(), stat);
    if (ctrl[0]) fail($sformatf("%s: XCTRL ARM still 1 at the end", x.name()));
    if (stat[XstatArmErr] != x.expect_arm_err) fail({where, ": ARM_ERR"});
    case (x.state)
      XferDone: begin
        int unsigned bytes = x.dir_in ? x.len : x.done_bytes;
        if (x.end_either && stat[XstatAborted]) return;  // the abort won the race
        if (stat[XstatErr] || stat[XstatAborted]) fail({where, ": ERR or ABORTED with DONE"});
        if (stat[19:0] != bytes)
          fail($sformatf("%s: bytes done %0d, expected %0d", where, stat[19:0], bytes));
        if (stat[XstatOverrun] != x.overrun) fail({where, ": OVERRUN"});
        if (!x.dir_in && !x.short_either && stat[XstatShort] != x.short_end) begin
          fail($sformatf("%s: SHORT, expected %0d", where, x.short_end));
        end
        if (x.done_pulses != (x.irq ? 1 : 0)) begin
          fail($sformatf("%s: %0d done interrupts, IRQ %0d", where, x.done_pulses, x.irq));
        end
        if (x.err_pulses != 0) fail({where, ": error interrupt"});
      end
      XferErr: begin
        if (stat[XstatDone]) fail({where, ": DONE after an err"});
        if (stat[XstatErr] && stat[XstatAborted]) fail({where, ": ERR and ABORTED"});
        if (x.err_pulses != (stat[XstatErr] ? 1 : 0)) begin
          fail($sformatf("%s: %0d error interrupts", where, x.err_pulses));
        end
        if (x.done_pulses != 0) fail({where, ": done interrupt"});
      end
      XferAborted: begin
        if (stat[XstatDone] && !x.end_either) fail({where, ": DONE on an aborted transfer"});
        if (!x.err_maybe && (stat[XstatErr] || x.err_pulses != 0)) begin
          fail({where, ": ERR on an aborted transfer (err response not dropped)"});
        end
        if (x.done_pulses != 0 && !(x.end_either && stat[XstatDone])) begin
          fail({where, ": done interrupt"});
        end
      end
      XferRefused: ;  // ARM_ERR checked above; the rest is the previous transfer's
      default: fail({where, ": bench state"});
    endcase
  endfunction

  task evt_pulse(evt_kind_e kind);
    evt_msg_t msg = '0;
    msg.valid = 1'b1;
    msg.word.kind = kind;
    if (kind == EvtBusReset) epoch++;
    msg.word.epoch = epoch;
    @(posedge vif.clk);
    vif.evt <= msg;
    @(posedge vif.clk);  // the dma samples it here; evt_step clears it
  endtask

  // Holds the register port so no register write lands in the reset's own cycle.
  task bus_reset();
    reg_sem.get(1);
    evt_pulse(EvtBusReset);
    reg_sem.put(1);
  endtask

  task wait_drain_end(int unsigned timeout = 5000);
    int unsigned waited = 0;
    while (drain_active && waited < timeout) begin
      @(posedge vif.clk);
      waited++;
    end
    if (drain_active) fail("bus reset drain never ended (responses still outstanding)");
  endtask

  task wait_out_flushes(int unsigned timeout = 5000);
    int unsigned waited = 0;
    bit done;
    do begin
      done = 1'b1;
      for (int r = 0; r <= num_out; r++) done &= pbuf.out_flush_done(r);
      if (!done) @(posedge vif.clk);
      waited++;
    end while (!done && waited < timeout);
    if (!done) begin
      for (int r = 0; r <= num_out; r++) begin
        if (!pbuf.out_flush_done(r)) begin
          fail($sformatf("OUT ring %0d flush never applied: dma_pbuf_out_busy stays high", r));
        end
      end
    end
  endtask

  // Every IN ring must see a flush after the given counts.
  task expect_in_flushes(int unsigned flushes_before[MaxRings], int unsigned first,
                         int unsigned last, int unsigned timeout = 3000);
    int unsigned waited = 0;
    bit done;
    do begin
      done = 1'b1;
      for (int r = first; r <= last; r++) done &= in_flushes[r] > flushes_before[r];
      if (!done) @(posedge vif.clk);
      waited++;
    end while (!done && waited < timeout);
    for (int r = first; r <= last; r++) begin
      if (in_flushes[r] <= flushes_before[r]) fail($sformatf("IN ring %0d was not flushed", r));
    end
  endtask

  task wait_quiet(int unsigned timeout = 5000);
    int unsigned waited = 0;
    while ((track_q.size() != 0 || obi.req === 1'b1) && waited < timeout) begin
      @(posedge vif.clk);
      waited++;
    end
    if (track_q.size() != 0) fail("OBI responses still outstanding at the end");
  endtask
endclass

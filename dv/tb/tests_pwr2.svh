// Power-state tests: arms during suspend entry, bus reset with the dma clock gated, reset
// after HS idle, detach in suspend, register access from an ungated CPU clock.

  // Helpers shared by the tests below: clock-stop waits and transfers split into the
  // firmware arm and the host side, so the two can straddle a suspend or a bus reset.
  virtual class mkv_pwr2_test extends mkv_pwr_test;
    function new(mkv_env env, string name);
      super.new(env, name);
    endfunction

    // sys_clk stopped: clk_req low and the clock controller has dropped clk_ack.
    task wait_clocks_stopped(realtime limit, string what);
      realtime start = $realtime;
      while (!(pvif.clk_req === 1'b0 && pvif.clk_ack === 1'b0)) begin
        if ($realtime - start > limit) tb_fail($sformatf("sys_clk still running %s", what));
        #100ns;
      end
    endtask

    // IN transfer armed now, read by the host later (host_in).
    task arm_in(int unsigned ring, int unsigned len, output bytes_t src);
      longint unsigned addr = env.alloc(len, $urandom_range(3));
      src = env.fill_random(addr, len);
      env.fw.arm(1'b1, ring, 32'(addr), len);
    endtask

    task host_in(int unsigned ring, bytes_t src, int unsigned done_before);
      bytes_t got;
      int unsigned first = env.in_pipe[ring].in_data.size();
      env.in_pipe[ring].queue_in(src.size(), 1'b0);
      env.run_pipe(env.in_pipe[ring], 2000);
      for (int unsigned i = first; i < env.in_pipe[ring].in_data.size(); i++) begin
        foreach (env.in_pipe[ring].in_data[i][k]) got.push_back(env.in_pipe[ring].in_data[i][k]);
      end
      if (first_diff(got, src) >= 0) begin
        tb_fail($sformatf(
                "IN ring %0d: host got %s, memory had %s", ring, bytes_str(got), bytes_str(src)));
      end
      env.fw.wait_done(1'b1, ring, done_before + 1, 2000);
    endtask

    // OUT transfer armed now for exactly len bytes, sent by the host later (host_out).
    task arm_out(int unsigned ring, int unsigned len, output longint unsigned addr);
      addr = env.alloc(len, $urandom_range(3));
      env.fw.arm(1'b0, ring, 32'(addr), len);
    endtask

    task host_out(int unsigned ring, longint unsigned addr, int unsigned len,
                  int unsigned done_before);
      bytes_t data = random_bytes(len);
      bytes_t got;
      env.out_pipe[ring].queue_out(data, 1'b0);
      env.run_pipe(env.out_pipe[ring], 2000);
      env.fw.wait_done(1'b0, ring, done_before + 1, 2000);
      got = env.mem_bytes(addr, len);
      if (first_diff(got, data) >= 0) begin
        tb_fail($sformatf(
                "OUT ring %0d: memory has %s, host sent %s", ring, bytes_str(got), bytes_str(data)
                ));
      end
    endtask

    // SET_ADDRESS through the firmware's control handler, its status stage done, then EP0
    // IN data at the new address.
    task enumerate_ep0();
      int unsigned done = env.fw.in_done_cnt[0];
      env.set_address(7'(1 + $urandom_range(100)));
      env.fw.wait_done(1'b1, 0, done + 1, 200);
      env.in_xfer(0, $urandom_range(64, 1), 1'b0, 0);
    endtask

    task check_xstat(bit dir_in, int unsigned ring, bit [31:0] must_set, bit [31:0] must_clear,
                     string what);
      bit [31:0] xstat;
      env.fw.read_xstat(dir_in, ring, xstat);
      if ((xstat & must_set) != must_set || (xstat & must_clear) != 0) begin
        tb_fail($sformatf("%s ring %0d XSTAT 0x%08x %s", dir_in ? "IN" : "OUT", ring, xstat, what));
      end
    endtask
  endclass

  // ------------------------------------------------------------------------
  // DR-7: IN and OUT arms written after the suspend evt (dma stop latched, quiescent
  // reported) and before lpm_aon stops the clocks. No DMA OBI request may issue from the
  // suspend evt to the host resume; after it both transfers complete with exact data.
  // ------------------------------------------------------------------------
  class test_dr7_arm_suspend_entry extends mkv_pwr2_test;
    function new(mkv_env env);
      super.new(env, "dr7_arm_suspend_entry");
    endfunction

    virtual task body();
      bit [31:0] value;
      bytes_t in_src;
      longint unsigned out_addr;
      int unsigned in_len = $urandom_range(1200, 600);
      int unsigned out_len = $urandom_range(1200, 600);
      int unsigned in_done;
      int unsigned out_done;
      int unsigned grants;
      realtime evt_seen;
      env.mem.lat_min = 20;
      env.mem.lat_max = 60;
      env.bring_up();
      bulk_pair(1, 1, 512);
      traffic_after(0);
      env.wait_us(5);
      in_done  = env.fw.in_done_cnt[1];
      out_done = env.fw.out_done_cnt[1];
      if (env.mem.outstanding() != 0) tb_fail("bench: DMA responses owed before suspend");
      // No req while suspended with the clock stopped: the bound OBI manager checker
      // (u_dma_obi_checker, CheckStopped). From the suspend evt on: no grant (memory model).
      env.host.stop_sof();
      // The suspend evt sets STATUS.SUSPENDED in the same sys cycle as dma latches stop.
      do begin
        #1us;
        env.fw.read(RegStatus, value);
      end while (!value[StatusSuspended]);
      evt_seen = $realtime;
      grants = env.mem.grants;
      if (pvif.aon_state == mkv_lpm_pkg::AonSuspended) tb_fail("bench: already SUSPENDED");
      #(1ns * $urandom_range(15000));
      arm_in(1, in_len, in_src);
      arm_out(1, out_len, out_addr);
      if (pvif.aon_state == mkv_lpm_pkg::AonSuspended || pvif.clk_ack !== 1'b1) begin
        tb_fail("bench: arms landed after the clocks stopped, not in suspend entry");
      end
      env.fw.read_xstat(1'b1, 1, value);
      if (!value[XstatBusy] || value[XstatArmErr]) tb_fail($sformatf("IN XSTAT 0x%08x", value));
      env.note($sformatf(
               "arms written %0.1f us after the suspend evt, aon state %0d",
               ($realtime - evt_seen) / 1us,
               pvif.aon_state
               ));
      while (uvif.suspend_m !== 1'b0) begin
        if ($realtime - evt_seen > 1ms) tb_fail("SuspendM still high 1 ms after the suspend evt");
        #1us;
      end
      wait_clocks_stopped(1ms, "after SuspendM fell");
      #(1us * $urandom_range(1500, 300));
      if (uvif.suspend_m !== 1'b0 || pvif.clk_req !== 1'b0 || pvif.clk_ack !== 1'b0)
        tb_fail("bench: not suspended with the clock stopped before the resume");
      if (env.mem.grants != grants)
        tb_fail($sformatf("%0d DMA grants between suspend evt and wake", env.mem.grants - grants));
      measure_int("dma_grants_in_suspend", env.mem.grants - grants, "count",
                  "0 from suspend evt to wake");
      host_resume_check();
      fork
        host_in(1, in_src, in_done);
        host_out(1, out_addr, out_len, out_done);
      join
      traffic_after(1);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // DR-10: idle device (IN ring armed with both buffers committed, OUT ring armed, no
  // bus traffic): the dma core clock gate is off through the reset's SE0, then the bus
  // reset aborts both jobs and flushes; EP0 works afterwards, and an arm written right after
  // the reset (waiting for the drain) completes with exact data.
  // ------------------------------------------------------------------------
  class test_dr10_reset_dma_gated extends mkv_pwr2_test;
    function new(mkv_env env);
      super.new(env, "dr10_reset_dma_gated");
    endfunction

    virtual task body();
      bytes_t stale;
      bytes_t fresh;
      longint unsigned out_addr;
      longint unsigned fresh_addr;
      int unsigned commits;
      int unsigned resets;
      int unsigned fresh_len = $urandom_range(900, 100);
      int unsigned in_done;
      int unsigned out_done;
      bit [31:0] cfg_in;
      mkv_fw_observer obs;
      longint unsigned idle_cycles;
      longint unsigned low_cycles;
      env.bring_up();
      bulk_pair(1, 1, 512);
      traffic_after(0);
      commits = pvif.in_commit_count;
      // Two MPS packets fill both IN buffers; the OUT job waits for host data.
      arm_in(1, 1024, stale);
      arm_out(1, 700, out_addr);
      while (pvif.in_commit_count < commits + 2) env.wait_us(1);
      env.wait_us(20);
      resets = env.fw.bus_reset_cnt;
      fork
        env.host.bus_reset(1'b1);
        begin
          // Gate enable counter over the SE0 before the device can see a reset (3 ms idle),
          // once the SOF timer has stopped predicting (four microframes, then it holds).
          env.wait_us(600);
          pvif.idle_window = 1'b1;
          env.wait_us(2000);
          pvif.idle_window = 1'b0;
          idle_cycles = pvif.idle_cycles;
          low_cycles = pvif.idle_low_cycles;
        end
        begin
          // Right after the reset reaches firmware: ring config and an arm, while dma drains.
          while (env.fw.bus_reset_cnt == resets) env.fw.wait_sys(8);
          obs = env.fw.obs;
          env.fw.obs = null;  // the scoreboard learns these once the host's reset is over
          cfg_in = cfg_value(1'b1, EpBulk, 11'd512, 9'd0);
          env.fw.write(reg_cfg(1'b1, 1), cfg_in);
          fresh_addr = env.alloc(fresh_len, 1);
          fresh = env.fill_random(fresh_addr, fresh_len);
          env.mem.add_read_window(fresh_addr, fresh_addr + fresh_len - 1);
          env.fw.arm(1'b1, 1, 32'(fresh_addr), fresh_len);
          env.fw.obs = obs;
        end
      join
      env.fw.wait_bus_reset(resets + 1, 1000);
      env.pipes_reset();
      env.note($sformatf(
               "SE0 window: %0d of %0d sys cycles with dma gate enable low", low_cycles, idle_cycles
               ));
      measure_int("reset_se0_dma_gate_on_cycles", idle_cycles - low_cycles, "cycles",
                  "0: dma clock gated while idle");
      if (idle_cycles < 100_000 || low_cycles != idle_cycles) begin
        tb_fail($sformatf(
                "dma gate enable or regs active in %0d of %0d idle sys cycles",
                idle_cycles - low_cycles,
                idle_cycles
                ));
      end
      obs.on_cfg(1'b1, 1, cfg_in);
      obs.on_arm(1'b1, 1, 32'(fresh_addr), fresh_len, 1'b0, 1'b1);
      check_xstat(1'b0, 1, 32'd1 << XstatAborted, 32'd1 << XstatBusy, "after the bus reset");
      check_xstat(1'b1, 1, 32'd1 << XstatBusy, (32'd1 << XstatArmErr) | (32'd1 << XstatAborted),
                  "for the arm written after the reset");
      // EP0 after the reset: enumeration-style SET_ADDRESS, then EP0 IN data.
      enumerate_ep0();
      // Data ring: the host sees the new transfer, never the flushed buffers.
      env.in_pipe[1] = new(env.host, 4'd1, 1'b1, EpBulk, 512);
      in_done = env.fw.in_done_cnt[1];
      host_in(1, fresh, in_done);
      env.reset_regions();
      env.tx_base_next = 128;  // IN ring 1 keeps words 0-127
      env.setup_ring(1'b0, 1, 512, EpBulk);
      out_done = env.fw.out_done_cnt[1];
      arm_out(1, 600, out_addr);
      host_out(1, out_addr, 600, out_done);
      env.in_xfer(1, $urandom_range(1500, 1), 1'b0, 2);
      held_arm_during_drain();
    endtask

    // The held-arm path: an ARM written while the ring still drains an ABORT (reads
    // outstanding at OBI read latency 300) is held, not refused, and runs once the drain and
    // flush end; the host sees only the new transfer.
    task held_arm_during_drain();
      bytes_t old_src;
      bytes_t new_src;
      longint unsigned new_addr;
      int unsigned new_len = $urandom_range(1400, 600);
      int unsigned in_done = env.fw.in_done_cnt[1];
      int unsigned owed;
      longint unsigned deadline;
      env.mem.lat_min = 300;
      env.mem.lat_max = 300;
      arm_in(1, 1500, old_src);
      deadline = env.now() + 20 * CyclesPerUs;
      while (env.mem.outstanding() == 0) begin
        if (env.now() > deadline) tb_fail("bench: no DMA read outstanding after the IN arm");
        env.fw.wait_sys(1);
      end
      env.fw.abort(1'b1, 1);
      new_addr = env.alloc(new_len, 3);
      new_src = env.fill_random(new_addr, new_len);
      env.fw.arm(1'b1, 1, 32'(new_addr), new_len);
      owed = env.mem.outstanding();
      env.note($sformatf("ARM written after ABORT with %0d DMA reads still owed", owed));
      if (owed == 0) tb_fail("bench: the abort had drained before the ARM landed");
      check_xstat(1'b1, 1, 32'd1 << XstatBusy, 32'd1 << XstatArmErr, "for an ARM held during the drain");
      measure_int("held_arm_reads_owed", owed, "count", "> 0: ARM written while the abort drains");
      env.mem.lat_min = 2;
      env.mem.lat_max = 20;
      host_in(1, new_src, in_done);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // DR-15: HS idle, then the host drives SE0. +se0_case: 0 SE0 just before the revert to FS
  // terminations, 1 inside the sample window before the device samples (200 us), 2 inside
  // the window after the sample, 3 after the window. Every case ends in a reset (chirp, back
  // to HS); 0 and 1 without a suspend.
  // ------------------------------------------------------------------------
  class test_dr15_idle_se0 extends mkv_pwr2_test;
    function new(mkv_env env);
      super.new(env, "dr15_idle_se0");
    endfunction

    virtual task body();
      int unsigned se0_case = plusarg_int("se0_case", 0);
      bit [31:0] value;
      bit suspend_m_fell = 1'b0;
      bit entry_seen = 1'b0;
      bit watch = 1'b1;
      int unsigned resets;
      realtime idle_start;
      realtime revert_at = 0;
      realtime se0_at;
      realtime k_end = 0;
      env.bring_up();
      bulk_pair(1, 1, 512);
      traffic_after(0);
      env.fw.read(RegIntStatus, value);
      env.fw.write(RegIntStatus, value);
      env.fw.int_status_acc = 0;
      fork
        while (watch) begin
          @(uvif.suspend_m or pvif.aon_state or watch);
          if (uvif.suspend_m === 1'b0) suspend_m_fell = 1'b1;
          if (pvif.aon_state != mkv_lpm_pkg::AonActive) entry_seen = 1'b1;
        end
      join_none
      env.host.stop_sof();
      idle_start = $realtime;
      if (se0_case == 0) begin
        // The last SOF ended at most 125 us before: revert no earlier than 2.875 ms from here.
        #(1us * $urandom_range(2700, 2500));
        if (uvif.term_select !== 1'b0) tb_fail("bench: reverted to FS before the SE0");
      end else begin
        int unsigned after_us;
        case (se0_case)
          1: after_us = $urandom_range(150, 100);
          2: after_us = $urandom_range(800, 300);
          default: after_us = $urandom_range(1500, 1000);
        endcase
        while (uvif.term_select !== 1'b1) begin
          if ($realtime - idle_start > 3.2ms) tb_fail("no revert to FS terminations 3.2 ms idle");
          #100ns;
        end
        revert_at = $realtime;
        if (revert_at - idle_start < 2.875ms) begin
          tb_fail($sformatf("reverted %0.1f us after bus idle", (revert_at - idle_start) / 1us));
        end
        if (!(uvif.xcvr_select === 2'b01 && uvif.op_mode === 2'b00)) begin
          tb_fail($sformatf("revert: XcvrSelect %b OpMode %b", uvif.xcvr_select, uvif.op_mode));
        end
        #(1us * after_us);
      end
      se0_at = $realtime;
      env.note($sformatf(
               "SE0 %0.1f us after bus idle (case %0d), %0.1f us after the revert",
               (se0_at - idle_start) / 1us,
               se0_case,
               revert_at == 0 ? 0.0 : (se0_at - revert_at) / 1us
               ));
      resets = env.fw.bus_reset_cnt;
      fork
        env.host.bus_reset(1'b1);
        begin
          while (!env.phy.dev_k) #100ns;
          while (env.phy.dev_k) #100ns;
          k_end = $realtime;
        end
      join
      watch = 1'b0;
      if (k_end - se0_at > 7ms) begin
        tb_fail($sformatf("chirp K ended %0.1f us after the SE0 started", (k_end - se0_at) / 1us));
      end
      measure("idle_se0_chirp_end_us", (k_end - se0_at) / 1us, "us", "<= 7000 after SE0 start");
      env.fw.wait_bus_reset(resets + 1, 1000);
      env.pipes_reset();
      env.fw.read(RegStatus, value);
      if (!value[StatusHs] || value[StatusSuspended]) tb_fail($sformatf("STATUS 0x%08x", value));
      env.fw.read(RegIntStatus, value);
      value |= env.fw.int_status_acc;
      if (se0_case <= 1) begin
        if (suspend_m_fell || entry_seen || value[IntSuspend]) begin
          tb_fail($sformatf(
                  "suspend taken for SE0 (SuspendM fell %b, entry %b, INT 0x%08x)",
                  suspend_m_fell,
                  entry_seen,
                  value
                  ));
        end
        env.fw.read(RegWakeStatus, value);
        if (value != 0) tb_fail($sformatf("WAKE_STATUS 0x%08x without a suspend", value));
      end else begin
        env.fw.read(RegWakeStatus, value);
        if (value != 0) env.fw.write(RegWakeStatus, value);
        if (suspend_m_fell && !value[WakeHostResume]) tb_fail("suspended, no HOST_RESUME on SE0");
        wait_wake_irq_low();
      end
      if (uvif.suspend_m !== 1'b1) tb_fail("SuspendM low after the reset");
      env.reset_regions();
      bulk_pair(1, 1, 512);
      traffic_after(1);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // Software detach in SUSPENDED: RUN = 0 written through an access wake; lpm_aon restarts
  // utmi_clk, lpm_utmi drops TermSelect and goes non-driving within a bound, no wake is
  // reported, the device stays awake and detached; RUN = 1 later reconnects and enumerates.
  // ------------------------------------------------------------------------
  class test_detach_in_suspend extends mkv_pwr2_test;
    function new(mkv_env env);
      super.new(env, "detach_in_suspend");
    endfunction

    virtual task body();
      bit [31:0] value;
      bit err;
      bit watch = 1'b1;
      bit left_active = 1'b0;
      bit attached = 1'b0;
      realtime written;
      realtime took;
      int unsigned resets;
      string line;
      env.bring_up();
      bulk_pair(1, 1, 512);
      traffic_after(0);
      enter_suspend();
      #(1us * $urandom_range(1000, 100) + 1ps * $urandom_range(1000000));
      env.fw.wake_access(RegCtrl, 1'b1, 32'd1 << CtrlHsEn, value, err);
      if (err) tb_fail("CTRL write in suspend: err");
      written = $realtime;
      while (!(uvif.term_select === 1'b0 && uvif.op_mode === 2'b01)) begin
        if ($realtime - written > 200us) begin
          tb_fail($sformatf(
                  "not detached 200 us after RUN = 0: TermSelect %b OpMode %b SuspendM %b",
                  uvif.term_select,
                  uvif.op_mode,
                  uvif.suspend_m
                  ));
        end
        #100ns;
      end
      took = $realtime - written;
      line = $sformatf("MEASURE detach_in_suspend_us %0.2f us (requirement: <= 200)", took / 1us);
      measures.push_back(line);
      env.note($sformatf("detached %0.1f us after the RUN = 0 write", took / 1us));
      // Awake and detached: ACTIVE once utmi's suspend flag has crossed (a few aon cycles),
      // then no suspend detection and no wake report over more than 3 ms (FS idle).
      while (pvif.aon_state != mkv_lpm_pkg::AonActive || uvif.suspend_m !== 1'b1) begin
        if ($realtime - written > 400us) begin
          tb_fail($sformatf(
                  "400 us after RUN = 0: SuspendM %b aon state %0d", uvif.suspend_m, pvif.aon_state
                  ));
        end
        #1us;
      end
      fork
        while (watch) begin
          @(uvif.suspend_m or uvif.term_select or pvif.aon_state or watch);
          if (pvif.aon_state != mkv_lpm_pkg::AonActive || uvif.suspend_m !== 1'b1) begin
            left_active = 1'b1;
          end
          if (uvif.term_select !== 1'b0) attached = 1'b1;
        end
      join_none
      #3.2ms;
      watch = 1'b0;
      #1ns;
      if (left_active) tb_fail("suspend taken while detached");
      if (attached) tb_fail("pull-up back on while RUN = 0");
      if (pvif.wake_irq !== 1'b0) tb_fail("wake_irq_o set by the detach");
      env.fw.read(RegWakeStatus, value);
      if (value != 0) tb_fail($sformatf("WAKE_STATUS 0x%08x after the detach", value));
      env.fw.read(RegIntStatus, value);
      if (value[IntResume] || (env.fw.int_status_acc & (32'd1 << IntResume)) != 0) begin
        tb_fail($sformatf("INT_STATUS 0x%08x: RESUME after the detach", value));
      end
      env.fw.read(RegCtrl, value);
      if (value[CtrlRun]) tb_fail($sformatf("CTRL 0x%08x after RUN = 0", value));
      // Reconnect and enumerate.
      env.fw.write(RegCtrl, (32'd1 << CtrlRun) | (32'd1 << CtrlHsEn));
      env.host.wait_connect(2000);
      resets = env.fw.bus_reset_cnt;
      env.host.bus_reset(1'b1);
      env.fw.wait_bus_reset(resets + 1, 1000);
      env.pipes_reset();
      env.fw.read(RegStatus, value);
      if (!value[StatusHs] || value[StatusSuspended]) begin
        tb_fail($sformatf("STATUS 0x%08x after reconnect", value));
      end
      enumerate_ep0();
      env.reset_regions();
      bulk_pair(1, 1, 512);
      traffic_after(1);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // Register port driven from the free-running CPU clock while SUSPENDED with sys_clk
  // stopped: req is held until gnt, gnt never comes in a cycle without a sys_clk edge,
  // reads return the right values, a W1C write takes effect, the USB stays suspended.
  // ------------------------------------------------------------------------
  class test_ungated_cpu_access extends mkv_pwr2_test;
    function new(mkv_env env);
      super.new(env, "ungated_cpu_access");
    endfunction

    // One access from a cpu_clk edge with sys_clk stopped; returns the cpu_clk cycles with
    // req high and no sys_clk edge.
    task cpu_access(bit [31:0] offset, bit we, bit [31:0] wdata, output bit [31:0] rdata,
                    output longint unsigned stopped_cycles);
      virtual mkv_obi_if rvif = env.drv.vif;
      bit err;
      bit done = 1'b0;
      bit granted = 1'b0;
      bit prev_clocked = 1'b0;
      int unsigned grants = 0;
      longint unsigned req_cycles = 0;
      longint unsigned stopped = 0;
      bit [31:0] data;
      wait_clocks_stopped(1ms, "before the access");
      @(posedge rvif.clk);
      if (pvif.sys_clk !== 1'b0) tb_fail("bench: sys_clk edge with the clock stopped");
      fork
        env.fw.wake_access(offset, we, wdata, data, err);
        while (!done) begin
          @(posedge rvif.clk);
          // Values sampled here are those of the cycle before this edge.
          if (!granted) begin
            if (rvif.req !== 1'b1) tb_fail($sformatf("req dropped before gnt (0x%03x)", offset));
            req_cycles++;
            if (!prev_clocked) stopped++;
          end
          if (rvif.gnt === 1'b1) begin
            grants++;
            granted = 1'b1;
            if (!prev_clocked)
              tb_fail($sformatf("gnt in a cycle without a sys_clk edge (0x%03x)", offset));
          end
          prev_clocked = pvif.sys_clk === 1'b1;  // this edge clocks sys
        end
      join_any
      done = 1'b1;
      rdata = data;
      stopped_cycles = stopped;
      #1ns;
      if (err) tb_fail($sformatf("access 0x%03x in suspend: err", offset));
      if (grants != 1) tb_fail($sformatf("access 0x%03x: %0d grants", offset, grants));
      env.note($sformatf(
               "cpu access 0x%03x: req held %0d cpu cycles, %0d with sys_clk stopped",
               offset,
               req_cycles,
               stopped
               ));
    endtask

    virtual task body();
      bit [31:0] value;
      bit [31:0] id_exp = {
        8'(env.rx_words / 128), 8'(env.tx_words / 128), 4'(env.num_out), 4'(env.num_in), 8'h01
      };
      longint unsigned stopped;
      longint unsigned least = '1;
      bit suspend_m_rose = 1'b0;
      bit watch = 1'b1;
      env.bring_up();
      bulk_pair(1, 1, 512);
      traffic_after(0);
      enter_suspend();
      fork
        while (watch) begin
          @(uvif.suspend_m or pvif.aon_state or watch);
          if (uvif.suspend_m !== 1'b0 || pvif.aon_state != mkv_lpm_pkg::AonSuspended) begin
            suspend_m_rose = 1'b1;
          end
        end
      join_none
      for (int unsigned k = 0; k < 6; k++) begin
        #(1us * $urandom_range(150, 20) + 1ps * $urandom_range(1000000));
        case (k)
          0: begin
            cpu_access(RegIntStatus, 1'b0, 32'h0, value, stopped);
            if (!value[IntSuspend] || value[IntResume]) begin
              tb_fail($sformatf("INT_STATUS 0x%08x in suspend", value));
            end
          end
          1: begin
            cpu_access(RegId, 1'b0, 32'h0, value, stopped);
            if (value !== id_exp) tb_fail($sformatf("ID 0x%08x, expected 0x%08x", value, id_exp));
          end
          2: begin
            cpu_access(RegIntStatus, 1'b1, 32'd1 << IntSuspend, value, stopped);
          end
          3: begin
            cpu_access(RegIntStatus, 1'b0, 32'h0, value, stopped);
            if (value[IntSuspend])
              tb_fail($sformatf("INT_STATUS 0x%08x: W1C did not clear", value));
          end
          4: begin
            cpu_access(RegStatus, 1'b0, 32'h0, value, stopped);
            if (!value[StatusSuspended] || !value[StatusHs]) begin
              tb_fail($sformatf("STATUS 0x%08x in suspend", value));
            end
          end
          default: begin
            cpu_access(RegCtrl, 1'b0, 32'h0, value, stopped);
            if (value !== ((32'd1 << CtrlRun) | (32'd1 << CtrlHsEn))) begin
              tb_fail($sformatf("CTRL 0x%08x in suspend", value));
            end
          end
        endcase
        if (stopped < least) least = stopped;
        wait_clocks_stopped(500us, "500 us after the access");
      end
      watch = 1'b0;
      #1ns;
      if (suspend_m_rose) tb_fail("USB left SUSPENDED for a register access");
      measure_int("cpu_access_stopped_req_cycles_min", least, "cycles",
                  "> 0: req held with sys_clk stopped until gnt");
      if (least < 1000) tb_fail($sformatf("an access saw only %0d stopped cycles", least));
      host_resume_check();
      traffic_after(1);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // Register access started from the CPU clock right at the clock stop: in SUSPENDED,
  // wait for clk_req to fall and start the next access n CPU cycles later, n swept over
  // the clock controller's delay, so one access lands on or next to the last sys_clk
  // edge. Each access gets exactly one grant, on a clocked cycle, and its data.
  // ------------------------------------------------------------------------
  class test_port_close_race extends mkv_pwr2_test;
    function new(mkv_env env);
      super.new(env, "port_close_race");
    endfunction

    task access_at_stop(int unsigned delay_cycles, bit [31:0] offset, bit [31:0] expected);
      virtual mkv_obi_if rvif = env.drv.vif;
      bit err;
      bit done = 1'b0;
      bit granted = 1'b0;
      bit prev_clocked = 1'b1;
      int unsigned grants = 0;
      bit [31:0] data;
      // clk_req falls only once the register port is closed and idle
      wait (pvif.clk_req === 1'b0);
      repeat (delay_cycles) @(posedge rvif.clk);
      fork
        env.fw.wake_access(offset, 1'b0, 32'h0, data, err);
        while (!done) begin
          @(posedge rvif.clk);
          if (rvif.gnt === 1'b1 && rvif.req === 1'b1) begin
            grants++;
            granted = 1'b1;
            if (!prev_clocked) begin
              tb_fail($sformatf("gnt in a cycle without a sys_clk edge (delay %0d)", delay_cycles));
            end
          end else if (granted && rvif.gnt === 1'b1) begin
            tb_fail($sformatf("gnt still high after the address phase (delay %0d)", delay_cycles));
          end
          prev_clocked = pvif.sys_clk === 1'b1;
        end
      join_any
      done = 1'b1;
      #1ns;
      if (err) tb_fail($sformatf("access at clock stop, delay %0d: err", delay_cycles));
      if (grants != 1) tb_fail($sformatf("delay %0d: %0d grants", delay_cycles, grants));
      if (data !== expected) begin
        tb_fail($sformatf("delay %0d: read 0x%08x, expected 0x%08x", delay_cycles, data, expected));
      end
    endtask

    virtual task body();
      bit [31:0] ctrl_exp = (32'd1 << CtrlRun) | (32'd1 << CtrlHsEn);
      int unsigned first = plusarg_int("first_delay", 8);
      int unsigned count = plusarg_int("delays", 16);
      env.bring_up();
      bulk_pair(1, 1, 512);
      traffic_after(0);
      enter_suspend();
      for (int unsigned n = first; n < first + count; n++) begin
        access_at_stop(n, RegCtrl, ctrl_exp);
        if (pvif.aon_state != mkv_lpm_pkg::AonSuspended) tb_fail("USB left SUSPENDED");
      end
      wait_clocks_stopped(1ms, "after the last access");
      host_resume_check();
      traffic_after(1);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // Wake timing sweep (DR-12): in SUSPENDED the resume K reaches LineState at a swept phase
  // after an aon_clk rising edge (1 ps to the period less 1 ps, both ends of the sampling
  // window). clk_req_o and wake_irq_o must rise within 3 aon_clk edges of the K. With
  // +sync_late=1 the bench holds the LineState synchronizer's first flops at their old value
  // for one extra edge (a first stage resolving late: bench fault injection through
  // tb_top's force, no design change); the requirement holds in that case too.
  // ------------------------------------------------------------------------
  class test_wake_sweep extends mkv_pwr2_test;
    function new(mkv_env env);
      super.new(env, "wake_sweep");
    endfunction

    virtual task body();
      realtime aon_period = 2 * 15258.789ns;
      realtime phases[$];
      int unsigned phase_set = plusarg_int("phase_set", 0);
      bit late = plusarg_int("sync_late", 0) != 0;
      int unsigned worst_req = 0;
      int unsigned worst_irq = 0;
      realtime worst_irq_time = 0;
      string line;
      case (phase_set)
        0: phases = '{1ps, 10ps, aon_period - 1ps, aon_period / 2};
        default: phases = '{0ps, 1ns, aon_period - 10ps, aon_period - 1ns};
      endcase
      env.bring_up();
      bulk_pair(1, 1, 512);
      foreach (phases[p]) begin
        int unsigned edges = 0;
        int unsigned req_edges = 0;
        int unsigned irq_edges = 0;
        bit req_seen = 1'b0;
        bit irq_seen = 1'b0;
        bit stop_count = 1'b0;
        realtime k_at;
        realtime irq_at = 0;
        enter_suspend();
        #(1us * $urandom_range(300, 50));
        @(posedge pvif.aon_clk);
        #(phases[p]);
        if (late) pvif.line_sync_late = 1'b1;
        k_at = $realtime;
        uvif.line_state = LsK;
        fork
          env.host.resume(resume_k_us());
          begin
            fork
              while (!stop_count) begin
                @(posedge pvif.aon_clk);
                edges++;
              end
              begin
                wait (pvif.clk_req === 1'b1);
                req_edges = edges;
                req_seen  = 1'b1;
              end
              begin
                wait (pvif.wake_irq === 1'b1);
                irq_edges = edges;
                irq_at = $realtime;
                irq_seen  = 1'b1;
              end
              begin
                wait (edges > 40 || (req_seen && irq_seen));
                stop_count = 1'b1;
              end
            join_any
            wait (stop_count);
            disable fork;
          end
        join
        pvif.line_sync_late = 1'b0;
        begin
          string how = late ? ", first stage late" : "";  // a string: no padding of the literal
          env.note($sformatf("K %0.3f ns after an aon_clk edge%s: clk_req after %0d edges, wake_irq after %0d (%0.2f us)",
                             phases[p] / 1ns, how, req_edges, irq_edges, (irq_at - k_at) / 1us));
        end
        if (!req_seen || !irq_seen)
          tb_fail($sformatf("K at phase %0.3f ns: clk_req %b wake_irq %b", phases[p] / 1ns,
                            req_seen, irq_seen));
        if (late && !pvif.line_sync_late_done) tb_fail("bench: late synchronizer not injected");
        pvif.line_sync_late_done = 1'b0;
        if (req_edges > worst_req) worst_req = req_edges;
        if (irq_edges > worst_irq) worst_irq = irq_edges;
        if (irq_at - k_at > worst_irq_time) worst_irq_time = irq_at - k_at;
        begin
          bit [31:0] value;
          env.fw.read(RegWakeStatus, value);
          if (!value[WakeHostResume]) tb_fail($sformatf("WAKE_STATUS 0x%08x after the K", value));
          env.fw.write(RegWakeStatus, value);
          wait_wake_irq_low();
        end
        traffic_after(p);
      end
      measure_int(late ? "wake_sweep_late_sync_clk_req_aon_edges" : "wake_sweep_clk_req_aon_edges",
                  worst_req, "cycles", "<= 3");
      begin
        string what = "wake_sweep_wake_irq_aon_edges";
        if (late) what = "wake_sweep_late_sync_wake_irq_aon_edges";
        line = $sformatf("MEASURE %s %0d cycles (requirement: <= 3)", what, worst_irq);
      end
      measures.push_back(line);
      measure(late ? "wake_sweep_late_sync_wake_irq_us" : "wake_sweep_wake_irq_us",
              worst_irq_time / 1us, "us", "<= 3 aon_clk cycles (91.55 us)");
      if (worst_req > 3 || worst_irq > 3) begin
        foreach (measures[i]) $display("%s", measures[i]);
        tb_fail($sformatf("wake latency: clk_req %0d, wake_irq %0d aon_clk edges%s", worst_req,
                          worst_irq, late ? " (first synchronizer stage late)" : ""));
      end
    endtask
  endclass

  // ------------------------------------------------------------------------
  // Remote-wakeup request written again 0-3 aon_clk cycles after the device cleared the
  // previous one (RWAKE_DONE): the new request must not be lost. It stays pending (RWAKE_REQ
  // reads 1) and is taken at the next suspend: a device K after 5 ms of idle, RWAKE_DONE.
  // ------------------------------------------------------------------------
  class test_rwake_rerequest extends mkv_pwr2_test;
    function new(mkv_env env);
      super.new(env, "rwake_rerequest");
    endfunction

    // Suspend, the pending request's device K (USB 2.0 section 7.1.7.7: after 5 ms of idle,
    // 1-15 ms long), the host's answering resume. With rewrite_aon >= 0 a second process
    // writes RWAKE_REQ again that many aon_clk edges after the request level falls.
    task wakeup_once(int rewrite_aon, output realtime rewrite_gap);
      bit [31:0] value;
      bit err;
      realtime idle_start = $realtime;
      realtime susp_at;
      realtime clear_at = 0;
      realtime set_at = 0;
      int unsigned k_count = env.phy.dev_k_count;
      bit rewrite_done = (rewrite_aon < 0);
      enter_suspend();
      susp_at = $realtime;
      if (rewrite_aon >= 0) begin
        fork
          begin
            wait (pvif.rwake_req === 1'b0);
            clear_at = $realtime;
            repeat (rewrite_aon) @(posedge pvif.aon_clk);
            #(1ns * $urandom_range(20000));
            env.fw.wake_access(RegRwakeReq, 1'b1, 32'd1, value, err);
            if (err) tb_fail("RWAKE_REQ write: err");
            wait (pvif.rwake_req === 1'b1);
            set_at = $realtime;
            rewrite_done = 1'b1;
          end
        join_none
      end
      while (!(uvif.tx_valid === 1'b1 && uvif.op_mode === 2'b10)) begin
        if ($realtime - susp_at > 8ms)
          tb_fail("remote-wakeup request pending, no device K 8 ms into suspend (request lost)");
        #100ns;
      end
      if ($realtime - idle_start < 5ms) tb_fail("remote-wakeup K before 5 ms of idle");
      env.phy.wait_cycles($urandom_range(300, 50) * CyclesPerUs);
      env.host.resume(plusarg_int("rwake_host_k_us", 3000));
      if (env.phy.dev_k_count != k_count + 1) tb_fail("no single device K");
      wait (rewrite_done);
      rewrite_gap = set_at - clear_at;
      env.fw.read(RegWakeStatus, value);
      if (!value[WakeRwakeDone]) tb_fail($sformatf("WAKE_STATUS 0x%08x after remote wakeup", value));
      env.fw.write(RegWakeStatus, value);
      wait_wake_irq_low();
    endtask

    virtual task body();
      int unsigned first_delay = plusarg_int("first_delay", 0);
      int unsigned delays = plusarg_int("delays", 2);
      realtime gap;
      realtime gap_min = 1s;
      realtime gap_max = 0;
      bit [31:0] value;
      env.bring_up();
      bulk_pair(1, 1, 512);
      env.fw.read(RegCtrl, value);
      env.fw.write(RegCtrl, value | (32'd1 << CtrlRwakeEn));
      env.fw.write(RegRwakeReq, 32'd1);
      for (int unsigned n = 0; n < delays; n++) begin
        int unsigned d = first_delay + n;
        wakeup_once(int'(d), gap);
        if (gap < gap_min) gap_min = gap;
        if (gap > gap_max) gap_max = gap;
        env.note($sformatf("RWAKE_REQ written again %0.2f us (%0.2f aon_clk cycles) after its clear",
                           gap / 1us, gap / 30517.578ns));
        env.fw.read(RegRwakeReq, value);
        if (!value[0])
          tb_fail($sformatf("RWAKE_REQ written %0d aon_clk edges after its clear reads 0: request lost",
                            d));
        traffic_after(n);
      end
      // The last request is taken at the next suspend, then nothing is pending.
      wakeup_once(-1, gap);
      env.fw.read(RegRwakeReq, value);
      if (value[0]) tb_fail("RWAKE_REQ still set after its wakeup");
      measure("rwake_rerequest_gap_min_aon_cycles", gap_min / 30517.578ns, "cycles",
              "request written again 0-3 aon_clk cycles after its clear is kept");
      measure("rwake_rerequest_gap_max_aon_cycles", gap_max / 30517.578ns, "cycles",
              "request written again 0-3 aon_clk cycles after its clear is kept");
      traffic_after(delays);
    endtask
  endclass

  function automatic mkv_test create_pwr2_test(string name, mkv_env env);
    case (name)
      "dr7_arm_suspend_entry": begin
        test_dr7_arm_suspend_entry t = new(env);
        return t;
      end
      "wake_sweep": begin
        test_wake_sweep t = new(env);
        return t;
      end
      "rwake_rerequest": begin
        test_rwake_rerequest t = new(env);
        return t;
      end
      "dr10_reset_dma_gated": begin
        test_dr10_reset_dma_gated t = new(env);
        return t;
      end
      "dr15_idle_se0": begin
        test_dr15_idle_se0 t = new(env);
        return t;
      end
      "detach_in_suspend": begin
        test_detach_in_suspend t = new(env);
        return t;
      end
      "ungated_cpu_access": begin
        test_ungated_cpu_access t = new(env);
        return t;
      end
      "port_close_race": begin
        test_port_close_race t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

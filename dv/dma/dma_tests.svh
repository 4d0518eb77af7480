// dma unit tests, selected by +test=<name>. Knobs: +lat_min +lat_max +stall (OBI),
// +ready +send_max +gap_max (packet buffer), +xfers and +cycles (random tests).

typedef struct {
  int unsigned ring;
  ep_type_e    ep_type;
  int unsigned mps;
} ring_plan_t;

class dma_tests;
  dma_env      env;
  int unsigned num_in;
  int unsigned num_out;
  bit          composite;

  function new(dma_env env);
    this.env = env;
    this.num_in = env.num_in;
    this.num_out = env.num_out;
    this.composite = env.num_in == 8;
  endfunction

  function int unsigned plusarg(string name, int unsigned default_value);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  // Packet buffer overrides: +ready (commit_ready %), +send_max (IN host delay), +gap_max.
  function void pbuf_knobs();
    env.pbuf.ready_pct   = plusarg("ready", env.pbuf.ready_pct);
    env.pbuf.in_send_max = plusarg("send_max", env.pbuf.in_send_max);
    env.pbuf.out_gap_max = plusarg("gap_max", env.pbuf.out_gap_max);
    if (env.pbuf.in_send_min > env.pbuf.in_send_max) env.pbuf.in_send_min = env.pbuf.in_send_max;
    if (env.pbuf.out_gap_min > env.pbuf.out_gap_max) env.pbuf.out_gap_min = env.pbuf.out_gap_max;
  endfunction

  function void obi_knobs(int unsigned lat_min, int unsigned lat_max, int unsigned stall);
    env.set_obi(plusarg("lat_min", lat_min), plusarg("lat_max", lat_max), plusarg("stall", stall));
    pbuf_knobs();
  endfunction

  task run(string name);
    case (name)
      "in_lengths": in_lengths();
      "out_lengths": out_lengths();
      "random_traffic": random_traffic();
      "random_chaos": random_chaos();
      "bus_reset_double": bus_reset_double();
      "sw_abort_commit_pending": abort_commit_pending(1'b0);
      "bus_reset_commit_pending": abort_commit_pending(1'b1);
      "long_xfer": long_xfer();
      "sched_periodic_first": sched_periodic_first();
      "err_in_read": err_in_read();
      "err_out_write": err_out_write();
      "bus_reset_traffic": bus_reset_traffic();
      "bus_reset_err": bus_reset_err();
      "sw_abort": sw_abort();
      "ep0_abort": ep0_abort();
      "dr6_in_one_job_per_ring": dr6_one_job_per_ring(1'b1);
      "dr6_out_one_job_per_ring": dr6_one_job_per_ring(1'b0);
      "dr11_out_wdata": dr11_out_wdata();
      "dr7_suspend_stop": dr7_suspend_stop();
      "dr10_idle_evt": dr10_idle_evt();
      "arm_err": arm_err();
      "regs_rw": regs_rw();
      "iso_hibw_pid": iso_hibw_pid();
      "throughput_in": throughput(1'b1);
      "throughput_out": throughput(1'b0);
      "stray_rsp": stray_rsp();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
    env.wait_quiet();
  endtask

  // ----------------------------------------------------------------------
  // Building blocks
  // ----------------------------------------------------------------------
  task run_in(int unsigned r, int unsigned len, bit zlp, bit irq, int unsigned offset);
    dma_xfer x;
    env.arm(1'b1, r, len, zlp, irq, offset, x);
    env.wait_done(x);
  endtask

  task run_out(int unsigned r, int unsigned len, int unsigned style, bit irq, int unsigned offset);
    dma_xfer x;
    int unsigned lens[$];
    bit early = $urandom_range(1);
    env.out_plan(len, env.out_cfg[r].mps, style, lens);
    if (early) foreach (lens[i]) env.send_out(r, lens[i]);
    env.arm(1'b0, r, len, 1'b0, irq, offset, x);
    if (!early) foreach (lens[i]) env.send_out(r, lens[i]);
    env.wait_done(x);
  endtask

  // Waits until the transfer leaves ARMED (done, err or aborted), then checks XSTAT.
  task run_until_end(dma_xfer x, int unsigned timeout = 400000);
    int unsigned waited = 0;
    while (x.state == XferArmed && waited < timeout) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (x.state == XferArmed) env.fail($sformatf("%s never ended", x.name()));
    env.check_end(x);
  endtask

  function int unsigned pick_mps(int unsigned limit);
    int unsigned choices[$] = '{8, 13, 16, 64, 100, 200, 256, 512};
    int unsigned mps;
    do mps = choices[$urandom_range(choices.size()-1)]; while (mps > limit);
    return mps;
  endfunction

  // Random ring types and sizes that fit each RAM; at least one periodic ring per direction.
  function void random_rings(ref ring_plan_t plan_in[$], ref ring_plan_t plan_out[$]);
    ep_type_e types[3] = '{EpIso, EpBulk, EpIntr};
    plan_in.delete();
    plan_out.delete();
    for (int dir = 0; dir < 2; dir++) begin
      int unsigned num = dir == 1 ? num_in : num_out;
      int unsigned budget = dir == 1 ? env.tx_words : env.rx_words;
      for (int r = 0; r <= num; r++) begin
        ring_plan_t plan;
        plan.ring = r;
        if (r == 0) begin
          plan.ep_type = EpCtrl;
          plan.mps = $urandom_range(1) ? 64 : 8 * $urandom_range(8, 1);
        end else begin
          int unsigned left_rings = num - r + 1;
          int unsigned limit = (budget / left_rings) / 2 * 8;
          plan.ep_type = r == 1 ? ($urandom_range(1) ? EpIso : EpIntr) : types[$urandom_range(2)];
          plan.mps = pick_mps(limit > 512 ? 512 : limit);
          budget -= 2 * ((plan.mps + 7) / 8);
        end
        if (dir == 1) plan_in.push_back(plan);
        else plan_out.push_back(plan);
      end
    end
  endfunction

  function void setup_plans(ring_plan_t plan_in[$], ring_plan_t plan_out[$]);
    foreach (plan_in[i]) env.setup_ring(1'b1, plan_in[i].ring, plan_in[i].ep_type, plan_in[i].mps);
    foreach (plan_out[i]) begin
      env.setup_ring(1'b0, plan_out[i].ring, plan_out[i].ep_type, plan_out[i].mps);
    end
  endfunction

  function void fixed_rings(ref ring_plan_t plan_in[$], ref ring_plan_t plan_out[$]);
    ring_plan_t composite_plan[$] = '{
        '{0, EpCtrl, 64},
        '{1, EpBulk, 512},
        '{2, EpIntr, 13},
        '{3, EpIso, 200},
        '{4, EpBulk, 64}
    };
    ring_plan_t single_plan[$] = '{'{0, EpCtrl, 64}, '{1, EpBulk, 256}, '{2, EpIntr, 13}};
    plan_in  = composite ? composite_plan : single_plan;
    plan_out = plan_in;
  endfunction

  task lengths(bit dir_in);
    ring_plan_t plan_in[$];
    ring_plan_t plan_out[$];
    ring_plan_t plan[$];
    fixed_rings(plan_in, plan_out);
    setup_plans(plan_in, plan_out);
    plan = dir_in ? plan_in : plan_out;
    obi_knobs(1, 4, 10);
    fork  // a scope of its own: wait fork must not wait for the bench processes
      begin
        foreach (plan[i]) begin
          automatic ring_plan_t p = plan[i];
          fork
            begin
              int unsigned mps = p.mps;
              int unsigned lens[7] = '{0, 1, mps - 1, mps, mps + 1, 2 * mps, 3 * mps + 5};
              int unsigned count = 0;
              foreach (lens[k]) begin
                for (int variant = 0; variant < (dir_in ? 2 : 4); variant++) begin
                  if (dir_in) run_in(p.ring, lens[k], variant[0], $urandom_range(1), count % 4);
                  else run_out(p.ring, lens[k], variant, $urandom_range(1), count % 4);
                  count++;
                end
              end
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // ----------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------
  // IN lengths 0, 1, MPS-1, MPS, MPS+1, 2 MPS, 3 MPS + 5 with and without ZLP, byte
  // offsets 0-3, on a control, bulk, interrupt (odd MPS) and iso ring at once.
  task in_lengths();
    lengths(1'b1);
  endtask

  // OUT lengths as above, each ended by length, by a short packet, by a ZLP and by overrun.
  task out_lengths();
    lengths(1'b0);
  endtask

  // Every ring at once, random types and sizes, random transfers; noise events.
  task random_traffic();
    ring_plan_t plan_in[$];
    ring_plan_t plan_out[$];
    int unsigned per_ring = plusarg("xfers", 5);
    random_rings(plan_in, plan_out);
    setup_plans(plan_in, plan_out);
    obi_knobs(1, 40, 25);
    env.evt_noise = 1'b1;
    fork  // a scope of its own: wait fork must not wait for the bench processes
      begin
        for (int dir = 0; dir < 2; dir++) begin
          ring_plan_t plan[$] = dir == 1 ? plan_in : plan_out;
          foreach (plan[i]) begin
            automatic ring_plan_t p = plan[i];
            automatic bit dir_in = dir == 1;
            fork
              repeat (per_ring) begin
                int unsigned len = $urandom_range(4 * p.mps, 0);
                if ($urandom_range(3) == 0) len = p.mps * $urandom_range(3, 0);
                if (dir_in)
                  run_in(p.ring, len, $urandom_range(1), $urandom_range(1), $urandom_range(3));
                else run_out(p.ring, len, $urandom_range(3), $urandom_range(1), $urandom_range(3));
              end
            join_none
          end
        end
        wait fork;
      end
    join
  endtask

  // Random transfers on every ring, per_ring of them, until all are done.
  task traffic_round(ring_plan_t plan_in[$], ring_plan_t plan_out[$], int unsigned per_ring);
    fork  // a scope of its own: wait fork must not wait for the bench processes
      begin
        for (int dir = 0; dir < 2; dir++) begin
          ring_plan_t plan[$] = dir == 1 ? plan_in : plan_out;
          foreach (plan[i]) begin
            automatic ring_plan_t p = plan[i];
            automatic bit dir_in = dir == 1;
            fork
              repeat (per_ring) begin
                int unsigned len = $urandom_range(3 * p.mps, 0);
                if ($urandom_range(3) == 0) len = p.mps * $urandom_range(2, 0);
                if (dir_in)
                  run_in(p.ring, len, $urandom_range(1), $urandom_range(1), $urandom_range(3));
                else run_out(p.ring, len, $urandom_range(3), $urandom_range(1), $urandom_range(3));
                if ($urandom_range(2) == 0) env.wait_cycles($urandom_range(300));
              end
            join_none
          end
        end
        wait fork;
      end
    join
  endtask

  // Arms one stray response and waits until the memory has driven it.
  task stray_now(int unsigned timeout = 20000);
    int unsigned strays_before = env.mem.strays;
    int unsigned waited = 0;
    env.mem.arm_stray();
    while (env.mem.strays == strays_before && waited < timeout) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (env.mem.strays == strays_before) env.fail("stray response never injected");
  endtask

  // An unasked read response (rvalid with random rdata and err, no transaction outstanding)
  // is dropped and changes nothing: strays at random points of traffic (each one lands
  // with the tag FIFO empty: inside a job, between jobs), at idle, then more traffic.
  // Every transfer must end as the reference says, with its exact memory image.
  task stray_rsp();
    ring_plan_t plan_in[$];
    ring_plan_t plan_out[$];
    int unsigned per_ring = plusarg("xfers", 3);
    int unsigned idle_strays = 0;
    int unsigned busy_strays = 0;
    bit traffic_on;
    random_rings(plan_in, plan_out);
    setup_plans(plan_in, plan_out);
    obi_knobs(1, 20, 25);
    env.mem.stray_pct = plusarg("stray_pct", 20);
    // At idle after reset, before any transfer.
    repeat (3) begin
      env.wait_cycles($urandom_range(50));
      stray_now();
      idle_strays++;
    end
    for (int round = 0; round < 2; round++) begin
      traffic_on = 1'b1;
      fork
        begin
          traffic_round(plan_in, plan_out, per_ring);
          traffic_on = 1'b0;
        end
        while (traffic_on) begin
          env.wait_cycles($urandom_range(400, 20));
          if (traffic_on) begin
            stray_now();
            busy_strays++;
          end
        end
      join
      // Idle between rounds: nothing armed, nothing outstanding.
      env.wait_quiet();
      repeat (2) begin
        env.wait_cycles($urandom_range(100));
        stray_now();
        idle_strays++;
      end
    end
    // One right after the last transfer's end, then a final transfer on ring 1 each way.
    stray_now();
    idle_strays++;
    begin
      ring_plan_t last_in [$] = '{plan_in[1]};
      ring_plan_t last_out[$] = '{plan_out[1]};
      traffic_round(last_in, last_out, 1);
    end
    $display(
        "MEASURE dma_stray_rsp %0d strays (%0d during traffic, %0d at idle, %0d with err, %0d at a gnt edge), %0d transfers",
        env.mem.strays, busy_strays, idle_strays, env.mem.strays_err, env.mem.strays_at_gnt,
        env.xfers.size());
    if (busy_strays == 0 || idle_strays == 0) env.fail("strays did not cover traffic and idle");
  endtask

  // All rings eligible in one cycle: periodic rings start first, round robin in a class.
  task sched_periodic_first();
    obi_knobs(1, 1, 0);
    for (int round = 0; round < 6; round++) begin
      sched_round(round % 2 == 0, round);
    end
  endtask

  task sched_round(bit dir_in, int round);
    ep_type_e types[$];
    dma_xfer x[$];
    int unsigned num = dir_in ? num_in : num_out;
    int unsigned mps = composite ? 64 : 128;
    int unsigned periodic = 0;
    int unsigned bulk = 0;
    bit seen[int unsigned];
    int unsigned n_periodic_seen = 0;
    int unsigned n_bulk_seen = 0;
    bit bulk_started = 1'b0;
    for (int r = 0; r <= num; r++) begin
      ep_type_e ep_type;
      if (r == 0) ep_type = EpCtrl;
      else if (r == 1 + round % num) ep_type = round % 4 < 2 ? EpIso : EpIntr;
      else ep_type = $urandom_range(1) ? EpBulk : ($urandom_range(1) ? EpIso : EpIntr);
      types.push_back(ep_type);
      env.setup_ring(dir_in, r, ep_type, r == 0 ? 64 : mps);
      if (ep_type inside {EpIso, EpIntr}) periodic++;
      else bulk++;
      if (dir_in) env.pbuf.gate_in[r] = 1'b1;
      else env.pbuf.gate_out[r] = 1'b1;
    end
    for (int r = 0; r <= num; r++) begin
      dma_xfer xfer;
      int unsigned ring_mps = r == 0 ? 64 : mps;
      if (!dir_in) repeat (4) env.send_out(r, ring_mps);
      env.arm(dir_in, r, 4 * ring_mps, 1'b0, 1'b1, 0, xfer);
      x.push_back(xfer);
    end
    env.wait_cycles(300);  // OUT: both buffers of every ring filled behind the gate
    env.starts.delete();
    env.record_starts = 1'b1;
    for (int r = 0; r <= num; r++) begin
      env.pbuf.gate_in[r]  = 1'b0;
      env.pbuf.gate_out[r] = 1'b0;
    end
    foreach (x[i]) env.wait_done(x[i]);
    env.record_starts = 1'b0;
    foreach (env.starts[i]) begin
      int unsigned r = env.starts[i].ring;
      bit is_periodic = types[r] inside {EpIso, EpIntr};
      if (env.starts[i].dir_in != dir_in) continue;
      if (is_periodic) begin
        if (bulk_started && n_periodic_seen < periodic && !seen.exists(r)) begin
          env.fail($sformatf(
                   "%s ring %0d (periodic) started after a bulk or control ring",
                   dir_in ? "IN" : "OUT",
                   r
                   ));
        end
        if (!seen.exists(r)) n_periodic_seen++;
        else if (n_periodic_seen < periodic) begin
          env.fail($sformatf(
                   "%s ring %0d started a second job before every periodic ring had one",
                   dir_in ? "IN" : "OUT",
                   r
                   ));
        end
      end else begin
        bulk_started = 1'b1;
        if (n_periodic_seen < periodic) begin
          env.fail($sformatf(
                   "%s ring %0d (bulk/control) started before every periodic ring",
                   dir_in ? "IN" : "OUT",
                   r
                   ));
        end
        if (!seen.exists(r)) n_bulk_seen++;
        else if (n_bulk_seen < bulk) begin
          env.fail($sformatf(
                   "%s ring %0d started a second job before every bulk ring had one",
                   dir_in ? "IN" : "OUT",
                   r
                   ));
        end
      end
      seen[r] = 1'b1;
    end
    if (n_periodic_seen != periodic || n_bulk_seen != bulk) begin
      env.fail($sformatf(
               "job starts seen: %0d periodic of %0d, %0d bulk of %0d",
               n_periodic_seen,
               periodic,
               n_bulk_seen,
               bulk
               ));
    end
  endtask

  // Read err on one IN ring: it halts with ERR after the packets before, the others finish;
  // arming again works.
  task err_in_read();
    dma_xfer x;
    bit [31:0] err_addr;
    obi_knobs(2, 20, 20);
    env.setup_ring(1'b1, 1, EpBulk, 64);
    env.setup_ring(1'b1, 2, EpIso, 128);
    env.setup_ring(1'b0, 1, EpBulk, 64);
    env.setup_ring(1'b0, 2, EpIntr, 32);
    fork
      begin
        env.arm(1'b1, 1, 10 * 64, 1'b0, 1'b1, 2, x);
        err_addr = x.addr + 4 * 64 + 10;
        env.mem.add_err_range(err_addr, err_addr, 1'b1, 1'b0);
        run_until_end(x);
        if (x.state != XferErr)
          env.fail($sformatf("%s ended %s, expected ERR", x.name(), x.state.name()));
        if (x.commits != 4)
          env.fail($sformatf(
                   "%s: %0d packets committed before the err, expected 4", x.name(), x.commits));
        env.wait_cycles(500);
        env.mem.clear_err_ranges();
        run_in(1, 3 * 64 + 7, 1'b0, 1'b1, 1);
      end
      repeat (4) run_in(2, $urandom_range(5 * 128, 1), 1'b0, 1'b1, $urandom_range(3));
      repeat (4) run_out(1, $urandom_range(5 * 64, 1), $urandom_range(3), 1'b1, $urandom_range(3));
      repeat (4) run_out(2, $urandom_range(5 * 32, 1), $urandom_range(3), 1'b1, $urandom_range(3));
    join
  endtask

  // Write err on one OUT ring: halts with ERR, the packet stays unreleased; arming again
  // takes it from its first byte.
  task err_out_write();
    dma_xfer x;
    bit [31:0] err_addr;
    obi_knobs(2, 20, 20);
    env.setup_ring(1'b0, 1, EpBulk, 64);
    env.setup_ring(1'b0, 2, EpIso, 128);
    env.setup_ring(1'b1, 1, EpBulk, 64);
    fork
      begin
        env.arm(1'b0, 1, 10 * 64, 1'b0, 1'b1, 3, x);
        err_addr = x.addr + 4 * 64 + 8;
        env.mem.add_err_range(err_addr, err_addr, 1'b0, 1'b1);
        repeat (10) env.send_out(1, 64);
        run_until_end(x);
        if (x.state != XferErr)
          env.fail($sformatf("%s ended %s, expected ERR", x.name(), x.state.name()));
        if (x.packets != 4)
          env.fail($sformatf(
                   "%s: %0d packets released before the err, expected 4", x.name(), x.packets));
        env.wait_cycles(500);
        env.mem.clear_err_ranges();
        env.arm(1'b0, 1, 6 * 64, 1'b0, 1'b1, 0, x);
        env.wait_done(x);
        if (x.packets != 6)
          env.fail($sformatf("%s: %0d packets after re-arm, expected 6", x.name(), x.packets));
      end
      repeat (4) run_out(2, $urandom_range(5 * 128, 1), $urandom_range(3), 1'b1, $urandom_range(3));
      repeat (4) run_in(1, $urandom_range(5 * 64, 1), 1'b0, 1'b1, $urandom_range(3));
    join
  endtask

  // Long transfers on every ring, one per ring, until the bus reset aborts them.
  task start_long_traffic(ring_plan_t plan_in[$], ring_plan_t plan_out[$], ref dma_xfer x[$]);
    foreach (plan_in[i]) begin
      dma_xfer xfer;
      env.arm(1'b1, plan_in[i].ring, 20 * plan_in[i].mps + 3, 1'b0, 1'b1, $urandom_range(3), xfer);
      x.push_back(xfer);
    end
    foreach (plan_out[i]) begin
      dma_xfer xfer;
      env.arm(1'b0, plan_out[i].ring, 20 * plan_out[i].mps + 3, 1'b0, 1'b1, $urandom_range(3),
              xfer);
      repeat (20) env.send_out(plan_out[i].ring, plan_out[i].mps);
      x.push_back(xfer);
    end
  endtask

  function void snapshot_flushes(ref int unsigned flushes_before[MaxRings]);
    for (int r = 0; r < MaxRings; r++) flushes_before[r] = env.in_flushes[r];
  endfunction

  function void clear_flush_allowed();
    for (int r = 0; r < MaxRings; r++) env.flush_allowed[r] = 1'b0;
  endfunction

  task reenable_all(ring_plan_t plan_in[$], ring_plan_t plan_out[$]);
    foreach (plan_in[i]) env.set_enable(1'b1, plan_in[i].ring, 1'b1);
    foreach (plan_out[i]) env.set_enable(1'b0, plan_out[i].ring, 1'b1);
  endtask

  task one_round(ring_plan_t plan_in[$], ring_plan_t plan_out[$]);
    fork  // a scope of its own: wait fork must not wait for the bench processes
      begin
        foreach (plan_in[i]) begin
          automatic ring_plan_t p = plan_in[i];
          fork
            run_in(p.ring, $urandom_range(3 * p.mps, 0), $urandom_range(1), 1'b1, $urandom_range(3
                   ));
          join_none
        end
        foreach (plan_out[i]) begin
          automatic ring_plan_t p = plan_out[i];
          fork
            run_out(p.ring, $urandom_range(3 * p.mps, 0), $urandom_range(3), 1'b1, $urandom_range(3
                    ));
          join_none
        end
        wait fork;
      end
    join
  endtask

  // Bus reset under traffic on every ring: all aborted, responses drained and dropped,
  // every IN ring flushed, no request after the drain; arms during the drain run after it.
  task bus_reset_traffic();
    ring_plan_t plan_in[$];
    ring_plan_t plan_out[$];
    dma_xfer x[$];
    dma_xfer late[$];
    int unsigned flushes_before[MaxRings];
    int unsigned waited = 0;
    random_rings(plan_in, plan_out);
    setup_plans(plan_in, plan_out);
    obi_knobs(10, 40, 25);
    start_long_traffic(plan_in, plan_out, x);
    env.wait_cycles($urandom_range(3000, 1500));
    while (env.mem.outstanding() < 2 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.mem.outstanding() < 2) env.fail("bench: no OBI traffic outstanding before the reset");
    snapshot_flushes(flushes_before);
    env.bus_reset();
    // Arms during the drain: EP0 keeps its configuration, ring 1 is enabled again first.
    begin
      dma_xfer xfer;
      env.arm(1'b1, 0, 100, 1'b0, 1'b1, 1, xfer);
      late.push_back(xfer);
      env.set_enable(1'b1, 1, 1'b1);
      env.set_enable(1'b0, 1, 1'b1);
      env.arm(1'b1, 1, 2 * plan_in[1].mps + 3, 1'b1, 1'b1, 2, xfer);
      late.push_back(xfer);
      env.arm(1'b0, 1, 150, 1'b0, 1'b1, 3, xfer);
      late.push_back(xfer);
      env.send_out(1, 150 < plan_out[1].mps ? 150 : plan_out[1].mps);
      if (150 > plan_out[1].mps) env.send_out(1, 0);
    end
    if (!late[0].armed_in_drain) env.fail("bench: the drain ended before the first arm");
    env.wait_drain_end();
    env.expect_in_flushes(flushes_before, 0, num_in);
    env.wait_out_flushes();
    // Rings armed again in the drain show the new transfer's status.
    foreach (x[i]) if (!(x[i].ring == 1 || x[i].ring == 0 && x[i].dir_in)) env.check_end(x[i]);
    foreach (late[i]) env.wait_done(late[i]);
    clear_flush_allowed();
    reenable_all(plan_in, plan_out);
    one_round(plan_in, plan_out);
  endtask

  function bit err_in_flight(bit [31:0] lo, bit [31:0] hi);
    foreach (env.track_q[i]) begin
      if (env.track_q[i].addr + 3 >= lo && env.track_q[i].addr <= hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Bus reset while an err response is on its way: the err is dropped, the ring ends
  // ABORTED with no error interrupt. First a read err (IN), then a write err (OUT).
  task bus_reset_err();
    obi_knobs(30, 40, 10);
    env.setup_ring(1'b1, 1, EpBulk, 64);
    env.setup_ring(1'b1, 2, EpIntr, 64);
    env.setup_ring(1'b0, 1, EpBulk, 64);
    for (int phase = 0; phase < 2; phase++) begin
      dma_xfer x;
      dma_xfer other;
      bit [31:0] err_lo;
      int unsigned flushes_before[MaxRings];
      int unsigned waited = 0;
      bit dir_in = phase == 0;
      env.set_enable(1'b1, 1, 1'b1);
      env.set_enable(1'b1, 2, 1'b1);
      env.set_enable(1'b0, 1, 1'b1);
      env.arm(1'b1, 2, 8 * 64, 1'b0, 1'b1, 0, other);
      env.arm(dir_in, 1, 8 * 64, 1'b0, 1'b1, 1, x);
      if (!dir_in) repeat (8) env.send_out(1, 64);
      err_lo = x.addr + 2 * 64;
      env.mem.add_err_range(err_lo, err_lo + 63, dir_in, !dir_in);
      while (!err_in_flight(
          err_lo, err_lo + 63
      ) && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (!err_in_flight(err_lo, err_lo + 63)) env.fail("bench: the err request never went out");
      snapshot_flushes(flushes_before);
      env.bus_reset();
      env.wait_drain_end();
      env.expect_in_flushes(flushes_before, 0, num_in);
      env.wait_out_flushes();
      if (x.err_maybe) env.fail("bench: the err response came back within the reset's grace");
      env.check_end(x);
      env.check_end(other);
      env.mem.clear_err_ranges();
      clear_flush_allowed();
      env.set_enable(1'b1, 1, 1'b1);
      env.set_enable(1'b1, 2, 1'b1);
      env.set_enable(1'b0, 1, 1'b1);
      if (dir_in) run_in(1, 3 * 64, 1'b1, 1'b1, 2);
      else run_out(1, 3 * 64, 0, 1'b1, 2);
    end
  endtask

  // Software ABORT: mid-transfer and on an armed idle ring, IN and OUT; the ring is
  // flushed (IN), the others go on, arming again works.
  task sw_abort();
    dma_xfer x;
    dma_xfer x_out;
    int unsigned waited_out;
    int unsigned flushes_before[MaxRings];
    int unsigned waited;
    obi_knobs(2, 20, 20);
    env.setup_ring(1'b1, 1, EpBulk, 64);
    env.setup_ring(1'b1, 2, EpIntr, 32);
    env.setup_ring(1'b0, 1, EpBulk, 64);
    env.setup_ring(1'b0, 2, EpBulk, 32);
    env.pbuf.in_send_min = 100;
    env.pbuf.in_send_max = 300;
    env.pbuf.out_gap_min = 100;
    env.pbuf.out_gap_max = 300;
    fork
      repeat (6) run_in(2, $urandom_range(4 * 32, 1), 1'b0, 1'b1, $urandom_range(3));
      repeat (6) run_out(2, $urandom_range(4 * 32, 1), $urandom_range(3), 1'b1, $urandom_range(3));
      begin
        // IN mid-transfer.
        env.arm(1'b1, 1, 12 * 64, 1'b0, 1'b1, 1, x);
        waited = 0;
        while (x.commits < 3 && waited < 50000) begin
          env.wait_cycles(1);
          waited++;
        end
        snapshot_flushes(flushes_before);
        env.reg_write(1'b1, 1, DmaRegCtrl, XctrlAbort);
        env.expect_in_flushes(flushes_before, 1, 1);
        env.check_end(x);
        wait_in_flush_applied(1);
        clear_flush_allowed();
        run_in(1, 2 * 64 + 5, 1'b0, 1'b1, 3);
        // IN armed, no space.
        env.pbuf.gate_in[1] = 1'b1;
        env.arm(1'b1, 1, 64, 1'b0, 1'b1, 0, x);
        env.wait_cycles(100);
        snapshot_flushes(flushes_before);
        env.reg_write(1'b1, 1, DmaRegCtrl, XctrlAbort);
        env.expect_in_flushes(flushes_before, 1, 1);
        env.check_end(x);
        env.pbuf.gate_in[1] = 1'b0;
        wait_in_flush_applied(1);
        clear_flush_allowed();
        run_in(1, 64, 1'b1, 1'b1, 0);
      end
      begin
        // OUT mid-transfer.
        env.arm(1'b0, 1, 12 * 64, 1'b0, 1'b1, 2, x_out);
        repeat (12) env.send_out(1, 64);
        waited_out = 0;
        while (x_out.packets < 3 && waited_out < 50000) begin
          env.wait_cycles(1);
          waited_out++;
        end
        env.reg_write(1'b0, 1, DmaRegCtrl, XctrlAbort);
        env.check_end(x_out);
        env.wait_cycles(200);
        // The rest of the host's packets, ended by a short one, go to the next transfer.
        env.send_out(1, 10);
        env.arm(1'b0, 1, 12 * 64, 1'b0, 1'b1, 0, x_out);
        env.wait_done(x_out);
        if (!x_out.short_end)
          env.fail($sformatf("%s did not end on the short packet", x_out.name()));
        // OUT armed, no packet.
        env.arm(1'b0, 1, 64, 1'b0, 1'b1, 1, x_out);
        env.wait_cycles(100);
        env.reg_write(1'b0, 1, DmaRegCtrl, XctrlAbort);
        env.check_end(x_out);
        run_out(1, 64, 0, 1'b1, 1);
      end
    join
  endtask

  task wait_in_flush_applied(int unsigned r);
    int unsigned waited = 0;
    while ((env.pbuf.in_flush_queued[r] || env.pbuf.in_flush_busy[r]) && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
  endtask

  // SETUP at the out_status head (ep0_abort): both EP0 transfers aborted, EP0 IN flushed,
  // EP0 OUT's busy drops so the SETUP can apply; data rings go on.
  task ep0_abort();
    dma_xfer x_in;
    dma_xfer x_out;
    int unsigned flushes_before[MaxRings];
    int unsigned waited = 0;
    obi_knobs(2, 30, 20);
    env.setup_ring(1'b1, 0, EpCtrl, 64);
    env.setup_ring(1'b0, 0, EpCtrl, 64);
    env.setup_ring(1'b1, 1, EpBulk, 64);
    env.setup_ring(1'b0, 1, EpBulk, 64);
    env.pbuf.in_send_min = 150;
    env.pbuf.in_send_max = 300;
    env.pbuf.out_gap_min = 100;
    env.pbuf.out_gap_max = 200;
    fork
      repeat (5) run_in(1, $urandom_range(4 * 64, 1), 1'b0, 1'b1, $urandom_range(3));
      repeat (5) run_out(1, $urandom_range(4 * 64, 1), $urandom_range(3), 1'b1, $urandom_range(3));
      begin
        for (int round = 0; round < 2; round++) begin
          env.arm(1'b1, 0, 6 * 64, 1'b0, 1'b1, round, x_in);
          env.arm(1'b0, 0, 6 * 64, 1'b0, 1'b1, round + 1, x_out);
          repeat (6) env.send_out(0, 64);
          waited = 0;
          while ((x_in.commits < 2 || x_out.packets < 1) && waited < 50000) begin
            env.wait_cycles(1);
            waited++;
          end
          snapshot_flushes(flushes_before);
          env.pbuf.out_pending[0].delete();
          env.pbuf.out_flush(0, 1'b1);
          env.expect_in_flushes(flushes_before, 0, 0);
          waited = 0;
          while (!env.pbuf.out_flush_done(
              0
          ) && waited < 5000) begin
            env.wait_cycles(1);
            waited++;
          end
          if (!env.pbuf.out_flush_done(0)) begin
            env.fail("SETUP never applied: EP0 OUT busy stays high under ep0_abort");
          end
          if (x_in.state != XferAborted || x_out.state != XferAborted) begin
            env.fail("bench: ep0_abort did not reach the EP0 transfers");
          end
          env.check_end(x_in);
          env.check_end(x_out);
          wait_in_flush_applied(0);
          clear_flush_allowed();
          run_in(0, 64, 1'b1, 1'b1, 0);
          run_out(0, 0, 0, 1'b1, 0);
        end
      end
    join
  endtask

  // DR-6: fast host, fast crossings, no OBI latency: a second pick of a busy ring would
  // commit into the other buffer, write a committed buffer or release twice.
  task dr6_one_job_per_ring(bit dir_in);
    int unsigned rings = dir_in ? num_in : num_out;
    int unsigned last = rings < 3 ? rings : 3;
    obi_knobs(1, 1, 0);
    env.pbuf.chan_min = 2;
    env.pbuf.chan_max = 4;
    env.pbuf.sync_min = 1;
    env.pbuf.sync_max = 2;
    env.pbuf.in_send_min = 0;
    env.pbuf.in_send_max = 2;
    env.pbuf.out_gap_min = 0;
    env.pbuf.out_gap_max = 2;
    env.pbuf.ready_pct = 100;
    env.setup_ring(dir_in, 0, EpCtrl, 8);
    for (int r = 1; r <= last; r++) env.setup_ring(dir_in, r, r == 1 ? EpIntr : EpBulk, 8 * r);
    fork  // a scope of its own: wait fork must not wait for the bench processes
      begin
        for (int r = 0; r <= last; r++) begin
          automatic int unsigned ring = r;
          fork
            repeat (10) begin
              int unsigned mps = ring == 0 ? 8 : 8 * ring;
              int unsigned len = $urandom_range(8 * mps, 0);
              if (dir_in) run_in(ring, len, $urandom_range(1), 1'b1, $urandom_range(3));
              else run_out(ring, len, $urandom_range(3), 1'b1, $urandom_range(3));
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // DR-11: gnt every cycle, unaligned destinations; every OBI write is checked against
  // the expected byte image when it is granted, and RX read data is junk outside its cycle.
  task dr11_out_wdata();
    int unsigned last = num_out < 4 ? num_out : 4;
    obi_knobs(1, 1, 0);
    fork  // a scope of its own: wait fork must not wait for the bench processes
      begin
        env.setup_ring(1'b0, 0, EpCtrl, 64);
        for (int r = 1; r <= last; r++)
        env.setup_ring(1'b0, r, r % 2 ? EpBulk : EpIso, 13 + 40 * r);
        for (int r = 0; r <= last; r++) begin
          automatic int unsigned ring = r;
          fork
            repeat (8) begin
              int unsigned mps = env.out_cfg[ring].mps;
              run_out(ring, $urandom_range(3 * mps, 1), $urandom_range(3), 1'b1, $urandom_range(3));
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // DR-7: after a suspend event no job starts until resume: an arm while idle does
  // nothing; under traffic the dma drains and goes quiet with work left.
  task dr7_suspend_stop();
    dma_xfer x[$];
    dma_xfer xfer;
    int unsigned big = composite ? 512 : 256;
    obi_knobs(20, 40, 25);
    env.setup_ring(1'b1, 1, EpBulk, big);
    env.setup_ring(1'b1, 2, EpIso, 64);
    env.setup_ring(1'b0, 1, EpBulk, big);
    env.setup_ring(1'b0, 2, EpIntr, 64);
    // Idle, then suspend, then arms.
    env.quiet_cycles = Grace;
    env.evt_pulse(EvtSuspend);
    env.wait_cycles(20);
    env.arm(1'b1, 1, 3 * big, 1'b0, 1'b1, 0, xfer);
    x.push_back(xfer);
    env.arm(1'b0, 1, 2 * big, 1'b0, 1'b1, 1, xfer);
    x.push_back(xfer);
    repeat (2) env.send_out(1, big);
    env.wait_cycles(3000);
    foreach (x[i]) begin
      if (x[i].state != XferArmed || x[i].commits != 0 || x[i].packets != 0) begin
        env.fail($sformatf("DR-7: %s progressed while suspended", x[i].name()));
      end
    end
    env.evt_pulse(EvtResume);
    foreach (x[i]) env.wait_done(x[i]);
    x.delete();
    // Under traffic.
    env.arm(1'b1, 1, 8 * big, 1'b0, 1'b1, 1, xfer);
    x.push_back(xfer);
    env.arm(1'b1, 2, 20 * 64, 1'b0, 1'b1, 2, xfer);
    x.push_back(xfer);
    env.arm(1'b0, 1, 8 * big, 1'b0, 1'b1, 3, xfer);
    x.push_back(xfer);
    repeat (8) env.send_out(1, big);
    env.arm(1'b0, 2, 20 * 64, 1'b0, 1'b1, 0, xfer);
    x.push_back(xfer);
    repeat (20) env.send_out(2, 64);
    env.wait_cycles(1500);
    env.quiet_cycles = 3000;
    env.evt_pulse(EvtSuspend);
    env.wait_cycles(3000 + 1);
    if (env.track_q.size() != 0 || env.obi.req === 1'b1) begin
      env.fail("DR-7: OBI traffic still outstanding 3000 cycles after the suspend event");
    end
    env.wait_cycles(3000);
    foreach (x[i]) begin
      if (x[i].state != XferArmed) env.fail("bench: traffic ended before the suspend");
    end
    env.evt_pulse(EvtResume);
    foreach (x[i]) env.wait_done(x[i]);
  endtask

  // DR-10: events while the dma has long been idle (clock gated) are still acted on.
  task dr10_idle_evt();
    int unsigned flushes_before[MaxRings];
    int unsigned waited = 0;
    obi_knobs(1, 10, 10);
    env.setup_ring(1'b1, 0, EpCtrl, 64);
    env.setup_ring(1'b0, 0, EpCtrl, 64);
    env.setup_ring(1'b1, 1, EpBulk, 64);
    env.setup_ring(1'b0, 1, EpBulk, 64);
    env.wait_cycles(5000);
    snapshot_flushes(flushes_before);
    env.bus_reset();
    env.expect_in_flushes(flushes_before, 0, num_in);
    env.wait_out_flushes();
    env.wait_cycles(3000);
    clear_flush_allowed();
    // SOF events alone must not flush or abort anything.
    repeat (4) begin
      env.evt_pulse(EvtSof);
      env.wait_cycles(1000);
    end
    snapshot_flushes(flushes_before);
    env.pbuf.out_flush(0, 1'b1);
    env.flush_allowed[0] = 1'b1;
    env.expect_in_flushes(flushes_before, 0, 0);
    while (!env.pbuf.out_flush_done(
        0
    ) && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!env.pbuf.out_flush_done(0)) env.fail("SETUP on an idle dma never applied");
    env.wait_cycles(5000);
    clear_flush_allowed();
    env.set_enable(1'b1, 1, 1'b1);
    env.set_enable(1'b0, 1, 1'b1);
    fork
      run_in(1, 100, 1'b0, 1'b1, 1);
      run_out(1, 100, 0, 1'b1, 2);
      run_in(0, 64, 1'b1, 1'b0, 0);
    join
  endtask

  // ARM while busy is ignored and sets ARM_ERR; ARM on a disabled ring does nothing.
  task arm_err();
    dma_xfer x;
    dma_xfer y;
    bit [31:0] stat;
    obi_knobs(2, 10, 10);
    env.setup_ring(1'b1, 1, EpBulk, 64);
    env.setup_ring(1'b0, 1, EpBulk, 64);
    env.setup_ring(1'b1, 2, EpBulk, 64);
    env.pbuf.in_send_min = 100;
    env.pbuf.in_send_max = 200;
    env.pbuf.out_gap_min = 100;
    env.pbuf.out_gap_max = 200;
    env.arm(1'b1, 1, 6 * 64, 1'b0, 1'b1, 0, x);
    env.arm(1'b0, 1, 6 * 64, 1'b0, 1'b1, 1, y);
    repeat (6) env.send_out(1, 64);
    env.wait_cycles(400);
    for (int dir = 0; dir < 2; dir++) begin
      bit [31:0] ctrl;
      env.reg_read(dir == 1, 1, DmaRegStatus, stat);
      env.reg_read(dir == 1, 1, DmaRegCtrl, ctrl);
      if (!stat[XstatBusy] || stat[XstatDone] || !ctrl[0]) begin
        env.fail($sformatf(
                 "ring 1 mid-transfer: XSTAT 0x%08x XCTRL 0x%08x, expected BUSY and ARM", stat, ctrl
                 ));
      end
    end
    env.reg_write(1'b1, 1, DmaRegCtrl, XctrlArm | XctrlIrq);  // same flags: only ARM is in question
    env.reg_write(1'b0, 1, DmaRegCtrl, XctrlArm | XctrlIrq);
    if (!x.expect_arm_err || !y.expect_arm_err)
      env.fail("bench: transfers ended before the re-arm");
    env.wait_done(x);
    env.wait_done(y);
    // Disabled ring.
    env.set_enable(1'b1, 2, 1'b0);
    env.reg_write(1'b1, 2, DmaRegAddr, 32'h2000_0000);
    env.reg_write(1'b1, 2, DmaRegLen, 64);
    env.reg_write(1'b1, 2, DmaRegCtrl, XctrlArm | XctrlIrq);
    env.wait_cycles(300);
    env.reg_read(1'b1, 2, DmaRegStatus, stat);
    if (!stat[XstatArmErr] || stat[XstatBusy] || stat[XstatDone]) begin
      env.fail($sformatf("ARM on a disabled ring: XSTAT 0x%08x, expected ARM_ERR only", stat));
    end
    env.set_enable(1'b1, 2, 1'b1);
    run_in(2, 64 + 1, 1'b0, 1'b1, 1);
  endtask

  // Register port: ADDR, LEN, XCTRL flags read back; XSTAT is clear after reset and RO.
  task regs_rw();
    for (int dir = 0; dir < 2; dir++) begin
      int unsigned num = dir == 1 ? num_in : num_out;
      for (int r = 0; r <= num; r++) begin
        bit [31:0] addr = $urandom();
        bit [31:0] len = $urandom();
        bit [31:0] data;
        env.reg_read(dir == 1, r, DmaRegStatus, data);
        if (data != 0) env.fail($sformatf("ring %0d XSTAT 0x%08x after reset", r, data));
        env.reg_write(dir == 1, r, DmaRegAddr, addr);
        env.reg_write(dir == 1, r, DmaRegLen, len);
        env.reg_write(dir == 1, r, DmaRegCtrl, XctrlZlp | XctrlIrq);
        env.reg_write(dir == 1, r, DmaRegStatus, 32'hFFFF_FFFF);
        env.reg_read(dir == 1, r, DmaRegAddr, data);
        if (data != addr) env.fail($sformatf("ring %0d ADDR 0x%08x, wrote 0x%08x", r, data, addr));
        env.reg_read(dir == 1, r, DmaRegLen, data);
        if (data != (len & 32'h000F_FFFF)) begin
          env.fail($sformatf("ring %0d LEN 0x%08x, wrote 0x%08x", r, data, len));
        end
        env.reg_read(dir == 1, r, DmaRegCtrl, data);
        if (data != (XctrlZlp | XctrlIrq)) env.fail($sformatf("ring %0d XCTRL 0x%08x", r, data));
        env.reg_read(dir == 1, r, DmaRegStatus, data);
        if (data != 0) env.fail($sformatf("ring %0d XSTAT 0x%08x after a write", r, data));
      end
    end
  endtask

  // High-bandwidth iso IN: MPS packets in groups of mult, PIDs DATA2/DATA1/DATA0 down to DATA0.
  task iso_hibw_pid();
    if (!composite) env.fail("iso_hibw_pid needs the composite configuration");
    obi_knobs(1, 10, 10);
    env.setup_ring(1'b1, 1, EpIso, 1024, 3);
    env.setup_ring(1'b1, 2, EpIso, 100, 2);
    env.setup_ring(1'b1, 3, EpIso, 64, 1);
    fork
      begin
        run_in(1, 9 * 1024, 1'b0, 1'b1, 0);
        run_in(1, 7 * 1024, 1'b0, 1'b1, 1);
        run_in(1, 5 * 1024 + 1, 1'b0, 1'b1, 2);
        run_in(1, 2 * 1024, 1'b0, 1'b1, 3);
        run_in(1, 0, 1'b0, 1'b1, 0);
      end
      begin
        run_in(2, 5 * 100 + 50, 1'b0, 1'b1, 1);
        run_in(2, 3 * 100, 1'b0, 1'b1, 2);
      end
      run_in(3, 4 * 64 + 9, 1'b0, 1'b1, 3);
    join
  endtask

  // Back-to-back 512-byte jobs on one bulk ring at OBI latency 40 with 25 % gnt stall.
  task throughput(bit dir_in);
    dma_xfer x;
    int unsigned jobs = 16;
    real words_per_cycle;
    real budget;
    int unsigned words;
    longint unsigned span;
    int unsigned lat = plusarg("lat_min", 40);
    obi_knobs(40, 40, 25);
    env.pbuf.in_send_min = 5;
    env.pbuf.in_send_max = 20;
    env.pbuf.out_gap_min = 2;
    env.pbuf.out_gap_max = 10;
    env.pbuf.chan_min = 24;
    env.pbuf.chan_max = 30;
    env.setup_ring(dir_in, 1, EpBulk, 512);
    if (!dir_in) repeat (jobs) env.send_out(1, 512);
    env.wait_cycles(500);
    env.obi_reads  = 0;
    env.obi_writes = 0;
    env.arm(dir_in, 1, jobs * 512, 1'b0, 1'b1, 0, x);
    env.wait_done(x);
    words = dir_in ? env.obi_reads : env.obi_writes;
    span = env.last_rsp - env.first_gnt + 1;
    words_per_cycle = real'(words) / real'(span);
    budget = 4.0 / real'(lat + 2);
    $display(
        "MEASURE dma_%s_words_per_cycle %0.4f words/cycle (requirement: about 4/(L+2) = %0.4f at L = %0d, 25 %% gnt stall)",
        dir_in ? string'("in") : string'("out"), words_per_cycle, budget, lat);
    $display(
        "MEASURE dma_%s_cycles_per_512B_job %0d cycles (requirement: about 1,350 plus about 40 per job)",
        dir_in ? string'("in") : string'("out"), span / jobs);
    if (env.max_outstanding != 4) begin
      env.fail(
          $sformatf(
          "at most %0d OBI transactions outstanding, the architecture has 4", env.max_outstanding));
    end
    if (words != jobs * 128) env.fail($sformatf("%0d OBI words for %0d jobs", words, jobs));
    if (words_per_cycle < 0.85 * budget) begin
      env.fail(
          $sformatf(
          "throughput %0.4f words/cycle, below 85 %% of the budget %0.4f", words_per_cycle, budget
          ));
    end
  endtask
  // Random traffic with random ABORTs, err responses and bus resets on top; every transfer
  // is checked whichever way it ends.
  bit chaos_hold;  // a bus reset is being handled: no arms until the rings are enabled again

  task chaos_ring(bit dir_in, ring_plan_t p, longint unsigned stop);
    while (env.now() < stop) begin
      dma_xfer x;
      int unsigned lens[$];
      int unsigned action = $urandom_range(9);
      int unsigned len = $urandom_range(4 * p.mps, 0);
      int unsigned waited = 0;
      while (chaos_hold) env.wait_cycles(1);
      if (!dir_in) env.out_plan(len, p.mps, $urandom_range(3), lens);
      env.arm(dir_in, p.ring, len, $urandom_range(1), $urandom_range(1), $urandom_range(3), x);
      if (!dir_in) foreach (lens[i]) env.send_out(p.ring, lens[i]);
      if (action == 8 && len > 4) begin
        bit [31:0] bad = x.addr + $urandom_range(len - 1);
        env.mem.add_err_range(bad, bad, dir_in, !dir_in);
      end
      if (action == 9) begin
        env.wait_cycles($urandom_range(1500));
        if (x.state == XferArmed) env.reg_write(dir_in, p.ring, DmaRegCtrl, XctrlAbort);
      end
      while (x.state == XferArmed && waited < 300000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (x.state == XferArmed) env.fail($sformatf("%s never ended", x.name()));
      env.check_end(x);
      if (x.state == XferAborted && !dir_in) begin
        env.wait_cycles(200);
        env.pbuf.out_pending[p.ring].delete();  // the host gives up on that transfer
      end
      if (x.state == XferAborted && dir_in) wait_in_flush_applied(p.ring);
    end
  endtask

  task random_chaos();
    ring_plan_t plan_in[$];
    ring_plan_t plan_out[$];
    longint unsigned stop = env.now() + plusarg("cycles", 60000);
    random_rings(plan_in, plan_out);
    setup_plans(plan_in, plan_out);
    obi_knobs(1, 40, 25);
    env.evt_noise = 1'b1;
    fork  // a scope of its own: wait fork must not wait for the bench processes
      begin
        for (int dir = 0; dir < 2; dir++) begin
          ring_plan_t plan[$] = dir == 1 ? plan_in : plan_out;
          foreach (plan[i]) begin
            automatic ring_plan_t p = plan[i];
            automatic bit dir_in = dir == 1;
            fork
              chaos_ring(dir_in, p, stop);
            join_none
          end
        end
        fork
          while (env.now() + 20000 < stop) begin
            int unsigned flushes_before[MaxRings];
            env.wait_cycles($urandom_range(20000, 8000));
            snapshot_flushes(flushes_before);
            chaos_hold = 1'b1;
            env.bus_reset();
            env.wait_drain_end();
            env.expect_in_flushes(flushes_before, 0, num_in);
            env.wait_out_flushes();
            reenable_all(plan_in, plan_out);
            chaos_hold = 1'b0;
          end
        join_none
        wait fork;
      end
    join
  endtask

  // 64 KiB + odd transfers near the top of the address space: counters and address
  // carries past 16 bits.
  task long_xfer();
    dma_xfer x_in;
    dma_xfer x_out;
    int unsigned len = 65536 + 3 * 512 + 77;
    int unsigned lens[$];
    int unsigned mps = composite ? 512 : 256;
    obi_knobs(1, 2, 0);
    env.pbuf.in_send_min = 2;
    env.pbuf.in_send_max = 10;
    env.pbuf.out_gap_min = 2;
    env.pbuf.out_gap_max = 10;
    env.setup_ring(1'b1, 1, EpBulk, mps);
    env.setup_ring(1'b0, 1, EpBulk, mps);
    env.mem_next = 32'hFFFD_0000;
    env.arm(1'b1, 1, len, 1'b0, 1'b1, 1, x_in);
    env.arm(1'b0, 1, len, 1'b0, 1'b1, 3, x_out);
    env.out_plan(len, mps, 0, lens);
    foreach (lens[i]) env.send_out(1, lens[i]);
    env.wait_done(x_in, 1000000);
    env.wait_done(x_out, 1000000);
  endtask
  // An IN job whose commit is waiting for commit_ready when the job is aborted (ABORT or
  // bus reset) must not commit; its ring is flushed like every other.
  task abort_commit_pending(bit by_reset);
    dma_xfer x;
    dma_xfer other;
    int unsigned flushes_before[MaxRings];
    int unsigned waited = 0;
    obi_knobs(1, 1, 0);
    env.setup_ring(1'b1, 0, EpCtrl, 64);
    env.setup_ring(1'b1, 1, EpBulk, 64);
    env.setup_ring(1'b1, 2, EpBulk, 64);
    env.pbuf.ready_pct = 0;
    env.arm(1'b1, 1, 3 * 64, 1'b0, 1'b1, 0, x);
    while (env.vif.in_commit.valid !== 1'b1 && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.vif.in_commit.valid !== 1'b1) env.fail("bench: no commit pending");
    env.wait_cycles(20);
    snapshot_flushes(flushes_before);
    if (by_reset) env.bus_reset();
    else env.reg_write(1'b1, 1, DmaRegCtrl, XctrlAbort);
    env.wait_cycles(10);
    env.pbuf.ready_pct = 100;
    if (by_reset) begin
      env.wait_drain_end();
      env.expect_in_flushes(flushes_before, 0, num_in);
      env.wait_out_flushes();
    end else begin
      env.expect_in_flushes(flushes_before, 1, 1);
    end
    env.check_end(x);
    wait_in_flush_applied(1);
    clear_flush_allowed();
    env.set_enable(1'b1, 1, 1'b1);
    env.set_enable(1'b1, 2, 1'b1);
    fork
      run_in(1, 2 * 64 + 1, 1'b0, 1'b1, 1);
      run_in(2, 64, 1'b1, 1'b1, 2);
      run_in(0, 10, 1'b0, 1'b1, 3);
    join
  endtask
  // A second bus reset inside the first one's drain.
  task bus_reset_double();
    ring_plan_t plan_in[$];
    ring_plan_t plan_out[$];
    dma_xfer x[$];
    int unsigned flushes_before[MaxRings];
    int unsigned waited = 0;
    random_rings(plan_in, plan_out);
    setup_plans(plan_in, plan_out);
    obi_knobs(20, 40, 25);
    start_long_traffic(plan_in, plan_out, x);
    env.wait_cycles($urandom_range(3000, 1000));
    while (env.mem.outstanding() < 3 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    snapshot_flushes(flushes_before);
    env.bus_reset();
    env.wait_cycles($urandom_range(15, 2));
    if (!env.drain_active) env.fail("bench: the drain ended before the second reset");
    env.bus_reset();
    env.wait_drain_end();
    env.expect_in_flushes(flushes_before, 0, num_in);
    env.wait_out_flushes();
    foreach (x[i]) env.check_end(x[i]);
    clear_flush_allowed();
    reenable_all(plan_in, plan_out);
    one_round(plan_in, plan_out);
  endtask
endclass

// Isochronous tests: hi-bw iso IN, iso OUT, underrun, lost SOFs and microframe tracking.

  // Microframe helpers shared by the isochronous tests.
  virtual class mkv_iso_test extends mkv_test;
    int unsigned frame_checked;
    int unsigned frame_errors;
    int unsigned frame_errors_lost;  // of those, in microframes whose SOF was lost
    string frame_first_error;
    int unsigned sof_irq_missing;  // good SOF, INT_STATUS.SOF not set
    int unsigned sof_irq_on_lost;  // lost SOF, INT_STATUS.SOF set (prediction reported)
    int unsigned lost_checked;

    function new(mkv_env env, string name);
      super.new(env, name);
    endfunction

    // Start of the next SOF slot (sent or lost).
    task wait_slot();
      longint unsigned seen = env.host.uframe_count;
      while (env.host.uframe_count == seen) @(negedge env.phy.vif.clk);
    endtask

    // Middle of the next microframe: its periodic transactions are done.
    task wait_mid();
      longint unsigned seen = env.host.periodic_count;
      while (env.host.periodic_count == seen) @(negedge env.phy.vif.clk);
      env.wait_us(5);
    endtask

    // Each of `slots` microframes: 40 us after the slot, FRAME must hold the host's true frame
    // and microframe, and INT_STATUS.SOF must be set when the slot's SOF was good. The ISR
    // must be off (it clears INT_STATUS) when check_irq is set.
    task frame_watch(int unsigned slots, bit check_irq);
      env.fw.write(RegIntStatus, 32'd1 << IntSof);
      for (int unsigned i = 0; i < slots; i++) begin
        logic [10:0] frame;
        int unsigned uframe;
        bit good;
        longint unsigned slot;
        bit [31:0] value;
        bit [31:0] status;
        wait_slot();
        frame  = env.host.slot_frame;
        uframe = env.host.slot_uframe;
        good   = env.host.slot_sent;
        slot   = env.host.uframe_count;
        env.wait_us(40);
        env.fw.read(RegFrame, value);
        if (check_irq) begin
          env.fw.read(RegIntStatus, status);
          if (status[IntSof]) env.fw.write(RegIntStatus, 32'd1 << IntSof);
          if (good && !status[IntSof]) sof_irq_missing++;
          if (!good && status[IntSof]) sof_irq_on_lost++;
        end
        if (env.host.uframe_count != slot) tb_fail("bench: FRAME read not within its microframe");
        if (env.host.verbose)
          $display(
              "[%0d] FRAME %0d.%0d, host %0d.%0d",
              env.now(),
              value[10:0],
              value[13:11],
              frame,
              uframe
          );
        if (!good) lost_checked++;
        frame_checked++;
        if (value[13:0] != {3'(uframe), frame}) begin
          if (frame_errors == 0)
            frame_first_error = $sformatf(
                "microframe %0d.%0d (SOF %s): FRAME reads %0d.%0d",
                frame,
                uframe,
                good ? "good" : "lost",
                value[10:0],
                value[13:11]
            );
          frame_errors++;
          if (!good) frame_errors_lost++;
          $display("[%0d] FRAME mismatch: host %0d.%0d (%s), device %0d.%0d", env.now(), frame,
                   uframe, good ? "good SOF" : "lost SOF", value[10:0], value[13:11]);
        end
      end
    endtask

    function void frame_verdict(bit check_irq);
      measure_int("frame_mismatches_good_sof", frame_errors - frame_errors_lost, "count",
                  "0: FRAME equals the host's frame and microframe after every good SOF");
      measure_int("frame_mismatches_lost_sof", frame_errors_lost, "count",
                  "0: FRAME shows the predicted frame and microframe when a SOF is lost");
      if (check_irq) begin
        measure_int("sof_irq_missing", sof_irq_missing, "count", "0: SOF status on every good SOF");
        measure_int("sof_irq_on_lost_sof", sof_irq_on_lost, "count", "none required");
      end
      if (lost_checked == 0) tb_fail("bench: no lost SOF inside the checked microframes");
      if (frame_errors != 0) foreach (measures[i]) $display("%s", measures[i]);
      if (frame_errors != 0)
        tb_fail($sformatf(
                "%0d of %0d microframes misreported (%0d of them with the SOF lost), first %s",
                frame_errors,
                frame_checked,
                frame_errors_lost,
                frame_first_error
                ));
      if (check_irq && sof_irq_missing != 0)
        tb_fail($sformatf("INT_STATUS.SOF not set after %0d good SOFs", sof_irq_missing));
    endfunction

    // UNDERRUN[ring] must be set exactly when the model counted an underrun since the last
    // check; then it is cleared (W1C) and must read clear.
    task check_underrun(int unsigned ring, string where);
      bit [31:0] value;
      bit expect_set = env.sb.iso_underruns(ring) != 0;
      env.fw.read(RegUnderrun, value);
      if (value[ring] != expect_set && !env.sb.iso_underrun_maybe(ring))
        tb_fail($sformatf(
                "%s: UNDERRUN[%0d] %0b, the model counted %0d underruns",
                where,
                ring,
                value[ring],
                env.sb.iso_underruns(
                    ring
                )
                ));
      if (value[ring]) begin
        env.fw.write(RegUnderrun, 32'd1 << ring);
        env.fw.read(RegUnderrun, value);
        if (value[ring]) tb_fail($sformatf("%s: UNDERRUN[%0d] set after W1C", where, ring));
      end
      env.sb.iso_underrun_clear(ring);
    endtask

    // The PIDs of each microframe count down to DATA0 from at most DATA(mult-1), or stop early.
    function void check_pid_groups(mkv_iso_pipe pipe, int unsigned mult);
      int unsigned i = 0;
      while (i < pipe.rx.size()) begin
        int unsigned j = i;
        int unsigned first_level;
        while (j < pipe.rx.size() && pipe.rx[j].frame == pipe.rx[i].frame &&
               pipe.rx[j].uframe == pipe.rx[i].uframe)
        j++;
        for (int unsigned k = i; k < j; k++) begin
          int unsigned level = pipe.rx[k].pid == PidData2 ? 2 : (pipe.rx[k].pid == PidData1 ? 1 :
              (pipe.rx[k].pid == PidData0 ? 0 : 3));
          if (k == i) first_level = level;
          // A zero-length DATA0 (underrun) may end the microframe anywhere.
          if (pipe.rx[k].data.size() == 0 && level == 0 && k == j - 1) continue;
          if (level > mult - 1 || level != first_level - (k - i))
            tb_fail($sformatf(
                    "microframe %0d.%0d: PID %s as packet %0d (mult %0d)",
                    pipe.rx[k].frame,
                    pipe.rx[k].uframe,
                    pipe.rx[k].pid.name(),
                    k - i,
                    mult
                    ));
        end
        i = j;
      end
    endfunction

    // PID sequence of the host's received packets, one group per microframe: "210 210 10";
    // z is a zero-length DATA0, * marks a microframe whose SOF was lost.
    function string pid_seq(mkv_iso_pipe pipe, bit mark_lost = 1'b0);
      string seq = "";
      foreach (pipe.rx[i]) begin
        if (i != 0 && (pipe.rx[i].frame != pipe.rx[i-1].frame ||
                       pipe.rx[i].uframe != pipe.rx[i-1].uframe)) begin
          if (mark_lost && pipe.rx[i-1].sof_lost) seq = {seq, "*"};
          seq = {seq, " "};
        end
        seq = {
          seq,
          pipe.rx[i].data.size() == 0 ? "z" : (pipe.rx[i].pid == PidData2 ? "2" :
            (pipe.rx[i].pid == PidData1 ? "1" : "0"))
        };
      end
      if (mark_lost && pipe.rx.size() != 0 && pipe.rx[pipe.rx.size()-1].sof_lost) seq = {seq, "*"};
      return seq;
    endfunction

    // Expected sequence for len bytes at mps and mult, one group per microframe.
    function string groups_seq(int unsigned len, int unsigned mps, int unsigned mult);
      int unsigned pkts = (len + mps - 1) / mps;
      string seq = "";
      for (int unsigned g = 0; g * mult < pkts; g++) begin
        int unsigned n = (pkts - g * mult < mult) ? pkts - g * mult : mult;
        if (g != 0) seq = {seq, " "};
        for (int k = int'(n) - 1; k >= 0; k--) seq = {seq, $sformatf("%0d", k)};
      end
      return seq;
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // Hi-bw iso IN at mult 3, MPS 1024, with a bulk IN and a bulk OUT ring busy, OBI latency 40
  // and 25 % gnt stall: DATA2/DATA1/DATA0 each microframe (the last group shorter), every
  // byte exact, no underrun, microframes skipped by the host and lost SOFs in the middle.
  // ------------------------------------------------------------------------
  class test_iso_hibw extends mkv_iso_test;
    function new(mkv_env env);
      super.new(env, "iso_hibw");
    endfunction

    virtual task body();
      int unsigned mps = 1024;
      int unsigned mult = 3;
      int unsigned ring = 2;
      int unsigned len = 13 * mps + $urandom_range(mps - 1, 300);  // groups 3,3,3,3,2
      longint unsigned addr;
      bytes_t src;
      bytes_t got;
      mkv_iso_pipe pipe;
      int unsigned underruns;
      bit [31:0] value;
      string seq;
      string want;
      if (!env.composite) tb_fail("iso_hibw needs the composite configuration");
      env.mem.lat_min = 40;
      env.mem.lat_max = 40;
      env.mem.gnt_stall_pct = 25;
      env.bring_up();
      env.setup_ring(1'b1, 1, 512, EpBulk);
      env.setup_ring(1'b0, 1, 512, EpBulk);
      env.setup_iso_ring(1'b1, ring, mps, mult, pipe);
      env.wait_us(5);
      pipe.active = 1'b0;
      pipe.in_want = len;
      addr = env.alloc(len, 1);
      src = env.fill_random(addr, len);
      env.fw.arm(1'b1, ring, 32'(addr), len);
      env.wait_us(30);  // both buffers filled before the host starts polling
      wait_mid();
      pipe.skip_pct = 25;
      pipe.active   = 1'b1;
      fork
        begin
          while (pipe.in_got < len) env.out_xfer(1, $urandom_range(6 * 512, 512), 1'b0, 2, 4000);
        end
        begin
          while (pipe.in_got < len) env.in_xfer(1, $urandom_range(6 * 512, 512), 1'b1, 3, 4000);
        end
        begin
          // Lost SOFs in the middle of the transfer, in microframes the host serves: one left
          // out, later one with a bad CRC5.
          while (pipe.uframes < 2) env.wait_us(10);
          pipe.skip_pct = 0;
          env.host.lose_sofs(1);
          repeat (2) wait_slot();
          pipe.skip_pct = 25;
          pipe.skip_next = 1;  // at least one skipped microframe, whatever the random draws
          while (pipe.uframes < 4) env.wait_us(10);
          pipe.skip_pct = 0;
          env.host.lose_sofs(1, 1'b1);
          repeat (2) wait_slot();
          pipe.skip_pct = 25;
        end
        begin
          longint unsigned deadline = env.now() + 3000 * CyclesPerUs;
          while (pipe.in_got < len) begin
            if (env.now() > deadline)
              tb_fail($sformatf(
                      "iso IN: %0d of %0d bytes after 3 ms (%s)", pipe.in_got, len, pid_seq(pipe)));
            env.wait_us(5);
          end
        end
      join
      env.fw.wait_done(1'b1, ring, 1, 500);
      pipe.active = 1'b0;
      got = pipe.in_bytes();
      if (first_diff(got, src) >= 0)
        tb_fail($sformatf(
                "iso IN bytes differ at %0d: got %s, memory %s",
                first_diff(
                    got, src
                ),
                bytes_str(
                    got
                ),
                bytes_str(
                    src
                )
                ));
      env.wait_us(5);
      env.fw.read(RegUnderrun, value);
      underruns = pipe.zlps + env.sb.in_r[ring].iso_drops + value[ring];
      measure_int("iso_hibw_underruns", underruns, "count",
                  "0 at mult 3, MPS 1024, OBI latency 40, 25 % gnt stall, bulk IN and OUT busy");
      $display(
          "iso_hibw: PID sequence per microframe %s (* SOF lost); %0d microframes skipped, %0d SOFs lost",
          pid_seq(pipe, 1'b1), pipe.skipped, env.host.sofs_lost);
      begin
        int unsigned lost_zlps = 0;
        foreach (pipe.rx[i]) if (pipe.rx[i].data.size() == 0 && pipe.rx[i].sof_lost) lost_zlps++;
        measure_int("iso_hibw_underruns_lost_sof", lost_zlps, "count",
                    "0: zero-length DATA0 in microframes whose SOF was lost");
      end
      // A failing run prints its figures too.
      if (underruns != 0) foreach (measures[i]) $display("%s", measures[i]);
      if (underruns != 0)
        tb_fail($sformatf(
                "%0d underruns (zero-length DATA0 %0d, dropped %0d, UNDERRUN flag %0b), PID sequence %s (* SOF lost)",
                underruns,
                pipe.zlps,
                env.sb.in_r[ring].iso_drops,
                value[ring],
                pid_seq(
                    pipe, 1'b1
                )
                ));
      seq  = pid_seq(pipe);
      want = groups_seq(len, mps, mult);
      if (seq != want) tb_fail($sformatf("iso IN PID sequence %s, expected %s", seq, want));
      if (pipe.skipped == 0) tb_fail("bench: the host skipped no microframe");
      if (env.host.sofs_lost < 2) tb_fail("bench: fewer than 2 SOFs lost");
      begin
        bit served = 1'b0;
        foreach (pipe.rx[i]) if (pipe.rx[i].sof_lost) served = 1'b1;
        if (!served) tb_fail("bench: no lost-SOF microframe was served");
      end
    endtask
  endclass

  // ------------------------------------------------------------------------
  // Hi-bw group cut short: in one microframe the host takes DATA2 of a group and stops (no
  // more tokens, later a corrupted IN token); in the next one the device starts the next
  // group from DATA2, the rest of the cut group is dropped and UNDERRUN is set.
  // ------------------------------------------------------------------------
  class test_iso_mid_group extends mkv_iso_test;
    function new(mkv_env env);
      super.new(env, "iso_mid_group");
    endfunction

    task wait_pkts(mkv_iso_pipe pipe, int unsigned n);
      longint unsigned deadline = env.now() + 2000 * CyclesPerUs;
      while (pipe.data_pkts() < n) begin
        if (env.now() > deadline)
          tb_fail($sformatf(
                  "iso IN: %0d of %0d packets after 2 ms (%s)", pipe.data_pkts(), n, pid_seq(pipe)
                  ));
        env.wait_us(5);
      end
    endtask

    virtual task body();
      int unsigned mps = 1024;
      int unsigned mult = 3;
      int unsigned ring = 3;
      int unsigned len = 12 * mps;  // groups A, B, C, D of three packets
      longint unsigned addr;
      bytes_t src;
      bytes_t got;
      bytes_t want;
      mkv_iso_pipe pipe;
      if (!env.composite) tb_fail("iso_mid_group needs the composite configuration");
      env.mem.lat_min = 2;
      env.mem.lat_max = 10;
      env.mem.gnt_stall_pct = 5;
      env.bring_up();
      env.setup_iso_ring(1'b1, ring, mps, mult, pipe);
      env.wait_us(5);
      pipe.active = 1'b0;
      pipe.in_want = len;
      addr = env.alloc(len);
      src = env.fill_random(addr, len);
      env.fw.arm(1'b1, ring, 32'(addr), len);
      env.wait_us(30);
      check_underrun(ring, "before the transfer");
      wait_mid();
      // Tokens some us into the microframe (+token_delay_us, default 20), so that the next
      // group can be fetched after a cut; with 0 the first token may find it not yet there.
      pipe.token_delay_us = plusarg_int("token_delay_us", 20);
      // Group A: DATA2, then no more tokens.
      pipe.stop_next = 1;
      pipe.active = 1'b1;
      wait_pkts(pipe, 1);
      if (pipe.stops != 1)
        tb_fail($sformatf("bench: group A not cut after its first packet (%s)", pid_seq(pipe)));
      // Group B whole; group C cut by a corrupted IN token; group D whole.
      wait_pkts(pipe, 4);
      pipe.stop_next = 1;
      pipe.stop_bad_token = 1'b1;
      wait_pkts(pipe, 8);
      env.wait_us(20);
      pipe.active = 1'b0;
      $display("iso_mid_group: PID sequence per microframe %s", pid_seq(pipe, 1'b1));
      check_pid_groups(pipe, mult);
      // What the host must have: A0, B0-B2, C0, D0-D2.
      foreach (src[i]) begin
        int unsigned pkt = i / mps;
        if (pkt inside {0, 3, 4, 5, 6, 9, 10, 11}) want.push_back(src[i]);
      end
      got = pipe.in_bytes();
      if (first_diff(got, want) >= 0)
        tb_fail($sformatf(
                "after cut groups: host got %0d bytes (%s), expected A0 B0-B2 C0 D0-D2 (%0d bytes), first difference at byte %0d",
                got.size(),
                pid_seq(
                    pipe
                ),
                want.size(),
                first_diff(
                    got, want
                )
                ));
      if (env.sb.in_r[ring].iso_drops != 4)
        tb_fail($sformatf("model dropped %0d packets, expected 4", env.sb.in_r[ring].iso_drops));
      env.fw.wait_done(1'b1, ring, 1, 500);
      check_underrun(ring, "after the cut groups");
      measure_int("iso_mid_group_dropped_packets", env.sb.in_r[ring].iso_drops, "count",
                  "4: the rest of each cut group");
    endtask
  endclass

  // ------------------------------------------------------------------------
  // DR-14: iso never handshakes. IN with nothing armed, on a stalled ring and right after a
  // commit: zero-length DATA0 and UNDERRUN, never NAK or STALL. OUT with no free buffer: no
  // answer, dropped, later packets taken. Iso OUT at mult 1 with the memory image exact.
  // ------------------------------------------------------------------------
  class test_dr14_iso_no_handshake extends mkv_iso_test;
    function new(mkv_env env);
      super.new(env, "dr14_iso_no_handshake");
    endfunction

    virtual task body();
      int unsigned mps = 512;
      int unsigned in_ring = last_ring(1'b1);
      int unsigned out_ring = 1;
      int unsigned hits = 0;
      mkv_iso_pipe in_p;
      mkv_iso_pipe out_p;
      env.mem.lat_min = 1;
      env.mem.lat_max = 6;
      env.bring_up();
      env.setup_iso_ring(1'b1, in_ring, mps, 1, in_p);
      env.setup_iso_ring(1'b0, out_ring, mps, 1, out_p);
      out_p.active = 1'b1;
      env.wait_us(5);
      check_underrun(in_ring, "after configuration");

      // IN with nothing armed.
      wait_mid();
      in_p.active = 1'b1;
      repeat (3) wait_mid();
      if (in_p.zlps != 3 || in_p.rx.size() != 3)
        tb_fail($sformatf(
                "nothing armed: %0d answers, %0d zero-length DATA0", in_p.rx.size(), in_p.zlps));
      check_underrun(in_ring, "IN with nothing armed");

      // IN on a stalled ring, data armed: zero-length DATA0 until the stall is cleared.
      in_p.active = 1'b0;
      env.fw.set_stall(1'b1, in_ring, 1'b1);
      env.wait_us(5);
      begin
        longint unsigned addr = env.alloc(mps);
        bytes_t src = env.fill_random(addr, 300);
        int unsigned first;
        env.fw.arm(1'b1, in_ring, 32'(addr), 300);
        env.wait_us(10);
        first = in_p.rx.size();
        in_p.active = 1'b1;
        repeat (2) wait_mid();
        if (in_p.rx.size() - first != 2 || in_p.zlps != 5)
          tb_fail($sformatf(
                  "stalled iso IN: %0d answers, %0d zero-length DATA0 in all",
                  in_p.rx.size() - first,
                  in_p.zlps
                  ));
        check_underrun(in_ring, "IN on a stalled ring");
        in_p.active = 1'b0;
        env.fw.set_stall(1'b1, in_ring, 1'b0);
        env.wait_us(5);
        first = in_p.rx.size();
        in_p.active = 1'b1;
        wait_mid();
        in_p.active = 1'b0;
        if (in_p.rx.size() - first != 1 || first_diff(in_p.rx[first].data, src) >= 0)
          tb_fail($sformatf(
                  "iso IN after the stall: %0d answers (%s)", in_p.rx.size() - first, pid_seq(in_p)
                  ));
        env.fw.wait_done(1'b1, in_ring, 1, 200);
      end
      check_underrun(in_ring, "IN after the stall");

      // IN right after a commit: the microframe's token lands while the status crosses and
      // gets a zero-length DATA0; the next microframe's token gets the data.
      env.host.gap_min = 1;
      env.host.gap_max = 3;
      for (int trial = 0; trial < 16 && hits < 2; trial++) begin
        longint unsigned addr = env.alloc(64);
        int unsigned len = $urandom_range(64, 1);
        int unsigned commits = env.irq_vif.in_commit_count;
        mkv_usb_txn t;
        bytes_t src = env.fill_random(addr, len);
        wait_slot();
        env.wait_us(10);
        fork
          begin
            env.fw.wait_sys($urandom_range(40));
            env.fw.arm(1'b1, in_ring, 32'(addr), len);
          end
          begin
            while (env.irq_vif.in_commit_count == commits) @(posedge env.irq_vif.sys_clk);
            env.phy.wait_cycles($urandom_range(trial % 4));
            t = in_p.new_txn();
            env.host.txn_in(t);
          end
        join
        if (t.data.size() == 0) begin
          hits++;
          $display("dr14: trial %0d: zero-length DATA0 %0d cycles after the commit", trial,
                   t.cycle - env.irq_vif.in_commit_stamp);
          wait_slot();
          env.wait_us(10);
          t = in_p.new_txn();
          env.host.txn_in(t);
        end
        if (first_diff(t.data, src) >= 0)
          tb_fail($sformatf("iso IN after the commit: %s, expected %s", t.str(), bytes_str(src)));
        env.fw.wait_done(1'b1, in_ring, trial + 2, 200);
      end
      env.host.gap_min = 2;
      env.host.gap_max = 24;
      measure_int("iso_in_crossing_zlp_hits", hits, "count",
                  ">= 1 zero-length DATA0 after a commit, then the data, never NAK");
      if (hits == 0) tb_fail("no iso IN token landed while the commit was crossing");
      wait_mid();
      check_underrun(in_ring, "IN right after commits");

      // OUT with no buffer free: two packets fill the buffers, two are dropped without an
      // answer; a transfer then takes the two held ones and two later ones.
      begin
        longint unsigned addr = env.alloc(4 * mps);
        int unsigned done = env.fw.out_done_cnt[out_ring];
        repeat (4) out_p.out_q.push_back(random_bytes(mps));
        while (out_p.out_q.size() != 0) wait_mid();
        wait_mid();
        if (env.sb.out_r[out_ring].iso_must_drop != 2)
          tb_fail($sformatf(
                  "bench: %0d iso OUT packets met full buffers, expected 2",
                  env.sb.out_r[out_ring].iso_must_drop
                  ));
        env.fw.arm(1'b0, out_ring, 32'(addr), 4 * mps);
        env.wait_us(30);  // the held packets are written before the next ones come
        repeat (2) out_p.out_q.push_back(random_bytes(mps));
        while (out_p.out_q.size() != 0) wait_mid();
        env.fw.wait_done(1'b0, out_ring, done + 1, 300);
        env.wait_us(5);  // the host's view of the last packet
        if (env.sb.out_r[out_ring].iso_taken != 4 || env.sb.out_r[out_ring].iso_maybe != 0)
          tb_fail($sformatf(
                  "iso OUT: %0d packets taken, %0d uncertain; expected 4 and 0",
                  env.sb.out_r[out_ring].iso_taken,
                  env.sb.out_r[out_ring].iso_maybe
                  ));
      end

      // Iso OUT at mult 1: three full packets and a short one, memory exact.
      begin
        int unsigned len = 3 * mps + $urandom_range(mps - 1, 1);
        longint unsigned addr = env.alloc(len + mps, 3);
        int unsigned done = env.fw.out_done_cnt[out_ring];
        int unsigned taken = env.sb.out_r[out_ring].iso_taken;
        env.fw.arm(1'b0, out_ring, 32'(addr), len + $urandom_range(mps, 1));
        env.wait_us(10);
        out_p.out_q.push_back(random_bytes(mps));
        out_p.out_q.push_back(random_bytes(mps));
        out_p.out_q.push_back(random_bytes(mps));
        out_p.out_q.push_back(random_bytes(len - 3 * mps));
        while (out_p.out_q.size() != 0) wait_mid();
        env.fw.wait_done(1'b0, out_ring, done + 1, 300);
        env.wait_us(5);  // the host's view of the last packet
        if (env.sb.out_r[out_ring].iso_taken - taken != 4 || env.sb.out_r[out_ring].iso_maybe != 0)
          tb_fail($sformatf(
                  "iso OUT at mult 1: %0d packets taken, expected 4",
                  env.sb.out_r[out_ring].iso_taken - taken
                  ));
      end
      measure_int("iso_out_dropped_full", env.sb.out_r[out_ring].iso_must_drop, "count",
                  "2 dropped silently with both buffers full");
    endtask
  endclass

  // ------------------------------------------------------------------------
  // DR-17: SOFs lost (one, three in a row, microframe 0 at a frame boundary, a bad CRC5):
  // FRAME and the SOF status match the host's numbers every microframe.
  // ------------------------------------------------------------------------
  class test_dr17_lost_sof extends mkv_iso_test;
    function new(mkv_env env);
      super.new(env, "dr17_lost_sof");
    endfunction

    virtual task body();
      int unsigned slots = 40;
      env.bring_up();
      env.host.eof_guard = 1'b1;
      env.wait_us(300);
      env.fw.isr_on = 1'b0;  // the watch clears INT_STATUS.SOF itself
      fork
        frame_watch(slots, 1'b1);
        begin
          repeat (3) wait_slot();
          env.host.lose_sofs(1);  // one
          repeat (4) wait_slot();
          env.host.lose_sofs(3);  // three in a row
          repeat (5) wait_slot();
          env.host.lose_sofs(1, 1'b0, 0);  // microframe 0: the frame number changes unseen
          repeat (10) wait_slot();
          env.host.lose_sofs(2, 1'b0, 7);  // microframes 7 and 0 across a frame boundary
          repeat (10) wait_slot();
          env.host.lose_sofs(1, 1'b1);  // bad CRC5
        end
      join
      env.fw.isr_on = 1'b1;
      $display("dr17: %0d microframes checked, %0d SOFs lost", frame_checked, env.host.sofs_lost);
      frame_verdict(1'b1);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // utmi_clk off by +utmi_ppm (run with +1000 and -1000) against the host's 125 us: a stretch
  // of SOFs, some lost, with iso IN traffic: no microframe counted twice or skipped, and the
  // (hi-bw) PID sequence restarts each microframe.
  // ------------------------------------------------------------------------
  class test_sof_ppm extends mkv_iso_test;
    function new(mkv_env env);
      super.new(env, "sof_ppm");
    endfunction

    virtual task body();
      int unsigned stretch_us = plusarg_int("stretch_us", 10000);
      int unsigned slots = stretch_us / 125;
      int unsigned mult = env.composite ? 3 : 1;
      int unsigned mps = env.composite ? 1024 : 512;
      int unsigned ring = 1;
      int unsigned len;
      longint unsigned addr;
      longint unsigned c0;
      realtime t0;
      bytes_t src;
      mkv_iso_pipe pipe;
      env.mem.lat_min = 2;
      env.mem.lat_max = 12;
      env.bring_up();
      env.host.sof_timebase(1'b1);
      env.setup_iso_ring(1'b1, ring, mps, mult, pipe);
      env.wait_us(5);
      pipe.active = 1'b0;
      // A transfer of groups for half the stretch's microframes: skips and lost SOFs aside, it
      // ends inside the stretch.
      len = (slots / 2) * mult * mps - $urandom_range(mps / 2, 1);
      pipe.in_want = len;
      pipe.skip_pct = 10;
      addr = env.alloc(len);
      src = env.fill_random(addr, len);
      env.fw.arm(1'b1, ring, 32'(addr), len);
      env.wait_us(20);
      wait_mid();
      pipe.active = 1'b1;
      c0 = env.now();
      t0 = $realtime;
      fork
        frame_watch(slots, 1'b0);
        begin
          for (int unsigned i = 0; i < slots; i++) begin
            wait_slot();
            if (i % 16 == 5) env.host.lose_sofs(1);
            if (i % 16 == 11) env.host.lose_sofs(2, 1'b0, 0);
            if (i == 30) env.host.lose_sofs(1, 1'b1);
          end
        end
      join
      measure("utmi_clk_offset",
              ((real'(env.now() - c0) / (($realtime - t0) / 1us)) / 60.0 - 1.0) * 1.0e6, "ppm",
              "+utmi_ppm");
      begin
        longint unsigned deadline = env.now() + 1000 * CyclesPerUs;
        while (pipe.in_got < len && env.now() < deadline) env.wait_us(5);
      end
      pipe.active = 1'b0;
      $display("sof_ppm: %0d microframes checked, %0d SOFs lost, PID sequence %s (* SOF lost)",
               frame_checked, env.host.sofs_lost, pid_seq(pipe, 1'b1));
      measure_int("sof_ppm_iso_zlps", pipe.zlps, "count", "none required");
      if (first_diff(pipe.in_bytes(), src) >= 0) begin
        foreach (measures[i]) $display("%s", measures[i]);
        tb_fail($sformatf(
                "iso IN: %0d of %0d bytes, first difference at %0d (%0d packets dropped)",
                pipe.in_got,
                len,
                first_diff(
                    pipe.in_bytes(), src
                ),
                env.sb.in_r[ring].iso_drops
                ));
      end
      check_pid_groups(pipe, mult);
      env.fw.wait_done(1'b1, ring, 1, 500);
      frame_verdict(1'b0);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // ------------------------------------------------------------------------
  // Hi-bw iso framing sweep: at every microframe boundary one IN transaction (the "straddle")
  // is placed against the host's nominal SOF slot S. Good SOF boundaries: the transaction
  // ends 0-30 cycles before the SOF (offsets -75..-45, no SOF ever slides), or its token
  // follows the SOF by 1-16 cycles. Lost SOF boundaries (four in a row, then a good one):
  // the device predicts the microframe start at its nominal time, and the token starts at
  // S-60..S+12, so the prediction lands on every cycle of the token, of the data packet and
  // of the turnaround after it (a SOF sent with a bad CRC5 behind a token before S; a
  // missing SOF for a token after S, which stands for a host clock ahead of the device's).
  // Before it the host reads 0 to mult-1 packets of the microframe (a cut group). Host view
  // (USB 2.0 section 5.9.2), microframes split at S: every microframe starts with the
  // group's first packet (DATA2 at mult 3, DATA1 at mult 2) or a zero-length DATA0 and
  // counts down; the data packets are the transfer's packets in memory order, with drops.
  // ------------------------------------------------------------------------
  class test_iso_frame_sweep extends mkv_iso_test;
    typedef struct {
      longint unsigned uf;  // host microframe: SOF slots started before the token
      int unsigned point;
      int offset;
      int unsigned early;
      bit lost;
      bit straddle;
      pid_e pid;
      bytes_t data;
    } pkt_t;
    pkt_t pkts[$];
    int unsigned mult;
    int unsigned mps;
    int unsigned ring = 2;
    bit uf_done;  // DATA0 or a zero-length packet seen: the host reads no more this microframe
    int unsigned uf_count;
    longint unsigned uf_id;
    int unsigned violations;
    string first_violations[$];

    function new(mkv_env env);
      super.new(env, "iso_frame_sweep");
    endfunction

    function int plusarg_signed(string name, int dflt);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return dflt;
    endfunction

    function void violation(string msg);
      violations++;
      if (first_violations.size() < 6) first_violations.push_back(msg);
      $display("[%0d] iso_frame_sweep: %s", env.now(), msg);
    endfunction

    // One IN transaction with the token gap_cycles after the call, in host microframe uf.
    task read_in(int unsigned gap_cycles, longint unsigned uf, int unsigned point, int offset,
                 int unsigned early, bit lost, bit straddle);
      mkv_usb_txn t = new();
      pkt_t p;
      t.addr = env.host.addr;
      t.ep = 4'(ring);
      t.host_hs = HsNone;
      env.host.gap_min = gap_cycles;
      env.host.gap_max = gap_cycles;
      env.host.txn_in(t);
      env.host.gap_min = 12;
      env.host.gap_max = 12;
      p.uf = uf;
      if (p.uf != uf_id) begin
        uf_id = p.uf;
        uf_count = 0;
        uf_done = 1'b0;
      end
      p.point = point;
      p.offset = offset;
      p.early = early;
      p.lost = lost;
      p.straddle = straddle;
      if (!t.rsp_got || !t.rsp_ok || !is_data_pid(t.rsp_pid)) begin
        violation($sformatf("point %0d (offset %0d): IN answered %s", point, offset, t.str()));
        if (straddle) env.note($sformatf("point %0d: no data answer", point));
        uf_done = 1'b1;
        return;
      end
      p.pid  = t.rsp_pid;
      p.data = t.data;
      pkts.push_back(p);
      if (straddle) begin
        string sign = offset > 0 ? "+" : "";  // strings: no padding of the shorter literal
        string zero = t.data.size() == 0 ? " zero-length" : "";
        string sof = lost ? "SOF lost" : "good SOF";
        env.note($sformatf("point %0d: token at slot %s%0d (%s, %0d read before): %s%s", point,
                           sign, offset, sof, early, t.rsp_pid.name(), zero));
      end
      uf_count++;
      if (t.rsp_pid == PidData0 || t.data.size() < mps || uf_count >= mult) uf_done = 1'b1;
    endtask

    function int unsigned level(pid_e pid);
      return pid == PidData2 ? 2 : (pid == PidData1 ? 1 : (pid == PidData0 ? 0 : 3));
    endfunction

    // Host-side verdict over every microframe, then memory order of the data packets.
    function void check_all(bytes_t src);
      int unsigned next_pkt = 0;
      int unsigned npkts = src.size() / mps;
      for (int unsigned i = 0; i < pkts.size(); i++) begin
        bit first = (i == 0) || pkts[i].uf != pkts[i-1].uf;
        bit zero = pkts[i].data.size() == 0;
        string where = $sformatf(
            "microframe %0d, point %0d (token at slot %0d, %0d read before, %s)",
            pkts[i].uf,
            pkts[i].point,
            pkts[i].offset,
            pkts[i].early,
            pkts[i].lost ? "SOF lost" : "good SOF"
        );
        if (zero && pkts[i].pid != PidData0) violation($sformatf("%s: zero-length %s", where,
                                                                 pkts[i].pid.name()));
        if (first && !zero && level(pkts[i].pid) != mult - 1)
          violation($sformatf("%s: microframe starts with %s, mult %0d (%s)", where,
                              pkts[i].pid.name(), mult, pid_string(pkts[i].uf)));
        if (!first && !zero && level(pkts[i].pid) + 1 != level(pkts[i-1].pid))
          violation($sformatf("%s: %s after %s (%s)", where, pkts[i].pid.name(),
                              pkts[i-1].pid.name(), pid_string(pkts[i].uf)));
        if (zero) continue;
        begin
          int found = -1;
          for (int unsigned j = next_pkt; j < npkts; j++) begin
            bytes_t want;
            for (int unsigned b = 0; b < mps; b++) want.push_back(src[j*mps+b]);
            if (first_diff(pkts[i].data, want) < 0) begin
              found = j;
              break;
            end
          end
          if (found < 0) begin
            violation($sformatf("%s: data is not a later packet of the transfer", where));
            continue;
          end
          if (level(pkts[i].pid) != mult - 1 - found % mult)
            violation($sformatf("%s: %s on packet %0d (mult %0d)", where, pkts[i].pid.name(),
                                found, mult));
          if (!first && found != next_pkt)
            violation($sformatf("%s: packet %0d follows packet %0d in one microframe", where,
                                found, next_pkt - 1));
          next_pkt = found + 1;
        end
      end
    endfunction

    function string pid_string(longint unsigned uf);
      string seq = "";
      foreach (pkts[i])
      if (pkts[i].uf == uf)
        seq = {
          seq,
          pkts[i].data.size() == 0 ? "z" : $sformatf("%0d", level(pkts[i].pid))
        };
      return seq;
    endfunction

    virtual task body();
      int offset_lo = plusarg_signed("offset_lo", -60);
      int offset_hi = plusarg_signed("offset_hi", 12);
      bit lost_run = plusarg_int("lost_sof", 0) != 0;
      int offsets[$];
      bit losts[$];
      int unsigned npkts;
      int unsigned len;
      longint unsigned addr;
      bytes_t src;
      mkv_iso_pipe pipe;
      int unsigned placed = 0;
      int unsigned skipped_points = 0;
      int unsigned slid = 0;
      mult = plusarg_int("mult", 3);
      mps  = plusarg_int("mps", 16);
      if (mult > 1 && !env.composite) tb_fail("hi-bw iso needs the composite configuration");
      // Boundaries: one offset each; with lost SOFs four in a row, then a good one with the
      // transaction well before it (the timer resyncs; no SOF slides).
      if (!lost_run) begin
        for (int off = -75; off <= -45; off++) begin
          offsets.push_back(off);
          losts.push_back(1'b0);
        end
        for (int off = 1; off <= offset_hi + 4; off++) begin
          offsets.push_back(off);
          losts.push_back(1'b0);
        end
      end else begin
        int off = offset_lo;
        int unsigned n = 0;
        while (off <= offset_hi) begin
          if (n % 5 == 4) begin
            offsets.push_back(-75 + int'(n % 20));
            losts.push_back(1'b0);
          end else begin
            offsets.push_back(off);
            losts.push_back(1'b1);
            off++;
          end
          n++;
        end
      end
      env.mem.lat_min = 2;
      env.mem.lat_max = 6;
      env.mem.gnt_stall_pct = 5;
      env.bring_up();
      env.setup_iso_ring(1'b1, ring, mps, mult, pipe);
      env.host.eof_guard_cycles = 0;  // the test places every token itself
      env.wait_us(5);
      npkts = (offsets.size() + 4) * 2 * mult;
      len = npkts * mps;
      addr = env.alloc(len);
      src = env.fill_random(addr, len);
      env.fw.arm(1'b1, ring, 32'(addr), len);
      env.wait_us(10);
      begin
        longint unsigned slots = env.host.periodic_count;
        while (env.host.periodic_count == slots) env.phy.wait_cycles(1);
      end
      uf_id = env.host.uframe_count;
      foreach (offsets[i]) begin
        int unsigned early = i % mult;
        longint unsigned slot;
        longint unsigned call_at;
        longint unsigned this_uf = env.host.uframe_count;
        longint unsigned slot_done = env.host.periodic_count;
        int unsigned sofs_at = env.host.sof_count;
        if (this_uf != uf_id) begin
          uf_id = this_uf;
          uf_count = 0;
          uf_done = 1'b0;
        end
        // Reads at the start of the microframe up to `early` packets, 0.5 us apart.
        while (env.now() < env.host.slot_cycle + 40) env.phy.wait_cycles(1);
        while (!uf_done && uf_count < early)
          read_in(30, this_uf, i, offsets[i], early, losts[i], 1'b0);
        slot = env.host.next_sof;
        if (offsets[i] <= 0) begin
          // Token at S + offset: the last read of this microframe, made only while the host
          // still wants packets in it; a lost SOF goes out with a bad CRC5 behind it.
          if (losts[i]) env.host.lose_sofs(1, 1'b1);
          call_at = longint'(slot) + offsets[i] - 1;
          if (env.now() >= call_at) tb_fail($sformatf("bench: point %0d placed too late", i));
          env.phy.wait_cycles(int'(call_at - env.now()));
          if (uf_done || uf_count >= mult) begin
            skipped_points++;
          end else begin
            read_in(1, this_uf, i, offsets[i], early, losts[i], 1'b1);
            placed++;
            if (!losts[i] && env.now() > slot) slid++;
          end
        end else if (losts[i]) begin
          // Missing SOF: the token starts at S + offset, the first read of the next microframe.
          env.host.lose_sofs(1, 1'b0);
          call_at = longint'(slot) - 1;
          if (env.now() >= call_at) tb_fail($sformatf("bench: point %0d placed too late", i));
          env.phy.wait_cycles(int'(call_at - env.now()));
          read_in(offsets[i] + 1, this_uf + 1, i, offsets[i], early, losts[i], 1'b1);
          placed++;
        end else begin
          // Token `offset` cycles after the SOF leaves the bus: the first read of the next one.
          while (env.host.sof_count == sofs_at) env.phy.wait_cycles(1);
          read_in(offsets[i], this_uf + 1, i, offsets[i], early, losts[i], 1'b1);
          placed++;
        end
        // Next iteration once the next slot is over (its SOF sent, the slot after it due).
        while (env.host.periodic_count == slot_done) env.phy.wait_cycles(1);
      end
      repeat (2) wait_slot();
      env.fw.abort(1'b1, ring);
      env.wait_us(20);
      begin
        string sofs = lost_run ? "4 of 5 SOFs lost" : "good SOFs";
        $display("iso_frame_sweep: mult %0d, %s, %0d boundaries (%0d placed, %0d with the group done)",
                 mult, sofs, offsets.size(), placed, skipped_points);
      end
      check_all(src);
      measure_int("iso_frame_sweep_boundaries", offsets.size(), "count", "token start swept over slot offsets");
      measure_int("iso_frame_sweep_placed", placed, "count", "none stated");
      measure_int("iso_frame_sweep_good_sof_late", slid, "count",
                  "none stated: good SOFs sent late behind a straddle");
      measure_int("iso_frame_sweep_violations", violations, "count",
                  "0: each microframe starts with its first packet or a zero-length DATA0");
      if (placed < offsets.size() / 2) tb_fail($sformatf("bench: only %0d of %0d boundaries placed",
                                                          placed, offsets.size()));
      if (violations != 0) begin
        foreach (measures[i]) $display("%s", measures[i]);
        tb_fail($sformatf("%0d framing violations; first: %s", violations, first_violations[0]));
      end
    endtask
  endclass

  function automatic mkv_test create_iso_test(string name, mkv_env env);
    case (name)
      "iso_hibw": begin
        test_iso_hibw t = new(env);
        return t;
      end
      "iso_mid_group": begin
        test_iso_mid_group t = new(env);
        return t;
      end
      "dr14_iso_no_handshake": begin
        test_dr14_iso_no_handshake t = new(env);
        return t;
      end
      "dr17_lost_sof": begin
        test_dr17_lost_sof t = new(env);
        return t;
      end
      "sof_ppm": begin
        test_sof_ppm t = new(env);
        return t;
      end
      "iso_frame_sweep": begin
        test_iso_frame_sweep t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

// Register-block tests: the C register header through DPI-C, configuration refusal (DR-9),
// mixed random traffic over every ring type with errors and bus resets.

  // Table of the header's macros (dv/tb/mkv_regs_dpi.c); per-ring macros as "IN_CFG(5)".
  import "DPI-C" function int mkv_regs_hdr_count();
  import "DPI-C" function string mkv_regs_hdr_name(int index);
  import "DPI-C" function int unsigned mkv_regs_hdr_value(int index);

  // Spec limits of the configuration under test (configuration table of the specification).
  virtual class mkv_regs_test extends mkv_test;
    localparam int unsigned SpecRingSlots = 16;  // ring n of the per-ring register blocks, n < 16

    function new(mkv_env env, string name);
      super.new(env, name);
    endfunction

    function int unsigned spec_num_rings(bit dir_in);
      return env.composite ? 8 : 2;
    endfunction

    function int unsigned spec_ram_kib();
      return env.composite ? 4 : 1;
    endfunction

    function int unsigned spec_ram_words(bit dir_in);
      return spec_ram_kib() * 1024 / 8;
    endfunction

    // CFG write with ENABLE: accepted or refused, from the refusal rules of the register map.
    function bit spec_cfg_accepted(bit dir_in, int unsigned ring, ep_type_e ep_type,
                                   int unsigned mps, int unsigned mult, int unsigned base);
      int unsigned region = 2 * ((mps + 7) / 8);
      if (mps == 0 || mps > 1024) return 1'b0;
      if (ep_type == EpBulk && mps > 512) return 1'b0;
      if ((ep_type == EpCtrl || ring == 0) && mps > 64) return 1'b0;
      if (mult > 1 && !(env.composite && dir_in && ep_type == EpIso)) return 1'b0;
      if (ring != 0 && base + region > spec_ram_words(dir_in)) return 1'b0;
      return 1'b1;
    endfunction

    task expect_reg(bit [31:0] offset, bit [31:0] expected, string what,
                    bit [31:0] care = 32'hFFFF_FFFF);
      bit [31:0] value;
      env.fw.read(offset, value);
      if ((value & care) !== (expected & care)) begin
        tb_fail($sformatf(
                "%s (0x%03x): read 0x%08x, expected 0x%08x (mask 0x%08x)",
                what,
                offset,
                value,
                expected,
                care
                ));
      end
    endtask
  endclass

  // ------------------------------------------------------------------------
  // regs_header: the C header against the bench's register map, then the RTL driven with
  // the header's values only (reset values, RW/RO/W1C bits, err decode, SETUP_CTRL, one
  // bulk transfer each way).
  // ------------------------------------------------------------------------
  class test_regs_header extends mkv_regs_test;
    bit [31:0] hdr_q[string];
    bit [31:0] spec_q[string];
    bit [31:0] mapped_q[bit [31:0]];  // offsets of this configuration's registers
    int unsigned accesses_err;

    function new(mkv_env env);
      super.new(env, "regs_header");
    endfunction

    function bit [31:0] h(string name);
      if (!hdr_q.exists(name)) tb_fail($sformatf("register header: no MKV_USBDEV_%s", name));
      return hdr_q[name];
    endfunction

    function bit [31:0] hr(string name, int unsigned n);
      return h($sformatf("%s(%0d)", name, n));
    endfunction

    // ---------------- (a) header against the register map ----------------
    function void spec_add(string name, bit [31:0] value);
      spec_q[name] = value;
    endfunction

    function void spec_field(string name, int unsigned lsb, int unsigned width);
      spec_add({name, "_SHIFT"}, lsb);
      spec_add({name, "_MASK"}, field_mask(lsb, width));
    endfunction

    function void build_spec_map();
      string dirs[2] = '{"IN", "OUT"};
      spec_add("ID", RegId);
      spec_field("ID_VERSION", IdVersionLsb, IdVersionW);
      spec_field("ID_NUM_IN", IdNumInLsb, IdNumInW);
      spec_field("ID_NUM_OUT", IdNumOutLsb, IdNumOutW);
      spec_field("ID_TX_RAM_KIB", IdTxKibLsb, IdTxKibW);
      spec_field("ID_RX_RAM_KIB", IdRxKibLsb, IdRxKibW);
      spec_add("ID_VERSION_VALUE", IdVersion);
      spec_add("CTRL", RegCtrl);
      spec_field("CTRL_RUN", CtrlRun, 1);
      spec_field("CTRL_HS_EN", CtrlHsEn, 1);
      spec_field("CTRL_RWAKE_EN", CtrlRwakeEn, 1);
      spec_add("STATUS", RegStatus);
      spec_field("STATUS_HS", StatusHs, 1);
      spec_field("STATUS_SUSPENDED", StatusSuspended, 1);
      spec_field("STATUS_EPOCH", StatusEpochLsb, StatusEpochW);
      spec_add("DEV_ADDR", RegDevAddr);
      spec_field("DEV_ADDR_ADDR", DevAddrAddrLsb, DevAddrAddrW);
      spec_add("FRAME", RegFrame);
      spec_field("FRAME_FRAME", FrameFrameLsb, FrameFrameW);
      spec_field("FRAME_MICROFRAME", FrameUframeLsb, FrameUframeW);
      spec_add("INT_STATUS", RegIntStatus);
      spec_add("INT_ENABLE", RegIntEnable);
      spec_field("INT_STATUS_BUS_RESET", IntBusReset, 1);
      spec_field("INT_STATUS_SUSPEND", IntSuspend, 1);
      spec_field("INT_STATUS_RESUME", IntResume, 1);
      spec_field("INT_STATUS_SOF", IntSof, 1);
      spec_field("INT_STATUS_SETUP", IntSetup, 1);
      spec_field("INT_STATUS_WAKE", IntWake, 1);
      spec_field("INT_STATUS_PKT_ERR", IntPktErr, 1);
      spec_field("INT_STATUS_CFG_ERR", IntCfgErr, 1);
      spec_field("INT_STATUS_SPEED", IntSpeed, 1);
      spec_add("ERR_STATUS", RegErrStatus);
      spec_field("ERR_STATUS_CRC", ErrCrc, 1);
      spec_field("ERR_STATUS_PID", ErrPid, 1);
      spec_field("ERR_STATUS_RX", ErrRx, 1);
      spec_field("ERR_STATUS_BABBLE", ErrBabble, 1);
      spec_field("ERR_STATUS_TIMEOUT", ErrTimeout, 1);
      spec_field("ERR_STATUS_SEQ", ErrSeq, 1);
      spec_add("IN_DONE", RegInDone);
      spec_add("IN_DONE_EN", RegInDoneEn);
      spec_add("OUT_DONE", RegOutDone);
      spec_add("OUT_DONE_EN", RegOutDoneEn);
      spec_add("IN_ERR", RegInErr);
      spec_add("IN_ERR_EN", RegInErrEn);
      spec_add("OUT_ERR", RegOutErr);
      spec_add("OUT_ERR_EN", RegOutErrEn);
      spec_add("UNDERRUN", RegUnderrun);
      spec_add("UNDERRUN_EN", RegUnderrunEn);
      spec_add("CFG_ERR_IN", RegCfgErrIn);
      spec_add("CFG_ERR_OUT", RegCfgErrOut);
      spec_add("SETUP_LO", RegSetupLo);
      spec_add("SETUP_HI", RegSetupHi);
      spec_add("SETUP_CTRL", RegSetupCtrl);
      spec_field("SETUP_CTRL_PENDING", SetupPending, 1);
      spec_field("SETUP_CTRL_ACK", SetupAck, 1);
      spec_field("SETUP_CTRL_ARM_ERR", SetupArmErr, 1);
      spec_field("SETUP_CTRL_ACK_ERR", SetupAckErr, 1);
      spec_field("SETUP_CTRL_TAG", SetupTagLsb, SetupTagW);
      spec_add("WAKE_STATUS", RegWakeStatus);
      spec_field("WAKE_STATUS_HOST_RESUME", WakeHostResume, 1);
      spec_field("WAKE_STATUS_RWAKE_DONE", WakeRwakeDone, 1);
      spec_field("WAKE_STATUS_RESUMED_BY_HOST", WakeResumedByHost, 1);
      spec_add("RWAKE_REQ", RegRwakeReq);
      spec_field("RWAKE_REQ_REQ", RwakeReqReq, 1);
      foreach (dirs[d]) begin
        string p = dirs[d];
        spec_field({p, "_CFG_MPS"}, CfgMpsLsb, CfgMpsW);
        spec_field({p, "_CFG_TYPE"}, CfgTypeLsb, CfgTypeW);
        spec_field({p, "_CFG_MULT"}, CfgMultLsb, CfgMultW);
        spec_field({p, "_CFG_ENABLE"}, CfgEnable, 1);
        spec_field({p, "_CFG_BASE"}, CfgBaseLsb, CfgBaseW);
        spec_add({p, "_CFG_TYPE_CONTROL"}, 32'(EpCtrl));
        spec_add({p, "_CFG_TYPE_ISO"}, 32'(EpIso));
        spec_add({p, "_CFG_TYPE_BULK"}, 32'(EpBulk));
        spec_add({p, "_CFG_TYPE_INTERRUPT"}, 32'(EpIntr));
        spec_field({p, "_CTRL_STALL"}, RingCtrlStall, 1);
        spec_field({p, "_CTRL_TOGGLE_CLR"}, RingCtrlToggleClr, 1);
        spec_field({p, "_LEN_LENGTH"}, 0, XlenW);
        spec_field({p, "_XCTRL_ARM"}, XctrlArm, 1);
        spec_field({p, "_XCTRL_ZLP"}, XctrlZlp, 1);
        spec_field({p, "_XCTRL_IRQ"}, XctrlIrq, 1);
        spec_field({p, "_XCTRL_ABORT"}, XctrlAbort, 1);
        spec_field({p, "_XSTAT_BYTES_DONE"}, 0, XstatBytesW);
        spec_field({p, "_XSTAT_DONE"}, XstatDone, 1);
        spec_field({p, "_XSTAT_ERR"}, XstatErr, 1);
        spec_field({p, "_XSTAT_OVERRUN"}, XstatOverrun, 1);
        spec_field({p, "_XSTAT_SHORT"}, XstatShort, 1);
        spec_field({p, "_XSTAT_ABORTED"}, XstatAborted, 1);
        spec_field({p, "_XSTAT_ARM_ERR"}, XstatArmErr, 1);
        spec_field({p, "_XSTAT_BUSY"}, XstatBusy, 1);
        for (int unsigned n = 0; n < SpecRingSlots; n++) begin
          bit dir_in = (d == 0);
          spec_add($sformatf("%s_CFG(%0d)", p, n), reg_cfg(dir_in, n));
          spec_add($sformatf("%s_CTRL(%0d)", p, n), reg_ctrl(dir_in, n));
          spec_add($sformatf("%s_ADDR(%0d)", p, n), reg_xaddr(dir_in, n));
          spec_add($sformatf("%s_LEN(%0d)", p, n), reg_xlen(dir_in, n));
          spec_add($sformatf("%s_XCTRL(%0d)", p, n), reg_xctrl(dir_in, n));
          spec_add($sformatf("%s_XSTAT(%0d)", p, n), reg_xstat(dir_in, n));
        end
      end
      for (int unsigned n = 0; n < SpecRingSlots; n++) begin
        spec_add($sformatf("RING_BIT(%0d)", n), 1 << n);
      end
    endfunction

    // Every header value equals the map's, and every map item is in the header.
    function void compare_header();
      int unsigned count = mkv_regs_hdr_count();
      int unsigned diffs = 0;
      if (count == 0) tb_fail("register header table is empty");
      for (int unsigned i = 0; i < count; i++) begin
        string name = mkv_regs_hdr_name(i);
        if (hdr_q.exists(name)) tb_fail($sformatf("register header table: %s twice", name));
        hdr_q[name] = mkv_regs_hdr_value(i);
      end
      build_spec_map();
      foreach (hdr_q[name]) begin
        if (!spec_q.exists(name)) begin
          $display("regs_header: MKV_USBDEV_%s = 0x%08x is not in the register map", name,
                   hdr_q[name]);
          diffs++;
        end else if (hdr_q[name] != spec_q[name]) begin
          $display("regs_header: MKV_USBDEV_%s = 0x%08x, register map 0x%08x", name, hdr_q[name],
                   spec_q[name]);
          diffs++;
        end
      end
      foreach (spec_q[name]) begin
        if (!hdr_q.exists(name)) begin
          $display("regs_header: register map item %s missing from the header", name);
          diffs++;
        end
      end
      // +regs_rtl_only: report differences but go on, so the RTL part judges the header alone.
      if (diffs != 0 && !$test$plusargs("regs_rtl_only"))
        tb_fail($sformatf("register header: %0d differences from the register map", diffs));
      if (diffs == 0) $display("regs_header: %0d header values agree with the map", count);
    endfunction

    // ---------------- (b) the RTL through the header ----------------
    function bit [31:0] ring_mask(bit dir_in);
      bit [31:0] mask = 0;
      for (int unsigned n = 0; n <= spec_num_rings(dir_in); n++) mask |= hr("RING_BIT", n);
      return mask;
    endfunction

    function bit [31:0] int_mask();
      string bits[$] = '{
          "BUS_RESET",
          "SUSPEND",
          "RESUME",
          "SOF",
          "SETUP",
          "WAKE",
          "PKT_ERR",
          "CFG_ERR",
          "SPEED"
      };
      bit [31:0] mask = 0;
      foreach (bits[i]) mask |= h({"INT_STATUS_", bits[i], "_MASK"});
      return mask;
    endfunction

    function string dir_name(bit dir_in);
      return dir_in ? "IN" : "OUT";
    endfunction

    function bit [31:0] cfg_reset(bit dir_in);
      return 32'd1 << h({dir_name(dir_in), "_CFG_MULT_SHIFT"});  // MULT 0 reads as 1
    endfunction

    function void add_mapped(bit [31:0] offset, bit [31:0] reset_value);
      mapped_q[offset] = reset_value;
    endfunction

    // Offsets of this configuration with their reset values.
    function void build_mapped();
      bit [31:0] id;
      id = (h("ID_VERSION_VALUE") << h("ID_VERSION_SHIFT")) |
          (spec_num_rings(1'b1) << h("ID_NUM_IN_SHIFT")) |
          (spec_num_rings(1'b0) << h("ID_NUM_OUT_SHIFT")) |
          (spec_ram_kib() << h("ID_TX_RAM_KIB_SHIFT")) |
          (spec_ram_kib() << h("ID_RX_RAM_KIB_SHIFT"));
      add_mapped(h("ID"), id);
      add_mapped(h("CTRL"), h("CTRL_HS_EN_MASK"));
      foreach (scalar_regs[i]) begin
        if (scalar_regs[i] != "ID" && scalar_regs[i] != "CTRL") add_mapped(h(scalar_regs[i]), 0);
      end
      for (int d = 0; d < 2; d++) begin
        for (int unsigned n = 0; n <= spec_num_rings(d[0]); n++) begin
          foreach (ring_regs[i]) begin
            bit [31:0] offset = hr({dir_name(d[0]), "_", ring_regs[i]}, n);
            add_mapped(offset, ring_regs[i] == "CFG" ? cfg_reset(d[0]) : 0);
          end
        end
      end
    endfunction

    string scalar_regs[$] = '{
        "ID",
        "CTRL",
        "STATUS",
        "DEV_ADDR",
        "FRAME",
        "INT_STATUS",
        "INT_ENABLE",
        "ERR_STATUS",
        "IN_DONE",
        "IN_DONE_EN",
        "OUT_DONE",
        "OUT_DONE_EN",
        "IN_ERR",
        "IN_ERR_EN",
        "OUT_ERR",
        "OUT_ERR_EN",
        "UNDERRUN",
        "UNDERRUN_EN",
        "CFG_ERR_IN",
        "CFG_ERR_OUT",
        "SETUP_LO",
        "SETUP_HI",
        "SETUP_CTRL",
        "WAKE_STATUS",
        "RWAKE_REQ"
    };
    string ring_regs[$] = '{"CFG", "CTRL", "ADDR", "LEN", "XCTRL", "XSTAT"};

    task check_reset_values(string when);
      foreach (mapped_q[offset]) expect_reg(offset, mapped_q[offset], {"reset value ", when});
    endtask

    // Unmapped words: the first and last of each hole, up to the end of the 4 KiB window, and
    // every register of the first ring slot past the configuration's rings and of slot 15.
    task check_unmapped();
      bit [31:0] probes[$];
      bit in_hole = 1'b0;
      for (bit [31:0] offset = 0; offset < 32'h1000; offset += 4) begin
        bit hole_word = !mapped_q.exists(offset);
        if (hole_word && !in_hole) probes.push_back(offset);
        if (!hole_word && in_hole) probes.push_back(offset - 4);
        in_hole = hole_word;
      end
      if (in_hole) probes.push_back(32'hFFC);
      probes.push_back(32'h400);  // first word past the register map
      for (int d = 0; d < 2; d++) begin
        int unsigned slots[2] = '{spec_num_rings(d[0]) + 1, SpecRingSlots - 1};
        foreach (slots[s]) begin
          foreach (ring_regs[i]) begin
            probes.push_back(hr({dir_name(d[0]), "_", ring_regs[i]}, slots[s]));
          end
        end
      end
      foreach (probes[i]) begin
        bit [31:0] value;
        if (mapped_q.exists(probes[i])) tb_fail($sformatf("bench: 0x%03x is mapped", probes[i]));
        env.fw.read(probes[i], value, 1'b1);
        env.fw.write(probes[i], 32'hFFFF_FFFF, 1'b1);
        accesses_err += 2;
      end
      $display("regs_header: %0d unmapped or absent-ring offsets answered err", probes.size());
    endtask

    // Write all ones, read the RW bits back; write zero, read the reset value.
    task check_rw(bit [31:0] offset, bit [31:0] rw_mask, bit [31:0] zero_value, string what);
      env.fw.write(offset, 32'hFFFF_FFFF);
      expect_reg(offset, rw_mask, {what, " after writing ones"});
      env.fw.write(offset, 32'h5A5A_5A5A);
      expect_reg(offset, (32'h5A5A_5A5A & rw_mask) | zero_value, {what, " after 0x5a5a5a5a"});
      env.fw.write(offset, 32'h0);
      expect_reg(offset, zero_value, {what, " after writing zero"});
    endtask

    task check_ro(bit [31:0] offset, string what);
      bit [31:0] value_was;
      env.fw.read(offset, value_was);
      env.fw.write(offset, ~value_was);
      expect_reg(offset, value_was, {what, " (RO) after a write"});
    endtask

    task check_rw_ro();
      bit [31:0] cfg_fields;
      check_rw(h("CTRL"), h("CTRL_RUN_MASK") | h("CTRL_HS_EN_MASK") | h("CTRL_RWAKE_EN_MASK"), 0,
               "CTRL");
      env.fw.write(h("CTRL"), h("CTRL_HS_EN_MASK"));
      check_rw(h("DEV_ADDR"), h("DEV_ADDR_ADDR_MASK"), 0, "DEV_ADDR");
      check_rw(h("INT_ENABLE"), int_mask(), 0, "INT_ENABLE");
      check_rw(h("IN_DONE_EN"), ring_mask(1'b1), 0, "IN_DONE_EN");
      check_rw(h("OUT_DONE_EN"), ring_mask(1'b0), 0, "OUT_DONE_EN");
      check_rw(h("IN_ERR_EN"), ring_mask(1'b1), 0, "IN_ERR_EN");
      check_rw(h("OUT_ERR_EN"), ring_mask(1'b0), 0, "OUT_ERR_EN");
      check_rw(h("UNDERRUN_EN"), ring_mask(1'b1), 0, "UNDERRUN_EN");
      check_rw(h("RWAKE_REQ"), h("RWAKE_REQ_REQ_MASK"), 0, "RWAKE_REQ");
      // SETUP_CTRL: no RW bit; W1C and RO bits stay 0 with nothing pending (no acknowledge).
      env.fw.write(h("SETUP_CTRL"), ~h("SETUP_CTRL_ACK_MASK"));
      expect_reg(h("SETUP_CTRL"), 0, "SETUP_CTRL after writing its W1C and RO bits");
      foreach (scalar_regs[i]) begin
        if (scalar_regs[i] inside {"ID", "STATUS", "FRAME", "SETUP_LO", "SETUP_HI"})
          check_ro(h(scalar_regs[i]), scalar_regs[i]);
      end
      for (int d = 0; d < 2; d++) begin
        string p = dir_name(d[0]);
        cfg_fields = h({p, "_CFG_MPS_MASK"}) | h({p, "_CFG_TYPE_MASK"}) | h({p, "_CFG_MULT_MASK"}) |
            h({p, "_CFG_BASE_MASK"});
        for (int unsigned n = 0; n <= spec_num_rings(d[0]); n++) begin
          string what = $sformatf("%s ring %0d ", p, n);
          bit [31:0] xctrl = hr({p, "_XCTRL"}, n);
          bit [31:0] keep = h({p, "_XCTRL_ZLP_MASK"}) | h({p, "_XCTRL_IRQ_MASK"});
          bit [31:0] stall = h({p, "_CTRL_STALL_MASK"});
          // CFG without ENABLE is not checked: every field is kept.
          env.fw.write(hr({p, "_CFG"}, n), ~h({p, "_CFG_ENABLE_MASK"}));
          expect_reg(hr({p, "_CFG"}, n), cfg_fields, {what, "CFG after writing ones but ENABLE"},
                     n == 0 ? ~h({p, "_CFG_BASE_MASK"}) : 32'hFFFF_FFFF);  // EP0 ignores BASE
          env.fw.write(hr({p, "_CFG"}, n), 0);
          expect_reg(hr({p, "_CFG"}, n), cfg_reset(d[0]), {what, "CFG zero (MULT reads as 1)"});
          env.fw.write(hr({p, "_CTRL"}, n), stall | h({p, "_CTRL_TOGGLE_CLR_MASK"}));
          expect_reg(hr({p, "_CTRL"}, n), stall, {what, "CTRL STALL, TOGGLE_CLR reads 0"});
          env.fw.write(hr({p, "_CTRL"}, n), 0);
          expect_reg(hr({p, "_CTRL"}, n), 0, {what, "CTRL cleared"});
          check_rw(hr({p, "_ADDR"}, n), 32'hFFFF_FFFF, 0, {what, "ADDR"});
          check_rw(hr({p, "_LEN"}, n), h({p, "_LEN_LENGTH_MASK"}), 0, {what, "LEN"});
          // XCTRL: ZLP and IRQ are kept; ARM and ABORT are commands, not written here.
          env.fw.write(xctrl, ~(h({p, "_XCTRL_ARM_MASK"}) | h({p, "_XCTRL_ABORT_MASK"})));
          expect_reg(xctrl, keep, {what, "XCTRL after writing ones but ARM and ABORT"});
          env.fw.write(xctrl, 0);
          expect_reg(xctrl, 0, {what, "XCTRL cleared"});
          // ARM on a disabled ring is ignored and sets ARM_ERR.
          env.fw.write(xctrl, h({p, "_XCTRL_ARM_MASK"}));
          expect_reg(xctrl, 0, {what, "XCTRL ARM on a disabled ring"});
          expect_reg(hr({p, "_XSTAT"}, n), h({p, "_XSTAT_ARM_ERR_MASK"}), {
                     what, "XSTAT after ARM on a disabled ring"});
          check_ro(hr({p, "_XSTAT"}, n), {what, "XSTAT"});
        end
      end
    endtask

    task wait_status(bit [31:0] offset, bit [31:0] mask, int unsigned timeout_us, string what);
      bit [31:0] value;
      longint unsigned deadline = env.now() + longint'(timeout_us) * CyclesPerUs;
      do begin
        env.fw.wait_sys(40);
        env.fw.read(offset, value);
        if (env.now() > deadline)
          tb_fail($sformatf("%s: 0x%03x still 0x%08x after %0d us", what, offset, value, timeout_us
                  ));
      end while ((value & mask) != mask);
    endtask

    task wait_irq(bit level, string what);
      env.fw.wait_sys(8);  // irq_o is registered
      if (env.irq_vif.irq !== level) begin
        tb_fail($sformatf("irq_o %b, expected %b: %s", env.irq_vif.irq, level, what));
      end
    endtask

    // INT_STATUS, CFG_ERR_IN and CFG_ERR_OUT: write 1 clears only that bit; irq_o follows the
    // enabled bits. Refused CFG writes (MPS 0) set the bits; no SOF runs yet.
    task check_w1c();
      bit [31:0] bulk_in = h("IN_CFG_TYPE_BULK") << h("IN_CFG_TYPE_SHIFT");
      bit [31:0] bulk_out = h("OUT_CFG_TYPE_BULK") << h("OUT_CFG_TYPE_SHIFT");
      bit [31:0] cfg_bad_in = h("IN_CFG_ENABLE_MASK") | bulk_in;  // MPS 0
      bit [31:0] cfg_bad_out = h("OUT_CFG_ENABLE_MASK") | bulk_out;
      bit [31:0] cfg_err = h("INT_STATUS_CFG_ERR_MASK");
      env.fw.write(hr("IN_CFG", 1), cfg_bad_in);
      env.fw.write(hr("IN_CFG", 2), cfg_bad_in);
      env.fw.write(hr("OUT_CFG", 1), cfg_bad_out);
      expect_reg(hr("IN_CFG", 1), cfg_bad_in & ~h("IN_CFG_ENABLE_MASK") | cfg_reset(1'b1),
                 "refused IN CFG: fields kept, ENABLE 0");
      expect_reg(h("CFG_ERR_IN"), hr("RING_BIT", 1) | hr("RING_BIT", 2), "CFG_ERR_IN, refusals");
      expect_reg(h("CFG_ERR_OUT"), hr("RING_BIT", 1), "CFG_ERR_OUT after a refusal");
      expect_reg(h("INT_STATUS"), cfg_err, "INT_STATUS after refusals");
      wait_irq(1'b0, "CFG_ERR not enabled");
      env.fw.write(h("INT_ENABLE"), cfg_err);
      wait_irq(1'b1, "CFG_ERR enabled and set");
      env.fw.write(h("INT_STATUS"), 0);
      expect_reg(h("INT_STATUS"), cfg_err, "INT_STATUS after writing 0");
      env.fw.write(h("INT_STATUS"), ~cfg_err);
      expect_reg(h("INT_STATUS"), cfg_err, "INT_STATUS after writing 1 to the other bits");
      env.fw.write(h("CFG_ERR_IN"), hr("RING_BIT", 1));
      expect_reg(h("CFG_ERR_IN"), hr("RING_BIT", 2), "CFG_ERR_IN after clearing ring 1");
      env.fw.write(h("INT_STATUS"), cfg_err);
      expect_reg(h("INT_STATUS"), 0, "INT_STATUS after clearing CFG_ERR");
      wait_irq(1'b0, "CFG_ERR cleared");
      env.fw.write(h("CFG_ERR_IN"), hr("RING_BIT", 2));
      env.fw.write(h("CFG_ERR_OUT"), 0);
      expect_reg(h("CFG_ERR_OUT"), hr("RING_BIT", 1), "CFG_ERR_OUT after writing 0");
      env.fw.write(h("CFG_ERR_OUT"), 32'hFFFF_FFFF);
      expect_reg(h("CFG_ERR_IN"), 0, "CFG_ERR_IN cleared");
      expect_reg(h("CFG_ERR_OUT"), 0, "CFG_ERR_OUT cleared");
      env.fw.write(h("INT_ENABLE"), 0);
      env.fw.write(hr("IN_CFG", 1), 0);
      env.fw.write(hr("IN_CFG", 2), 0);
      env.fw.write(hr("OUT_CFG", 1), 0);
    endtask

    function bit [31:0] cfg_word(bit dir_in, ep_type_e ep_type, int unsigned mps,
                                 int unsigned base);
      string p = dir_name(dir_in);
      string type_name = ep_type == EpCtrl ? "_CFG_TYPE_CONTROL" : "_CFG_TYPE_BULK";
      bit [31:0] type_code = h({p, type_name});
      bit [31:0] enable = h({p, "_CFG_ENABLE_MASK"});
      bit [31:0] mps_lsb = h({p, "_CFG_MPS_SHIFT"});
      bit [31:0] type_lsb = h({p, "_CFG_TYPE_SHIFT"});
      bit [31:0] base_lsb = h({p, "_CFG_BASE_SHIFT"});
      return enable | (32'(mps) << mps_lsb) | (type_code << type_lsb) | (32'(base) << base_lsb);
    endfunction

    // Ring configuration through the header; the scoreboard is told as the firmware would.
    task ring_cfg(bit dir_in, int unsigned ring, ep_type_e ep_type, int unsigned mps,
                  int unsigned base);
      bit [31:0] value = cfg_word(dir_in, ep_type, mps, base);
      string p = dir_name(dir_in);
      env.fw.write(hr({p, "_CFG"}, ring), value);
      env.fw.obs.on_cfg(dir_in, ring, value);
      expect_reg(hr({p, "_CFG"}, ring), value | cfg_reset(dir_in), {p, " CFG accepted"},
                 ring == 0 ? ~h({p, "_CFG_BASE_MASK"}) : 32'hFFFF_FFFF);
      env.fw.write(hr({p, "_CTRL"}, ring), h({p, "_CTRL_TOGGLE_CLR_MASK"}));
      env.fw.obs.on_toggle_clr(dir_in, ring);
      if (ring != 0) begin
        if (dir_in) env.in_pipe[ring] = new(env.host, 4'(ring), 1'b1, ep_type, mps);
        else env.out_pipe[ring] = new(env.host, 4'(ring), 1'b0, ep_type, mps);
      end
    endtask

    task arm(bit dir_in, int unsigned ring, bit [31:0] addr, int unsigned len, bit zlp);
      string p = dir_name(dir_in);
      bit [31:0] xctrl = h({p, "_XCTRL_ARM_MASK"}) | h({p, "_XCTRL_IRQ_MASK"});
      env.fw.write(hr({p, "_ADDR"}, ring), addr);
      env.fw.write(hr({p, "_LEN"}, ring), 32'(len) << h({p, "_LEN_LENGTH_SHIFT"}));
      if (zlp) xctrl |= h({p, "_XCTRL_ZLP_MASK"});
      env.fw.write(hr({p, "_XCTRL"}, ring), xctrl);
      env.fw.obs.on_arm(dir_in, ring, addr, len, zlp, 1'b1);
    endtask

    // Waits for DONE through the per-ring status and irq_o, checks XSTAT, clears DONE.
    task finish_xfer(bit dir_in, int unsigned ring, int unsigned bytes, bit short_pkt);
      string p = dir_name(dir_in);
      bit [31:0] done_reg = h({p, "_DONE"});
      bit [31:0] xstat;
      bit [31:0] expected;
      bit [31:0] short_mask = h({p, "_XSTAT_SHORT_MASK"});
      wait_status(done_reg, hr("RING_BIT", ring), 2000, {p, "_DONE"});
      wait_irq(1'b1, {p, "_DONE with its enable set"});
      env.fw.read(hr({p, "_XSTAT"}, ring), xstat);
      expected = h({p, "_XSTAT_DONE_MASK"}) | (32'(bytes) << h({p, "_XSTAT_BYTES_DONE_SHIFT"})) |
          (short_pkt ? h({p, "_XSTAT_SHORT_MASK"}) : 0);
      // SHORT is only checked where a short packet ended the transfer.
      if ((xstat & ~short_mask) != (expected & ~short_mask) || (short_pkt && !(xstat & short_mask)))
        tb_fail($sformatf("%s ring %0d XSTAT 0x%08x, expected 0x%08x", p, ring, xstat, expected));
      env.fw.obs.on_xfer_end(dir_in, ring, xstat);
      expect_reg(hr({p, "_XCTRL"}, ring), h({p, "_XCTRL_IRQ_MASK"}), {p, " XCTRL after DONE"}, h(
                 {p, "_XCTRL_ARM_MASK"}));
      env.fw.write(done_reg, hr("RING_BIT", ring));
      expect_reg(done_reg, 0, {p, "_DONE after W1C"});
      wait_irq(1'b0, {p, "_DONE cleared"});
    endtask

    task bulk_through_header();
      int unsigned in_ring = spec_num_rings(1'b1);
      int unsigned out_ring = 1;
      int unsigned out_len = 700;
      int unsigned in_len = 1100;
      bit [31:0] status;
      bit [31:0] epoch;
      bit [31:0] bus_reset;
      bit [31:0] ring1_cfg;
      longint unsigned addr;
      bytes_t out_data = random_bytes(out_len);
      bytes_t src;
      bytes_t got;
      int unsigned first;
      // Bring-up: EP0, a stalled data ring and an address, then run, bus reset, high speed.
      ring_cfg(1'b1, 0, EpCtrl, 64, 0);
      ring_cfg(1'b0, 0, EpCtrl, 64, 0);
      ring_cfg(1'b1, 1, EpBulk, 64, 0);
      env.fw.write(hr("IN_CTRL", 0), h("IN_CTRL_STALL_MASK"));
      env.fw.obs.on_stall(1'b1, 0, 1'b1);
      env.fw.write(hr("IN_CTRL", 1), h("IN_CTRL_STALL_MASK"));
      env.fw.obs.on_stall(1'b1, 1, 1'b1);
      env.fw.write(h("DEV_ADDR"), 32'h55);
      env.fw.write(h("CTRL"), h("CTRL_RUN_MASK") | h("CTRL_HS_EN_MASK"));
      env.host.wait_connect(2000);
      env.host.bus_reset(1'b1);
      wait_status(h("INT_STATUS"), h("INT_STATUS_BUS_RESET_MASK"), 1000, "BUS_RESET");
      env.fw.read(h("STATUS"), status);
      epoch = (status & h("STATUS_EPOCH_MASK")) >> h("STATUS_EPOCH_SHIFT");
      if (!(status & h("STATUS_HS_MASK")) || epoch != 1)
        tb_fail($sformatf("STATUS 0x%08x after the first bus reset: HS, EPOCH 1", status));
      bus_reset = h("INT_STATUS_BUS_RESET_MASK");
      env.fw.write(h("INT_STATUS"), bus_reset);
      expect_reg(h("INT_STATUS"), 0, "INT_STATUS: BUS_RESET cleared", bus_reset);
      // Bus reset: DEV_ADDR, data ring ENABLE and every STALL cleared; EP0 keeps its CFG.
      expect_reg(h("DEV_ADDR"), 0, "DEV_ADDR after the bus reset");
      expect_reg(hr("IN_CTRL", 0), 0, "EP0 IN CTRL after the bus reset");
      expect_reg(hr("IN_CTRL", 1), 0, "IN ring 1 CTRL after the bus reset");
      ring1_cfg = (cfg_word(1'b1, EpBulk, 64, 0) & ~h("IN_CFG_ENABLE_MASK")) | cfg_reset(1'b1);
      expect_reg(hr("IN_CFG", 1), ring1_cfg, "IN ring 1 CFG after the bus reset");
      expect_reg(hr("IN_CFG", 0), cfg_word(1'b1, EpCtrl, 64, 0) | cfg_reset(1'b1),
                 "EP0 IN CFG after the bus reset", ~h("IN_CFG_BASE_MASK"));
      expect_reg(hr("OUT_CFG", 0), cfg_word(1'b0, EpCtrl, 64, 0) | cfg_reset(1'b0),
                 "EP0 OUT CFG after the bus reset", ~h("OUT_CFG_BASE_MASK"));
      env.in_pipe[0].reset_state();
      env.out_pipe[0].reset_state();
      ring_cfg(1'b1, in_ring, EpBulk, 512, 0);
      ring_cfg(1'b0, out_ring, EpBulk, 512, 0);
      env.fw.write(h("IN_DONE_EN"), hr("RING_BIT", in_ring));
      env.fw.write(h("OUT_DONE_EN"), hr("RING_BIT", out_ring));
      env.wait_us(2);
      // OUT: 700 bytes into a 1000-byte transfer at an odd address, ended by the short packet.
      addr = env.alloc(1000, 1);
      arm(1'b0, out_ring, 32'(addr), 1000, 1'b0);
      expect_reg(hr("OUT_XCTRL", out_ring), h("OUT_XCTRL_ARM_MASK"), "OUT XCTRL ARM while armed", h(
                 "OUT_XCTRL_ARM_MASK"));
      expect_reg(hr("OUT_XSTAT", out_ring), 0, "OUT XSTAT: ARM cleared ARM_ERR", h(
                 "OUT_XSTAT_ARM_ERR_MASK") | h("OUT_XSTAT_DONE_MASK"));
      env.out_pipe[out_ring].queue_out(out_data, 1'b0);
      env.run_pipe(env.out_pipe[out_ring], 2000);
      finish_xfer(1'b0, out_ring, out_len, 1'b1);
      got = env.mem_bytes(addr, out_len);
      if (first_diff(got, out_data) >= 0)
        tb_fail($sformatf("OUT memory %s, host sent %s", bytes_str(got), bytes_str(out_data)));
      // IN: 1100 bytes from address offset 3.
      addr  = env.alloc(in_len, 3);
      src   = env.fill_random(addr, in_len);
      first = env.in_pipe[in_ring].in_data.size();
      arm(1'b1, in_ring, 32'(addr), in_len, 1'b1);
      env.in_pipe[in_ring].queue_in(in_len, 1'b1);
      env.run_pipe(env.in_pipe[in_ring], 2000);
      got.delete();
      for (int unsigned i = first; i < env.in_pipe[in_ring].in_data.size(); i++) begin
        got = {got, env.in_pipe[in_ring].in_data[i]};
      end
      if (first_diff(got, src) >= 0)
        tb_fail($sformatf("IN: host got %s, memory has %s", bytes_str(got), bytes_str(src)));
      finish_xfer(1'b1, in_ring, in_len, 1'b0);
    endtask

    // Bad tokens: ERR_STATUS bit and INT_STATUS.PKT_ERR, both W1C.
    task errors_through_header(int unsigned ring);
      inj_e injs[2] = '{InjTokCrc, InjTokPid};
      string bits[2] = '{"CRC", "PID"};
      bit [31:0] pkt_err = h("INT_STATUS_PKT_ERR_MASK");
      foreach (injs[i]) begin
        mkv_usb_txn t = new();
        bit [31:0] bit_mask = h({"ERR_STATUS_", bits[i], "_MASK"});
        t.addr = env.host.addr;
        t.ep   = 4'(ring);
        t.inj  = injs[i];
        env.host.txn_in(t);
        wait_status(h("INT_STATUS"), pkt_err, 20, {"INT_STATUS.PKT_ERR after ", injs[i].name()});
        expect_reg(h("ERR_STATUS"), bit_mask, {"ERR_STATUS after ", injs[i].name()});
        env.fw.write(h("ERR_STATUS"), ~bit_mask);
        expect_reg(h("ERR_STATUS"), bit_mask, "ERR_STATUS after writing 1 to the other bits");
        env.fw.write(h("ERR_STATUS"), bit_mask);
        expect_reg(h("ERR_STATUS"), 0, "ERR_STATUS after W1C");
        env.fw.write(h("INT_STATUS"), pkt_err);
        expect_reg(h("INT_STATUS"), 0, "INT_STATUS.PKT_ERR after W1C", pkt_err);
      end
    endtask

    // SETUP_CTRL: PENDING, TAG and data; EP0 ARM and STALL refused while pending; ARM_ERR and
    // ACK_ERR are W1C; a stale tag is refused, the right one acknowledges.
    task setup_through_header();
      mkv_usb_txn t = new();
      bit [31:0] ctrl;
      bit [31:0] tag;
      bit [31:0] pending = h("SETUP_CTRL_PENDING_MASK");
      bit [31:0] ack = h("SETUP_CTRL_ACK_MASK");
      bit [31:0] tag_lsb = h("SETUP_CTRL_TAG_SHIFT");
      bytes_t req = random_bytes(8);
      bit [31:0] lo = {req[3], req[2], req[1], req[0]};
      bit [31:0] hi = {req[7], req[6], req[5], req[4]};
      t.addr = env.host.addr;
      t.ep = 0;
      t.data_pid = PidData0;
      t.data = req;
      env.host.txn_out(t, 1'b1);
      if (!(t.rsp_got && t.rsp_pid == PidAck)) tb_fail($sformatf("SETUP not ACKed: %s", t.str()));
      wait_status(h("INT_STATUS"), h("INT_STATUS_SETUP_MASK"), 50, "INT_STATUS.SETUP");
      env.fw.read(h("SETUP_CTRL"), ctrl);
      tag = (ctrl & h("SETUP_CTRL_TAG_MASK")) >> h("SETUP_CTRL_TAG_SHIFT");
      if (ctrl != (pending | (32'd1 << h("SETUP_CTRL_TAG_SHIFT"))))
        tb_fail($sformatf("SETUP_CTRL 0x%08x after the first SETUP: PENDING, TAG 1", ctrl));
      expect_reg(h("SETUP_LO"), lo, "SETUP_LO");
      expect_reg(h("SETUP_HI"), hi, "SETUP_HI");
      env.fw.obs.on_setup_seen({hi, lo}, 4'(tag));
      env.fw.write(hr("IN_XCTRL", 0), h("IN_XCTRL_ARM_MASK"));
      expect_reg(h("SETUP_CTRL"), ctrl | h("SETUP_CTRL_ARM_ERR_MASK"),
                 "SETUP_CTRL after EP0 ARM while pending");
      expect_reg(hr("IN_XCTRL", 0), 0, "EP0 IN XCTRL: ARM refused while pending");
      env.fw.write(hr("OUT_CTRL", 0), h("OUT_CTRL_STALL_MASK"));
      expect_reg(hr("OUT_CTRL", 0), 0, "EP0 OUT CTRL: STALL refused while pending");
      env.fw.write(h("SETUP_CTRL"), h("SETUP_CTRL_ARM_ERR_MASK"));
      expect_reg(h("SETUP_CTRL"), ctrl, "SETUP_CTRL after clearing ARM_ERR");
      env.fw.write(h("SETUP_CTRL"), ack | (((tag + 1) & 4'hF) << tag_lsb));
      expect_reg(h("SETUP_CTRL"), ctrl | h("SETUP_CTRL_ACK_ERR_MASK"),
                 "SETUP_CTRL after an acknowledge with a stale tag");
      env.fw.write(h("SETUP_CTRL"), h("SETUP_CTRL_ACK_ERR_MASK"));
      expect_reg(h("SETUP_CTRL"), ctrl, "SETUP_CTRL after clearing ACK_ERR");
      env.fw.write(h("SETUP_CTRL"), ack | (tag << tag_lsb));
      env.fw.obs.on_setup_ack();
      begin
        longint unsigned deadline = env.now() + 20 * CyclesPerUs;
        do begin
          env.fw.read(h("SETUP_CTRL"), ctrl);
          if (env.now() > deadline) tb_fail($sformatf("SETUP_CTRL 0x%08x 20 us after ack", ctrl));
        end while (ctrl & pending);
      end
      if (ctrl != (tag << h("SETUP_CTRL_TAG_SHIFT")))
        tb_fail($sformatf("SETUP_CTRL 0x%08x after the acknowledge", ctrl));
      env.fw.write(h("INT_STATUS"), h("INT_STATUS_SETUP_MASK"));
      expect_reg(h("INT_STATUS"), 0, "INT_STATUS: SETUP cleared", h("INT_STATUS_SETUP_MASK"));
    endtask

    virtual task body();
      env.fw.isr_on = 1'b0;  // polled: every access below uses the header's values
      env.mem.lat_min = 1;
      env.mem.lat_max = 16;
      env.mem.gnt_stall_pct = 20;
      compare_header();
      build_mapped();
      check_reset_values("after reset");
      check_unmapped();
      check_reset_values("after the err accesses");
      check_rw_ro();
      check_w1c();
      bulk_through_header();
      errors_through_header(spec_num_rings(1'b1));
      setup_through_header();
      $display("regs_header: %0d registers mapped, %0d err accesses", mapped_q.size(),
               accesses_err);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // dr9_cfg_refusal: ring CFG writes at and past the RAM end, across the other configuration's
  // limits, hi-bw iso where it is not allowed or does not fit, MPS limits and EP0. Expected
  // outcomes from the specification's limits; refused rings stay disabled with CFG_ERR set,
  // the boundary cases that fit carry traffic.
  // ------------------------------------------------------------------------
  class test_dr9_cfg_refusal extends mkv_regs_test;
    typedef struct {
      bit          dir_in;
      int unsigned ring;
      ep_type_e    ep_type;
      int unsigned mps;
      int unsigned mult;
      int unsigned base;
      bit          traffic;
      string       what;
    } cfg_case_t;

    cfg_case_t cases[$];
    int unsigned n_accepted;
    int unsigned n_refused;
    int unsigned n_carried;

    function new(mkv_env env);
      super.new(env, "dr9_cfg_refusal");
    endfunction

    function void add(bit dir_in, int unsigned ring, ep_type_e ep_type, int unsigned mps,
                      int unsigned mult, int unsigned base, bit traffic, string what);
      cfg_case_t c;
      c.dir_in = dir_in;
      c.ring = ring;
      c.ep_type = ep_type;
      c.mps = mps;
      c.mult = mult;
      c.base = base;
      c.traffic = traffic;
      c.what = what;
      cases.push_back(c);
    endfunction

    function void plan();
      for (int d = 1; d >= 0; d--) begin
        bit dir_in = d[0];
        int unsigned words = spec_ram_words(dir_in);
        int unsigned last = spec_num_rings(dir_in);
        // Region at, one word past and a buffer past the end of the RAM.
        add(dir_in, 1, EpBulk, 512, 0, words - 128, 1, "bulk 512 ending at the RAM end");
        add(dir_in, 1, EpBulk, 512, 0, words - 127, 0, "bulk 512 one word past the end");
        add(dir_in, 1, EpBulk, 512, 0, words - 64, 0, "bulk 512, second buffer past the end");
        add(dir_in, 1, EpBulk, 512, 0, words > 511 ? 511 : words, 0, "bulk 512 from the last word");
        add(dir_in, last, EpIntr, 9, 0, words - 4, 1, "interrupt 9 (2 words a buffer), at the end");
        add(dir_in, last, EpIntr, 9, 0, words - 3, 0, "interrupt 9 one word past the end");
        add(dir_in, last, EpIntr, 1001, 0, words >= 252 ? words - 252 : 0, 1,
            "interrupt 1001 (126 words a buffer) at the end");
        add(dir_in, last, EpIntr, 1001, 0, words >= 251 ? words - 251 : 1, 0,
            "interrupt 1001 one word past the end");
        add(dir_in, last, EpIntr, 8, 0, 511, 0, "interrupt 8 from BASE 511");
        add(dir_in, 1, EpIntr, 8, 0, 510, 1, "interrupt 8 from BASE 510");
        // Limits of the other configuration: 2 KiB single-function, 8 KiB composite.
        add(dir_in, 1, EpBulk, 512, 0, 100, 1, "bulk 512 across the single-function RAM end");
        add(dir_in, 1, EpBulk, 512, 0, 384, 1, "bulk 512 ending at the composite RAM end");
        add(dir_in, 1, EpIntr, 1024, 0, 0, 1, "interrupt 1024 from 0 (256 words)");
        // MPS limits.
        add(dir_in, 1, EpBulk, 0, 0, 0, 0, "MPS 0");
        add(dir_in, 1, EpBulk, 513, 0, 0, 0, "bulk MPS 513");
        add(dir_in, 1, EpIntr, 1025, 0, 0, 0, "interrupt MPS 1025");
        add(dir_in, 1, EpCtrl, 65, 0, 0, 0, "control data ring MPS 65");
        add(dir_in, 1, EpCtrl, 64, 0, words - 16, 1, "control data ring 64 at the end");
        // Isochronous: mult 2-3 only for composite IN, within the RAM.
        add(dir_in, 1, EpIso, 64, 1, words - 16, 1, "iso 64 mult 1 at the end");
        add(dir_in, 1, EpIso, 64, 2, 0, 0, "hi-bw iso 64 mult 2");
        add(dir_in, 1, EpIso, 1024, 3, words >= 256 ? words - 256 : 0, 1,
            "hi-bw iso 1024 mult 3 (2 x 1,024 bytes) at the end");
        add(dir_in, 1, EpIso, 1024, 3, words >= 255 ? words - 255 : 1, 0,
            "hi-bw iso 1024 mult 3 one word past the end");
        add(dir_in, 1, EpIso, 1024, 2, 300, 0, "hi-bw iso 1024 mult 2 from 300");
        add(dir_in, 1, EpIso, 1040, 2, 0, 0, "hi-bw iso 1040 mult 2 (2 x 1,040 bytes)");
      end
      // EP0: MPS 64 at most; BASE does not matter.
      add(1'b0, 0, EpCtrl, 128, 0, 0, 0, "EP0 OUT MPS 128");
      add(1'b0, 0, EpCtrl, 64, 0, 511, 0, "EP0 OUT MPS 64, BASE 511");
      add(1'b1, 0, EpCtrl, 128, 0, 0, 0, "EP0 IN MPS 128");
      add(1'b1, 0, EpCtrl, 64, 0, 511, 1, "EP0 IN MPS 64, BASE 511");
    endfunction

    task write_cfg(cfg_case_t c, bit enable);
      env.fw.config_ring(c.dir_in, c.ring, c.mps, c.ep_type, c.base, enable, c.mult);
    endtask

    // CFG, CFG_ERR_IN/OUT and INT_STATUS.CFG_ERR after a write with ENABLE; clears the flags.
    task check_outcome(cfg_case_t c, bit accepted, string what);
      bit [31:0] written = cfg_value(1'b1, c.ep_type, 11'(c.mps), 9'(c.base), 2'(c.mult));
      bit [31:0] expected = written & ~(32'd1 << CfgEnable);
      bit [31:0] cfg_err_reg = c.dir_in ? RegCfgErrIn : RegCfgErrOut;
      bit [31:0] care = 32'hFFFF_FFFF;
      if (accepted) expected |= 32'd1 << CfgEnable;
      if (c.mult == 0) expected |= 32'd1 << CfgMultLsb;  // MULT 0 reads as 1
      if (c.ring == 0) care &= ~field_mask(CfgBaseLsb, CfgBaseW);  // EP0 ignores BASE
      expect_reg(reg_cfg(c.dir_in, c.ring), expected, {what, ": CFG"}, care);
      expect_reg(cfg_err_reg, accepted ? 0 : 32'd1 << c.ring, {what, ": CFG_ERR"});
      expect_reg(RegIntStatus, accepted ? 0 : 32'd1 << IntCfgErr, {what, ": INT_STATUS.CFG_ERR"},
                 32'd1 << IntCfgErr);
      if (!accepted) begin
        env.fw.write(cfg_err_reg, 32'd1 << c.ring);
        env.fw.write(RegIntStatus, 32'd1 << IntCfgErr);
      end
    endtask

    // A refused ring is disabled: no answer on the bus, ARM ignored with ARM_ERR.
    task check_disabled(cfg_case_t c, string what);
      mkv_usb_txn t = new();
      bit [31:0] xstat;
      t.addr = env.host.addr;
      t.ep   = 4'(c.ring);
      if (c.dir_in) env.host.txn_in(t);
      else begin
        t.data_pid = PidData0;
        t.data = random_bytes(8);
        env.host.txn_out(t);
      end
      if (t.rsp_got) tb_fail($sformatf("%s: refused ring answered %s", what, t.str()));
      env.fw.arm(c.dir_in, c.ring, 32'(env.alloc(16)), 16);
      env.fw.read_xstat(c.dir_in, c.ring, xstat);
      if (!xstat[XstatArmErr] || xstat[XstatBusy])
        tb_fail($sformatf("%s: XSTAT 0x%08x after ARM on the refused ring", what, xstat));
    endtask

    // Iso: one transfer of both buffers and a short packet, the host polling every microframe.
    task carry_iso(cfg_case_t c, int unsigned len);
      mkv_iso_pipe pipe = new(env.host, 4'(c.ring), c.dir_in, c.mps, c.mult);
      longint unsigned addr = env.alloc(len, $urandom_range(3));
      int unsigned done = c.dir_in ? env.fw.in_done_cnt[c.ring] : env.fw.out_done_cnt[c.ring];
      pipe.active = 1'b0;
      env.host.add_iso(pipe);
      env.host.eof_guard = 1'b1;
      if (c.dir_in) begin
        void'(env.fill_random(addr, len));
        env.fw.arm(1'b1, c.ring, 32'(addr), len);
        pipe.in_want = len;
      end else begin
        env.fw.arm(1'b0, c.ring, 32'(addr), len);
        env.wait_us(2);
        for (int unsigned pos = 0; pos < len; pos += c.mps) begin
          pipe.out_q.push_back(random_bytes(len - pos < c.mps ? len - pos : c.mps));
        end
      end
      pipe.active = 1'b1;
      env.fw.wait_done(c.dir_in, c.ring, done + 1, 3000);
      // DONE can beat the host's view of the last iso OUT packet; the ring stays until then.
      while (!c.dir_in && pipe.out_q.size() != 0) env.wait_us(1);
      env.wait_us(5);
      begin
        bit [31:0] xstat = c.dir_in ? env.fw.in_xstat[c.ring] : env.fw.out_xstat[c.ring];
        if ((xstat & XstatBytesMask) != len)
          tb_fail($sformatf(
                  "iso %s ring %0d: DONE with XSTAT 0x%08x, %0d bytes expected",
                  c.dir_in ? "IN" : "OUT",
                  c.ring,
                  xstat,
                  len
                  ));
      end
      pipe.active = 1'b0;
    endtask

    task carry_traffic(cfg_case_t c, string what);
      int unsigned len = 2 * c.mps * (c.mult == 0 ? 1 : c.mult) + 3;  // both buffers, then more
      if (c.ep_type == EpIso) begin
        carry_iso(c, len);
      end else if (c.ring == 0) begin
        env.set_address_direct(7'(1 + $urandom_range(126)));
      end else begin
        env.fw.toggle_clr(c.dir_in, c.ring);
        if (c.dir_in) begin
          env.in_pipe[c.ring] = new(env.host, 4'(c.ring), 1'b1, c.ep_type, c.mps);
          env.wait_us(2);
          env.in_xfer(c.ring, len, 1'b0, $urandom_range(3));
        end else begin
          env.out_pipe[c.ring] = new(env.host, 4'(c.ring), 1'b0, c.ep_type, c.mps);
          env.wait_us(2);
          env.out_xfer(c.ring, len, 1'b0, $urandom_range(3));
        end
      end
      n_carried++;
      $display("dr9_cfg_refusal: %s carried %0d bytes", what, c.ring == 0 ? 0 : len);
    endtask

    virtual task body();
      env.mem.lat_min = 1;
      env.mem.lat_max = 20;
      env.mem.gnt_stall_pct = 20;
      env.bring_up();
      // CFG_ERR is read by the test, not the interrupt service.
      env.fw.int_enable &= ~(32'd1 << IntCfgErr);
      env.fw.write(RegIntEnable, env.fw.int_enable);
      // CFG without ENABLE is not checked.
      env.fw.config_ring(1'b1, 1, 0, EpBulk, 511, 1'b0);
      expect_reg(RegCfgErrIn, 0, "CFG with ENABLE clear and MPS 0: CFG_ERR_IN");
      plan();
      foreach (cases[i]) begin
        cfg_case_t c = cases[i];
        bit accepted = spec_cfg_accepted(c.dir_in, c.ring, c.ep_type, c.mps, c.mult, c.base);
        string what = $sformatf(
            "%s ring %0d, %s, base %0d: %s",
            c.dir_in ? "IN" : "OUT",
            c.ring,
            c.what,
            c.base,
            accepted ? "accepted" : "refused"
        );
        write_cfg(c, 1'b1);
        check_outcome(c, accepted, what);
        if (accepted) n_accepted++;
        else n_refused++;
        if (!accepted && c.ring != 0) check_disabled(c, what);
        if (accepted && c.traffic) carry_traffic(c, what);
        if (c.ring != 0) write_cfg(c, 1'b0);
      end
      // An enabled ring rewritten with a region past the end: refused, now disabled.
      begin
        cfg_case_t   c;
        int unsigned words = spec_ram_words(1'b1);
        c.dir_in = 1'b1;
        c.ring = 1;
        c.ep_type = EpBulk;
        c.mps = 64;
        c.mult = 0;
        c.base = 0;
        write_cfg(c, 1'b1);
        check_outcome(c, 1'b1, "IN ring 1 bulk 64 at 0");
        carry_traffic(c, "IN ring 1 bulk 64 at 0");
        c.base = words - 15;
        write_cfg(c, 1'b1);
        check_outcome(c, 1'b0, "IN ring 1 enabled, rewritten one word past the end");
        check_disabled(c, "IN ring 1 enabled, rewritten one word past the end");
        n_refused++;
      end
      $display("dr9_cfg_refusal: %0d CFG writes, %0d accepted (%0d carried traffic), %0d refused",
               n_accepted + n_refused, n_accepted, n_carried, n_refused);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // mixed_random: bulk and interrupt rings in both directions, control transfers on EP0,
  // random lengths and byte offsets, ZLP flags, OBI latency, gnt stalls and err responses,
  // host faults and NAK retries, and bus resets in the middle of the traffic. The scoreboard
  // checks every handshake and the final memory image.
  // +speed=fs: full speed, where a bus reset costs microseconds (at high speed the device
  // only looks for it after 3 ms of idle, USB 2.0 section 7.1.7.6, about 40 s of simulation);
  // +resets=N phases end in a bus reset (at high speed after the 3 ms idle and the chirp of
  // USB 2.0 section 7.1.7.6, so one is enough per run). At high speed one iso IN ring (mult
  // 1-3 on composite) and one iso OUT ring run beside the others (+iso=0 leaves them out).
  // +suspends=1: the last phase suspends the bus in the middle of the traffic and resumes. OBI
  // latency and gnt stall change during each phase; each phase ends with software aborts of
  // an IN and an OUT transfer. +resp_classes=1: every response-time answer class must have
  // been seen (the environment's per-class count).
  // ------------------------------------------------------------------------
  class test_mixed_random extends test_random_traffic;
    bit hs;
    bit ctrl_stop;
    bit ctrl_busy;
    int unsigned xfers_by_type[2][4];  // [dir_in][ep_type_e]: transfers finished
    int unsigned ctrl_reads;
    int unsigned ctrl_writes;
    int unsigned ctrl_stalls;
    int unsigned ctrl_addrs;
    int unsigned errs_in;
    int unsigned errs_out;
    int unsigned resets_done;
    int unsigned resets_mid;  // resets that landed with transfers still running
    int unsigned injected;
    int unsigned naks;
    int unsigned nyets;
    int unsigned lost_acks;
    int unsigned timeouts;
    bit traffic_running;
    // isochronous rings (high speed, runs without bus resets)
    bit iso_on;
    mkv_iso_pipe iso_in_p;
    mkv_iso_pipe iso_out_p;
    int unsigned iso_in_ring;
    int unsigned iso_out_ring;
    int unsigned iso_in_xfers;
    int unsigned iso_out_xfers;
    longint unsigned iso_in_bytes;
    longint unsigned iso_out_bytes;
    int unsigned iso_mult_used[4];
    int unsigned suspends_done;
    int unsigned aborts_done;
    int unsigned mem_changes;
    bit phase_over;

    function new(mkv_env env);
      super.new(env, "mixed_random");
    endfunction

    function int unsigned pick_mps_speed(ep_type_e ep_type);
      int unsigned choices[$];
      if (!hs) choices = '{8, 16, 32, 64};
      else if (env.composite) choices = '{8, 16, 64, 200, 512};
      else choices = '{8, 16, 64, 200, 256};
      return choices[$urandom_range(choices.size()-1)];
    endfunction

    task setup_mixed_rings(int unsigned count);
      int unsigned eps[$];
      env.reset_regions();
      in_rings.delete();
      out_rings.delete();
      for (int unsigned n = 1; n <= env.num_in; n++) eps.push_back(n);
      eps.shuffle();
      for (int unsigned i = 0; i < count && i < eps.size(); i++) in_rings.push_back(eps[i]);
      eps.delete();
      for (int unsigned n = 1; n <= env.num_out; n++) eps.push_back(n);
      eps.shuffle();
      for (int unsigned i = 0; i < count && i < eps.size(); i++) out_rings.push_back(eps[i]);
      foreach (in_rings[i]) begin
        ep_type_e ep_type = $urandom_range(1) ? EpIntr : EpBulk;
        env.setup_ring(1'b1, in_rings[i], pick_mps_speed(ep_type), ep_type);
      end
      foreach (out_rings[i]) begin
        ep_type_e ep_type = $urandom_range(1) ? EpIntr : EpBulk;
        env.setup_ring(1'b0, out_rings[i], pick_mps_speed(ep_type), ep_type);
      end
      if (iso_on) begin
        // One iso ring per direction on an endpoint left over, sized to the RAM left.
        for (int unsigned n = 1; n <= env.num_in; n++) if (!listed(in_rings, n)) iso_in_ring = n;
        for (int unsigned n = 1; n <= env.num_out; n++) if (!listed(out_rings, n)) iso_out_ring = n;
        begin
          int unsigned mult = env.composite ? $urandom_range(3, 1) : 1;
          env.setup_iso_ring(1'b1, iso_in_ring, pick_iso_mps(env.tx_words - env.tx_base_next),
                             mult, iso_in_p);
          iso_mult_used[mult]++;
        end
        env.setup_iso_ring(1'b0, iso_out_ring, pick_iso_mps(env.rx_words - env.rx_base_next), 1,
                           iso_out_p);
        iso_in_p.active  = 1'b1;  // polled from the start: zero-length DATA0 until armed
        iso_out_p.active = 1'b1;
      end
      env.wait_us(2);
    endtask

    function bit listed(int unsigned rings[$], int unsigned n);
      foreach (rings[i]) if (rings[i] == n) return 1'b1;
      return 1'b0;
    endfunction

    function int unsigned pick_iso_mps(int unsigned words_left);
      int unsigned choices[$] = '{64, 200, 256, 512};
      int unsigned fit[$];
      foreach (choices[i]) if (2 * ((choices[i] + 7) / 8) <= words_left) fit.push_back(choices[i]);
      if (fit.size() == 0) tb_fail("bench: no room for the iso ring");
      return fit[$urandom_range(fit.size()-1)];
    endfunction

    // Iso IN: the host polls every microframe (zero-length DATA0 while nothing is ready); arm,
    // DONE.
    task fw_iso_in(int unsigned count);
      iso_in_p.in_want = -1;
      for (int unsigned k = 0; k < count && !stop; k++) begin
        int unsigned len = $urandom_range(2 * iso_in_p.mult * iso_in_p.mps, 1);
        longint unsigned addr = env.alloc(len, $urandom_range(3));
        int unsigned done = env.fw.in_done_cnt[iso_in_ring];
        void'(env.fill_random(addr, len));
        env.fw.arm(1'b1, iso_in_ring, 32'(addr), len);
        while (env.fw.in_done_cnt[iso_in_ring] == done && !stop) env.fw.wait_sys(32);
        if (stop) return;
        iso_in_xfers++;
        iso_in_bytes += len;
        env.wait_us($urandom_range(300));  // underruns between transfers
      end
    endtask

    // Iso OUT: arm, then full packets and a short one, one per microframe; DONE on the short.
    task fw_iso_out(int unsigned count);
      for (int unsigned k = 0; k < count && !stop; k++) begin
        int unsigned mps = iso_out_p.mps;
        int unsigned full = $urandom_range(2);
        int unsigned short_len = $urandom_range(mps - 1, 1);
        int unsigned len = full * mps + short_len;
        int unsigned fw_len = len + $urandom_range(mps, 0);
        longint unsigned addr = env.alloc(fw_len, $urandom_range(3));
        int unsigned done = env.fw.out_done_cnt[iso_out_ring];
        env.fw.arm(1'b0, iso_out_ring, 32'(addr), fw_len);
        env.wait_us(2);
        repeat (full) iso_out_p.out_q.push_back(random_bytes(mps));
        iso_out_p.out_q.push_back(random_bytes(short_len));
        while (env.fw.out_done_cnt[iso_out_ring] == done && !stop) env.fw.wait_sys(32);
        if (stop) return;
        iso_out_xfers++;
        iso_out_bytes += len;
      end
    endtask

    function void count_pipe(mkv_host_pipe p);
      injected += p.injected;
      naks += p.naks;
      nyets += p.nyets;
      lost_acks += p.lost_acks;
      timeouts += p.timeouts;
      p.injected = 0;
      p.naks = 0;
      p.nyets = 0;
      p.lost_acks = 0;
      p.timeouts = 0;
    endfunction

    // Firmware side of an IN ring; an OBI err halts the transfer, a bus reset ends the loop.
    task fw_in(int unsigned ring, int unsigned lens[$], bit zlps[$], int unsigned first_nth);
      foreach (lens[i]) begin
        longint unsigned addr = env.alloc(lens[i], $urandom_range(3));
        int unsigned done = env.fw.in_done_cnt[ring];
        int unsigned errs = env.fw.in_err_cnt[ring];
        longint unsigned err_addr;
        if (stop) return;
        void'(env.fill_random(addr, lens[i]));
        err_addr = maybe_err(addr, lens[i], 1'b1);
        env.fw.arm(1'b1, ring, 32'(addr), lens[i], zlps[i]);
        while (env.fw.in_done_cnt[ring] == done && env.fw.in_err_cnt[ring] == errs && !stop)
        env.fw.wait_sys(32);
        if (env.fw.in_err_cnt[ring] != errs) begin
          int unsigned bad;
          if (err_addr == 0) tb_fail($sformatf("IN ring %0d: IN_ERR without an OBI err", ring));
          bad = env.sb.in_err_index(ring, err_addr);
          env.sb.in_err_keep(ring, bad);
          env.in_pipe[ring].truncate_in_nth(first_nth + i, bad * env.in_pipe[ring].mps);
          env.mem.clear_err_ranges();
          err_active = 1'b0;
          errs_in++;
        end else if (err_addr != 0) begin
          if (!stop) tb_fail($sformatf("IN ring %0d: DONE although a read answered err", ring));
          env.mem.clear_err_ranges();
          err_active = 1'b0;
        end else if (!stop) begin
          xfers_by_type[1][int'(env.in_pipe[ring].ep_type)]++;
        end
        if (stop) return;
      end
    endtask

    task fw_out(int unsigned ring, int unsigned fw_lens[$], int unsigned lens[$]);
      foreach (fw_lens[i]) begin
        longint unsigned addr = env.alloc(fw_lens[i], $urandom_range(3));
        int unsigned done = env.fw.out_done_cnt[ring];
        int unsigned errs = env.fw.out_err_cnt[ring];
        longint unsigned err_addr = 0;
        if (stop) return;
        // Only transfers that end on a short packet, so a re-arm ends where this one would.
        if (fw_lens[i] > lens[i]) err_addr = maybe_err(addr, lens[i], 1'b0);
        env.fw.arm(1'b0, ring, 32'(addr), fw_lens[i]);
        while (env.fw.out_done_cnt[ring] == done && env.fw.out_err_cnt[ring] == errs && !stop)
        env.fw.wait_sys(32);
        if (env.fw.out_err_cnt[ring] != errs) begin
          if (err_addr == 0) tb_fail($sformatf("OUT ring %0d: OUT_ERR without an OBI err", ring));
          env.mem.clear_err_ranges();
          env.sb.out_err_requeue(ring, err_addr);
          err_active = 1'b0;
          errs_out++;
          if (stop) return;
          env.fw.arm(1'b0, ring, 32'(env.alloc(fw_lens[i], $urandom_range(3))), fw_lens[i]);
          while (env.fw.out_done_cnt[ring] == done && !stop) env.fw.wait_sys(32);
        end else if (err_addr != 0) begin
          if (!stop) tb_fail($sformatf("OUT ring %0d: DONE although a write answered err", ring));
          env.mem.clear_err_ranges();
          err_active = 1'b0;
        end
        if (stop) return;
        xfers_by_type[0][int'(env.out_pipe[ring].ep_type)]++;
      end
    endtask

    task mixed_traffic(int unsigned timeout_us);
      mkv_host_pipe pipes[$];
      foreach (in_rings[i]) begin
        mkv_host_pipe p = env.in_pipe[in_rings[i]];
        p.inj_pct = inj_pct;
        p.hs_err_pct = inj_pct;
        pipes.push_back(p);
      end
      foreach (out_rings[i]) begin
        mkv_host_pipe p = env.out_pipe[out_rings[i]];
        p.inj_pct = inj_pct;
        p.lost_ack_pct = inj_pct;
        pipes.push_back(p);
      end
      traffic_running = 1'b1;
      fork
        begin
          fork
            env.run_pipes(pipes, timeout_us);
          join_none
          foreach (in_rings[i]) begin
            automatic int unsigned ring = in_rings[i];
            automatic int unsigned lens[$];
            automatic bit zlps[$];
            automatic int unsigned first_nth =
                env.in_pipe[ring].in_xfers_done + env.in_pipe[ring].in_xfer_q.size();
            for (int unsigned k = 0; k < xfers_per_ring; k++) begin
              lens.push_back(pick_len(env.in_pipe[ring].mps));
              zlps.push_back($urandom_range(1));
              env.in_pipe[ring].queue_in(lens[k], zlps[k]);
            end
            fork
              fw_in(ring, lens, zlps, first_nth);
            join_none
          end
          foreach (out_rings[i]) begin
            automatic int unsigned ring = out_rings[i];
            automatic int unsigned fw_lens[$];
            automatic int unsigned lens[$];
            for (int unsigned k = 0; k < xfers_per_ring; k++) begin
              int unsigned mps = env.out_pipe[ring].mps;
              int unsigned len = pick_len(mps);
              bit zlp = $urandom_range(1);
              lens.push_back(len);
              fw_lens.push_back(env.out_fw_len(len, mps, zlp));
              env.out_pipe[ring].queue_out(random_bytes(len), zlp || len == 0);
            end
            fork
              fw_out(ring, fw_lens, lens);
            join_none
          end
          wait fork;
        end
      join
      traffic_running = 1'b0;
      foreach (pipes[i]) count_pipe(pipes[i]);
    endtask

    // Control transfers on EP0 until the count is reached or a reset is due.
    task ctrl_traffic(int unsigned count);
      for (int unsigned k = 0; k < count && !ctrl_stop; k++) begin
        setup_req_t req;
        bytes_t none;
        bytes_t got;
        bit ok;
        ctrl_busy = 1'b1;
        case ($urandom_range(
            3
        ))
          0, 1: begin
            int unsigned len = $urandom_range(hs ? 200 : 100, 1);
            req = '{
                request_type: 8'h80,
                request: ReqGetDescriptor,
                value: 16'h0100,
                index: 16'h0,
                length: 16'(len)
            };
            env.control(req, none, got, ok);
            if (!ok || got.size() != len)
              tb_fail($sformatf("control read of %0d: ok %0b, %0d bytes", len, ok, got.size()));
            ctrl_reads++;
          end
          2: begin
            req = '{
                request_type: 8'h40,
                request: ReqVendorWrite,
                value: 16'h0,
                index: 16'h0,
                length: 16'($urandom_range(hs ? 150 : 80, 1))
            };
            env.control(req, random_bytes(req.length), got, ok);
            if (!ok) tb_fail("control write stalled");
            ctrl_writes++;
          end
          default: begin
            req = '{
                request_type: 8'h80,
                request: ReqVendorStall,
                value: 16'h0,
                index: 16'h0,
                length: 16'd8
            };
            env.control(req, none, got, ok);
            if (ok) tb_fail("stalled request was not stalled");
            ctrl_stalls++;
          end
        endcase
        count_pipe(env.in_pipe[0]);
        count_pipe(env.out_pipe[0]);
        ctrl_busy = 1'b0;
        for (int unsigned us = $urandom_range(hs ? 20 : 60, 2); us > 0 && !ctrl_stop; us--)
        env.wait_us(1);
      end
    endtask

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
      env.control(req, none, got, ok);
      if (!ok) tb_fail("SET_ADDRESS stalled");
      env.host.addr = addr;
      ctrl_addrs++;
    endtask

    // Stops host pipes and firmware, resets the bus, checks that no ring stays busy.
    task reset_mid_traffic();
      int unsigned resets = env.fw.bus_reset_cnt;
      ctrl_stop = 1'b1;
      while (ctrl_busy) env.wait_us(1);
      if (traffic_running) resets_mid++;
      stop = 1'b1;
      foreach (in_rings[i]) env.in_pipe[in_rings[i]].halted = 1'b1;
      foreach (out_rings[i]) env.out_pipe[out_rings[i]].halted = 1'b1;
      if (iso_on) begin
        iso_in_p.active = 1'b0;
        iso_out_p.active = 1'b0;
        iso_out_p.out_q.delete();
        env.host.iso_pipes.delete();  // set up again in the next phase
      end
      env.host.bus_reset(hs);
      env.fw.wait_bus_reset(resets + 1, 1000);
      env.wait_us(5);
      for (int d = 0; d < 2; d++) begin
        for (int unsigned n = 0; n <= (d ? env.num_in : env.num_out); n++) begin
          bit [31:0] xstat;
          env.fw.read_xstat(d[0], n, xstat);
          if (xstat[XstatBusy])
            tb_fail($sformatf("%s ring %0d busy after bus reset: 0x%08x", d ? "IN" : "OUT", n, xstat
                    ));
        end
      end
      foreach (env.in_pipe[n]) if (env.in_pipe[n] != null) env.in_pipe[n].in_xfer_q.delete();
      foreach (env.out_pipe[n]) if (env.out_pipe[n] != null) env.out_pipe[n].out_q.delete();
      env.pipes_reset();
      env.mem.clear_err_ranges();
      err_active = 1'b0;
      resets_done++;
    endtask

    // OBI read latency and gnt stall changed every 20-80 us while the phase runs.
    task mem_changer();
      while (!phase_over) begin
        for (int unsigned us = $urandom_range(80, 20); us > 0 && !phase_over; us--) env.wait_us(1);
        env.mem.lat_max = $urandom_range(40, 1);
        env.mem.gnt_stall_pct = $urandom_range(35);
        mem_changes++;
      end
    endtask

    // Bus suspend in the middle of the traffic: the host holds its bus (no SOF, no token)
    // until the device has dropped SuspendM and its clock request (USB 2.0 section 7.1.7.6),
    // then resumes (section 7.1.7.7, K shortened to 1 ms) and lets the traffic go on.
    task suspend_mid_traffic();
      realtime idle_start;
      env.wait_us($urandom_range(hs ? 60 : 400, hs ? 10 : 50));
      env.host.stop_sof();
      env.host.bus.get(1);
      idle_start = $realtime;
      while (env.phy.vif.suspend_m !== 1'b0 || env.irq_vif.clk_req !== 1'b0) begin
        if ($realtime - idle_start > 11ms) tb_fail("not suspended 11 ms into bus idle");
        #1us;
      end
      if ($realtime - idle_start < 3ms) tb_fail("suspended before 3 ms of bus idle");
      #(1us * $urandom_range(200, 20));
      env.phy.host_line = HostK;
      #1ms;
      env.phy.host_line = HostSe0;
      #1333ns;
      env.phy.host_line = HostIdle;
      env.phy.wait_cycles(10 * CyclesPerUs);
      if (env.phy.vif.suspend_m !== 1'b1) tb_fail("SuspendM low after the resume");
      env.host.next_sof = env.phy.cycle() + 10;
      env.host.next_sof_t = $realtime + 10 * (1us / CyclesPerUs);
      env.host.sof_on = 1'b1;
      env.host.bus.put(1);
      begin
        bit [31:0] value;
        env.fw.read(RegWakeStatus, value);
        if (!value[WakeHostResume]) tb_fail($sformatf("WAKE_STATUS 0x%08x after resume", value));
        env.fw.write(RegWakeStatus, value);
      end
      suspends_done++;
    endtask

    // Software abort of a transfer the host has not started: IN with its buffers committed,
    // OUT waiting for data; both end ABORTED and the ring works on.
    task abort_check();
      bit [31:0] xstat;
      if (in_rings.size() != 0) begin
        int unsigned ring = in_rings[$urandom_range(in_rings.size()-1)];
        int unsigned len = env.in_pipe[ring].mps * 3;
        longint unsigned addr = env.alloc(len, $urandom_range(3));
        void'(env.fill_random(addr, len));
        env.fw.arm(1'b1, ring, 32'(addr), len);
        env.wait_us($urandom_range(10, 1));
        env.fw.abort(1'b1, ring);
        do env.fw.read_xstat(1'b1, ring, xstat); while (xstat[XstatBusy]);
        if (!xstat[XstatAborted]) tb_fail($sformatf("IN ring %0d XSTAT 0x%08x after ABORT", ring,
                                                    xstat));
        env.wait_us(10);
        env.sb.clear_stale(1'b1, ring);
        env.in_xfer(ring, $urandom_range(2 * env.in_pipe[ring].mps, 1), 1'b0, 1);
        aborts_done++;
      end
      if (out_rings.size() != 0) begin
        int unsigned ring = out_rings[$urandom_range(out_rings.size()-1)];
        longint unsigned addr = env.alloc(600, 0);
        env.fw.arm(1'b0, ring, 32'(addr), 600);
        env.wait_us($urandom_range(10, 1));
        env.fw.abort(1'b0, ring);
        do env.fw.read_xstat(1'b0, ring, xstat); while (xstat[XstatBusy]);
        if (!xstat[XstatAborted]) tb_fail($sformatf("OUT ring %0d XSTAT 0x%08x after ABORT", ring,
                                                    xstat));
        env.out_xfer(ring, $urandom_range(2 * env.out_pipe[ring].mps, 1), 1'b0, 2);
        aborts_done++;
      end
    endtask

    task phase(bit with_reset, bit with_suspend = 1'b0);
      stop = 1'b0;
      ctrl_stop = 1'b0;
      set_address(7'(1 + $urandom_range(126)));
      setup_mixed_rings(env.composite ? 3 : (iso_on ? 1 : 2));
      phase_over = 1'b0;
      fork
        mem_changer();
      join_none
      fork
        mixed_traffic(hs ? 30000 : 40000);
        if (iso_on) fw_iso_in(2);
        if (iso_on) fw_iso_out(2);
        ctrl_traffic($urandom_range(4, 2));
        if (with_suspend) suspend_mid_traffic();
        if (with_reset) begin
          env.wait_us($urandom_range(hs ? 40 : 400, hs ? 5 : 50));
          reset_mid_traffic();
        end
      join
      if (!with_reset) abort_check();
      phase_over = 1'b1;
      env.mem.lat_max = 20;
    endtask

    virtual task body();
      int unsigned resets = plusarg_int("resets", 1);
      string speed;
      int unsigned suspends = plusarg_int("suspends", 0);
      hs = !($value$plusargs("speed=%s", speed) && speed == "fs");
      iso_on = hs && plusarg_int("iso", 1) != 0;
      env.mem.lat_min = 1;
      env.mem.lat_max = $urandom_range(40, 4);
      env.mem.gnt_stall_pct = $urandom_range(35);
      xfers_per_ring = plusarg_int("xfers", 3);
      inj_pct = plusarg_int("inj_pct", 4);
      obi_err_pct = plusarg_int("obi_err_pct", 25);
      env.bring_up(hs);
      env.ctrl_on = 1'b1;  // the bench firmware answers each SETUP
      // Phases apart from the last end in a reset; the last one may suspend in the middle.
      for (int unsigned p = 0; p < resets; p++) phase(1'b1);
      phase(1'b0, suspends != 0);
      env.drain();
      $display("mixed_random: %s, OBI latency 1-%0d, gnt stall %0d%%, %0d phases, %0d bus resets",
               hs ? "high speed" : "full speed", env.mem.lat_max, env.mem.gnt_stall_pct,
               resets + 1, resets_done);
      $display("mixed_random: %0d bus resets with transfers running", resets_mid);
      $display("mixed_random: transfers: bulk IN %0d OUT %0d, interrupt IN %0d OUT %0d",
               xfers_by_type[1][int'(EpBulk)], xfers_by_type[0][int'(EpBulk)],
               xfers_by_type[1][int'(EpIntr)], xfers_by_type[0][int'(EpIntr)]);
      $display("mixed_random: control: reads %0d, writes %0d, stalled %0d, SET_ADDRESS %0d",
               ctrl_reads, ctrl_writes, ctrl_stalls, ctrl_addrs);
      $display("mixed_random: OBI err halts IN %0d, OUT %0d", errs_in, errs_out);
      $display("mixed_random: host faults %0d, lost ACKs %0d, NAKs %0d, NYETs %0d, timeouts %0d",
               injected, lost_acks, naks, nyets, timeouts);
      if (iso_on) begin
        $display("mixed_random: iso IN ring %0d MPS %0d: %0d transfers, %0d bytes, %0d underruns",
                 iso_in_ring, iso_in_p.mps, iso_in_xfers, iso_in_bytes, iso_in_p.zlps);
        $display("mixed_random: iso OUT ring %0d MPS %0d: %0d transfers, %0d bytes", iso_out_ring,
                 iso_out_p.mps, iso_out_xfers, iso_out_bytes);
        $display("mixed_random: iso IN mult used: 1 x%0d, 2 x%0d, 3 x%0d", iso_mult_used[1],
                 iso_mult_used[2], iso_mult_used[3]);
      end else begin
        $display("mixed_random: isochronous rings not exercised (full speed)");
      end
      $display("mixed_random: %0d suspends in traffic, %0d software aborts, %0d OBI latency/stall changes",
               suspends_done, aborts_done, mem_changes);
      if (suspends_done != (suspends != 0)) tb_fail("bench: suspend not done");
      if (aborts_done == 0) tb_fail("bench: no software abort done");
      if (plusarg_int("resp_classes", 0) != 0) check_resp_classes();
    endtask

    // Every response-time answer class must have been seen at least once (full speed has no
    // NYET, PING or high-bandwidth iso).
    function void check_resp_classes();
      string classes[$];
      classes = '{"in_data", "in_nak", "in_stall", "out_ack", "out_nak", "out_stall", "setup_ack"};
      if (hs) classes = {classes, '{"iso_zlp", "out_nyet", "ping_ack", "ping_nak", "ping_stall"}};
      env.require_responses(classes);
    endfunction
  endclass

  function automatic mkv_test create_regs_test(string name, mkv_env env);
    case (name)
      "regs_header": begin
        test_regs_header t = new(env);
        return t;
      end
      "dr9_cfg_refusal": begin
        test_dr9_cfg_refusal t = new(env);
        return t;
      end
      "mixed_random": begin
        test_mixed_random t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

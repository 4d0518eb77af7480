// Tests added where a planted fault of doc/mutants.rst survived the lists; written from the
// specification (doc/spec.rst, USB 2.0), with a create_mut_test() factory.

  // Full speed has 1 ms frames and no microframes (USB 2.0 section 8.4.3.1): FRAME must read
  // the host's frame number with microframe 0 all through each frame, also past the 125 us
  // a high-speed SOF timer would take as a lost SOF (doc/spec.rst, SOF: 60,000 cycles FS).
  class test_fs_frame extends mkv_test;
    function new(mkv_env env);
      super.new(env, "fs_frame");
    endfunction

    virtual task body();
      int unsigned offsets_us[4] = '{60, 200, 450, 900};  // from the SOF, within the frame
      int unsigned checked = 0;
      env.bring_up(1'b0);
      for (int unsigned i = 0; i < plusarg_int("frames", 8); i++) begin
        longint unsigned seen = env.host.uframe_count;
        logic [10:0] frame;
        while (env.host.uframe_count == seen) @(negedge env.phy.vif.clk);
        frame = env.host.slot_frame;
        seen  = env.host.uframe_count;
        foreach (offsets_us[k]) begin
          bit [31:0] value;
          env.wait_us(offsets_us[k] - (k == 0 ? 0 : offsets_us[k-1]));
          env.fw.read(RegFrame, value);
          if (env.host.uframe_count != seen) tb_fail("bench: FRAME read not within its frame");
          if (value[13:0] != {3'd0, frame}) begin
            tb_fail($sformatf("FRAME reads %0d.%0d %0d us after the SOF of frame %0d (FS)",
                              value[10:0], value[13:11], offsets_us[k], frame));
          end
          checked++;
        end
      end
      $display("fs_frame: %0d FRAME reads checked", checked);
      if (checked == 0) tb_fail("no FRAME read checked");
    endtask
  endclass

  function automatic mkv_test create_mut_test(string name, mkv_env env);
    case (name)
      "fs_frame": begin
        test_fs_frame t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

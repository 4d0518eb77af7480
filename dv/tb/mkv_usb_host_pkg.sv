// USB 2.0 host and UTMI+ Level 0 8-bit PHY models behind the device's UTMI+ port: bus reset and
// high-speed detection, SOF, IN/OUT/PING/SETUP transactions with retries and error injection.
package mkv_usb_host_pkg;
  import mkv_pkg::*;
  import mkv_tb_util_pkg::*;

  // LineState codes (UTMI+ table 10): SE0, J, K, SE1.
  localparam logic [1:0] LsSe0 = 2'b00;
  localparam logic [1:0] LsJ = 2'b01;
  localparam logic [1:0] LsK = 2'b10;

  localparam int unsigned HsSofCycles = 7500;  // 125 us at 60 MHz
  localparam int unsigned FsSofCycles = 60000;  // 1 ms
  localparam int unsigned FsByteCycles = 40;  // 8 bits at 12 Mb/s
  localparam int unsigned HsBusTimeout = 102;  // 816 bit times, USB 2.0 section 7.1.19.2
  localparam int unsigned CyclesPerUs = 60;

  // USB 2.0 section 8.3.5: CRC5 over the 11-bit token field, sent LSB first; the result is the
  // value of token bits [15:11].
  function automatic logic [4:0] crc5(logic [10:0] field);
    logic [4:0] crc = 5'h1F;
    for (int i = 0; i < 11; i++) begin
      if (crc[0] ^ field[i]) crc = (crc >> 1) ^ 5'h14;
      else crc = crc >> 1;
    end
    return crc ^ 5'h1F;
  endfunction

  // CRC16 over the data payload; the low byte goes out first.
  function automatic logic [15:0] crc16(bytes_t data);
    logic [15:0] crc = 16'hFFFF;
    foreach (data[k]) begin
      crc ^= {8'h00, data[k]};
      for (int i = 0; i < 8; i++) begin
        if (crc[0]) crc = (crc >> 1) ^ 16'hA001;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [7:0] pid_byte(pid_e pid);
    return {~pid, pid};
  endfunction

  function automatic pid_e data_pid(bit toggle);
    return toggle ? PidData1 : PidData0;
  endfunction

  // ------------------------------------------------------------------------
  // Transactions
  // ------------------------------------------------------------------------
  typedef enum {
    TxnSof,
    TxnSetup,
    TxnOut,
    TxnIn,
    TxnPing
  } txn_kind_e;

  // Host-side faults injected into one transaction.
  typedef enum {
    InjNone,
    InjTokCrc,     // token CRC5 wrong
    InjTokPid,     // token PID check field wrong
    InjTokRxErr,   // RxError inside the token
    InjWrongAddr,  // token to another device address
    InjDataCrc,    // data CRC16 wrong
    InjDataPid,    // data PID check field wrong
    InjDataRxErr,  // RxError inside the data packet
    InjBabble,     // payload longer than MPS (payload given by the caller)
    InjNoData      // OUT/SETUP token without its data packet
  } inj_e;

  // What the host does after receiving IN data.
  typedef enum {
    HsAck,          // ACK after a normal turnaround
    HsDrop,         // no handshake: the device times out
    HsCorrupt,      // ACK with a bad PID check
    HsLateOk,       // ACK late but inside the turnaround limit
    HsLateTimeout,  // ACK after the device's turnaround limit
    HsNone          // isochronous: no handshake, no wait
  } host_hs_e;

  class mkv_usb_txn;
    txn_kind_e kind;
    logic [6:0] addr = 7'd0;
    logic [3:0] ep = 4'd0;
    inj_e inj = InjNone;
    pid_e data_pid = PidData0;  // OUT/SETUP data PID
    bytes_t data;  // OUT/SETUP payload sent, IN payload received
    host_hs_e host_hs = HsAck;
    logic [10:0] frame;
    int unsigned uframe;  // SOF: microframe of the slot
    bit sof_sent = 1'b1;  // SOF: 0 when the host left it out (lost SOF)
    // device answer
    bit rsp_got;
    bit rsp_ok;  // PID check, CRC16 and length good
    pid_e rsp_pid;
    int unsigned rsp_cycles;  // RxActive falling to TxValid rising
    bit ack_delivered;  // IN: the device must take the host's ACK
    longint unsigned cycle;  // utmi cycle of the token's RxActive falling
    longint unsigned tok_last;  // utmi cycle the token's last byte was driven (RxValid)
    longint unsigned data_fall;  // OUT/SETUP: utmi cycle of the data packet's RxActive falling

    function string rsp_str();
      if (!rsp_got) return "none";
      if (!rsp_ok) return $sformatf("bad packet (pid %s)", rsp_pid.name());
      if (is_data_pid(rsp_pid)) return $sformatf("%s %s", rsp_pid.name(), bytes_str(data));
      return rsp_pid.name();
    endfunction

    function string str();
      return $sformatf(
          "%s addr %0d ep %0d%s%s -> %s",
          kind.name(),
          addr,
          ep,
          inj == InjNone ? "" : {" inj ", inj.name()},
          (kind == TxnOut || kind == TxnSetup) ? $sformatf(
              " %s %s", data_pid.name(), bytes_str(data)
          ) : "",
          rsp_str()
      );
    endfunction
  endclass

  // Scoreboard hook: sees every finished transaction and every bus reset.
  virtual class mkv_usb_observer;
    pure virtual function void observe(mkv_usb_txn txn);
    pure virtual function void bus_reset_done(bit hs);
  endclass

  // A device packet as the PHY took it from DataOut.
  typedef struct {
    bytes_t          bytes;
    longint unsigned start;  // cycle TxValid was first seen high
    longint unsigned stop;   // cycle TxValid was first seen low again
  } tx_pkt_t;

  typedef enum {
    HostIdle,
    HostSe0,
    HostK,
    HostJ
  } host_line_e;

  // ------------------------------------------------------------------------
  // PHY: UTMI+ side timing. Drives and samples on the falling edge of utmi_clk, so
  // the device sees stable inputs and the model sees settled outputs.
  // ------------------------------------------------------------------------
  class mkv_utmi_phy;
    virtual mkv_utmi_if vif;
    virtual mkv_irq_if cyc_vif;

    bit hs;
    // PHY delays; TX-end plus RX-start stays within the device's PhyDelayCycles.
    int unsigned rx_start_min = 4;
    int unsigned rx_start_max = 8;
    int unsigned tx_end_min = 2;
    int unsigned tx_end_max = 8;
    int unsigned eop_min = 1;
    int unsigned eop_max = 3;
    int unsigned tx_sync_min = 3;  // SYNC time before the first TxReady
    int unsigned tx_sync_max = 6;
    int unsigned tx_stall_pct = 5;  // bit-stuff stalls of TxReady
    // TxReady pacing, +txready (UTMI+ transmit timing): sync waits the SYNC time; first
    // raises TxReady on the first TxValid cycle; random draws any run of low cycles before
    // every byte (first and last included) and any TxReady while TxValid is low.
    string tx_ready_mode = "sync";
    int unsigned rx_gap_pct = 2;  // RxValid gaps at high speed

    host_line_e host_line = HostIdle;
    bit host_pkt;  // host packet on the bus
    bit tx_active;
    tx_pkt_t tx_q[$];
    tx_pkt_t tx_cur;
    int unsigned tx_wait;
    longint unsigned last_byte_cycle;  // cycle the last byte of the latest host packet was driven

    // Device drive-K (chirp or resume): start, end and count.
    bit dev_k;
    longint unsigned dev_k_start;
    longint unsigned dev_k_stop;
    int unsigned dev_k_count;

    function new(virtual mkv_utmi_if vif, virtual mkv_irq_if cyc_vif);
      this.vif = vif;
      this.cyc_vif = cyc_vif;
      if ($value$plusargs(
              "txready=%s", tx_ready_mode
          ) && !(tx_ready_mode inside {"sync", "first", "random"}))
        tb_fail($sformatf("+txready=%s: expected sync, first or random", tx_ready_mode));
    endfunction

    // Low TxReady cycles before the first byte of a packet.
    function int unsigned tx_first_wait();
      if (tx_ready_mode == "first") return 0;
      if (tx_ready_mode == "random") return tx_random_wait();
      return hs ? $urandom_range(tx_sync_max, tx_sync_min) : FsByteCycles;
    endfunction

    // Low TxReady cycles before each later byte.
    function int unsigned tx_next_wait();
      if (tx_ready_mode == "random") return tx_random_wait();
      if (hs) return ($urandom_range(99) < tx_stall_pct) ? 1 : 0;
      return FsByteCycles - 1;
    endfunction

    // Random mode: mostly none or one-cycle bit-stuff stalls at HS, some long runs; at FS
    // none one time in five, else anything up to a byte time and a bit more.
    function int unsigned tx_random_wait();
      int unsigned r = $urandom_range(99);
      if (!hs) return (r < 20) ? 0 : $urandom_range(FsByteCycles + 8, 1);
      if (r < 50) return 0;
      if (r < 80) return 1;
      if (r < 95) return $urandom_range(4, 2);
      return $urandom_range(20, 5);
    endfunction

    function longint unsigned cycle();
      return cyc_vif.utmi_cycle;
    endfunction

    function void drive_idle();
      vif.data_in = 8'h00;
      vif.rx_valid = 1'b0;
      vif.rx_active = 1'b0;
      vif.rx_error = 1'b0;
      vif.tx_ready = 1'b0;
      vif.line_state = LsSe0;
    endfunction

    function int unsigned rx_start();
      return $urandom_range(rx_start_max, rx_start_min);
    endfunction

    function int unsigned tx_end();
      return $urandom_range(tx_end_max, tx_end_min);
    endfunction

    // LineState from the host's drive, the device's terminations and the traffic.
    function void update_line_state();
      logic [1:0] ls;
      if (vif.tx_valid === 1'b1 && vif.op_mode === 2'b10) ls = LsK;
      else begin
        case (host_line)
          HostSe0: ls = LsSe0;
          HostK:   ls = LsK;
          HostJ:   ls = LsJ;
          default: begin
            if (host_pkt || tx_active) ls = hs ? LsJ : ((cycle() / FsByteCycles) % 2 ? LsK : LsJ);
            else if (vif.term_select === 1'b1) ls = LsJ;  // pull-up: FS idle, chirp J
            else ls = LsSe0;  // HS idle (squelch) or detached
          end
        endcase
      end
      vif.line_state = ls;
    endfunction

    // LineState follows the host's drive while the PHY's clock is stopped (suspend).
    task run_stopped();
      forever begin
        #100ns;
        if (vif.clk_run !== 1'b1) update_line_state();
      end
    endtask

    task run();
      drive_idle();
      fork
        run_stopped();
      join_none
      forever begin
        @(negedge vif.clk);
        update_line_state();
        if (vif.tx_valid === 1'b1 && vif.op_mode === 2'b10) begin
          if (!dev_k) begin
            dev_k = 1'b1;
            dev_k_start = cycle();
          end
          vif.tx_ready = 1'b1;
        end else if (vif.tx_valid === 1'b1) begin
          if (dev_k) begin
            dev_k = 1'b0;
            dev_k_stop = cycle();
            dev_k_count++;
          end
          if (!tx_active) begin
            tx_active = 1'b1;
            tx_cur.bytes.delete();
            tx_cur.start = cycle();
            tx_wait = tx_first_wait();
          end
          if (tx_wait == 0) begin
            // TxReady for the next edge: this DataOut byte is taken there.
            vif.tx_ready = 1'b1;
            tx_cur.bytes.push_back(vif.data_out);
            tx_wait = tx_next_wait();
          end else begin
            vif.tx_ready = 1'b0;
            tx_wait--;
          end
        end else begin
          vif.tx_ready = (tx_ready_mode == "random") ? 1'($urandom) : 1'b0;  // no TxValid: ignored
          if (dev_k) begin
            dev_k = 1'b0;
            dev_k_stop = cycle();
            dev_k_count++;
          end
          if (tx_active) begin
            tx_active   = 1'b0;
            tx_cur.stop = cycle();
            tx_q.push_back(tx_cur);
          end
        end
      end
    endtask

    task wait_cycles(int unsigned n);
      repeat (n) @(negedge vif.clk);
    endtask

    // Sends one host packet. start_delay: cycles from now to RxActive rising (bus gap plus
    // RX-start). err_after >= 0: RxError after that many bytes, packet aborted. Returns the
    // cycle RxActive was driven low.
    task send_packet(bytes_t bytes, int unsigned start_delay, int err_after,
                     output longint unsigned fall_cycle);
      if (start_delay == 0) start_delay = 1;
      repeat (start_delay) @(negedge vif.clk);
      host_pkt = 1'b1;
      vif.rx_active = 1'b1;
      vif.rx_valid = 1'b0;
      for (int i = 0; i < bytes.size(); i++) begin
        if (hs) begin
          @(negedge vif.clk);
          if ($urandom_range(99) < rx_gap_pct) begin
            vif.rx_valid = 1'b0;
            @(negedge vif.clk);
          end
        end else begin
          repeat (FsByteCycles - 1) begin
            @(negedge vif.clk);
            vif.rx_valid = 1'b0;
          end
          @(negedge vif.clk);
        end
        if (err_after == i) begin
          vif.rx_valid = 1'b0;
          vif.rx_error = 1'b1;
          @(negedge vif.clk);
          vif.rx_error = 1'b0;
          break;
        end
        vif.rx_valid = 1'b1;
        vif.data_in = bytes[i];
        last_byte_cycle = cycle();
      end
      if (err_after < 0 || err_after >= bytes.size()) begin
        @(negedge vif.clk);
        vif.rx_valid = 1'b0;
        repeat ($urandom_range(eop_max, eop_min) - 1) @(negedge vif.clk);
      end
      vif.rx_active = 1'b0;
      vif.data_in = 8'h00;
      host_pkt = 1'b0;
      fall_cycle = cycle();
    endtask
  endclass

  typedef class mkv_iso_pipe;

  // ------------------------------------------------------------------------
  // Host: bus ownership, reset and speed detection, SOF, transactions.
  // ------------------------------------------------------------------------
  // Isochronous and microframe helpers:
  //   add_iso(pipe)             serve an mkv_iso_pipe once per microframe, right after its SOF slot
  //   eof_guard = 1             no transaction starts within eof_guard_cycles of the next SOF, and
  //                             SOFs go out on time (needed whenever iso pipes are served)
  //   lose_sofs(n, bad_crc, uf) the next n SOF slots (from the next one of microframe uf when
  //                             uf >= 0) are left out, or sent with a bad CRC5
  //   sof_timebase(1)           SOFs every sof_period of simulated time instead of 7,500 PHY
  //                             cycles (host clock independent of a utmi_clk offset)
  //   uframe_count, slot_frame, slot_uframe, slot_sent: the current SOF slot, the host's
  //                             true frame and microframe numbers
  class mkv_usb_host;
    mkv_utmi_phy phy;
    mkv_usb_observer obs;
    semaphore bus;

    bit hs;
    bit connected;
    logic [6:0] addr;  // address the host uses by default
    bit sof_on;
    logic [10:0] frame;
    int unsigned uframe;
    longint unsigned next_sof;
    int unsigned rsp_timeout = 120;  // cycles without TxValid: no answer
    int unsigned gap_min = 2;  // bus idle between transactions
    int unsigned gap_max = 24;
    // A packet the device acts on (OUT or SETUP data, the host's ACK to IN data) has ended and
    // the transaction is not yet reported to the observer: firmware waits for the report.
    bit acting;

    // statistics
    int unsigned worst_rsp;
    int unsigned rsp_count;
    int unsigned dev_naks;
    int unsigned dev_nyets;
    int unsigned txn_count;
    int unsigned sof_count;
    int unsigned resets;
    bit verbose;

    // microframe scheduling
    bit eof_guard;
    int unsigned eof_guard_cycles = 1400;  // an IN of 1,024 bytes with its handshake or timeout
    bit sof_by_time;
    realtime sof_period = 125us;
    realtime next_sof_t;
    mkv_iso_pipe iso_pipes[$];
    longint unsigned uframe_count;  // SOF slots started
    longint unsigned periodic_count;  // SOF slots whose periodic transactions are done
    logic [10:0] slot_frame;
    int unsigned slot_uframe;
    bit slot_sent;
    longint unsigned slot_cycle;
    realtime slot_time;
    int unsigned lose_left;
    int lose_at_uframe = -1;
    bit lose_bad_crc;
    int unsigned sofs_lost;

    function new(mkv_utmi_phy phy);
      this.phy = phy;
      bus = new(1);
    endfunction

    function void add_iso(mkv_iso_pipe pipe);
      iso_pipes.push_back(pipe);
    endfunction

    function void lose_sofs(int unsigned n, bit bad_crc = 1'b0, int at_uframe = -1);
      lose_left = n;
      lose_bad_crc = bad_crc;
      lose_at_uframe = at_uframe;
    endfunction

    // Switches the SOF time base; the next SOF stays where it was due (cycle-exact).
    function void sof_timebase(bit by_time);
      if (by_time && !sof_by_time) begin
        longint signed left = longint'(next_sof) - longint'(phy.cycle());
        // left < 0: a slot is in progress and advances from its own due time.
        next_sof_t = $realtime + left * (1us / CyclesPerUs);
      end
      sof_by_time = by_time;
    endfunction

    // Takes the bus for a transaction of about `est` cycles; with eof_guard it waits for the
    // next microframe's periodic transactions when the SOF is too close.
    task bus_acquire(int unsigned est);
      forever begin
        longint unsigned seen;
        bus.get(1);
        if (!eof_guard || !sof_on || !hs || next_sof > phy.cycle() + est) return;
        bus.put(1);
        seen = periodic_count;
        while (periodic_count == seen && sof_on) @(negedge phy.vif.clk);
      end
    endtask

    function int unsigned gap();
      return $urandom_range(gap_max, gap_min);
    endfunction

    // A device packet outside a response is a protocol error.
    function void check_quiet(string where);
      if (phy.tx_q.size() != 0 || phy.tx_active) begin
        tb_fail($sformatf(
                "device transmitted without a request (%s), %0d bytes at cycle %0d",
                where,
                phy.tx_q.size() ? phy.tx_q[0].bytes.size() : 0,
                phy.tx_q.size() ? phy.tx_q[0].start : phy.cycle()
                ));
      end
    endfunction

    function bytes_t token_bytes(pid_e pid, logic [10:0] field, inj_e inj);
      bytes_t b;
      logic [15:0] word = {crc5(field), field};
      logic [7:0] pb = pid_byte(pid);
      int unsigned crc_bit = 11 + $urandom_range(4);
      int unsigned pid_bit = 4 + $urandom_range(3);
      if (inj == InjTokCrc) word[crc_bit] = ~word[crc_bit];
      if (inj == InjTokPid) pb[pid_bit] = ~pb[pid_bit];
      b.push_back(pb);
      b.push_back(word[7:0]);
      b.push_back(word[15:8]);
      return b;
    endfunction

    function bytes_t data_bytes(pid_e pid, bytes_t payload, inj_e inj);
      bytes_t b;
      logic [15:0] crc = crc16(payload);
      logic [7:0] pb = pid_byte(pid);
      int unsigned crc_bit = $urandom_range(15);
      int unsigned pid_bit = 4 + $urandom_range(3);
      if (inj == InjDataPid) pb[pid_bit] = ~pb[pid_bit];
      if (inj == InjDataCrc) crc[crc_bit] = ~crc[crc_bit];
      b.push_back(pb);
      foreach (payload[i]) b.push_back(payload[i]);
      b.push_back(crc[7:0]);
      b.push_back(crc[15:8]);
      return b;
    endfunction

    task send_token(mkv_usb_txn t, pid_e pid, int unsigned delay);
      bytes_t b;
      // t.addr becomes the address actually sent.
      if (t.inj == InjWrongAddr) t.addr = t.addr ^ 7'(1 + $urandom_range(126));
      b = token_bytes(pid, {t.ep, t.addr}, t.inj);
      phy.send_packet(b, delay, t.inj == InjTokRxErr ? 1 : -1, t.cycle);
      t.tok_last = phy.last_byte_cycle;
    endtask

    // Waits for the device's answer to the packet whose RxActive fell at fall.
    task wait_rsp(mkv_usb_txn t, longint unsigned fall, output tx_pkt_t pkt);
      t.rsp_got = 1'b0;
      while (phy.tx_q.size() == 0) begin
        if (!phy.tx_active && phy.cycle() - fall > rsp_timeout) return;
        @(negedge phy.vif.clk);
      end
      pkt = phy.tx_q.pop_front();
      t.rsp_got = 1'b1;
      t.rsp_cycles = int'(pkt.start - fall);
      rsp_count++;
      if (t.rsp_cycles > worst_rsp) worst_rsp = t.rsp_cycles;
      t.rsp_ok = 1'b0;
      if (pkt.bytes.size() == 0) return;
      t.rsp_pid = pid_e'(pkt.bytes[0][3:0]);
      if (pkt.bytes[0][7:4] != ~pkt.bytes[0][3:0]) return;
      if (is_data_pid(t.rsp_pid)) begin
        bytes_t payload;
        logic [15:0] crc;
        if (pkt.bytes.size() < 3) return;
        for (int i = 1; i < pkt.bytes.size() - 2; i++) payload.push_back(pkt.bytes[i]);
        crc = {pkt.bytes[pkt.bytes.size()-1], pkt.bytes[pkt.bytes.size()-2]};
        if (crc != crc16(payload)) return;
        t.data   = payload;
        t.rsp_ok = 1'b1;
      end else begin
        t.rsp_ok = (pkt.bytes.size() == 1) &&
            (t.rsp_pid inside {PidAck, PidNak, PidStall, PidNyet});
        if (t.rsp_pid == PidNak) dev_naks++;
        if (t.rsp_pid == PidNyet) dev_nyets++;
      end
    endtask

    function void finish_txn(mkv_usb_txn t);
      txn_count++;
      if (t.rsp_got && !t.rsp_ok) tb_fail($sformatf("malformed device packet: %s", t.str()));
      if (verbose) $display("[%0d] host: %s (%0d cycles)", t.cycle, t.str(), t.rsp_cycles);
      if (obs != null) obs.observe(t);
      acting = 1'b0;
    endfunction

    // Returns once the host has reported every transaction whose decisive packet has ended.
    task wait_reported();
      while (acting) @(negedge phy.vif.clk);
    endtask

    // Bus time for the device to give up waiting on a handshake it will not get.
    task wait_device_timeout(longint unsigned from);
      while (phy.cycle() < from + HsBusTimeout + 16 + 24) @(negedge phy.vif.clk);
    endtask

    // ---------------- transactions (each owns the bus) ----------------
    task txn_in(mkv_usb_txn t);
      tx_pkt_t pkt;
      bus_acquire(eof_guard_cycles);
      check_quiet("before IN");
      t.kind = TxnIn;
      t.data.delete();
      send_token(t, PidIn, gap());
      wait_rsp(t, t.cycle, pkt);
      t.ack_delivered = 1'b0;
      if (t.rsp_got && t.rsp_ok && is_data_pid(t.rsp_pid)) begin
        longint unsigned fall;
        bytes_t ack;
        int unsigned tx_end = phy.tx_end();
        int unsigned rx_start = phy.rx_start();
        ack.push_back(pid_byte(PidAck));
        case (t.host_hs)
          HsAck: begin
            phy.send_packet(ack, tx_end + $urandom_range(20, 1) + rx_start, -1, fall);
            t.ack_delivered = 1'b1;
            acting = 1'b1;
          end
          HsLateOk: begin
            // 768 bit times on the bus: past the 736 minimum, inside the 816 limit.
            phy.send_packet(ack, phy.tx_end_max + 96 + phy.rx_start_max, -1, fall);
            t.ack_delivered = 1'b1;
            acting = 1'b1;
          end
          HsLateTimeout: begin
            phy.send_packet(ack, phy.tx_end_max + 110 + phy.rx_start_max, -1, fall);
          end
          HsCorrupt: begin
            int unsigned bit_idx = 4 + $urandom_range(3);
            ack[0][bit_idx] = ~ack[0][bit_idx];
            phy.send_packet(ack, tx_end + $urandom_range(20, 1) + rx_start, -1, fall);
          end
          default: ;
        endcase
        if (!(t.host_hs inside {HsAck, HsLateOk, HsNone})) wait_device_timeout(pkt.stop);
      end
      bus.put(1);
      finish_txn(t);
    endtask

    // OUT or SETUP: token, data packet (unless InjNoData), handshake.
    task txn_out(mkv_usb_txn t, bit setup = 1'b0);
      tx_pkt_t pkt;
      longint unsigned fall;
      bus_acquire(eof_guard_cycles);
      check_quiet("before OUT");
      t.kind = setup ? TxnSetup : TxnOut;
      send_token(t, setup ? PidSetup : PidOut, gap());
      if (t.inj == InjNoData) begin
        wait_rsp(t, t.cycle, pkt);
        wait_device_timeout(t.cycle);
      end else begin
        bytes_t b = data_bytes(t.data_pid, t.data, t.inj);
        // Inter-packet delay of at least 88 bit times on the bus.
        phy.send_packet(b, $urandom_range(20, 11) + phy.rx_start(),
                        t.inj == InjDataRxErr ? $urandom_range(b.size() - 1) : -1, fall);
        t.data_fall = fall;
        acting = 1'b1;
        wait_rsp(t, fall, pkt);
      end
      bus.put(1);
      finish_txn(t);
    endtask

    task txn_ping(mkv_usb_txn t);
      tx_pkt_t pkt;
      bus_acquire(eof_guard_cycles);
      check_quiet("before PING");
      t.kind = TxnPing;
      send_token(t, PidPing, gap());
      wait_rsp(t, t.cycle, pkt);
      bus.put(1);
      finish_txn(t);
    endtask

    task send_sof(bit bad_crc = 1'b0);
      mkv_usb_txn t = new();
      tx_pkt_t pkt;
      bus.get(1);
      check_quiet("before SOF");
      t.kind = TxnSof;
      t.frame = frame;
      t.uframe = uframe;
      t.inj = bad_crc ? InjTokCrc : InjNone;
      {t.ep, t.addr} = frame;
      send_token(t, PidSof, eof_guard ? 1 : gap());
      begin
        // With eof_guard the next token follows after a bus gap, as a host schedules it; a
        // late device answer still shows in check_quiet.
        int unsigned keep = rsp_timeout;
        if (eof_guard) rsp_timeout = 16;
        wait_rsp(t, t.cycle, pkt);
        rsp_timeout = keep;
      end
      sof_count++;
      bus.put(1);
      if (t.rsp_got) tb_fail($sformatf("device answered SOF %0d", frame));
      if (obs != null) obs.observe(t);
    endtask

    // One microframe (HS) or frame (FS) slot: the SOF, or its loss, then the periodic pipes.
    task sof_slot();
      bit lose = lose_left != 0 && (lose_at_uframe < 0 || lose_at_uframe == int'(uframe));
      slot_frame  = frame;
      slot_uframe = uframe;
      slot_cycle  = phy.cycle();
      slot_time   = $realtime;
      slot_sent   = !lose;
      uframe_count++;
      if (lose) begin
        lose_left--;
        lose_at_uframe = -1;
        sofs_lost++;
        if (verbose)
          $display(
              "[%0d] host: SOF %0d.%0d lost%s",
              phy.cycle(),
              frame,
              uframe,
              lose_bad_crc ? " (bad CRC5)" : ""
          );
      end
      if (lose && !lose_bad_crc) begin
        mkv_usb_txn t = new();
        phy.wait_cycles(24);  // the SOF's bus time, as when it is sent
        t.kind = TxnSof;
        t.frame = frame;
        t.uframe = uframe;
        t.sof_sent = 1'b0;
        if (obs != null) obs.observe(t);
      end else begin
        send_sof(lose);
        if (verbose)
          $display(
              "[%0d] host: SOF %0d.%0d%s",
              slot_cycle,
              slot_frame,
              slot_uframe,
              lose ? " with a bad CRC5" : ""
          );
      end
      if (sof_by_time) begin
        next_sof_t += sof_period;
        next_sof = phy.cycle() + longint'((next_sof_t - $realtime) / (1us / CyclesPerUs));
      end else begin
        next_sof += hs ? HsSofCycles : FsSofCycles;
      end
      if (!hs || ++uframe == 8) begin
        uframe = 0;
        frame++;
      end
      foreach (iso_pipes[i]) iso_pipes[i].service(slot_frame, slot_uframe);
      periodic_count++;
    endtask

    // SOF every microframe (HS) or frame (FS) while sof_on, between transactions.
    task sof_loop();
      forever begin
        if (!sof_on) phy.wait_cycles(64);
        else if (sof_by_time) begin
          while (sof_on && $realtime < next_sof_t) @(negedge phy.vif.clk);
        end else if (phy.cycle() < next_sof) phy.wait_cycles(int'(next_sof - phy.cycle()));
        if (sof_on && (sof_by_time ? $realtime >= next_sof_t : phy.cycle() >= next_sof)) begin
          sof_slot();
        end
      end
    endtask

    // ---------------- suspend and resume ----------------
    // Bus idle: no more SOFs (the device suspends after 3 ms).
    task stop_sof();
      bus.get(1);
      sof_on = 1'b0;
      bus.put(1);
    endtask

    // Resume per USB 2.0 section 7.1.7.7: K for k_us, then a low-speed EOP (SE0 for two
    // low-speed bit times, 1.33 us), then idle at the pre-suspend speed with SOFs again.
    // Timed in simulated time: the PHY's clock is stopped when the K starts.
    task resume(int unsigned k_us);
      bus.get(1);
      phy.host_line = HostK;
      #(1us * k_us);
      phy.host_line = HostSe0;
      #1333ns;
      phy.host_line = HostIdle;
      phy.wait_cycles(10 * CyclesPerUs);
      next_sof = phy.cycle() + 10;
      next_sof_t = $realtime + 10 * (1us / CyclesPerUs);
      sof_on = 1'b1;
      bus.put(1);
    endtask

    // ---------------- attach, reset, speed detection ----------------
    task wait_connect(int unsigned timeout_us);
      longint unsigned deadline = phy.cycle() + longint'(timeout_us) * CyclesPerUs;
      while (!(phy.vif.term_select === 1'b1 && phy.vif.op_mode !== 2'b01)) begin
        if (phy.cycle() > deadline) tb_fail("device did not connect (TermSelect) after RUN");
        @(negedge phy.vif.clk);
      end
      connected = 1'b1;
    endtask

    // Bus reset per USB 2.0 section 7.1.7.5, shortened: SE0 is held only until the device chirp
    // and the host chirp are done. expect_hs: the device must chirp (HS_EN set).
    task bus_reset(bit expect_hs);
      longint unsigned start;
      longint unsigned detect_limit;
      bus.get(1);
      sof_on = 1'b0;
      check_quiet("before bus reset");
      // A high-speed device needs 3 ms of idle plus up to 875 us before it looks at SE0.
      detect_limit = hs ? 4500 * CyclesPerUs : 200 * CyclesPerUs;
      phy.host_line = HostSe0;
      start = phy.cycle();
      if (expect_hs) begin
        int unsigned k_count = phy.dev_k_count;
        int unsigned pairs;
        while (!phy.dev_k) begin
          if (phy.cycle() - start > detect_limit) tb_fail("no device chirp K after bus reset");
          @(negedge phy.vif.clk);
        end
        if (verbose) $display("[%0d] host: device chirp K starts", phy.cycle());
        while (phy.dev_k_count == k_count) begin
          if (phy.cycle() - start > 7500 * CyclesPerUs) tb_fail("device chirp K does not end");
          @(negedge phy.vif.clk);
        end
        if (phy.dev_k_stop - phy.dev_k_start < 1000 * CyclesPerUs) begin
          tb_fail($sformatf(
                  "device chirp K lasted %0d cycles, below 1.0 ms", phy.dev_k_stop - phy.dev_k_start
                  ));
        end
        if (phy.dev_k_stop - start > 7000 * CyclesPerUs) begin
          tb_fail($sformatf(
                  "device chirp K ended %0d us after reset start, past 7.0 ms",
                  (phy.dev_k_stop - start) / CyclesPerUs
                  ));
        end
        if (verbose) $display("[%0d] host: device chirp K ends", phy.cycle());
        // Host chirp K-J pairs, each 40-60 us, starting within 100 us of the device chirp end.
        phy.wait_cycles($urandom_range(30, 5) * CyclesPerUs);
        pairs = $urandom_range(4, 3);
        for (int i = 0; i < pairs; i++) begin
          phy.host_line = HostK;
          phy.wait_cycles($urandom_range(60, 40) * CyclesPerUs);
          phy.host_line = HostJ;
          phy.wait_cycles($urandom_range(60, 40) * CyclesPerUs);
        end
        phy.host_line = HostSe0;
        phy.wait_cycles(50 * CyclesPerUs);
        if (!(phy.vif.xcvr_select === 2'b00 && phy.vif.term_select === 1'b0 &&
              phy.vif.op_mode === 2'b00)) begin
          tb_fail($sformatf(
                  "device not in high-speed mode after the host chirp: XcvrSelect %b TermSelect %b OpMode %b",
                  phy.vif.xcvr_select,
                  phy.vif.term_select,
                  phy.vif.op_mode
                  ));
        end
        hs = 1'b1;
      end else begin
        phy.wait_cycles(detect_limit + 100 * CyclesPerUs);
        if (phy.dev_k) tb_fail("device chirps with HS_EN clear");
        hs = 1'b0;
      end
      phy.hs = hs;
      phy.host_line = HostIdle;
      addr = 7'd0;
      resets++;
      phy.wait_cycles(10 * CyclesPerUs);
      next_sof = phy.cycle() + 10;
      next_sof_t = $realtime + 10 * (1us / CyclesPerUs);
      sof_on = 1'b1;
      bus.put(1);
      if (obs != null) obs.bus_reset_done(hs);
    endtask
  endclass

  // ------------------------------------------------------------------------
  // One endpoint pipe of the host: toggles and the USB 2.0 retry rules (section 8.5).
  // step() runs one transaction, so several pipes can interleave on the bus.
  // ------------------------------------------------------------------------
  class mkv_host_pipe;
    mkv_usb_host host;
    logic [3:0] ep;
    bit dir_in;
    ep_type_e ep_type;
    int unsigned mps;
    bit toggle;
    bit ping_needed;
    bit halted;

    // OUT: packets still to send. IN: expected transfer lengths, bytes received.
    bytes_t out_q[$];
    int in_xfer_q[$];
    localparam int CutXfer = -2;  // in_xfer_q entry of a transfer cut to 0 bytes
    int unsigned in_xfer_bytes;
    bytes_t in_last;
    bytes_t in_data[$];  // accepted packets
    bit dup_owed;  // our ACK of the last new data was lost: the device resends it
    int unsigned in_xfers_done;

    // error injection, percent per step
    int unsigned inj_pct;
    int unsigned lost_ack_pct;  // OUT: act as if the device's ACK was lost
    int unsigned hs_err_pct;  // IN: drop or corrupt the host ACK
    inj_e inj_kinds[$];

    int unsigned naks;
    int unsigned nyets;
    int unsigned timeouts;
    int unsigned consecutive_timeouts;
    int unsigned injected;
    int unsigned lost_acks;
    int unsigned max_timeouts = 3;

    function new(mkv_usb_host host, logic [3:0] ep, bit dir_in, ep_type_e ep_type,
                 int unsigned mps);
      this.host = host;
      this.ep = ep;
      this.dir_in = dir_in;
      this.ep_type = ep_type;
      this.mps = mps;
      inj_kinds.push_back(InjTokCrc);
      inj_kinds.push_back(InjTokPid);
      inj_kinds.push_back(InjTokRxErr);
      inj_kinds.push_back(InjWrongAddr);
      if (!dir_in) begin
        inj_kinds.push_back(InjDataCrc);
        inj_kinds.push_back(InjDataPid);
        inj_kinds.push_back(InjDataRxErr);
        inj_kinds.push_back(InjBabble);
        inj_kinds.push_back(InjNoData);
      end
    endfunction

    function void reset_state();
      toggle = 1'b0;
      dup_owed = 1'b0;
      ping_needed = 1'b0;
      halted = 1'b0;
      consecutive_timeouts = 0;
    endfunction

    // Queues one OUT transfer: MPS packets, the last short, a ZLP when the length is 0 or
    // a multiple of MPS and zlp is set.
    function void queue_out(bytes_t data, bit zlp);
      int unsigned pos = 0;
      do begin
        bytes_t pkt;
        for (int unsigned i = 0; i < mps && pos < data.size(); i++) pkt.push_back(data[pos++]);
        out_q.push_back(pkt);
        if (pkt.size() < mps) return;
      end while (pos < data.size());
      if (zlp) begin
        bytes_t empty;
        out_q.push_back(empty);
      end
    endfunction

    // Queues one expected IN transfer; -1 marks one that ends only on a short packet.
    function void queue_in(int unsigned len, bit zlp);
      if (len == 0 || (zlp && len % mps == 0)) in_xfer_q.push_back(-1);
      else in_xfer_q.push_back(int'(len));
    endfunction

    // The current IN transfer brings only `bytes` (its source failed on the bus).
    function void truncate_in(int unsigned bytes);
      if (in_xfer_q.size() == 0) return;
      in_xfer_q[0] = int'(bytes);
      if (in_xfer_bytes >= bytes) begin
        void'(in_xfer_q.pop_front());
        in_xfer_bytes = 0;
        in_xfers_done++;
        pass_cut();
      end
    endfunction

    // Transfers cut to nothing never appear on the bus: count them done at the front.
    function void pass_cut();
      while (in_xfer_q.size() != 0 && in_xfer_q[0] == CutXfer) begin
        void'(in_xfer_q.pop_front());
        in_xfers_done++;
      end
    endfunction

    // Transfer number `nth` (counted over the pipe's life, as in_xfers_done) brings only
    // `bytes`: the front one if the host is still reading it, or one queued behind it (the
    // host may not have read the packets of an earlier cut transfer yet). A later transfer
    // cut to 0 bytes never appears on the bus and is removed.
    function void truncate_in_nth(int unsigned nth, int unsigned bytes);
      int pos = int'(nth) - int'(in_xfers_done);
      if (pos < 0 || pos >= in_xfer_q.size()) return;
      if (pos == 0) begin
        truncate_in(bytes);
      end else if (bytes == 0) begin
        in_xfer_q[pos] = CutXfer;  // passed over when it reaches the front
      end else begin
        in_xfer_q[pos] = int'(bytes);
      end
    endfunction

    function bit busy();
      return !halted && (dir_in ? (in_xfer_q.size() != 0 || dup_owed) : out_q.size() != 0);
    endfunction

    function mkv_usb_txn new_txn();
      mkv_usb_txn t = new();
      t.addr = host.addr;
      t.ep   = ep;
      return t;
    endfunction

    function void count_timeout(mkv_usb_txn t);
      timeouts++;
      if (++consecutive_timeouts > max_timeouts) begin
        tb_fail($sformatf("no answer %0d times in a row: %s", consecutive_timeouts, t.str()));
      end
    endfunction

    // A transaction with a host fault; the scoreboard expects no answer.
    task inject();
      mkv_usb_txn t = new_txn();
      t.inj = inj_kinds[$urandom_range(inj_kinds.size()-1)];
      injected++;
      if (dir_in) begin
        t.host_hs = HsAck;
        host.txn_in(t);
      end else begin
        t.data_pid = data_pid(toggle);
        t.data = (t.inj == InjBabble) ?
            random_bytes(mps + $urandom_range(8, 1)) : (out_q.size() ? out_q[0] : random_bytes(1));
        host.txn_out(t);
      end
    endtask

    task step();
      mkv_usb_txn t;
      if (!busy()) return;
      if (inj_pct != 0 && $urandom_range(99) < inj_pct) begin
        inject();
        return;
      end
      t = new_txn();
      if (dir_in) step_in(t);
      else step_out(t);
    endtask

    task step_out(mkv_usb_txn t);
      bit use_ping = host.hs && ep_type inside {EpBulk, EpCtrl};
      if (use_ping && ping_needed) begin
        host.txn_ping(t);
        if (!t.rsp_got) count_timeout(t);
        else begin
          consecutive_timeouts = 0;
          if (t.rsp_pid == PidAck) ping_needed = 1'b0;
          else if (t.rsp_pid == PidNak) naks++;
          else if (t.rsp_pid == PidStall) halted = 1'b1;
          else tb_fail($sformatf("PING answered with %s", t.rsp_str()));
        end
        return;
      end
      t.data_pid = data_pid(toggle);
      t.data = out_q[0];
      host.txn_out(t);
      if (!t.rsp_got) begin
        count_timeout(t);
        return;
      end
      consecutive_timeouts = 0;
      case (t.rsp_pid)
        PidAck, PidNyet: begin
          if (t.rsp_pid == PidNyet) nyets++;
          if (lost_ack_pct != 0 && $urandom_range(99) < lost_ack_pct) begin
            lost_acks++;  // resend the same packet with the same toggle
          end else begin
            void'(out_q.pop_front());
            toggle ^= 1'b1;
            if (t.rsp_pid == PidNyet && use_ping) ping_needed = 1'b1;
          end
        end
        PidNak: begin
          naks++;
          if (use_ping) ping_needed = 1'b1;
        end
        PidStall: halted = 1'b1;
        default:  tb_fail($sformatf("OUT answered with %s", t.rsp_str()));
      endcase
    endtask

    task step_in(mkv_usb_txn t);
      t.host_hs = HsAck;
      if (hs_err_pct != 0 && $urandom_range(99) < hs_err_pct) begin
        t.host_hs = $urandom_range(1) ? HsDrop : HsCorrupt;
      end
      host.txn_in(t);
      if (!t.rsp_got) begin
        count_timeout(t);
        return;
      end
      consecutive_timeouts = 0;
      if (is_data_pid(t.rsp_pid)) begin
        if (t.rsp_pid == data_pid(toggle)) begin
          // New data: taken even when the ACK is lost, as a real host does.
          if (dup_owed)
            tb_fail($sformatf("new IN data while the last packet's ACK was lost: %s", t.str()));
          dup_owed = t.host_hs != HsAck;
          toggle ^= 1'b1;
          in_last = t.data;
          in_data.push_back(t.data);
          in_xfer_bytes += t.data.size();
          if (t.data.size() > mps) tb_fail($sformatf("IN packet past MPS %0d: %s", mps, t.str()));
          if (in_xfer_q.size() != 0 &&
              (t.data.size() < mps || (in_xfer_q[0] >= 0 && in_xfer_bytes >= in_xfer_q[0]))) begin
            void'(in_xfer_q.pop_front());
            in_xfer_bytes = 0;
            in_xfers_done++;
            pass_cut();
          end
        end else if (first_diff(t.data, in_last) >= 0) begin
          tb_fail($sformatf(
                  "IN retry with the old toggle carries other data: %s, earlier %s",
                  t.str(),
                  bytes_str(
                      in_last
                  )
                  ));
        end else if (t.host_hs == HsAck) begin
          dup_owed = 1'b0;
        end
      end else if (t.rsp_pid == PidNak) naks++;
      else if (t.rsp_pid == PidStall) halted = 1'b1;
      else tb_fail($sformatf("IN answered with %s", t.rsp_str()));
    endtask
  endclass

  // ------------------------------------------------------------------------
  // Isochronous pipe of the host (USB 2.0 sections 5.6 and 5.9). The host serves it once per
  // microframe, right after the SOF slot (host.add_iso). No handshakes, no retries.
  //   IN:  up to mult IN tokens, stopping after DATA0 or a short packet (section 5.9.2)
  //   OUT: one DATA0 packet from out_q per microframe
  //   skip_pct / skip_next      leave out whole microframes (random percent / the next n)
  //   stop_pct / stop_next      IN: stop after the first packet of a group that has more to
  //                             come (stop_bad_token: with a corrupted IN token, else no token)
  //   in_want                   IN: stop polling once that many bytes have come (-1: no limit)
  //   token_delay_us            first token that long after the SOF slot
  //   rx, in_bytes(), zlps      IN: packets received with their slot, bytes, zero-length DATA0s
  // ------------------------------------------------------------------------
  typedef struct {
    logic [10:0] frame;
    int unsigned uframe;
    int unsigned index;  // packet number within the microframe
    bit sof_lost;  // the microframe's SOF was left out or corrupted
    pid_e pid;
    bytes_t data;
  } iso_rx_t;

  class mkv_iso_pipe;
    mkv_usb_host host;
    logic [3:0] ep;
    bit dir_in;
    int unsigned mps;
    int unsigned mult;
    bit active = 1'b1;
    int unsigned skip_pct;
    int unsigned skip_next;
    int unsigned stop_pct;
    int unsigned stop_next;
    bit stop_bad_token;
    longint in_want = -1;
    int unsigned token_delay_us;
    // results
    iso_rx_t rx[$];
    longint unsigned in_got;
    int unsigned zlps;
    int unsigned uframes;  // microframes served
    int unsigned skipped;
    int unsigned stops;
    bytes_t out_q[$];
    int unsigned out_sent;

    function new(mkv_usb_host host, logic [3:0] ep, bit dir_in, int unsigned mps,
                 int unsigned mult = 1);
      this.host = host;
      this.ep = ep;
      this.dir_in = dir_in;
      this.mps = mps;
      this.mult = (mult == 0) ? 1 : mult;
    endfunction

    function mkv_usb_txn new_txn();
      mkv_usb_txn t = new();
      t.addr = host.addr;
      t.ep = ep;
      t.host_hs = HsNone;
      return t;
    endfunction

    function bit want_more();
      return !dir_in ? out_q.size() != 0 : (in_want < 0 || longint'(in_got) < in_want);
    endfunction

    task service(logic [10:0] frame, int unsigned uframe);
      if (!active || !want_more()) return;
      if (skip_next != 0 || (skip_pct != 0 && $urandom_range(99) < skip_pct)) begin
        if (skip_next != 0) skip_next--;
        skipped++;
        return;
      end
      uframes++;
      if (token_delay_us != 0) host.phy.wait_cycles(token_delay_us * CyclesPerUs);
      if (dir_in) service_in(frame, uframe);
      else service_out();
    endtask

    task service_in(logic [10:0] frame, int unsigned uframe);
      for (int unsigned k = 0; k < mult; k++) begin
        mkv_usb_txn t = new_txn();
        iso_rx_t r;
        if (k != 0 && (stop_next != 0 || (stop_pct != 0 && $urandom_range(99) < stop_pct))) begin
          if (stop_next != 0) stop_next--;
          stops++;
          if (stop_bad_token) begin
            t.inj = InjTokCrc;
            host.txn_in(t);
          end
          return;
        end
        host.txn_in(t);
        // The scoreboard fails a missing or non-data answer.
        if (!t.rsp_got || !t.rsp_ok || !is_data_pid(t.rsp_pid)) return;
        r.frame = frame;
        r.uframe = uframe;
        r.index = k;
        r.sof_lost = !host.slot_sent;
        r.pid = t.rsp_pid;
        r.data = t.data;
        rx.push_back(r);
        in_got += t.data.size();
        if (t.data.size() == 0) zlps++;
        if (t.rsp_pid == PidData0 || t.data.size() < mps || !want_more()) return;
      end
    endtask

    task service_out();
      mkv_usb_txn t = new_txn();
      t.data_pid = PidData0;
      t.data = out_q.pop_front();
      host.txn_out(t);
      out_sent++;
    endtask

    function int unsigned data_pkts();
      int unsigned n = 0;
      foreach (rx[i]) if (rx[i].data.size() != 0) n++;
      return n;
    endfunction

    // Bytes of the IN packets received from index `first` on.
    function bytes_t in_bytes(int unsigned first = 0);
      bytes_t b;
      for (int unsigned i = first; i < rx.size(); i++)
      foreach (rx[i].data[k]) b.push_back(rx[i].data[k]);
      return b;
    endfunction
  endclass

endpackage

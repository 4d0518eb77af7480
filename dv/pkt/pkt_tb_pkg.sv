// Packet-layer bench classes: bit-serial USB CRC5/CRC16 from the USB 2.0 section 8.3.5
// polynomials, a UTMI+ PHY model (receive driver, TxReady, transmit monitor), the pkt_rx
// reference model with its scoreboard, and the turnaround-timer checker.
package pkt_tb_pkg;
  import mkv_pkg::*;

  typedef byte unsigned byte_q_t[$];

  // One ERROR line with the detail, then the verdict line; the run stops.
  function automatic void tb_fail(string msg);
    $display("ERROR @%0t: %s", $time, msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1);
  endfunction

  // ------------------------------------------------------------------------
  // CRCs. Bits go LSB of each byte first; the returned value is in wire order
  // (bit 0 is sent first), so it drops straight into the packet bytes.
  // ------------------------------------------------------------------------
  function automatic logic [4:0] usb_crc5(logic [10:0] field);
    logic [4:0] crc;
    logic feedback;
    crc = '1;
    for (int i = 0; i < 11; i++) begin
      feedback = field[i] ^ crc[4];
      crc = {crc[3:0], 1'b0};
      if (feedback) crc ^= 5'b00101;  // x^5 + x^2 + 1
    end
    crc = ~crc;
    return {crc[0], crc[1], crc[2], crc[3], crc[4]};  // crc[4] goes first
  endfunction

  function automatic logic [15:0] usb_crc16(byte_q_t payload);
    logic [15:0] crc;
    logic [15:0] wire_bits;
    logic feedback;
    crc = '1;
    foreach (payload[k]) begin
      for (int i = 0; i < 8; i++) begin
        feedback = payload[k][i] ^ crc[15];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc ^= 16'h8005;  // x^16 + x^15 + x^2 + 1
      end
    end
    crc = ~crc;
    for (int i = 0; i < 16; i++) wire_bits[i] = crc[15-i];
    return wire_bits;
  endfunction

  function automatic byte unsigned pid_byte(logic [3:0] pid);
    return {~pid, pid};
  endfunction

  function automatic byte_q_t token_bytes(logic [3:0] pid, logic [10:0] field, bit bad_crc);
    logic [4:0] crc;
    byte_q_t bytes;
    crc = usb_crc5(field);
    if (bad_crc) crc ^= 5'(1 << $urandom_range(4, 0));
    bytes.push_back(pid_byte(pid));
    bytes.push_back(field[7:0]);
    bytes.push_back({crc, field[10:8]});
    return bytes;
  endfunction

  function automatic byte_q_t data_bytes(logic [3:0] pid, byte_q_t payload, bit bad_crc);
    logic [15:0] crc;
    byte_q_t bytes;
    crc = usb_crc16(payload);
    if (bad_crc) crc ^= 16'(1 << $urandom_range(15, 0));
    bytes.push_back(pid_byte(pid));
    foreach (payload[k]) bytes.push_back(payload[k]);
    bytes.push_back(crc[7:0]);
    bytes.push_back(crc[15:8]);
    return bytes;
  endfunction

  function automatic byte_q_t random_payload(int len);
    byte_q_t payload;
    for (int k = 0; k < len; k++) payload.push_back(8'($urandom));
    return payload;
  endfunction

  // Payload bytes packed little-endian into buffer words, last word zero padded.
  function automatic void pack_words(byte_q_t payload, ref pbuf_word_t words[$]);
    pbuf_word_t word;
    words = {};
    word  = '0;
    foreach (payload[k]) begin
      word[8*(k%WordBytes)+:8] = payload[k];
      if (k % WordBytes == WordBytes - 1 || k == payload.size() - 1) begin
        words.push_back(word);
        word = '0;
      end
    end
  endfunction

  typedef enum int {
    PidClassToken,
    PidClassData,
    PidClassHandshake,
    PidClassSpecial,    // SPLIT and PRE: hub traffic a device never answers
    PidClassReserved
  } pid_class_e;

  function automatic pid_class_e pid_class(logic [3:0] pid);
    case (pid)
      PidOut, PidIn, PidSof, PidSetup, PidPing: return PidClassToken;
      PidData0, PidData1, PidData2, PidMdata: return PidClassData;
      PidAck, PidNak, PidStall, PidNyet: return PidClassHandshake;
      PidSplit, PidPre: return PidClassSpecial;
      default: return PidClassReserved;
    endcase
  endfunction

  // ------------------------------------------------------------------------
  // One received packet as the PHY presents it.
  // ------------------------------------------------------------------------
  class rx_pkt;
    byte_q_t bytes;
    int err_after = -1;  // RxError after this many bytes; -1: none
    rx_dest_t dest;
    bit fs;  // full speed: sparse RxValid
    int gap_after = 4;  // idle cycles after RxActive falls (>= 4)
    string what;
    // filled in by the driver
    longint unsigned third_byte_cycle;
    bit ended;
  endclass

  typedef enum int {
    TokNever,
    TokOnce,
    TokAny
  } tok_rule_e;

  // What pkt_rx must show for one packet; "known" flags mark the fields the
  // specification fixes for this packet, the rest are not checked.
  class rx_expect;
    rx_pkt           pkt;
    bit              ok_known;
    bit              ok;
    bit              kind_known;
    rx_kind_e        kind;
    bit              pid_known;
    pid_e            pid;
    bit              len_known;
    int              len;
    bit              crc_known;
    bit              err_crc;
    bit              pid_err_known;
    bit              err_pid;
    bit              err_rx;
    bit              babble_known;
    bit              err_babble;
    tok_rule_e       tok_rule;
    token_t          tok;
    bit              is_token_pid;
    // writes
    bit              writes_exact;  // exactly words[], in order from dest.addr
    bit              writes_allowed;  // otherwise: anything inside range_words
    bit              setup_dest;
    pbuf_word_t      words                                                     [$];
    int              range_words;
    int              check_bytes;  // babble: leading bytes that must be right
    byte_q_t         payload;
    // scoreboard state
    int              wr_idx;
    bit              seen_addr[int];
    int              tok_early_cnt;
    bit              done_seen;
    longint unsigned done_cycle;
  endclass

  class pkt_rx_model;
    // The reference: pkt_rx section of the specification, rx_evt_t and rx_dest_t.
    static function rx_expect predict(rx_pkt p);
      rx_expect         e;
      byte_q_t          got;
      logic       [3:0] pid;
      bit               pid_ok;
      pid_class_e       pclass;
      int               n;
      e = new();
      e.pkt = p;
      got = p.bytes;
      if (p.err_after >= 0) got = p.bytes[0:p.err_after-1];
      n = got.size();
      pid = p.bytes[0][3:0];
      pid_ok = (p.bytes[0][7:4] == ~p.bytes[0][3:0]);
      pclass = pid_class(pid);
      e.err_rx = (p.err_after >= 0);
      e.pid_err_known = (pclass != PidClassSpecial) || !pid_ok;
      e.err_pid = !pid_ok || (pclass == PidClassReserved);
      e.pid_known = pid_ok;
      e.pid = pid_e'(pid);
      e.tok_rule = TokNever;
      e.setup_dest = p.dest.setup;
      e.range_words = (int'(p.dest.max_len) + WordBytes - 1) / WordBytes;
      e.is_token_pid = pid_ok && (pclass == PidClassToken);
      // By default a bad packet may have written inside its destination.
      e.writes_allowed = p.dest.wr_en;
      e.ok_known = 1;
      e.ok = 0;
      if (!pid_ok || pclass == PidClassReserved) return e;
      if (pclass == PidClassSpecial) begin
        e.ok_known = 0;
        e.tok_rule = TokAny;
        return e;
      end
      e.kind_known = 1;
      case (pclass)
        PidClassToken: e.kind = RxToken;
        PidClassData: e.kind = RxData;
        default: e.kind = RxHandshake;
      endcase
      if (pclass == PidClassToken) begin
        logic [10:0] field;
        bit first3_good;
        e.writes_allowed = 0;
        e.writes_exact = 1;
        first3_good = 0;
        if (p.bytes.size() >= 3) begin
          field = {p.bytes[2][2:0], p.bytes[1]};
          first3_good = (p.bytes[2][7:3] == usb_crc5(field));
          e.tok = '{pid: pid_e'(pid), addr: field[6:0], endp: field[10:7]};
        end
        if (e.err_rx) begin
          e.tok_rule = (first3_good && n >= 3) ? TokAny : TokNever;
        end else if (n == 3) begin
          e.crc_known = 1;
          e.err_crc = !first3_good;
          e.ok = first3_good;
          e.tok_rule = first3_good ? TokOnce : TokNever;
        end else begin
          e.tok_rule = (n > 3 && first3_good) ? TokAny : TokNever;
        end
        return e;
      end
      if (pclass == PidClassHandshake) begin
        e.writes_allowed = 0;
        e.writes_exact = 1;
        e.ok = !e.err_rx && (n == 1);
        return e;
      end
      // Data packet.
      if (e.err_rx || n < 3) return e;
      begin
        byte_q_t payload;
        logic [15:0] crc;
        bit crc_good;
        int plen;
        plen = n - 3;
        payload = got[1:n-3];
        if (plen == 0) payload = {};
        crc = usb_crc16(payload);
        crc_good = (got[n-2] == crc[7:0]) && (got[n-1] == crc[15:8]);
        e.crc_known = 1;
        e.err_crc = !crc_good;
        e.babble_known = 1;
        e.err_babble = plen > int'(p.dest.max_len);
        e.ok = crc_good && !e.err_babble;
        e.len_known = !e.err_babble;
        e.len = plen;
        e.payload = payload;
        if (!p.dest.wr_en) begin
          e.writes_allowed = 0;
          e.writes_exact   = 1;
        end else if (e.ok) begin
          e.writes_exact = 1;
          pack_words(payload, e.words);
        end else if (e.err_babble) begin
          e.check_bytes = p.dest.max_len;
        end
      end
      return e;
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // PHY receive driver: RxActive, RxValid (every cycle at HS, sparse at FS),
  // DataIn, RxError. Pushes each packet's expectation to the scoreboard.
  // ------------------------------------------------------------------------
  class rx_scoreboard;
    virtual pkt_if   vif;
    rx_expect        open_q          [$];
    int              checked;
    int              n_ok;
    logic            prev_raw_active;
    logic            prev_active_q;
    longint unsigned fall_cycle;
    token_t          last_tok;
    bit              last_tok_valid;

    function new(virtual pkt_if vif);
      this.vif = vif;
    endfunction

    function void add(rx_pkt p);
      open_q.push_back(pkt_rx_model::predict(p));
    endfunction

    function string tag(rx_expect e);
      return $sformatf(
          "rx packet '%s' (%0d bytes, err_after %0d, dest wr_en %0b setup %0b addr 0x%0h max_len %0d)",
          e.pkt.what,
          e.pkt.bytes.size(),
          e.pkt.err_after,
          e.pkt.dest.wr_en,
          e.pkt.dest.setup,
          e.pkt.dest.addr,
          e.pkt.dest.max_len
      );
    endfunction

    function void check_done(rx_expect e, rx_evt_t ev);
      if (e.ok_known && ev.ok !== e.ok)
        tb_fail($sformatf("%s: ok %0b, expected %0b", tag(e), ev.ok, e.ok));
      if (e.kind_known && ev.kind !== e.kind)
        tb_fail($sformatf("%s: kind %s, expected %s", tag(e), ev.kind.name(), e.kind.name()));
      if (e.pid_known && ev.pid !== e.pid)
        tb_fail($sformatf("%s: pid %0h, expected %0h", tag(e), ev.pid, e.pid));
      if (e.len_known && int'(ev.len) != e.len)
        tb_fail($sformatf("%s: len %0d, expected %0d", tag(e), ev.len, e.len));
      if (e.crc_known && ev.err_crc !== e.err_crc)
        tb_fail($sformatf("%s: err_crc %0b, expected %0b", tag(e), ev.err_crc, e.err_crc));
      if (e.pid_err_known && ev.err_pid !== e.err_pid)
        tb_fail($sformatf("%s: err_pid %0b, expected %0b", tag(e), ev.err_pid, e.err_pid));
      if (ev.err_rx !== e.err_rx)
        tb_fail($sformatf("%s: err_rx %0b, expected %0b", tag(e), ev.err_rx, e.err_rx));
      if (e.babble_known && ev.err_babble !== e.err_babble)
        tb_fail($sformatf("%s: err_babble %0b, expected %0b", tag(e), ev.err_babble, e.err_babble));
      if (e.ok_known && e.ok && e.kind == RxToken && ev.tok !== e.tok)
        tb_fail($sformatf("%s: tok %p at done, expected %p", tag(e), ev.tok, e.tok));
      // tok holds the last good token until the next token-PID packet.
      if (e.is_token_pid) begin
        last_tok_valid = e.ok;
        last_tok = e.tok;
      end else if (!e.ok_known) begin
        last_tok_valid = 0;  // SPLIT/PRE may be parsed as a token
      end else if (last_tok_valid && ev.tok !== last_tok) begin
        tb_fail($sformatf("%s: tok changed to %p, last token was %p", tag(e), ev.tok, last_tok));
      end
      if (e.ok) n_ok++;
    endfunction

    function void check_write(rx_expect e, rx_wr_t wr);
      int idx;
      if (!e.writes_exact && !e.writes_allowed)
        tb_fail($sformatf("%s: unexpected write %p", tag(e), wr));
      if (e.setup_dest && !wr.setup)
        tb_fail($sformatf("%s: RAM write to 0x%0h with a SETUP destination", tag(e), wr.addr));
      if (!e.setup_dest && wr.setup)
        tb_fail($sformatf("%s: SETUP word without a SETUP destination", tag(e)));
      if (e.writes_exact) begin
        if (e.wr_idx >= e.words.size())
          tb_fail($sformatf(
                  "%s: write %0d beyond the %0d expected words", tag(e), e.wr_idx, e.words.size()));
        if (!e.setup_dest && wr.addr !== pbuf_addr_t'(e.pkt.dest.addr + e.wr_idx))
          tb_fail($sformatf(
                  "%s: word %0d written to 0x%0h, expected 0x%0h",
                  tag(
                      e
                  ),
                  e.wr_idx,
                  wr.addr,
                  pbuf_addr_t'(e.pkt.dest.addr + e.wr_idx)
                  ));
        if (wr.data !== e.words[e.wr_idx])
          tb_fail($sformatf(
                  "%s: word %0d data %h, expected %h", tag(e), e.wr_idx, wr.data, e.words[e.wr_idx]
                  ));
        e.wr_idx++;
        return;
      end
      idx = e.setup_dest ? e.wr_idx : int'(wr.addr) - int'(e.pkt.dest.addr);
      if (!e.setup_dest && (idx < 0 || idx >= e.range_words || wr.addr[PbufAddrW-1] !=
                            e.pkt.dest.addr[PbufAddrW-1]))
        tb_fail(
            $sformatf(
            "%s: write to 0x%0h outside the destination (%0d words)", tag(e), wr.addr, e.range_words
            ));
      if (e.setup_dest && idx >= 1) tb_fail($sformatf("%s: more than one SETUP word", tag(e)));
      if (e.seen_addr.exists(idx)) tb_fail($sformatf("%s: word %0d written twice", tag(e), idx));
      e.seen_addr[idx] = 1;
      e.wr_idx++;
      for (int b = 0; b < WordBytes; b++) begin
        int k = idx * WordBytes + b;
        if (k < e.check_bytes && k < e.payload.size() && wr.data[8*b+:8] !== e.payload[k])
          tb_fail($sformatf(
                  "%s: byte %0d written as %h, expected %h (bytes past max_len dropped)",
                  tag(
                      e
                  ),
                  k,
                  wr.data[8*b+:8],
                  e.payload[k]
                  ));
      end
    endfunction

    function void finish(rx_expect e);
      if (e.writes_exact && e.wr_idx != e.words.size())
        tb_fail($sformatf("%s: %0d words written, expected %0d", tag(e), e.wr_idx, e.words.size()));
      if (e.tok_rule == TokOnce && e.tok_early_cnt != 1)
        tb_fail($sformatf("%s: tok_early pulsed %0d times, expected once", tag(e), e.tok_early_cnt
                ));
      if (e.tok_rule == TokNever && e.tok_early_cnt != 0)
        tb_fail($sformatf("%s: tok_early pulsed for a bad token", tag(e)));
      checked++;
    endfunction

    task run();
      rx_expect e;
      rx_evt_t  ev;
      rx_wr_t   wr;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          prev_raw_active = 0;
          prev_active_q   = 0;
          continue;
        end
        ev = vif.rx_evt;
        wr = vif.rx_wr;
        // UTMI inputs are registered once.
        if (vif.rx_active_q !== prev_raw_active)
          tb_fail($sformatf(
                  "pkt_rx_active_o %0b is not RxActive of the previous cycle (%0b)",
                  vif.rx_active_q,
                  prev_raw_active
                  ));
        if (prev_active_q && !vif.rx_active_q) fall_cycle = vif.cycle;
        prev_raw_active = vif.rx_active;
        prev_active_q   = vif.rx_active_q;
        // Close packets whose late writes are over.
        while (open_q.size() > 0 && open_q[0].done_seen && vif.cycle > open_q[0].done_cycle + 4) begin
          finish(open_q[0]);
          void'(open_q.pop_front());
        end
        if (ev.tok_early) begin
          e = null;
          foreach (open_q[i])
          if (!open_q[i].done_seen) begin
            e = open_q[i];
            break;
          end
          if (e == null) tb_fail("tok_early without a packet");
          e.tok_early_cnt++;
          if (e.tok_rule == TokOnce) begin
            if (ev.tok !== e.tok)
              tb_fail($sformatf("%s: tok %p at tok_early, expected %p", tag(e), ev.tok, e.tok));
            if (vif.cycle > e.pkt.third_byte_cycle + 3)
              tb_fail($sformatf(
                      "%s: tok_early %0d cycles after the third byte",
                      tag(
                          e
                      ),
                      vif.cycle - e.pkt.third_byte_cycle
                      ));
          end
        end
        if (wr.valid) begin
          e = null;
          foreach (open_q[i])
          if (!open_q[i].done_seen || vif.cycle <= open_q[i].done_cycle + 4) begin
            e = open_q[i];
            break;
          end
          if (e == null) tb_fail($sformatf("write %p without a packet", wr));
          check_write(e, wr);
        end
        if (ev.done) begin
          e = null;
          foreach (open_q[i])
          if (!open_q[i].done_seen) begin
            e = open_q[i];
            break;
          end
          if (e == null || !e.pkt.ended) tb_fail("done without a finished packet");
          if (vif.rx_active_q || vif.cycle > fall_cycle + 1)
            tb_fail(
                $sformatf(
                "%s: done %0d cycles after registered RxActive fell", tag(e), vif.cycle - fall_cycle
                ));
          e.done_seen  = 1;
          e.done_cycle = vif.cycle;
          check_done(e, ev);
        end
        // A finished packet gets its done within a cycle of RxActive falling.
        foreach (open_q[i])
        if (open_q[i].pkt.ended && !open_q[i].done_seen && !vif.rx_active_q &&
              vif.cycle > fall_cycle + 2)
          tb_fail($sformatf("%s: no done", tag(open_q[i])));
      end
    endtask

    function bit idle();
      return open_q.size() == 0;
    endfunction
  endclass

  class utmi_rx_driver;
    virtual pkt_if vif;
    rx_scoreboard  sb;
    int            hs_gap_pct = 3;  // chance of an idle cycle between HS bytes
    int            fs_gap_min = 3;
    int            fs_gap_max = 40;

    function new(virtual pkt_if vif, rx_scoreboard sb);
      this.vif = vif;
      this.sb  = sb;
    endfunction

    task idle_cycle();
      @(posedge vif.clk);
      vif.rx_valid <= 0;
      vif.rx_error <= 0;
      vif.data_in  <= 8'($urandom);  // DataIn is junk without RxValid
    endtask

    task send(rx_pkt p);
      int n;
      n = (p.err_after >= 0) ? p.err_after : p.bytes.size();
      sb.add(p);
      @(posedge vif.clk);
      vif.rx_dest   <= p.dest;
      vif.rx_active <= 1;
      repeat (p.fs ? $urandom_range(8, 2) : $urandom_range(2, 0)) idle_cycle();
      for (int k = 0; k < n; k++) begin
        @(posedge vif.clk);
        vif.rx_valid <= 1;
        vif.data_in  <= p.bytes[k];
        if (k == 2) p.third_byte_cycle = vif.cycle + 1;
        if (p.fs) repeat ($urandom_range(fs_gap_max, fs_gap_min) - 1) idle_cycle();
        else if ($urandom_range(99, 0) < hs_gap_pct) idle_cycle();
      end
      if (p.err_after >= 0) begin
        @(posedge vif.clk);
        vif.rx_valid <= 0;
        vif.rx_error <= 1;  // bit-stuff error or other receive error
      end
      repeat ($urandom_range(3, 1)) idle_cycle();
      @(posedge vif.clk);
      vif.rx_active <= 0;
      vif.rx_valid  <= 0;
      vif.rx_error  <= 0;
      p.ended = 1;
      repeat (p.gap_after) idle_cycle();
    endtask
  endclass

  // ------------------------------------------------------------------------
  // PHY transmit side: TxReady model and transmit monitor with the expected
  // packets (PID, payload from the buffer model, CRC16 computed here).
  // ------------------------------------------------------------------------
  // TxReady pacing of the PHY model (UTMI+ transmit timing): sync holds TxReady low for
  // the SYNC time; first has it high already on the first TxValid cycle; random draws
  // TxReady on every cycle (any run of low cycles, the first and last byte included);
  // mix picks one of the three for each packet.
  typedef enum int {
    TxReadySync,
    TxReadyFirst,
    TxReadyRandom,
    TxReadyMix
  } tx_ready_mode_e;

  function automatic tx_ready_mode_e tx_ready_mode_from_arg(string arg);
    case (arg)
      "sync": return TxReadySync;
      "first": return TxReadyFirst;
      "random": return TxReadyRandom;
      "mix": return TxReadyMix;
      default: tb_fail($sformatf("+txready=%s: expected sync, first, random or mix", arg));
    endcase
    return TxReadySync;
  endfunction

  class tx_expect;
    byte_q_t         bytes;
    longint unsigned req_cycle;
    string           what;
  endclass

  class utmi_tx_phy;
    virtual pkt_if vif;
    tx_expect exp_q[$];
    tx_expect cur;
    byte_q_t got;
    // TxReady: first ready first_min..first_max cycles after TxValid rises, then
    // at HS ready_pct percent of cycles, at FS one ready every fs_gap cycles.
    bit fs;
    int ready_pct = 100;
    int first_min = 3;
    int first_max = 8;
    int fs_gap_min = 4;
    int fs_gap_max = 40;
    tx_ready_mode_e mode = TxReadySync;
    tx_ready_mode_e pkt_mode = TxReadySync;  // this packet's (mix: drawn)
    int first_ready_pkts;  // packets with TxReady on the first TxValid cycle
    int stalled_pkts;  // packets with TxReady low on some later byte
    int last_byte_stalls;  // low TxReady cycles on a packet's last byte
    bit stalled;
    bit first_ready;
    bit k_mode;
    int packets;
    longint unsigned rx_fall_cycle;
    longint unsigned end_cycle;
    bit in_packet;
    bit done_due;
    bit busy_due;
    int ready_wait;
    logic prev_valid;
    logic prev_ready;
    logic [7:0] prev_data;
    logic prev_active_q;
    int gap_min_seen = 1000;
    longint unsigned k_end_cycle;

    function new(virtual pkt_if vif);
      this.vif = vif;
    endfunction

    // Called when a request has been taken on the sample at req_cycle.
    function void add(tx_req_t req, longint unsigned req_cycle);
      tx_expect e = new();
      byte_q_t  payload;
      e.req_cycle = req_cycle;
      e.bytes.push_back(pid_byte(req.pid));
      if (req.data) begin
        for (int k = 0; k < int'(req.len); k++)
        payload.push_back(vif.mem[pbuf_addr_t'(req.addr+k/WordBytes)][8*(k%WordBytes)+:8]);
        e.bytes = data_bytes(req.pid, payload, 0);
      end
      e.what =
          $sformatf("tx pid %0h data %0b addr 0x%0h len %0d", req.pid, req.data, req.addr, req.len);
      exp_q.push_back(e);
      busy_due = 1;
    endfunction

    // A run of low TxReady cycles: mostly short bit-stuff stalls, some long ones.
    function int random_stall();
      int r = $urandom_range(99, 0);
      if (r < 40) return 0;
      if (r < 70) return 1;
      if (r < 85) return $urandom_range(4, 2);
      if (r < 95) return $urandom_range(15, 5);
      return $urandom_range(60, 16);
    endfunction

    function void next_ready_wait(bit first);
      if (pkt_mode == TxReadyRandom)
        ready_wait = fs ? $urandom_range(fs_gap_max, 0) : random_stall();
      else if (first) ready_wait = $urandom_range(first_max, first_min);
      else if (fs) ready_wait = $urandom_range(fs_gap_max, fs_gap_min) - 1;
      else ready_wait = 0;
    endfunction

    // Mode of the next packet; drawn while the bus is idle, as TxReady before TxValid
    // depends on it.
    function void pick_pkt_mode();
      pkt_mode = mode;
      if (mode == TxReadyMix) pkt_mode = tx_ready_mode_e'($urandom_range(2, 0));
    endfunction

    // TxReady while TxValid is low: a PHY may already hold it high (first) or anything.
    function logic idle_ready();
      case (pkt_mode)
        TxReadyFirst: return 1;
        TxReadyRandom: return 1'($urandom);
        default: return 0;
      endcase
    endfunction

    function void set_mode(tx_ready_mode_e m);
      mode = m;
      if (!in_packet) pick_pkt_mode();
    endfunction

    task run();
      logic ready_next;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          prev_valid = 0;
          prev_ready = 0;
          prev_active_q = 0;
          vif.tx_ready <= 0;
          continue;
        end
        if (prev_active_q && !vif.rx_active_q) rx_fall_cycle = vif.cycle;
        prev_active_q = vif.rx_active_q;
        // DataOut is held while TxValid is high and TxReady low.
        if (prev_valid && !prev_ready && vif.tx_valid && vif.data_out !== prev_data)
          tb_fail($sformatf(
                  "DataOut changed from %h to %h while TxReady was low", prev_data, vif.data_out));
        if (k_mode) begin
          // drive K: checked by drive_k(); nothing is a packet here
        end else if (vif.tx_valid && !in_packet) begin
          if (exp_q.size() == 0) tb_fail("TxValid without a request");
          cur = exp_q[0];
          if (vif.rx_active_q) tb_fail($sformatf("%s: TxValid while receiving", cur.what));
          if (vif.cycle < rx_fall_cycle + 2 && !vif.rx_active_q)
            tb_fail($sformatf(
                    "%s: TxValid %0d cycle(s) after registered RxActive fell (min 2)",
                    cur.what,
                    vif.cycle - rx_fall_cycle
                    ));
          if (vif.cycle > cur.req_cycle + 2 && vif.cycle > rx_fall_cycle + 3)
            tb_fail($sformatf(
                    "%s: TxValid %0d cycles after the request", cur.what, vif.cycle - cur.req_cycle
                    ));
          if (vif.cycle - rx_fall_cycle < gap_min_seen) gap_min_seen = vif.cycle - rx_fall_cycle;
          in_packet = 1;
          got = {};
          stalled = 0;
          first_ready = vif.tx_ready;
          if (vif.tx_ready) first_ready_pkts++;
          // With TxReady already high the PID goes on this edge (the wait is drawn below).
          if (!vif.tx_ready) next_ready_wait(1);
        end
        if (!k_mode && in_packet && vif.tx_valid && vif.tx_ready) got.push_back(vif.data_out);
        if (!k_mode && in_packet && !vif.tx_valid) begin
          in_packet = 0;
          void'(exp_q.pop_front());
          if (got != cur.bytes) begin
            int first_diff = 0;
            while (first_diff < got.size() && first_diff < cur.bytes.size() &&
                   got[first_diff] == cur.bytes[first_diff])
            first_diff++;
            $display("got      %p", got);
            $display("expected %p", cur.bytes);
            tb_fail($sformatf(
                    "%s: %0d bytes sent, %0d expected, first difference at byte %0d (TxReady %s, %s pacing)",
                    cur.what,
                    got.size(),
                    cur.bytes.size(),
                    first_diff,
                    first_ready ? "high on the first TxValid cycle" : "low on the first TxValid cycle",
                    pkt_mode.name()
                    ));
          end
          packets++;
          if (stalled) stalled_pkts++;
          pick_pkt_mode();
          busy_due  = exp_q.size() > 0;
          done_due  = 1;
          end_cycle = vif.cycle;
        end
        if (k_mode || vif.cycle <= k_end_cycle + 2) begin
          // drive K is no request: done and busy are not checked around it
        end else if (vif.tx_done) begin
          if (!done_due) tb_fail("pkt_prot_tx_done_o without a finished packet");
          done_due = 0;
        end else if (done_due && vif.cycle > end_cycle + 1) begin
          tb_fail("no pkt_prot_tx_done_o when TxValid fell");
        end
        if (busy_due && exp_q.size() > 0 && vif.cycle > exp_q[0].req_cycle &&
            (vif.tx_valid || !in_packet) && !vif.tx_busy)
          tb_fail("pkt_prot_tx_busy_o low between the request and TxValid falling");
        if (!busy_due && !done_due && !k_mode && vif.tx_busy && vif.cycle > end_cycle + 1)
          tb_fail("pkt_prot_tx_busy_o high with no request");
        prev_valid = vif.tx_valid;
        prev_ready = vif.tx_ready;
        prev_data  = vif.data_out;
        // TxReady for the next cycle.
        ready_next = idle_ready();
        if (!k_mode && in_packet && vif.tx_valid) begin
          if (vif.tx_ready) next_ready_wait(0);
          if (ready_wait > 0) begin
            ready_wait--;
            ready_next = 0;
          end else if (pkt_mode == TxReadyRandom || fs) begin
            ready_next = 1;
          end else begin
            ready_next = $urandom_range(99, 0) < ready_pct;
          end
          if (!ready_next && got.size() > 0) stalled = 1;
          if (!ready_next && got.size() + 1 == cur.bytes.size()) last_byte_stalls++;
        end
        vif.tx_ready <= ready_next;
      end
    endtask

    // Drive K for the given cycles while no packet is in progress.
    task drive_k(int cycles);
      longint unsigned start;
      @(posedge vif.clk);  // the monitor takes the last packet's done first
      k_mode = 1;
      vif.drive_k <= 1;
      start = vif.cycle;
      repeat (cycles) begin
        @(posedge vif.clk);
        if (vif.cycle >= start + 3 && (vif.tx_valid !== 1 || vif.data_out !== 8'h00))
          tb_fail($sformatf(
                  "drive K: TxValid %0b DataOut %h, expected 1 and 00", vif.tx_valid, vif.data_out
                  ));
      end
      vif.drive_k <= 0;
      start = vif.cycle;
      while (vif.tx_valid !== 0) begin
        @(posedge vif.clk);
        if (vif.cycle > start + 3) tb_fail("TxValid still high after drive K ended");
      end
      @(posedge vif.clk);
      prev_valid  = 0;
      k_mode      = 0;
      k_end_cycle = vif.cycle;
    endtask
  endclass

  // Request side of pkt_tx (what prot does): hold valid until taken, wait for done.
  class tx_requester;
    virtual pkt_if vif;
    utmi_tx_phy    phy;

    function new(virtual pkt_if vif, utmi_tx_phy phy);
      this.vif = vif;
      this.phy = phy;
    endfunction

    task send(tx_req_t req, int delay = 0);
      req.valid = 1;
      repeat (delay) @(posedge vif.clk);
      vif.tx_req <= req;
      forever begin
        @(posedge vif.clk);
        if (vif.tx_req.valid && !vif.tx_busy) break;
      end
      phy.add(req, vif.cycle);
      vif.tx_req <= '0;
      // wait for the end of the packet
      forever begin
        @(posedge vif.clk);
        if (vif.tx_done) break;
      end
    endtask
  endclass

  // ------------------------------------------------------------------------
  // Turnaround timer: wait pulse starts it, registered RxActive rising stops
  // it, else a timeout pulse after HsTimeout or FsTimeout cycles (+/-1).
  // ------------------------------------------------------------------------
  class timer_checker;
    virtual pkt_if   vif;
    int              hs_cycles;
    int              fs_cycles;
    bit              armed;
    longint unsigned start;
    int              limit;
    logic            prev_active_q;
    int              expiries;
    int              stops;
    int              last_count;
    bit              grace;

    function new(virtual pkt_if vif, int hs_cycles, int fs_cycles);
      this.vif = vif;
      this.hs_cycles = hs_cycles;
      this.fs_cycles = fs_cycles;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          armed = 0;
          prev_active_q = 0;
          continue;
        end
        if (vif.timeout && !armed && grace && vif.cycle <= start + limit + 1) begin
          armed = 1;  // RxActive rose inside the +/-1 window: expiry allowed
        end
        if (vif.timeout) begin
          if (!armed) tb_fail("turnaround timeout without a running timer");
          if (vif.cycle < start + limit - 1 || vif.cycle > start + limit + 1)
            tb_fail($sformatf(
                    "turnaround timeout after %0d cycles, expected %0d", vif.cycle - start, limit));
          last_count = vif.cycle - start;
          expiries++;
          armed = 0;
        end
        if (armed && !prev_active_q && vif.rx_active_q) begin
          // a rise inside the +/-1 window may stop it or not
          armed = 0;
          if (vif.cycle < start + limit - 1) stops++;
          else grace = 1;
        end
        if (armed && vif.cycle > start + limit + 1)
          tb_fail($sformatf("no turnaround timeout %0d cycles after the start", vif.cycle - start));
        if (vif.wait_start) begin
          armed = 1;
          grace = 0;
          start = vif.cycle;
          limit = vif.hs ? hs_cycles : fs_cycles;
        end
        prev_active_q = vif.rx_active_q;
      end
    endtask
  endclass

endpackage

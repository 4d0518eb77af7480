// Transaction-level reference model of mkv_usbdev (ring, toggle, stall, buffer and transfer
// state, written from doc/spec.rst) and the scoreboard that checks every host transaction,
// every transfer end and the final memory image against it.
package mkv_tlm_pkg;
  import mkv_pkg::*;
  import mkv_tb_util_pkg::*;
  import mkv_usb_host_pkg::*;
  import mkv_fw_pkg::*;
  import mkv_obi_pkg::*;
  import mkv_reg_map_pkg::*;

  // Crossing bounds of doc/spec.rst ("Crossing bounds"), as sys_clk cycles plus utmi_clk
  // cycles, each clock's worst phase included. A device answer that the state after a bound
  // rules out is an error; inside the window either answer is legal and is counted.
  localparam int unsigned StatusWordSys = 5;  // one in_status or cmd word, sys -> utmi
  localparam int unsigned StatusWordUtmi = 4;
  localparam int unsigned OutWordSys = 4;  // one out_status word, utmi -> sys
  localparam int unsigned OutWordUtmi = 5;
  localparam int unsigned InReadySys = 9;  // X: IN sendable after the job's last read response
  localparam int unsigned InReadyUtmi = 9;
  localparam int unsigned ZeroJobSys = 5;  // job without OBI traffic: free buffer seen, pick
  localparam int unsigned OutFreeSys = 3;  // Y: OUT buffer free after its last write response
  localparam int unsigned OutFreeUtmi = 5;
  localparam int unsigned OutCommitSys = 4;  // OUT commit in flight after the data packet
  localparam int unsigned OutCommitUtmi = 8;
  localparam int unsigned UnlockSys = 26;  // Z: EP0 unlock after the acknowledge write
  localparam int unsigned UnlockUtmi = 21;
  localparam int unsigned ResponseLimit = 8;  // RxActive falling to TxValid, utmi cycles

  // utmi cycles covering `sys` sys_clk cycles (400 against 60 MHz) plus `utmi` cycles, with
  // one cycle for the stamp of a sys-side event.
  function automatic longint unsigned bound_cycles(int unsigned sys, int unsigned utmi);
    return longint'((sys * 3 + 19) / 20) + utmi + 1;
  endfunction

  // One response on the DMA port as the OBI memory drove it.
  typedef struct {
    longint unsigned seq;    // responses counted from the start
    longint unsigned cycle;  // utmi cycle stamp
    bit              we;
    bit              err;
  } obi_rsp_t;

  // IN packet of a ring, beside the payload in mkv_ring_m.pkts.
  typedef struct {
    bit              zlp;
    longint unsigned first_word;  // word addresses of the first and the last byte
    longint unsigned last_word;
    int unsigned     pos;  // packet number in its transfer
    longint unsigned arm_cycle;  // when the model heard of its transfer's ARM
    longint unsigned ready_seq;  // response that completed its reads; 0 not seen yet
    longint unsigned ready_cycle;
    bit              ready_err;
  } in_pkt_t;

  // OUT packet the device accepted, while its buffer may be held.
  typedef struct {
    longint unsigned data_end;  // RxActive falling on the data packet
    bit              consumed;  // a transfer took it: dma writes it, then releases
    int unsigned     xfer;
    int unsigned     index;  // packet number in that transfer
    bit              zero_write;  // nothing to write (ZLP, or no room): released without OBI
    longint unsigned first_word;
    longint unsigned last_word;
    longint unsigned start;  // earliest job start (zero_write)
    longint unsigned rel_seq;  // write response that completed it; 0 not seen yet
    longint unsigned rel_cycle;
    bit              rel_err;
  } out_buf_t;

  // Response time of each class of answer (RxActive falling to TxValid).
  typedef enum int {
    RspInData,
    RspInNak,
    RspInStall,
    RspIsoZlp,
    RspOutAck,
    RspOutNyet,
    RspOutNak,
    RspOutStall,
    RspPingAck,
    RspPingNak,
    RspPingStall,
    RspSetupAck,
    RspClasses
  } rsp_class_e;

  localparam string RspClassName[RspClasses] = '{
      "in_data",
      "in_nak",
      "in_stall",
      "iso_zlp",
      "out_ack",
      "out_nyet",
      "out_nak",
      "out_stall",
      "ping_ack",
      "ping_nak",
      "ping_stall",
      "setup_ack"
  };

  // A SETUP the host saw ACKed: its bytes and the end of its data packet.
  typedef struct {
    bit [63:0]       data;
    longint unsigned data_end;
    longint unsigned grants;  // DMA transactions granted or requested by then
  } setup_rec_t;

  // utmi cycles after a lost SOF's slot within which the device may not yet have predicted
  // the new microframe (host SOF jitter plus both clock tolerances, with room).
  localparam int unsigned IsoLostSofCycles = 180;

  // An iso OUT packet the device may have taken: must = a buffer was surely free.
  typedef struct {
    bytes_t          data;
    bit              must;
    longint unsigned cycle;
    longint unsigned data_end;
  } iso_out_pkt_t;

  typedef struct {
    longint unsigned addr;
    logic [7:0]      old;
  } mem_write_t;

  // Predicted end of one transfer.
  typedef struct {
    int unsigned bytes;
    bit          short_pkt;  // ended by a packet shorter than MPS with room left
    bit          overrun;
    bit          bytes_any;  // iso IN with dropped packets: bytes done not predicted
  } xfer_end_t;

  class mkv_ring_m;
    int unsigned ring;
    bit dir_in;
    bit enabled;
    ep_type_e ep_type = EpCtrl;
    int unsigned mps = 64;
    bit stall;
    bit toggle;
    bit cfg_refused;
    // transfer
    bit busy;
    bit armed_once;
    bit arm_err;  // an ARM was ignored
    longint unsigned addr;
    int unsigned len;
    bit zlp;
    int unsigned xfers;
    xfer_end_t end_q[$];  // finished on the bus, DONE still to be seen by firmware
    xfer_end_t end_opt_q[$];  // same, from before a bus reset: DONE or ABORTED
    // IN: packets of the transfer not yet ACKed; packets of an aborted transfer
    bytes_t pkts[$];
    in_pkt_t pinfo[$];  // one per pkts entry
    bytes_t stale[$];
    longint unsigned seq_floor;  // DMA responses up to this one belong to earlier packets
    longint unsigned prev_ready;  // data-complete cycle of the last packet that left pkts
    longint unsigned ack_hist[$];  // ACK cycles of the last two packets that left pkts
    int unsigned pkts_total;  // packets of the current transfer
    int unsigned carry;  // leading packets of pkts left from a transfer halted by err
    // OUT: packets the current transfer took, and their byte offsets in it
    bytes_t xfer_pkts[$];
    int unsigned xfer_offs[$];
    // OUT: accepted packets no transfer takes; writes of the current transfer
    bytes_t held[$];
    int unsigned written;
    mem_write_t cur_writes[$];
    out_buf_t obuf[$];  // accepted packets whose buffer may be held, oldest first
    longint unsigned last_commit_end;  // data end of the latest packet committed
    // statistics
    int unsigned data_pkts;
    int unsigned naks;
    int unsigned stale_drops;
    // isochronous: PID and microframe group of each packet in pkts (IN), the group partly
    // sent in the current microframe, underrun events since firmware last cleared the flag
    int unsigned mult = 1;
    pid_e iso_pid[$];
    int unsigned iso_grp[$];
    int unsigned grp_next;
    int open_grp = -1;
    bytes_t iso_xfer[$];  // every packet of the current transfer, for failure messages
    bit xfer_dropped;
    int unsigned underrun_events;
    int unsigned iso_zlps;  // zero-length DATA0 for lack of data
    int unsigned iso_drops;  // packets of a group dropped at a microframe boundary
    int unsigned iso_uframe_pkts;  // data packets sent in the current microframe
    bit iso_uframe_end;  // hi-bw: DATA0 or mult packets sent in this microframe
    bit iso_prev_end;  // the same for the microframe before
    bit underrun_maybe;  // a zero-length DATA0 that may or may not flag underrun
    // iso OUT: packets the device may hold or have written, in bus order
    iso_out_pkt_t iso_cand[$];
    bytes_t iso_hist[$];  // every good iso OUT packet, for failure messages
    bit [31:0] iso_done_q[$];  // DONE seen, waiting for the host's view of the last packet
    bit iso_arm_wait;  // ARM written while that DONE waits: taken after it
    bit [31:0] iso_arm_addr;
    int unsigned iso_arm_len;
    longint unsigned iso_arm_at;
    longint unsigned arm_cycle;
    int unsigned iso_must;
    int unsigned iso_maybe;
    int unsigned iso_must_drop;
    int unsigned iso_taken;
    int unsigned iso_skipped;

    function new(bit dir_in, int unsigned ring);
      this.dir_in = dir_in;
      this.ring   = ring;
    endfunction

    function string name();
      return $sformatf("%s ring %0d", dir_in ? "IN" : "OUT", ring);
    endfunction

    // Keeps the iso PID and group queues in step with pkts after packets were cut from its end.
    function void iso_trim();
      while (iso_pid.size() > pkts.size()) void'(iso_pid.pop_back());
      while (iso_grp.size() > pkts.size()) void'(iso_grp.pop_back());
    endfunction

    function void iso_clear();
      iso_pid.delete();
      iso_grp.delete();
      open_grp = -1;
      iso_cand.delete();
      iso_done_q.delete();
      iso_arm_wait   = 1'b0;
      iso_uframe_end = 1'b0;
    endfunction
  endclass

  // Isochronous rings (set up with env.setup_iso_ring, driven by mkv_iso_pipe):
  //   IN is checked packet by packet (data, PID of its microframe group; a zero-length DATA0
  //   is an underrun and always allowed); OUT buffers are followed through the DMA port's
  //   write responses as they come, and the memory is matched at DONE.
  //   iso_underruns(ring) / iso_underrun_maybe(ring) / iso_underrun_clear(ring): underrun
  //   events since the last clear, to compare with UNDERRUN[ring] before clearing both
  //   in_r[n].iso_zlps, iso_drops: zero-length DATA0s for lack of data, group packets dropped
  //   out_r[n].iso_must, iso_maybe, iso_must_drop, iso_taken: iso OUT packets by what the
  //   model knew of the buffers when each came, and how many a DONE showed taken
  class mkv_scoreboard;
    int unsigned num_in;
    int unsigned num_out;
    int unsigned tx_words;
    int unsigned rx_words;
    bit composite;
    mkv_obi_mem mem;
    virtual mkv_irq_if cyc_vif;

    mkv_ring_m in_r[MaxRings];
    mkv_ring_m out_r[MaxRings];
    logic [6:0] dev_addr;
    logic [6:0] pending_addr;
    bit pending_valid;
    bit hs;
    mkv_usb_host host;  // for the firmware's wait on the host's reports
    // EP0 lock: the newest SETUP, and the acknowledge write that names its tag
    bit ep0_locked;
    bit unlock_sent;  // that acknowledge was accepted
    bit ack_seen;  // an acknowledge write names the newest SETUP
    longint unsigned ack_issue;
    longint unsigned ack_done;
    longint unsigned ack_grants;  // DMA transactions granted (or requested) by then
    // SETUPs the host saw ACKed, numbered from 1 (setups is the newest); SETUP n has the tag
    // (tag_base + n) mod 16 once the model has seen a tag it can place (-1: not yet)
    setup_rec_t setup_hist[$];
    int unsigned setups;
    int tag_base = -1;
    bit [15:0] tag_bases = '1;  // bases the reads so far allow
    longint unsigned last_reset_cycle;
    longint unsigned last_out_commit;  // data end of the latest OUT or SETUP commit, any ring
    // DMA port: responses by word address, every response's cycle, grants, and the latest
    // utmi cycle with a request or a transaction outstanding
    obi_rsp_t rsp_hist[longint unsigned][$];
    longint unsigned rsp_cycles[$];
    longint unsigned rsp_seq;
    longint unsigned grant_seq;
    longint unsigned dma_last_busy;
    // answers inside a crossing window (either was legal), and how late a legal NAK came
    int unsigned win_in_nak;
    int unsigned win_out_nak;
    int unsigned win_out_nyet;
    int unsigned win_ep0_nak;
    longint unsigned in_nak_latest;  // utmi cycles from the last read response to a NAK
    longint unsigned ep0_nak_latest;  // utmi cycles from the acknowledge to a locked NAK
    longint unsigned out_nak_latest;  // utmi cycles from the last write response to a NAK
    // response time per answer class
    int unsigned rsp_count[RspClasses];
    int unsigned rsp_worst[RspClasses];

    logic [7:0] exp_mem[longint unsigned];
    logic [7:0] alt_mem[longint unsigned];

    // NAK policy: tests that require data to be ready set these.
    bit no_in_nak;
    bit no_out_nak;
    int unsigned txns;
    int unsigned silent_ok;  // transactions rightly not answered
    int unsigned xfer_ends;
    longint unsigned lost_sof_cycle;  // slot of the last lost SOF
    bit verbose;

    function void note(mkv_ring_m r, string msg);
      if (verbose) $display("[%0d] model %s: %s", now(), r.name(), msg);
    endfunction

    function new(int unsigned num_in, int unsigned num_out, int unsigned tx_words,
                 int unsigned rx_words, bit composite, mkv_obi_mem mem, virtual mkv_irq_if cyc_vif);
      this.num_in = num_in;
      this.num_out = num_out;
      this.tx_words = tx_words;
      this.rx_words = rx_words;
      this.composite = composite;
      this.mem = mem;
      this.cyc_vif = cyc_vif;
      for (int unsigned n = 0; n < MaxRings; n++) begin
        in_r[n]  = new(1'b1, n);
        out_r[n] = new(1'b0, n);
      end
    endfunction

    function longint unsigned now();
      return cyc_vif.utmi_cycle;
    endfunction

    function mkv_ring_m ring_of(bit dir_in, int unsigned ring);
      return dir_in ? in_r[ring] : out_r[ring];
    endfunction

    // ---------------- DMA port monitor (OBI memory hooks) ----------------
    function void on_dma_request();
      grant_seq++;
    endfunction

    function void on_dma_response(longint unsigned addr, bit we, bit err);
      obi_rsp_t e;
      e.seq = ++rsp_seq;
      e.cycle = now();
      e.we = we;
      e.err = err;
      rsp_hist[addr&~64'd3].push_back(e);
      rsp_cycles.push_back(e.cycle);
    endfunction

    // First response to `word` of the given kind after response number `floor`.
    function bit find_rsp(longint unsigned word, bit we, longint unsigned floor,
                          output obi_rsp_t e);
      if (!rsp_hist.exists(word)) return 1'b0;
      foreach (rsp_hist[word][i]) begin
        if (rsp_hist[word][i].seq > floor && rsp_hist[word][i].we == we) begin
          e = rsp_hist[word][i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // The job of one packet covers words first..last: an err on any of them means no commit
    // (IN) or no release (OUT), even when later responses of the job still come.
    function bit job_err(longint unsigned first, longint unsigned last, bit we,
                         longint unsigned floor);
      for (longint unsigned w = first; w <= last; w += 4) begin
        obi_rsp_t e;
        if (find_rsp(w, we, floor, e) && e.err) return 1'b1;
      end
      return 1'b0;
    endfunction

    // in_status words that may queue ahead of a commit of IN ring `ring`: one per other IN
    // ring with work, EP0 after a SETUP (its flush). The flush markers of a bus reset are
    // sent within microseconds of it; the host's reset signalling lasts longer.
    function int unsigned in_words_ahead(int unsigned ring, longint unsigned at);
      int unsigned k = 0;
      for (int unsigned n = 0; n <= num_in; n++) begin
        mkv_ring_m o = in_r[n];
        if (n == ring) continue;
        if (o.busy || o.pkts.size() != 0 || o.stale.size() != 0) k++;
        else if (n == 0 && setups != 0 && at < setup_hist[setups-1].data_end + 5000) k++;
      end
      return k;
    endfunction

    // ---------------- IN: when a packet can be sent ----------------
    function void in_sync(mkv_ring_m r);
      while (r.pinfo.size() > r.pkts.size()) void'(r.pinfo.pop_back());
    endfunction

    function void in_pop(mkv_ring_m r, bit acked);
      in_pkt_t p;
      void'(r.pkts.pop_front());
      if (r.pinfo.size() == 0) return;
      p = r.pinfo.pop_front();
      if (p.ready_seq > r.seq_floor) r.seq_floor = p.ready_seq;
      r.prev_ready = p.zlp ? now() : p.ready_cycle;
      if (acked) begin
        r.ack_hist.push_back(now());
        if (r.ack_hist.size() > 2) void'(r.ack_hist.pop_front());
      end
    endfunction

    // Matches each queued packet with the read response of its last word, in ring order.
    function void in_ready(mkv_ring_m r);
      longint unsigned floor = r.seq_floor;
      in_sync(r);
      foreach (r.pinfo[i]) begin
        obi_rsp_t e;
        if (r.pinfo[i].zlp) continue;
        if (r.pinfo[i].ready_seq == 0) begin
          if (!find_rsp(r.pinfo[i].last_word, 1'b0, floor, e)) return;
          r.pinfo[i].ready_seq   = e.seq;
          r.pinfo[i].ready_cycle = e.cycle;
          r.pinfo[i].ready_err   = e.err || job_err(
              r.pinfo[i].first_word, r.pinfo[i].last_word, 1'b0, floor
          );
        end
        if (r.pinfo[i].ready_seq > floor) floor = r.pinfo[i].ready_seq;
      end
    endfunction

    // Cycle by which the head packet is surely sendable (0: no bound yet), and the earliest
    // cycle its data can exist (0: not known).
    function void in_head_bound(mkv_ring_m r, longint unsigned at, output longint unsigned due,
                                output longint unsigned earliest);
      in_pkt_t p;
      int unsigned k;
      due = 0;
      earliest = 0;
      in_ready(r);
      if (r.pinfo.size() == 0) return;
      p = r.pinfo[0];
      k = in_words_ahead(r.ring, at);
      if (!p.zlp) begin
        if (p.ready_seq == 0 || p.ready_err) return;
        earliest = p.ready_cycle;
        due = p.ready_cycle + bound_cycles(InReadySys + k * StatusWordSys,
                                           InReadyUtmi + k * StatusWordUtmi);
      end else begin
        // No reads: the job starts once armed, after the ring's previous job, with a buffer
        // free, and commits behind whatever the DMA port still has in flight.
        longint unsigned start = p.arm_cycle;
        if (p.pos != 0 && r.prev_ready > start) start = r.prev_ready;
        if (p.pos >= 2 && r.ack_hist.size() == 2 && r.ack_hist[0] > start) start = r.ack_hist[0];
        if (dma_last_busy > start) start = dma_last_busy;
        due = start + bound_cycles(InReadySys + ZeroJobSys + k * StatusWordSys,
                                   InReadyUtmi + k * StatusWordUtmi);
      end
    endfunction

    // ---------------- OUT: free buffers ----------------
    // Free buffers at decision cycle `at` in the best (hi) and worst (lo) case of the bounds.
    function void out_free(mkv_ring_m r, longint unsigned at, output int unsigned lo,
                           output int unsigned hi, output longint unsigned latest_rel);
      int unsigned sure = 0;
      int unsigned maybe = 0;
      longint unsigned floor = r.seq_floor;
      latest_rel = 0;
      foreach (r.obuf[i]) begin
        if (r.obuf[i].data_end >= at) continue;
        if (!r.obuf[i].consumed) begin
          sure++;
          maybe++;
          continue;
        end
        if (r.obuf[i].zero_write) begin
          longint unsigned start = r.obuf[i].start;
          if (dma_last_busy > start) start = dma_last_busy;
          if (start + bound_cycles(OutFreeSys + ZeroJobSys, OutFreeUtmi) > at) maybe++;
          continue;
        end
        if (r.obuf[i].rel_seq == 0) begin
          obi_rsp_t e;
          if (find_rsp(r.obuf[i].last_word, 1'b1, floor, e)) begin
            r.obuf[i].rel_seq   = e.seq;
            r.obuf[i].rel_cycle = e.cycle;
            r.obuf[i].rel_err   = e.err || job_err(
                r.obuf[i].first_word, r.obuf[i].last_word, 1'b1, floor
            );
          end
        end
        if (r.obuf[i].rel_seq == 0 || r.obuf[i].rel_err || r.obuf[i].rel_cycle >= at) begin
          sure++;
          maybe++;
        end else if (r.obuf[i].rel_cycle + bound_cycles(OutFreeSys, OutFreeUtmi) > at) begin
          maybe++;  // released, the release may still be crossing
          if (r.obuf[i].rel_cycle > latest_rel) latest_rel = r.obuf[i].rel_cycle;
        end
        if (r.obuf[i].rel_seq > floor) floor = r.obuf[i].rel_seq;
      end
      if (sure > 2) tb_fail($sformatf("%s: model holds %0d packets", r.name(), sure));
      hi = sure >= 2 ? 0 : 2 - sure;
      lo = maybe >= 2 ? 0 : 2 - maybe;
      // The latest commit may still be in flight (free = 0 meanwhile); a word ahead of it in
      // out_status: the commit or SETUP before it.
      if (r.last_commit_end != 0) begin
        int unsigned k = 1;
        if (r.last_commit_end + bound_cycles(
                OutCommitSys + k * OutWordSys, OutCommitUtmi + k * OutWordUtmi) > at)
          lo = 0;
      end
    endfunction

    // Buffers surely released long ago leave the list.
    function void out_prune(mkv_ring_m r);
      while (r.obuf.size() != 0 && r.obuf[0].consumed && !r.obuf[0].zero_write &&
             r.obuf[0].rel_seq != 0 && !r.obuf[0].rel_err && r.obuf[0].rel_cycle + 2000 < now()) begin
        if (r.obuf[0].rel_seq > r.seq_floor) r.seq_floor = r.obuf[0].rel_seq;
        void'(r.obuf.pop_front());
      end
      while (r.obuf.size() != 0 && r.obuf[0].consumed && r.obuf[0].zero_write &&
             r.obuf[0].start + 20000 < now() && dma_last_busy + 2000 < now())
      void'(r.obuf.pop_front());
    endfunction

    // ---------------- EP0 lock ----------------
    // Cycle by which the acknowledged SETUP's unlock has surely reached prot (0: no bound).
    function longint unsigned unlock_due(output longint unsigned start);
      int unsigned k;
      start = 0;
      if (!ack_seen) return 0;
      start = ack_done;
      // The flushes wait for the DMA transactions in flight at the acknowledge.
      if (ack_grants != 0) begin
        if (rsp_cycles.size() < ack_grants) return 0;
        if (rsp_cycles[ack_grants-1] > start) start = rsp_cycles[ack_grants-1];
      end
      k = in_words_ahead(0, start);
      return start + bound_cycles(UnlockSys + k * StatusWordSys, UnlockUtmi + k * StatusWordUtmi);
    endfunction

    // ---------------- SETUP tags ----------------
    function bit [3:0] tag_of(int unsigned n);
      return 4'(tag_base + int'(n));
    endfunction

    // Model number of the SETUP whose tag firmware read (SETUP_CTRL returned at read_cycle);
    // places the tags on the first read that can only mean one SETUP. 0: none.
    function int unsigned setup_of_tag(bit [3:0] tag, longint unsigned read_cycle);
      int unsigned newest = 0;
      if (read_cycle == 0) read_cycle = now();
      for (int unsigned n = setups; n >= 1; n--) begin
        if (setup_hist[n-1].data_end < read_cycle) begin
          newest = n;
          break;
        end
      end
      if (newest == 0) return 0;
      if (tag_base >= 0) begin
        for (int unsigned n = newest; n >= 1 && n + 16 > newest; n--) if (tag_of(n) == tag) return n;
        tb_fail($sformatf(
                "SETUP_CTRL TAG %0d matches none of the last SETUPs (newest %0d has tag %0d)",
                tag,
                newest,
                tag_of(
                    newest
                )
                ));
      end
      // The SETUP before the newest is a candidate too while the newest may still be on its
      // way to regs: out_status behind the EP0 OUT drain (the DMA transactions in flight).
      begin
        bit [15:0] allow = 16'd1 << ((int'(tag) - int'(newest)) & 15);
        if (newest >= 2 && setup_due(newest) + 1 > read_cycle)
          allow |= 16'd1 << ((int'(tag) - int'(newest) + 1) & 15);
        tag_bases &= allow;
        if (tag_bases == 0) begin
          tb_fail($sformatf("SETUP_CTRL TAG %0d (SETUP %0d or the one before) fits no tag sequence",
                            tag, newest));
        end
        if ($onehot(tag_bases)) begin
          for (int b = 0; b < 16; b++) if (tag_bases[b]) tag_base = b;
          for (int unsigned n = newest; n + 1 >= newest && n >= 1; n--)
          if (tag_of(n) == tag) return n;
        end
        $display("[%0d] model: SETUP tag %0d read with SETUPs %0d and %0d in reach: tags not yet placed",
                 now(), tag, newest - 1, newest);
        return newest;
      end
    endfunction

    // Cycle by which SETUP n has surely reached regs (SETUP_CTRL, SETUP_LO/HI).
    function longint unsigned setup_due(int unsigned n);
      longint unsigned start = setup_hist[n-1].data_end;
      longint unsigned g = setup_hist[n-1].grants;
      if (g != 0) begin
        if (rsp_cycles.size() < g) return 64'h0FFF_FFFF_FFFF_FFFF;
        if (rsp_cycles[g-1] > start) start = rsp_cycles[g-1];
      end
      return start + bound_cycles(OutCommitSys + OutWordSys + 2, OutCommitUtmi + OutWordUtmi);
    endfunction

    // ---------------- configuration ----------------
    function bit cfg_legal(bit dir_in, int unsigned ring, int unsigned mps, ep_type_e ep_type,
                           int unsigned mult, int unsigned base);
      int unsigned words = dir_in ? tx_words : rx_words;
      if (mps == 0 || mps > 1024) return 1'b0;
      if (ep_type == EpBulk && mps > 512) return 1'b0;
      if (ep_type == EpCtrl && mps > 64) return 1'b0;
      if (mult > 1 && !(composite && dir_in && ep_type == EpIso)) return 1'b0;
      if (ring != 0 && base + 2 * ((mps + 7) / 8) > words) return 1'b0;
      return 1'b1;
    endfunction

    function void on_cfg(bit dir_in, int unsigned ring, bit [31:0] value);
      mkv_ring_m r = ring_of(dir_in, ring);
      int unsigned mps = value[CfgMpsLsb+:11];
      ep_type_e ep_type = ep_type_e'(value[CfgTypeLsb+:2]);
      int unsigned mult = value[CfgMultLsb+:2];
      int unsigned base = value[CfgBaseLsb+:9];
      r.cfg_refused = !cfg_legal(dir_in, ring, mps, ep_type, mult, base);
      if (r.cfg_refused) begin
        r.enabled = 1'b0;
        return;
      end
      r.enabled = value[CfgEnable];
      r.ep_type = ep_type;
      r.mps = mps;
      r.mult = (mult == 0) ? 1 : mult;
    endfunction

    function void on_stall(bit dir_in, int unsigned ring, bit stall);
      mkv_ring_m r = ring_of(dir_in, ring);
      r.stall = stall;
    endfunction

    function void on_toggle_clr(bit dir_in, int unsigned ring);
      mkv_ring_m r = ring_of(dir_in, ring);
      r.toggle = 1'b0;
    endfunction

    function void on_dev_addr(bit [6:0] addr);
      pending_addr  = addr;
      pending_valid = 1'b1;
    endfunction

    // Acknowledge write naming `tag`: it unlocks EP0 only for the newest SETUP.
    function void on_setup_ack_write(bit [3:0] tag, longint unsigned issue,
                                     longint unsigned done);
      if (setups == 0) return;
      if (tag_base >= 0 && tag != tag_of(setups)) return;  // an older SETUP's: refused
      ack_seen = 1'b1;
      ack_issue = issue;
      ack_done = done;
      // The EP0 flushes wait for what is in flight on the DMA port, an address phase included.
      ack_grants = grant_seq + ((mem.vif.req === 1'b1) ? 1 : 0);
    endfunction

    function void on_setup_ack();
      unlock_sent = 1'b1;
      if (!ack_seen) on_setup_ack_write(tag_of(setups), now(), now());
    endfunction

    // Firmware read a SETUP: the tag names it (never the bytes, which two SETUPs may share);
    // the bytes are that SETUP's or a newer one's (landed between the reads).
    function void on_setup_seen(bit [63:0] data, bit [3:0] tag, longint unsigned read_cycle = 0);
      int unsigned n = setup_of_tag(tag, read_cycle);
      bit found = 1'b0;
      if (n == 0) tb_fail($sformatf("firmware read SETUP tag %0d before any SETUP was ACKed", tag));
      for (int unsigned k = n; k <= setups; k++) if (setup_hist[k-1].data == data) found = 1'b1;
      if (!found)
        tb_fail($sformatf(
                "SETUP_LO/HI 0x%016x (tag %0d) are not the bytes of SETUP %0d or a later one",
                data,
                tag,
                n
                ));
    endfunction

    // ---------------- transfers ----------------
    function void track_window(longint unsigned addr, int unsigned len);
      for (longint unsigned a = (addr >= 4 ? addr - 4 : 0); a < addr + len + 4; a++) begin
        if (!exp_mem.exists(a)) exp_mem[a] = mem.read_byte(a);
      end
    endfunction

    function void on_arm(bit dir_in, int unsigned ring, bit [31:0] addr, int unsigned len, bit zlp,
                         bit irq);
      mkv_ring_m r = ring_of(dir_in, ring);
      if (!dir_in && r.iso_done_q.size() != 0 && !r.iso_arm_wait) begin
        r.iso_arm_wait = 1'b1;
        r.iso_arm_addr = addr;
        r.iso_arm_len  = len;
        r.iso_arm_at   = now();
        return;
      end
      if (!r.enabled || r.busy) begin
        r.arm_err = 1'b1;  // ignored, ARM_ERR
        return;
      end
      r.busy = 1'b1;
      note(r, $sformatf("armed: 0x%08x len %0d, %0d held", addr, len, r.held.size()));
      r.armed_once = 1'b1;
      r.addr = addr;
      r.len = len;
      r.zlp = zlp;
      r.xfers++;
      r.arm_err   = 1'b0;
      r.arm_cycle = now();
      if (!dir_in && r.ep_type == EpIso) begin
        // Which packets the device took is known only from the memory at DONE (iso_resolve).
        r.written = 0;
        r.cur_writes.delete();
        track_window(addr, len);
        return;
      end
      if (dir_in) begin
        int unsigned pos = 0;
        int unsigned index = 0;
        // Packets still committed from a transfer halted by err go out first.
        in_sync(r);
        r.carry = r.pkts.size();
        if (len != 0) mem.add_read_window(addr, addr + len - 1);
        do begin
          bytes_t pkt;
          in_pkt_t info;
          longint unsigned first = addr + pos;
          for (int unsigned i = 0; i < r.mps && pos < len; i++) begin
            pkt.push_back(mem.read_byte(addr + pos));
            pos++;
          end
          info.zlp = pkt.size() == 0;
          info.first_word = first & ~64'd3;
          info.last_word = (first + pkt.size() - 1) & ~64'd3;
          info.pos = index++;
          info.arm_cycle = now();
          r.pkts.push_back(pkt);
          r.pinfo.push_back(info);
        end while (pos < len);
        if (len != 0 && zlp && len % r.mps == 0) begin
          bytes_t empty;
          in_pkt_t info;
          info.zlp = 1'b1;
          info.pos = index;
          info.arm_cycle = now();
          r.pkts.push_back(empty);
          r.pinfo.push_back(info);
        end
        r.pkts_total = r.pkts.size() - r.carry;
        if (r.ep_type == EpIso) iso_groups(r);
        foreach (r.pkts[i]) note(r, $sformatf("packet %0d: %s", i, bytes_str(r.pkts[i], 4)));
      end else begin
        r.written = 0;
        r.cur_writes.delete();
        r.xfer_pkts.delete();
        r.xfer_offs.delete();
        track_window(addr, len);
        while (r.busy && r.held.size() != 0) consume(r, r.held.pop_front());
      end
    endfunction

    // An OUT packet goes to the current transfer (as dma will write it).
    function void consume(mkv_ring_m r, bytes_t data);
      int unsigned room = r.len - r.written;
      int unsigned n = (data.size() < room) ? data.size() : room;
      int unsigned index = r.xfer_pkts.size();
      r.xfer_pkts.push_back(data);
      r.xfer_offs.push_back(r.written);
      // Its buffer: dma writes it, then releases it after the last write response.
      foreach (r.obuf[i]) begin
        if (r.obuf[i].consumed) continue;
        r.obuf[i].consumed = 1'b1;
        r.obuf[i].xfer = r.xfers;
        r.obuf[i].index = index;
        r.obuf[i].zero_write = n == 0;
        r.obuf[i].first_word = (r.addr + r.written) & ~64'd3;
        r.obuf[i].last_word = (r.addr + r.written + n - 1) & ~64'd3;
        r.obuf[i].start = now();
        r.obuf[i].rel_seq = 0;
        break;
      end
      for (int unsigned i = 0; i < n; i++) begin
        mem_write_t w;
        w.addr = r.addr + r.written + i;
        w.old  = exp_mem[w.addr];
        r.cur_writes.push_back(w);
        exp_mem[w.addr] = data[i];
        if (alt_mem.exists(w.addr)) alt_mem.delete(w.addr);
      end
      r.written += n;
      note(r, $sformatf(
           "transfer %0d takes %0d bytes (%0d of %0d)", r.xfers, data.size(), r.written, r.len));
      if (data.size() > room) finish(r, 1'b0, 1'b1);
      else if (data.size() < r.mps) finish(r, n < room || data.size() == 0, 1'b0);
      else if (r.written == r.len) finish(r, 1'b0, 1'b0);
    endfunction

    function void finish(mkv_ring_m r, bit short_pkt, bit overrun);
      xfer_end_t e;
      e.bytes = r.dir_in ? r.len : r.written;
      e.short_pkt = short_pkt;
      e.overrun = overrun;
      r.end_q.push_back(e);
      r.busy = 1'b0;
    endfunction

    // Writes of a transfer that dma may have dropped: old or new value is legal.
    function void writes_uncertain(mkv_ring_m r);
      foreach (r.cur_writes[i]) alt_mem[r.cur_writes[i].addr] = r.cur_writes[i].old;
      r.cur_writes.delete();
    endfunction

    function void on_abort(bit dir_in, int unsigned ring);
      mkv_ring_m r = ring_of(dir_in, ring);
      if (!r.busy) return;
      r.busy = 1'b0;
      if (dir_in) begin
        // Buffers already committed may still go out until the flush lands.
        r.stale = r.pkts;
        r.pkts.delete();
        r.carry = 0;
        r.iso_trim();
        r.open_grp = -1;
      end else begin
        writes_uncertain(r);
        out_unknown(r);
      end
    endfunction

    // Buffers whose release the model can no longer bound (job aborted): neither surely held
    // nor surely free.
    function void out_unknown(mkv_ring_m r);
      foreach (r.obuf[i]) begin
        if (!r.obuf[i].consumed) continue;
        r.obuf[i].zero_write = 1'b1;
        r.obuf[i].start = 64'h0FFF_FFFF_FFFF_FFFF;
      end
    endfunction

    function void on_xfer_end(bit dir_in, int unsigned ring, bit [31:0] xstat);
      mkv_ring_m   r = ring_of(dir_in, ring);
      xfer_end_t   e;
      int unsigned bytes = xstat & XstatBytesMask;
      xfer_ends++;
      if (xstat[XstatAborted] || xstat[XstatErr]) return;  // the test checks these itself
      if (!dir_in && r.ep_type == EpIso && ring != 0) begin
        if (!xstat[XstatDone])
          tb_fail($sformatf("%s: end reported without DONE, XSTAT 0x%08x", r.name(), xstat));
        if (r.iso_done_q.size() != 0)
          tb_fail($sformatf("%s (iso): second DONE before the first was explained", r.name()));
        r.iso_done_q.push_back(xstat);
        void'(iso_resolve(r, xstat, 1'b0));
        return;
      end
      if (!xstat[XstatDone])
        tb_fail($sformatf("%s: end reported without DONE, XSTAT 0x%08x", r.name(), xstat));
      // Firmware reports a DONE only after the host has reported the packets before it.
      if (r.end_q.size() != 0) e = r.end_q.pop_front();
      else if (r.end_opt_q.size() != 0) e = r.end_opt_q.pop_front();
      else begin
        tb_fail($sformatf(
                "%s: DONE (XSTAT 0x%08x) before the host finished the transfer", r.name(), xstat));
      end
      check_end(r, xstat, e);
    endfunction

    function void check_end(mkv_ring_m r, bit [31:0] xstat, xfer_end_t e);
      int unsigned bytes = xstat & XstatBytesMask;
      bit dir_in = r.dir_in;
      note(r, $sformatf("DONE seen, XSTAT 0x%08x", xstat));
      if (bytes != e.bytes && !e.bytes_any) begin
        tb_fail(
            $sformatf(
            "%s: XSTAT bytes done %0d, expected %0d (XSTAT 0x%08x)", r.name(), bytes, e.bytes, xstat
            ));
      end
      if (!dir_in && xstat[XstatOverrun] != e.overrun) begin
        tb_fail($sformatf(
                "%s: XSTAT OVERRUN %0b, expected %0b", r.name(), xstat[XstatOverrun], e.overrun));
      end
      if (!dir_in && e.short_pkt && !xstat[XstatShort]) begin
        tb_fail($sformatf("%s: XSTAT SHORT clear after a short packet", r.name()));
      end
      if (xstat[XstatBusy]) tb_fail($sformatf("%s: BUSY with DONE, XSTAT 0x%08x", r.name(), xstat));
      // The writes are final.
      if (!r.busy) r.cur_writes.delete();
    endfunction

    // Index of the first packet of the current IN transfer whose word reads cover err_addr.
    function int unsigned in_err_index(int unsigned ring, longint unsigned err_addr);
      mkv_ring_m r = in_r[ring];
      longint unsigned err_word = err_addr & ~64'd3;
      for (int unsigned i = 0; i * r.mps < r.len; i++) begin
        longint unsigned lo = r.addr + i * r.mps;
        longint unsigned hi = lo + ((r.len - i * r.mps < r.mps) ? r.len - i * r.mps : r.mps);
        if ((lo & ~64'd3) <= err_word && err_word <= ((hi - 1) & ~64'd3)) return i;
      end
      tb_fail($sformatf("%s: err address 0x%08x outside the transfer", r.name(), err_addr));
      return 0;
    endfunction

    // IN transfer halted by an OBI err: the first `committed` packets of it were committed
    // (the host may have taken some already); the rest never go out.
    function void in_err_keep(int unsigned ring, int unsigned committed);
      mkv_ring_m   r = in_r[ring];
      int unsigned acked = r.pkts_total - (r.pkts.size() - r.carry);
      int unsigned keep = committed > acked ? committed - acked : 0;
      in_ready(r);
      while (r.pkts.size() > r.carry + keep) void'(r.pkts.pop_back());
      in_sync(r);
      r.iso_trim();
      note(r, $sformatf(
           "err: %0d packets were committed, %0d acked, %0d still to go out", committed, acked, keep
           ));
      r.busy = 1'b0;
    endfunction

    // OUT transfer halted by an OBI err on a write of err_addr: the packet holding it and
    // the ones after stay in their buffers for the next transfer; their writes are uncertain.
    function void out_err_requeue(int unsigned ring, longint unsigned err_addr);
      mkv_ring_m r = out_r[ring];
      longint unsigned err_word = err_addr & ~64'd3;
      int first_bad = -1;
      foreach (r.xfer_pkts[i]) begin
        longint unsigned lo = r.addr + r.xfer_offs[i];
        longint unsigned hi = lo + r.xfer_pkts[i].size();  // exclusive
        if (first_bad < 0 && r.xfer_pkts[i].size() != 0 && (lo & ~64'd3) <= err_word &&
            err_word < hi)
          first_bad = i;
      end
      if (first_bad < 0)
        tb_fail($sformatf("%s: err address 0x%08x in no packet", r.name(), err_addr));
      note(r, $sformatf(
           "err at 0x%08x: packets %0d.. of %0d back to the buffers",
           err_addr,
           first_bad,
           r.xfer_pkts.size()
           ));
      for (int i = r.xfer_pkts.size() - 1; i >= first_bad; i--) r.held.push_front(r.xfer_pkts[i]);
      foreach (r.cur_writes[i]) begin
        if (r.cur_writes[i].addr >= r.addr + r.xfer_offs[first_bad])
          alt_mem[r.cur_writes[i].addr] = r.cur_writes[i].old;
      end
      // dma stopped at the err: the transfer never ends on what it took.
      if (!r.busy && r.end_q.size() != 0) void'(r.end_q.pop_back());
      r.cur_writes.delete();
      r.busy = 1'b0;
      // Their buffers stay held until a later transfer takes them again.
      foreach (r.obuf[i]) begin
        if (r.obuf[i].consumed && r.obuf[i].xfer == r.xfers && r.obuf[i].index >= first_bad) begin
          r.obuf[i].consumed = 1'b0;
          r.obuf[i].rel_seq  = 0;
        end
      end
      r.seq_floor = rsp_seq;
    endfunction

    // ---------------- control-transfer hooks, called by tests ----------------
    // DR-16: an EP0 OUT or PING while an EP0 IN packet awaits its ACK counts as that ACK (USB 2.0
    // section 8.5.3.3). Called once the host has had that OUT or PING answered.
    function void ep0_in_implied_ack();
      mkv_ring_m r = in_r[0];
      if (r.pkts.size() == 0) tb_fail("model: no EP0 IN packet awaits an ACK");
      r.toggle ^= 1'b1;
      in_pop(r, 1'b1);
      if (r.carry != 0) r.carry--;
      if (r.pkts.size() == 0 && r.busy) finish(r, 1'b0, 1'b0);
      if (pending_valid) begin
        dev_addr = pending_addr;
        pending_valid = 1'b0;
      end
    endfunction

    // The EP0 IN transfer awaiting its last ACK may end either way: DONE (a later token took
    // the place of the ACK) or ABORTED (a SETUP flushed it).
    function void ep0_in_maybe_done();
      mkv_ring_m r = in_r[0];
      xfer_end_t e;
      if (!r.busy) return;
      e.bytes = r.len;
      r.end_opt_q.push_back(e);
      r.pkts.delete();
      r.carry = 0;
      r.busy  = 1'b0;
      r.toggle ^= 1'b1;
    endfunction

    // A SETUP drops a device address still waiting for its status stage.
    function void cancel_pending_addr();
      pending_valid = 1'b0;
    endfunction

    // The host moved to the new address after a status stage whose ACK the device lost.
    function void apply_pending_addr();
      if (pending_valid) dev_addr = pending_addr;
      pending_valid = 1'b0;
    endfunction

    function void clear_stale(bit dir_in, int unsigned ring);
      mkv_ring_m r = ring_of(dir_in, ring);
      r.stale.delete();
    endfunction

    // ---------------- isochronous ----------------
    // PIDs of the new transfer's packets (after any carried ones): groups of mult packets
    // per microframe, the last group shorter; DATA2/DATA1/DATA0 down to DATA0 (USB 2.0
    // section 5.9.2).
    function void iso_groups(mkv_ring_m r);
      int unsigned total = r.pkts_total;
      r.iso_xfer.delete();
      for (int unsigned i = r.carry; i < r.pkts.size(); i++) r.iso_xfer.push_back(r.pkts[i]);
      for (int unsigned i = 0; i < total; i++) begin
        int unsigned g = i / r.mult;
        int unsigned in_grp = (total - g * r.mult < r.mult) ? total - g * r.mult : r.mult;
        int unsigned left = in_grp - 1 - (i - g * r.mult);
        r.iso_pid.push_back(left == 2 ? PidData2 : (left == 1 ? PidData1 : PidData0));
        r.iso_grp.push_back(r.grp_next + g);
      end
      r.grp_next += (total + r.mult - 1) / r.mult;
      r.xfer_dropped = 1'b0;
    endfunction

    function void iso_pop(mkv_ring_m r);
      in_pop(r, 1'b0);
      void'(r.iso_pid.pop_front());
      void'(r.iso_grp.pop_front());
      if (r.carry != 0) r.carry--;
    endfunction

    function void iso_finish_check(mkv_ring_m r);
      if (r.pkts.size() == 0 && r.busy) begin
        // Dropped packets were read and committed like sent ones: bytes done is the length.
        finish(r, 1'b0, 1'b0);
      end
    endfunction

    // Microframe boundary (a SOF slot, sent or lost): a group partly sent in the microframe
    // that ends is not finished in the next one; its other packets are dropped (underrun).
    function void iso_uframe(mkv_usb_txn t);
      if (!t.sof_sent || t.inj != InjNone) lost_sof_cycle = now();
      for (int unsigned n = 1; n <= num_in; n++) begin
        mkv_ring_m   r = in_r[n];
        int unsigned dropped = 0;
        if (r.ep_type != EpIso) continue;
        r.iso_uframe_pkts = 0;
        r.iso_prev_end = r.iso_uframe_end || r.mult == 1;
        r.iso_uframe_end = 1'b0;
        if (r.open_grp < 0) continue;
        while (r.pkts.size() != 0 && r.iso_grp[0] == r.open_grp) begin
          iso_pop(r);
          dropped++;
        end
        r.open_grp = -1;
        if (dropped != 0) begin
          r.iso_drops += dropped;
          r.underrun_events++;
          r.xfer_dropped = 1'b1;
          note(r, $sformatf(
               "microframe %0d.%0d: %0d packets of a partly sent group dropped",
               t.frame,
               t.uframe,
               dropped
               ));
          iso_finish_check(r);
        end
      end
    endfunction

    // Iso IN: never a handshake; the head packet with its PID, or a zero-length DATA0 with
    // the underrun flag when nothing is ready, the ring is stalled or its status crossing.
    function void check_iso_in(mkv_usb_txn t, mkv_ring_m r);
      if (!t.rsp_got) tb_fail($sformatf("%s (iso): no answer: %s", r.name(), t.str()));
      if (!is_data_pid(t.rsp_pid))
        tb_fail($sformatf("%s (iso): handshake answer %s", r.name(), t.str()));
      if (t.rsp_pid == PidData0 && t.data.size() == 0 && r.iso_uframe_end) begin
        r.underrun_maybe = 1'b1;
        return;
      end
      if (t.rsp_pid == PidData0 && t.data.size() == 0 && r.iso_prev_end && r.iso_uframe_pkts == 0 &&
          lost_sof_cycle != 0 && t.cycle < lost_sof_cycle + IsoLostSofCycles) begin
        // The SOF was lost: until its timer predicts the new microframe the device may still
        // be in the last one, whose packets it has sent.
        r.iso_zlps++;
        r.underrun_maybe = 1'b1;
        note(r, "zero-length DATA0 right after a lost SOF");
        return;
      end
      if (t.rsp_pid == PidData0 && t.data.size() == 0 &&
          (r.stall || r.pkts.size() == 0 || r.pkts[0].size() != 0)) begin
        r.iso_zlps++;
        r.underrun_events++;
        note(r, "zero-length DATA0: underrun");
        return;
      end
      if (r.stall) tb_fail($sformatf("%s (iso): stalled ring sent data: %s", r.name(), t.str()));
      if (r.iso_uframe_end) begin
        // Hi-bw: after DATA0 or mult packets, zero-length DATA0 until the next microframe.
        tb_fail($sformatf(
                "%s (iso): data after the microframe's last packet (mult %0d): %s",
                r.name(),
                r.mult,
                t.str()
                ));
      end
      if (r.pkts.size() != 0 && first_diff(t.data, r.pkts[0]) < 0) begin
        if (t.rsp_pid != r.iso_pid[0]) begin
          tb_fail($sformatf(
                  "%s (iso): %s for packet %0d of the transfer, expected %s (mult %0d): %s",
                  r.name(),
                  t.rsp_pid.name(),
                  r.pkts_total - r.pkts.size(),
                  r.iso_pid[0].name(),
                  r.mult,
                  t.str()
                  ));
        end
        if (++r.iso_uframe_pkts > r.mult)
          tb_fail($sformatf(
                  "%s (iso): %0d packets in one microframe, mult %0d",
                  r.name(),
                  r.iso_uframe_pkts,
                  r.mult
                  ));
        r.open_grp = (t.rsp_pid == PidData0) ? -1 : int'(r.iso_grp[0]);
        if (r.mult > 1 && (t.rsp_pid == PidData0 || r.iso_uframe_pkts == r.mult))
          r.iso_uframe_end = 1'b1;
        r.data_pkts++;
        r.stale.delete();
        iso_pop(r);
        iso_finish_check(r);
        return;
      end
      if (r.stale.size() != 0 && first_diff(t.data, r.stale[0]) < 0) begin
        void'(r.stale.pop_front());  // committed before an abort, still going out
        return;
      end
      foreach (r.iso_xfer[i]) begin
        if (t.data.size() != 0 && first_diff(t.data, r.iso_xfer[i]) < 0)
          $display(
              "model %s: that data is packet %0d of the transfer (%0d packets, %0d left)",
              r.name(),
              i,
              r.iso_xfer.size(),
              r.pkts.size()
          );
      end
      tb_fail($sformatf(
              "%s (iso): IN data %s %s, expected %s%s",
              r.name(),
              t.rsp_pid.name(),
              bytes_str(
                  t.data
              ),
              r.pkts.size() ? $sformatf(
                  "%s %s", r.iso_pid[0].name(), bytes_str(r.pkts[0])
              ) : "zero-length DATA0 (nothing armed)",
              r.stale.size() ? {" or aborted ", bytes_str(
                  r.stale[0]
              )} : ""
              ));
    endfunction

    // Iso OUT: never a handshake. A good DATA0 packet is taken when a buffer is free and
    // dropped otherwise; the model sorts it, from the write responses seen so far and the
    // crossing bounds, as must (a buffer surely free), may, or dropped (both buffers surely
    // full), and iso_resolve() matches the memory at DONE.
    function void check_iso_out(mkv_usb_txn t, mkv_ring_m r);
      iso_out_pkt_t p;
      int unsigned  occ_lo = 0;
      int unsigned  occ_hi = 0;
      if (t.rsp_got) tb_fail($sformatf("%s (iso): OUT answered: %s", r.name(), t.str()));
      silent_ok++;
      if (t.inj inside {InjDataCrc, InjDataPid, InjDataRxErr, InjNoData} || t.data.size() > r.mps)
        return;
      if (r.busy) iso_out_occupancy(r, t.tok_last, occ_lo, occ_hi);
      else begin
        foreach (r.iso_cand[i]) begin
          occ_hi++;
          if (r.iso_cand[i].must) occ_lo++;
        end
      end
      // A commit still in flight shows no free buffer.
      if (r.iso_cand.size() != 0 && r.iso_cand[$].data_end + bound_cycles(
              OutCommitSys + OutWordSys, OutCommitUtmi + OutWordUtmi) > t.tok_last)
        occ_hi = 2;
      r.iso_hist.push_back(t.data);
      p.data  = t.data;
      p.cycle = t.cycle;
      p.data_end = t.data_fall;
      p.must  = occ_hi < 2 && t.data_pid == PidData0;
      if (!r.busy && occ_lo >= 2) begin
        r.iso_must_drop++;
        note(r, $sformatf("iso OUT %s dropped: both buffers full", bytes_str(t.data, 4)));
        return;
      end
      if (p.must) r.iso_must++;
      else r.iso_maybe++;
      r.data_pkts++;
      r.iso_cand.push_back(p);
      note(r, $sformatf("iso OUT %s %s", bytes_str(t.data, 4), p.must ? "taken" : "maybe taken"));
      if (r.iso_done_q.size() != 0) void'(iso_resolve(r, r.iso_done_q[0], 1'b0));
    endfunction

    // Iso OUT with a transfer armed: the packets the DMA port has shown written so far, in bus
    // order (a packet whose place holds another packet's bytes was dropped), and from their
    // last write responses the buffers that may (hi) or must (lo) still be held at `at`.
    function void iso_out_occupancy(mkv_ring_m r, longint unsigned at, output int unsigned occ_lo,
                                    output int unsigned occ_hi);
      int unsigned pos = 0;
      longint unsigned floor = r.seq_floor;
      bit open = 1'b1;  // every candidate before this one is placed
      occ_lo = 0;
      occ_hi = 0;
      foreach (r.iso_cand[k]) begin
        iso_out_pkt_t c = r.iso_cand[k];
        int unsigned room = r.len > pos ? r.len - pos : 0;
        int unsigned n = c.data.size() < room ? c.data.size() : room;
        obi_rsp_t e;
        bit written = 1'b0;
        bit same = 1'b1;
        if (open && n != 0 && find_rsp((r.addr + pos + n - 1) & ~64'd3, 1'b1, floor, e) &&
            e.cycle >= c.data_end) begin
          written = 1'b1;
          for (int unsigned i = 0; i < n; i++)
          if (mem.read_byte(r.addr + pos + i) !== c.data[i]) same = 1'b0;
        end
        if (written && same) begin
          // Taken and written: held until its release reaches prot.
          if (e.cycle >= at) occ_lo++;
          if (e.cycle + bound_cycles(OutFreeSys, OutFreeUtmi) > at) occ_hi++;
          pos += n;
          floor = e.seq;
          if (c.data.size() < r.mps || pos >= r.len) open = 1'b0;  // the transfer ends here
        end else if (written) begin
          continue;  // its place holds a later packet: dropped
        end else begin
          open = 1'b0;
          occ_hi++;
          if (c.must) occ_lo++;
        end
      end
      if (occ_lo > 2) occ_lo = 2;
    endfunction

    // Iso OUT DONE: the bytes written are the packets taken, in bus order; each packet the
    // model says must be taken is among them; the transfer ends as dma defines. DONE can
    // beat the host's view of the last packet (the host waits out a possible answer), so a
    // DONE that the packets seen so far do not explain waits for the next one (final: fail).
    function bit iso_resolve(mkv_ring_m r, bit [31:0] xstat, bit final_try);
      int unsigned bytes = xstat & XstatBytesMask;
      int unsigned pos = 0;
      int unsigned k = 0;
      int unsigned taken[$];
      bit short_pkt = 1'b0;
      bit overrun = 1'b0;
      bit ended = 1'b0;
      if (!r.busy) tb_fail($sformatf("%s (iso): DONE with no transfer armed", r.name()));
      if (bytes > r.len)
        tb_fail($sformatf("%s (iso): %0d bytes done, length %0d", r.name(), bytes, r.len));
      while (!ended && k < r.iso_cand.size()) begin
        iso_out_pkt_t p = r.iso_cand[k];
        int unsigned room = r.len - pos;
        int unsigned n = p.data.size() < room ? p.data.size() : room;
        bit match = pos + n <= bytes;
        for (int unsigned i = 0; match && i < n; i++)
        if (mem.read_byte(r.addr + pos + i) !== p.data[i]) match = 1'b0;
        k++;
        if (!match) begin
          if (p.must)
            tb_fail($sformatf(
                    "%s (iso): packet %s must have been taken (a buffer was free); memory at byte %0d of the transfer differs (%0d bytes done)",
                    r.name(),
                    bytes_str(
                        p.data
                    ),
                    pos,
                    bytes
                    ));
          continue;
        end
        taken.push_back(k - 1);
        pos += n;
        if (p.data.size() > room) begin
          overrun = 1'b1;
          ended   = 1'b1;
        end else if (p.data.size() < r.mps) begin
          short_pkt = n < room || p.data.size() == 0;
          ended = 1'b1;
        end else if (pos == r.len) ended = 1'b1;
      end
      if (!ended && !final_try) return 1'b0;
      if (!ended || pos != bytes) begin
        // Which packets the memory holds, MPS by MPS.
        for (int unsigned off = 0; off < bytes; off += r.mps) begin
          int found = -1;
          foreach (r.iso_hist[h]) begin
            bit same = r.iso_hist[h].size() != 0;
            for (int unsigned i = 0; same && i < r.iso_hist[h].size() && off + i < bytes; i++)
            if (mem.read_byte(r.addr + off + i) !== r.iso_hist[h][i]) same = 1'b0;
            if (same) found = h;
          end
          $display(
              "model %s: bytes %0d.. of the transfer (%02x %02x %02x %02x ..) are iso OUT packet %0d of %0d sent",
              r.name(), off, mem.read_byte(r.addr + off), mem.read_byte(r.addr + off + 1),
              mem.read_byte(r.addr + off + 2), mem.read_byte(r.addr + off + 3), found,
              r.iso_hist.size());
        end
        tb_fail($sformatf(
                "%s (iso): DONE with %0d bytes (XSTAT 0x%08x), the packets the host sent give %0d%s",
                r.name(),
                bytes,
                xstat,
                pos,
                ended ? "" : " and no end of transfer"
                ));
      end
      if (xstat[XstatOverrun] != overrun)
        tb_fail($sformatf(
                "%s (iso): XSTAT OVERRUN %0b, expected %0b", r.name(), xstat[XstatOverrun], overrun
                ));
      if (short_pkt && !xstat[XstatShort])
        tb_fail($sformatf("%s (iso): XSTAT SHORT clear after a short packet", r.name()));
      pos = 0;
      foreach (taken[i]) begin
        iso_out_pkt_t p = r.iso_cand[taken[i]];
        for (int unsigned j = 0; j < p.data.size() && pos < r.len; j++) begin
          exp_mem[r.addr+pos] = p.data[j];
          if (alt_mem.exists(r.addr + pos)) alt_mem.delete(r.addr + pos);
          pos++;
        end
      end
      r.iso_taken += taken.size();
      r.iso_skipped += k - taken.size();
      for (int unsigned i = 0; i < k; i++) void'(r.iso_cand.pop_front());
      note(r, $sformatf("iso OUT DONE: %0d bytes, %0d packets left", bytes, r.iso_cand.size()));
      r.busy = 1'b0;
      r.iso_done_q.delete();
      if (r.iso_arm_wait) begin
        r.iso_arm_wait = 1'b0;
        on_arm(1'b0, r.ring, r.iso_arm_addr, r.iso_arm_len, 1'b0, 1'b1);
        r.arm_cycle = r.iso_arm_at;
      end
      // Packets still listed were sent after the transfer took its last one: they wait in
      // the buffers, as far as the model knows.
      return 1'b1;
    endfunction

    // Underrun events (zero-length DATA0 for lack of data, dropped group packets) since the
    // last iso_underrun_clear().
    function int unsigned iso_underruns(int unsigned ring);
      return in_r[ring].underrun_events;
    endfunction

    function bit iso_underrun_maybe(int unsigned ring);
      return in_r[ring].underrun_maybe;
    endfunction

    function void iso_underrun_clear(int unsigned ring);
      in_r[ring].underrun_events = 0;
      in_r[ring].underrun_maybe  = 1'b0;
    endfunction

    // ---------------- bus side ----------------
    function bit token_good(mkv_usb_txn t);
      return !(t.inj inside {InjTokCrc, InjTokPid, InjTokRxErr}) && t.addr == dev_addr;
    endfunction

    function void expect_silent(mkv_usb_txn t, string why);
      if (t.rsp_got) tb_fail($sformatf("answer where none is due (%s): %s", why, t.str()));
      silent_ok++;
    endfunction

    // EP0 after a SETUP: locked until the unlock of the acknowledge that names its tag. A NAK
    // before the unlock bound is settled here; past it the ring's own rule judges the answer.
    // Any other answer needs that acknowledge written before the token.
    function bit ep0_lock_check(mkv_usb_txn t);
      longint unsigned due;
      longint unsigned start;
      if (t.ep != 0 || !ep0_locked) return 1'b0;
      if (t.rsp_pid == PidNak) begin
        due = unlock_due(start);
        if (due == 0 || due > t.tok_last) begin
          if (ack_seen && t.tok_last >= ack_issue) begin
            win_ep0_nak++;
            if (due != 0 && t.tok_last > start && t.tok_last - start > ep0_nak_latest)
              ep0_nak_latest = t.tok_last - start;
          end
          return 1'b1;
        end
        ep0_locked = 1'b0;
        return 1'b0;
      end
      if (!ack_seen || ack_issue > t.cycle)
        tb_fail($sformatf(
                "EP0 answered while SETUP %0d is not acknowledged (acknowledge %s): %s",
                setups,
                ack_seen ? $sformatf("written at %0d", ack_issue) : "not written",
                t.str()
                ));
      ep0_locked = 1'b0;
      return 1'b0;
    endfunction

    // IN NAK with a packet queued: an error once the crossing bound of its data has passed.
    function void in_nak_check(mkv_usb_txn t, mkv_ring_m r);
      longint unsigned due;
      longint unsigned earliest;
      string from;
      if (r.pkts.size() == 0 || r.stale.size() != 0) return;  // nothing, or a flush pending
      in_head_bound(r, t.tok_last, due, earliest);
      if (due != 0 && due <= t.tok_last) begin
        if (r.pinfo[0].zlp) from = "zero-length: job start and DMA port idle by";
        else from = $sformatf("last read response at %0d,", earliest);
        tb_fail($sformatf(
                "%s: NAK at cycle %0d, past the crossing bound (packet %0d of the transfer, %s sendable by %0d): %s",
                r.name(),
                t.tok_last,
                r.pinfo[0].pos,
                from,
                due,
                t.str()
                ));
      end
      if (earliest != 0 && earliest <= t.cycle + 1) begin
        win_in_nak++;
        if (earliest < t.tok_last && t.tok_last - earliest > in_nak_latest)
          in_nak_latest = t.tok_last - earliest;
      end
    endfunction

    // IN data of the head packet: never before its data was complete at the DMA port.
    function void in_data_check(mkv_usb_txn t, mkv_ring_m r);
      in_ready(r);
      if (r.pinfo.size() == 0 || r.pinfo[0].zlp) return;
      if (r.pinfo[0].ready_err)
        tb_fail($sformatf(
                "%s: packet %0d sent although a read of it answered err: %s",
                r.name(),
                r.pinfo[0].pos,
                t.str()
                ));
      if (r.pinfo[0].ready_seq == 0 || r.pinfo[0].ready_cycle > t.cycle + 1)
        tb_fail($sformatf(
                "%s: packet %0d sent before its last read response (%s): %s",
                r.name(),
                r.pinfo[0].pos,
                r.pinfo[0].ready_seq == 0 ? "none seen" : $sformatf(
                    "at %0d", r.pinfo[0].ready_cycle
                ),
                t.str()
                ));
    endfunction

    function void check_in(mkv_usb_txn t);
      mkv_ring_m   r;
      int unsigned which;
      if (!token_good(t)) begin
        expect_silent(t, "bad token or other address");
        return;
      end
      if (t.ep > num_in || !in_r[t.ep].enabled) begin
        expect_silent(t, "unknown or disabled endpoint");
        return;
      end
      r = in_r[t.ep];
      if (r.ep_type == EpIso && t.ep != 0) begin
        check_iso_in(t, r);
        return;
      end
      if (!t.rsp_got) tb_fail($sformatf("no answer on %s: %s", r.name(), t.str()));
      if (ep0_lock_check(t)) return;
      if (r.stall || t.rsp_pid == PidStall) begin
        if (!(r.stall && t.rsp_pid == PidStall)) begin
          tb_fail($sformatf("%s stall %0b: %s", r.name(), r.stall, t.str()));
        end
        return;
      end
      in_sync(r);
      if (t.rsp_pid == PidNak) begin
        r.naks++;
        if (no_in_nak) tb_fail($sformatf("NAK on %s where data must be ready", r.name()));
        in_nak_check(t, r);
        return;
      end
      if (!is_data_pid(t.rsp_pid)) tb_fail($sformatf("%s: IN answered %s", r.name(), t.str()));
      if (t.rsp_pid != data_pid(r.toggle)) begin
        tb_fail($sformatf(
                "%s: data PID %s, expected %s: %s",
                r.name(),
                t.rsp_pid.name(),
                data_pid(
                    r.toggle
                ).name(),
                t.str()
                ));
      end
      if (r.pkts.size() != 0 && first_diff(t.data, r.pkts[0]) < 0) which = 0;
      else if (r.stale.size() != 0 && first_diff(t.data, r.stale[0]) < 0) which = 1;
      else begin
        tb_fail($sformatf(
                "%s: IN data %s, expected %s%s",
                r.name(),
                bytes_str(
                    t.data
                ),
                r.pkts.size() ? bytes_str(
                    r.pkts[0]
                ) : "no data (nothing armed)",
                r.stale.size() ? {" or aborted ", bytes_str(
                    r.stale[0]
                )} : ""
                ));
      end
      if (which == 0) in_data_check(t, r);
      r.data_pkts++;
      if (which == 0) r.stale.delete();
      if (!t.ack_delivered) return;
      r.toggle ^= 1'b1;
      if (which == 1) void'(r.stale.pop_front());
      else begin
        in_pop(r, 1'b1);
        if (r.carry != 0) r.carry--;
        if (r.pkts.size() == 0 && r.busy) finish(r, 1'b0, 1'b0);
      end
      if (t.ep == 0 && pending_valid) begin
        dev_addr = pending_addr;
        pending_valid = 1'b0;
      end
    endfunction

    // Handshakes a data OUT or PING may get at the token's decision cycle `at`, from the free
    // buffers the bounds allow: ACK needs a buffer that may be free (after this one, for
    // HS bulk and control OUT), NAK one case with none free, NYET one with just this one.
    function void out_legal(mkv_ring_m r, bit ping, longint unsigned at, output bit ack_ok,
                            output bit nyet_ok, output bit nak_ok, output int unsigned free_lo,
                            output int unsigned free_hi, output longint unsigned latest_rel);
      bit nyet_ring = hs && r.ep_type inside {EpBulk, EpCtrl};
      out_prune(r);
      out_free(r, at, free_lo, free_hi, latest_rel);
      if (ping || !nyet_ring) begin
        ack_ok  = free_hi >= 1;
        nyet_ok = 1'b0;
      end else begin
        ack_ok  = free_hi >= 2;
        nyet_ok = free_hi >= 1 && free_lo <= 1;
      end
      nak_ok = free_lo == 0;
    endfunction

    function string out_state(mkv_ring_m r, int unsigned free_lo, int unsigned free_hi);
      string s = $sformatf("free %0d-%0d, last commit at %0d, buffers:", free_lo, free_hi,
                           r.last_commit_end);
      foreach (r.obuf[i]) begin
        s = {
          s,
          $sformatf(
              " [data %0d %s%s]",
              r.obuf[i].data_end,
              r.obuf[i].consumed ? "taken" : "held",
              r.obuf[i].consumed ? (r.obuf[i].zero_write ? ", no writes" :
                                    (r.obuf[i].rel_seq ? $sformatf(", last write response %0d", r.obuf[i].rel_cycle) : ", not written")) : ""
          )
        };
      end
      return s;
    endfunction

    function void check_out(mkv_usb_txn t);
      mkv_ring_m r;
      bit ack_ok;
      bit nyet_ok;
      bit nak_ok;
      int unsigned free_lo;
      int unsigned free_hi;
      longint unsigned latest_rel;
      bit stale;
      out_buf_t b;
      if (!token_good(t)) begin
        expect_silent(t, "bad token or other address");
        return;
      end
      if (t.ep > num_out || !out_r[t.ep].enabled) begin
        expect_silent(t, "unknown or disabled endpoint");
        return;
      end
      r = out_r[t.ep];
      if (r.ep_type == EpIso && t.ep != 0) begin
        check_iso_out(t, r);
        return;
      end
      if (t.inj inside {InjDataCrc, InjDataPid, InjDataRxErr, InjNoData} ||
          t.data.size() > r.mps) begin
        expect_silent(t, "bad data packet");
        return;
      end
      if (!t.rsp_got) tb_fail($sformatf("no answer on %s: %s", r.name(), t.str()));
      if (ep0_lock_check(t)) return;
      if (r.stall || t.rsp_pid == PidStall) begin
        if (!(r.stall && t.rsp_pid == PidStall)) begin
          tb_fail($sformatf("%s stall %0b: %s", r.name(), r.stall, t.str()));
        end
        return;
      end
      out_legal(r, 1'b0, t.tok_last, ack_ok, nyet_ok, nak_ok, free_lo, free_hi, latest_rel);
      case (t.rsp_pid)
        PidAck:
        if (!ack_ok)
          tb_fail($sformatf(
                  "%s: ACK before a buffer could be free after this one (%s): %s",
                  r.name(),
                  out_state(
                      r, free_lo, free_hi
                  ),
                  t.str()
                  ));
        PidNyet: begin
          if (!nyet_ok)
            tb_fail($sformatf(
                    "%s: NYET %s (%s, hs %0b): %s",
                    r.name(),
                    free_lo >= 2 ? "instead of ACK, both buffers free past the bound" :
                        "not allowed here",
                    out_state(
                        r, free_lo, free_hi
                    ),
                    hs,
                    t.str()
                    ));
          if (ack_ok) win_out_nyet++;
        end
        PidNak: begin
          r.naks++;
          if (no_out_nak) tb_fail($sformatf("NAK on %s where a buffer must be free", r.name()));
          if (!nak_ok)
            tb_fail($sformatf(
                    "%s: NAK past the crossing bound (%s): %s",
                    r.name(),
                    out_state(
                        r, free_lo, free_hi
                    ),
                    t.str()
                    ));
          if (free_hi != 0) begin
            win_out_nak++;
            if (latest_rel != 0 && t.tok_last - latest_rel > out_nak_latest)
              out_nak_latest = t.tok_last - latest_rel;
          end
          return;
        end
        default: tb_fail($sformatf("%s: OUT answered %s", r.name(), t.str()));
      endcase
      stale = t.data_pid != data_pid(r.toggle);
      if (stale) begin
        r.stale_drops++;  // ACKed and dropped
        return;
      end
      r.toggle ^= 1'b1;
      r.data_pkts++;
      b.data_end = t.data_fall;
      r.obuf.push_back(b);
      r.last_commit_end = t.data_fall;
      last_out_commit = t.data_fall;
      if (r.busy) consume(r, t.data);
      else r.held.push_back(t.data);
    endfunction

    function void check_ping(mkv_usb_txn t);
      mkv_ring_m r;
      bit ack_ok;
      bit nyet_ok;
      bit nak_ok;
      int unsigned free_lo;
      int unsigned free_hi;
      longint unsigned latest_rel;
      if (!token_good(t)) begin
        expect_silent(t, "bad token or other address");
        return;
      end
      if (t.ep > num_out || !out_r[t.ep].enabled) begin
        expect_silent(t, "unknown or disabled endpoint");
        return;
      end
      r = out_r[t.ep];
      if (!t.rsp_got) tb_fail($sformatf("no answer on %s: %s", r.name(), t.str()));
      if (ep0_lock_check(t)) return;
      if (r.stall || t.rsp_pid == PidStall) begin
        if (!(r.stall && t.rsp_pid == PidStall)) begin
          tb_fail($sformatf("%s stall %0b: %s", r.name(), r.stall, t.str()));
        end
        return;
      end
      out_legal(r, 1'b1, t.tok_last, ack_ok, nyet_ok, nak_ok, free_lo, free_hi, latest_rel);
      if (t.rsp_pid == PidAck && !ack_ok) begin
        tb_fail($sformatf(
                "%s: PING ACK with both buffers held (%s): %s",
                r.name(),
                out_state(
                    r, free_lo, free_hi
                ),
                t.str()
                ));
      end
      if (t.rsp_pid == PidNak) begin
        r.naks++;
        if (no_out_nak) tb_fail($sformatf("PING NAK on %s where a buffer must be free", r.name()));
        if (!nak_ok)
          tb_fail($sformatf(
                  "%s: PING NAK past the crossing bound (%s): %s",
                  r.name(),
                  out_state(
                      r, free_lo, free_hi
                  ),
                  t.str()
                  ));
        if (free_hi != 0) begin
          win_out_nak++;
          if (latest_rel != 0 && t.tok_last - latest_rel > out_nak_latest)
            out_nak_latest = t.tok_last - latest_rel;
        end
      end else if (t.rsp_pid != PidAck)
        tb_fail($sformatf("%s: PING answered %s", r.name(), t.str()));
    endfunction

    function void check_setup(mkv_usb_txn t);
      setup_rec_t rec;
      if (!token_good(t) || t.inj inside {InjDataCrc, InjDataPid, InjDataRxErr, InjNoData}) begin
        expect_silent(t, "bad SETUP packet");
        return;
      end
      if (t.ep != 0 || t.data_pid != PidData0 || t.data.size() != 8 || !out_r[0].enabled) begin
        if (t.rsp_got && t.rsp_pid == PidAck)
          tb_fail($sformatf("malformed SETUP ACKed: %s", t.str()));
        return;
      end
      if (!(t.rsp_got && t.rsp_pid == PidAck)) tb_fail($sformatf("SETUP not ACKed: %s", t.str()));
      for (int i = 0; i < 8; i++) rec.data[8*i+:8] = t.data[i];
      rec.data_end = t.data_fall;
      rec.grants = grant_seq + ((mem.vif.req === 1'b1) ? 1 : 0);
      setup_hist.push_back(rec);
      setups++;
      last_out_commit = t.data_fall;
      ep0_locked = 1'b1;
      unlock_sent = 1'b0;
      ack_seen = 1'b0;
      // Both EP0 rings are flushed; their transfers end; both toggles DATA1, stalls cleared.
      for (int d = 0; d < 2; d++) begin
        mkv_ring_m r = d ? in_r[0] : out_r[0];
        r.stall  = 1'b0;
        r.toggle = 1'b1;
        r.pkts.delete();
        in_sync(r);
        r.carry = 0;
        r.stale.delete();
        r.held.delete();
        r.obuf.delete();
        r.last_commit_end = 0;
        r.ack_hist.delete();
        r.seq_floor = rsp_seq;
        if (r.busy) begin
          writes_uncertain(r);
          r.busy = 1'b0;
        end
      end
    endfunction

    // Response time by answer class, from the host's view of the endpoint and the token.
    function void rsp_time(mkv_usb_txn t);
      rsp_class_e c;
      bit iso;
      if (!t.rsp_got || !t.rsp_ok) return;
      if (t.rsp_cycles > ResponseLimit)
        tb_fail($sformatf(
                "answer %0d cycles after RxActive fell (limit %0d): %s",
                t.rsp_cycles,
                ResponseLimit,
                t.str()
                ));
      case (t.kind)
        TxnIn: begin
          iso = t.ep != 0 && t.ep <= num_in && in_r[t.ep].ep_type == EpIso;
          if (t.rsp_pid == PidNak) c = RspInNak;
          else if (t.rsp_pid == PidStall) c = RspInStall;
          else if (iso && t.rsp_pid == PidData0 && t.data.size() == 0) c = RspIsoZlp;
          else c = RspInData;
        end
        TxnOut: begin
          case (t.rsp_pid)
            PidAck:  c = RspOutAck;
            PidNyet: c = RspOutNyet;
            PidNak:  c = RspOutNak;
            default: c = RspOutStall;
          endcase
        end
        TxnPing: begin
          case (t.rsp_pid)
            PidAck:  c = RspPingAck;
            PidNak:  c = RspPingNak;
            default: c = RspPingStall;
          endcase
        end
        TxnSetup: c = RspSetupAck;
        default:  return;
      endcase
      rsp_count[c]++;
      if (t.rsp_cycles > rsp_worst[c]) rsp_worst[c] = t.rsp_cycles;
    endfunction

    function int unsigned rsp_class_count(string name);
      for (int c = 0; c < RspClasses; c++) if (RspClassName[c] == name) return rsp_count[c];
      tb_fail($sformatf("bench: no answer class %s", name));
      return 0;
    endfunction

    // Answers inside a crossing window, and the latest legal NAK after each event.
    function void report_crossings();
      $display("MEASURE crossing_window_answers in_nak %0d out_nak %0d out_nyet %0d ep0_locked_nak %0d",
               win_in_nak, win_out_nak, win_out_nyet, win_ep0_nak);
      $display("MEASURE crossing_latest_nak in %0d out %0d ep0_unlock %0d utmi cycles after the event (bounds X %0d, Y %0d, Z %0d with no word queued)",
               in_nak_latest, out_nak_latest, ep0_nak_latest,
               bound_cycles(InReadySys, InReadyUtmi), bound_cycles(OutFreeSys, OutFreeUtmi),
               bound_cycles(UnlockSys, UnlockUtmi));
    endfunction

    function void observe(mkv_usb_txn t);
      txns++;
      rsp_time(t);
      case (t.kind)
        TxnIn: check_in(t);
        TxnOut: check_out(t);
        TxnPing: check_ping(t);
        TxnSetup: check_setup(t);
        TxnSof: iso_uframe(t);
        default: ;
      endcase
    endfunction

    function void bus_reset_done(bit hs);
      this.hs = hs;
      dev_addr = 7'd0;
      pending_valid = 1'b0;
      ep0_locked = 1'b0;
      tag_base = -1;  // the specification does not say whether a bus reset restarts the tags
      tag_bases = '1;
      last_reset_cycle = now();
      for (int unsigned n = 0; n < MaxRings; n++) begin
        for (int d = 0; d < 2; d++) begin
          mkv_ring_m r = d ? in_r[n] : out_r[n];
          r.toggle = 1'b0;
          r.stall  = 1'b0;
          if (n != 0) r.enabled = 1'b0;
          r.held.delete();
          r.obuf.delete();
          r.last_commit_end = 0;
          r.ack_hist.delete();
          // The floors stay: the device took this reset long before the host's reset ended,
          // and arms written since may already have read (new transfers use new addresses).
          // dma aborts every job: writes not yet confirmed by DONE may be cut short.
          if (!r.dir_in && (r.busy || r.end_q.size() != 0)) writes_uncertain(r);
          if (r.dir_in && r.busy) r.stale = r.pkts;
          foreach (r.end_q[i]) r.end_opt_q.push_back(r.end_q[i]);
          r.end_q.delete();
          r.busy = 1'b0;
          r.pkts.delete();
          in_sync(r);
          r.carry = 0;
          r.iso_clear();
        end
      end
    endfunction

    // ---------------- end of test ----------------
    function void final_check();
      int unsigned errors = 0;
      string first = "";
      if (mem.violations != 0)
        tb_fail($sformatf(
                "OBI memory: %0d violations, first: %s", mem.violations, mem.first_violation));
      foreach (exp_mem[a]) begin
        logic [7:0] actual = mem.read_byte(a);
        if (actual === exp_mem[a]) continue;
        if (alt_mem.exists(a) && actual === alt_mem[a]) continue;
        if (errors == 0)
          first = $sformatf(
              "0x%08x: 0x%02x, expected 0x%02x%s",
              a,
              actual,
              exp_mem[a],
              alt_mem.exists(
                  a
              ) ? $sformatf(
                  " or 0x%02x", alt_mem[a]
              ) : ""
          );
        errors++;
      end
      if (errors != 0)
        tb_fail($sformatf("memory image: %0d bytes differ, first %s", errors, first));
      for (int unsigned n = 0; n < MaxRings; n++) begin
        if (out_r[n].iso_done_q.size() != 0)
          void'(iso_resolve(out_r[n], out_r[n].iso_done_q[0], 1'b1));
      end
      for (int unsigned n = 0; n < MaxRings; n++) begin
        if (in_r[n].end_q.size() != 0) tb_fail($sformatf("%s: DONE never seen", in_r[n].name()));
        if (out_r[n].end_q.size() != 0) tb_fail($sformatf("%s: DONE never seen", out_r[n].name()));
      end
    endfunction

    function int unsigned tracked_bytes();
      return exp_mem.size();
    endfunction
  endclass

  // Adapters that connect the host and firmware hooks to the scoreboard.
  class mkv_sb_host_port extends mkv_usb_observer;
    mkv_scoreboard sb;
    function new(mkv_scoreboard sb);
      this.sb = sb;
    endfunction
    virtual function void observe(mkv_usb_txn txn);
      sb.observe(txn);
    endfunction
    virtual function void bus_reset_done(bit hs);
      sb.bus_reset_done(hs);
    endfunction
  endclass

  class mkv_sb_fw_port extends mkv_fw_observer;
    mkv_scoreboard sb;
    function new(mkv_scoreboard sb);
      this.sb = sb;
    endfunction
    virtual function void on_cfg(bit dir_in, int unsigned ring, bit [31:0] value);
      sb.on_cfg(dir_in, ring, value);
    endfunction
    virtual function void on_arm(bit dir_in, int unsigned ring, bit [31:0] addr, int unsigned len,
                                 bit zlp, bit irq);
      sb.on_arm(dir_in, ring, addr, len, zlp, irq);
    endfunction
    virtual function void on_abort(bit dir_in, int unsigned ring);
      sb.on_abort(dir_in, ring);
    endfunction
    virtual function void on_stall(bit dir_in, int unsigned ring, bit stall);
      sb.on_stall(dir_in, ring, stall);
    endfunction
    virtual function void on_toggle_clr(bit dir_in, int unsigned ring);
      sb.on_toggle_clr(dir_in, ring);
    endfunction
    virtual function void on_dev_addr(bit [6:0] addr);
      sb.on_dev_addr(addr);
    endfunction
    virtual function void on_setup_ack();
      sb.on_setup_ack();
    endfunction
    virtual function void on_setup_seen(bit [63:0] data, bit [3:0] tag,
                                        longint unsigned read_cycle = 0);
      sb.on_setup_seen(data, tag, read_cycle);
    endfunction
    virtual function void on_xfer_end(bit dir_in, int unsigned ring, bit [31:0] xstat);
      sb.on_xfer_end(dir_in, ring, xstat);
    endfunction
    virtual function void on_setup_ack_write(bit [3:0] tag, longint unsigned issue,
                                             longint unsigned done);
      sb.on_setup_ack_write(tag, issue, done);
    endfunction
    virtual task wait_host();
      if (sb.host != null) sb.host.wait_reported();
    endtask
  endclass

  // OBI memory on the DMA port that tells the scoreboard of every grant and response, and of
  // the cycles with a request or a transaction in flight.
  class mkv_dma_mem extends mkv_obi_mem;
    mkv_scoreboard sb;
    function new(virtual mkv_obi_if vif);
      super.new(vif);
    endfunction
    virtual function void on_request(mkv_obi_txn_t txn);
      if (sb != null) sb.on_dma_request();
    endfunction
    virtual function void on_response(mkv_obi_txn_t txn);
      if (sb != null) sb.on_dma_response(longint'(txn.addr), txn.we, txn.err);
    endfunction
    task busy_loop();
      forever begin
        @(posedge vif.clk);
        if (sb != null && (vif.req === 1'b1 || outstanding() != 0)) sb.dma_last_busy = sb.now();
      end
    endtask
  endclass

endpackage

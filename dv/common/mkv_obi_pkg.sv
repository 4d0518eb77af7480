// OBI testbench classes: a subordinate memory model (latency, gnt stall, err ranges,
// write and read checks) and a manager driver for single 32-bit accesses.
package mkv_obi_pkg;

  // One accepted address phase.
  typedef struct {
    longint unsigned cycle;  // memory cycle count at the gnt edge
    bit [31:0]       addr;
    bit              we;
    bit [3:0]        be;
    bit [31:0]       wdata;
    bit              err;    // answered with err
    longint unsigned due;    // cycle whose edge drives rvalid
  } mkv_obi_txn_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              on_read;
    bit              on_write;
  } mkv_obi_range_t;

  // Subordinate memory. Samples on posedge clk (values before the edge) and drives
  // gnt, rvalid, rdata and err with nonblocking assignments, so a response comes
  // lat cycles after the gnt cycle, in order. Unwritten bytes read as a function of
  // their address. An access is in an err range when its word overlaps [lo, hi].
  class mkv_obi_mem;
    virtual mkv_obi_if vif;

    int unsigned lat_min = 1;
    int unsigned lat_max = 1;
    int unsigned gnt_stall_pct = 0;
    int unsigned max_outstanding = 8;
    bit rdata_junk_idle = 1;  // random rdata while rvalid is low
    // Unasked responses (one left from before a reset of the manager alone): each arm_stray()
    // drives one rvalid with random rdata and err in a cycle with no response owed, with
    // stray_pct chance per such cycle; vif.stray marks it for the bench's checkers.
    int unsigned stray_pct = 20;
    int unsigned strays_armed;
    int unsigned strays;
    int unsigned strays_err;
    int unsigned strays_at_gnt;  // seen at the same edge as an accepted address phase
    longint unsigned last_stray_cycle;

    int unsigned reads;
    int unsigned writes;
    int unsigned errs;
    int unsigned grants;

    // Checks. With check_writes every enabled write byte needs an expected value
    // (expect_write_byte) and must match it; with check_reads every read word must
    // overlap a read window. Violations are counted, the first one kept.
    bit check_writes;
    bit check_reads;
    int unsigned violations;
    string first_violation;

    longint unsigned cycle;
    event gnt_ev;  // triggered on every accepted address phase
    mkv_obi_txn_t last_txn;  // the address phase of the latest gnt_ev

    protected byte mem_q[longint unsigned];
    protected byte expect_q[longint unsigned];
    protected mkv_obi_range_t err_ranges[$];
    protected mkv_obi_range_t read_windows[$];
    protected mkv_obi_txn_t rsp_q[$];

    function new(virtual mkv_obi_if vif);
      this.vif = vif;
    endfunction

    function void write_byte(longint unsigned addr, byte data);
      mem_q[addr] = data;
    endfunction

    function byte read_byte(longint unsigned addr);
      if (mem_q.exists(addr)) return mem_q[addr];
      return byte'(addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ 8'hA5);
    endfunction

    function bit written(longint unsigned addr);
      return mem_q.exists(addr);
    endfunction

    function void add_err_range(longint unsigned lo, longint unsigned hi, bit on_read,
                                bit on_write);
      mkv_obi_range_t range;
      range.lo = lo;
      range.hi = hi;
      range.on_read = on_read;
      range.on_write = on_write;
      err_ranges.push_back(range);
    endfunction

    function void clear_err_ranges();
      err_ranges.delete();
    endfunction

    function void expect_write_byte(longint unsigned addr, byte data);
      expect_q[addr] = data;
    endfunction

    function void clear_expect();
      expect_q.delete();
    endfunction

    function void add_read_window(longint unsigned lo, longint unsigned hi);
      mkv_obi_range_t range;
      range.lo = lo;
      range.hi = hi;
      range.on_read = 1'b1;
      range.on_write = 1'b0;
      read_windows.push_back(range);
    endfunction

    function void clear_read_windows();
      read_windows.delete();
    endfunction

    function void arm_stray();
      strays_armed++;
    endfunction

    // Responses still owed (granted, rvalid not yet driven).
    function int unsigned outstanding();
      return rsp_q.size();
    endfunction

    function void violation(string msg);
      if (violations == 0) first_violation = msg;
      violations++;
    endfunction

    // Hook for benches that track traffic; called at each accepted address phase.
    virtual function void on_request(mkv_obi_txn_t txn);
    endfunction

    // Hook called when a response is driven (write already applied if not err).
    virtual function void on_response(mkv_obi_txn_t txn);
    endfunction

    protected function bit overlaps(mkv_obi_range_t range, longint unsigned word_addr);
      return word_addr <= range.hi && word_addr + 3 >= range.lo;
    endfunction

    protected function bit in_err_range(longint unsigned word_addr, bit we);
      foreach (err_ranges[i]) begin
        if (overlaps(
                err_ranges[i], word_addr
            ) && (we ? err_ranges[i].on_write : err_ranges[i].on_read)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    protected function void check_request(mkv_obi_txn_t txn);
      longint unsigned word_addr = longint'(txn.addr & 32'hFFFF_FFFC);
      if (txn.we && check_writes) begin
        if (txn.be == 4'b0000) begin
          violation($sformatf("write with no byte enabled at 0x%08x", txn.addr));
        end
        for (int lane = 0; lane < 4; lane++) begin
          if (!txn.be[lane]) continue;
          if (!expect_q.exists(word_addr + lane)) begin
            violation($sformatf(
                      "write of byte 0x%08x not expected (wdata 0x%08x be %b)",
                      word_addr + lane,
                      txn.wdata,
                      txn.be
                      ));
          end else if (expect_q[word_addr+lane] != txn.wdata[8*lane+:8]) begin
            violation($sformatf(
                      "write of byte 0x%08x: 0x%02x, expected 0x%02x",
                      word_addr + lane,
                      txn.wdata[8*lane+:8],
                      expect_q[word_addr+lane]
                      ));
          end
        end
      end
      if (!txn.we && check_reads) begin
        bit inside_window = 1'b0;
        foreach (read_windows[i]) begin
          if (overlaps(read_windows[i], word_addr)) inside_window = 1'b1;
        end
        if (!inside_window) violation($sformatf("read of 0x%08x outside every window", txn.addr));
      end
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          vif.gnt    <= 1'b0;
          vif.rvalid <= 1'b0;
          vif.err    <= 1'b0;
          vif.rdata  <= '0;
          vif.stray  <= 1'b0;
          rsp_q.delete();
          continue;
        end
        cycle++;
        if (vif.stray === 1'b1 && vif.req === 1'b1 && vif.gnt === 1'b1) strays_at_gnt++;
        // Address phase accepted at this edge.
        if (vif.req === 1'b1 && vif.gnt === 1'b1) begin
          mkv_obi_txn_t txn;
          int unsigned  lat = $urandom_range(lat_max, lat_min);
          txn.cycle = cycle;
          txn.addr  = vif.addr;
          txn.we    = vif.we;
          txn.be    = vif.be;
          txn.wdata = vif.wdata;
          txn.err   = in_err_range(longint'(vif.addr & 32'hFFFF_FFFC), vif.we);
          txn.due   = cycle + (lat == 0 ? 0 : lat - 1);
          grants++;
          check_request(txn);
          rsp_q.push_back(txn);
          last_txn = txn;
          on_request(txn);
          ->gnt_ev;
        end
        // Response for the next cycle.
        if (rsp_q.size() != 0 && rsp_q[0].due <= cycle) begin
          mkv_obi_txn_t txn = rsp_q.pop_front();
          longint unsigned word_addr = longint'(txn.addr & 32'hFFFF_FFFC);
          bit [31:0] rdata = '0;
          if (txn.err) begin
            errs++;
          end else if (txn.we) begin
            writes++;
            for (int lane = 0; lane < 4; lane++) begin
              if (txn.be[lane]) mem_q[word_addr+lane] = txn.wdata[8*lane+:8];
            end
          end else begin
            reads++;
            for (int lane = 0; lane < 4; lane++) rdata[8*lane+:8] = read_byte(word_addr + lane);
          end
          vif.rvalid <= 1'b1;
          vif.err    <= txn.err;
          vif.rdata  <= rdata;
          vif.stray  <= 1'b0;
          on_response(txn);
        end else if (strays_armed != 0 && rsp_q.size() == 0 && $urandom_range(99) < stray_pct) begin
          bit err = 1'($urandom);
          vif.rvalid <= 1'b1;
          vif.err    <= err;
          vif.rdata  <= $urandom();
          vif.stray  <= 1'b1;
          strays_armed--;
          strays++;
          if (err) strays_err++;
          last_stray_cycle = cycle + 1;
        end else begin
          vif.rvalid <= 1'b0;
          vif.err    <= 1'b0;
          vif.rdata  <= rdata_junk_idle ? $urandom() : 32'h0;
          vif.stray  <= 1'b0;
        end
        // gnt for the next cycle: independent of req (default grants are legal OBI).
        vif.gnt <= (rsp_q.size() < max_outstanding) && ($urandom_range(99) >= gnt_stall_pct);
      end
    endtask
  endclass

  // Manager driver for single accesses. Call from a posedge-synchronous process.
  class mkv_obi_drv;
    virtual mkv_obi_if vif;
    int unsigned timeout_cycles = 10000;  // per phase; a hang is reported as err

    function new(virtual mkv_obi_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.req   <= 1'b0;
      vif.addr  <= '0;
      vif.we    <= 1'b0;
      vif.be    <= '0;
      vif.wdata <= '0;
    endfunction

    task access (bit [31:0] addr, bit we, bit [31:0] wdata, bit [3:0] be, output bit [31:0] rdata,
                 output bit err);
      int unsigned waited = 0;
      vif.req   <= 1'b1;
      vif.addr  <= addr;
      vif.we    <= we;
      vif.be    <= be;
      vif.wdata <= we ? wdata : 32'h0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.gnt !== 1'b1 && waited < timeout_cycles);
      idle();
      if (waited >= timeout_cycles) begin
        $display("mkv_obi_drv: no gnt for 0x%08x", addr);
        rdata = '0;
        err   = 1'b1;
        return;
      end
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.rvalid !== 1'b1 && waited < timeout_cycles);
      if (waited >= timeout_cycles) begin
        $display("mkv_obi_drv: no rvalid for 0x%08x", addr);
        rdata = '0;
        err   = 1'b1;
        return;
      end
      rdata = vif.rdata;
      err   = vif.err;
    endtask

    task write32(bit [31:0] addr, bit [31:0] data, output bit err);
      bit [31:0] unused_rdata;
      access (addr, 1'b1, data, 4'hF, unused_rdata, err);
    endtask

    task read32(bit [31:0] addr, output bit [31:0] data, output bit err);
      access (addr, 1'b0, 32'h0, 4'hF, data, err);
    endtask
  endclass

endpackage

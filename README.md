# mkv_usbdev

USB 2.0 high-speed device controller IP in SystemVerilog: UTMI+ Level 0 8-bit PHY
port, EP0 plus eight IN and eight OUT endpoints, a dual-clock packet buffer, OBI
register subordinate and OBI DMA manager, and an always-on wake domain.

```
 UTMI+ PHY        utmi_clk 60 MHz                 |        sys_clk 400 MHz
 ---------+   +--------+   +--------+   +------------------+   +------+
 DataIn   |-->| pkt_rx |-->|        |-->| pbuf   RX RAM    |-->|      |  OBI manager
 DataOut  |<--| pkt_tx |<--|  prot  |<--| pbuf   TX RAM    |<--| dma  |<=> (DMA, 4 outstanding)
 LineState|   +--------+   |        |   | Gray occupancy   |   |      |
 Xcvr/Term|                +--------+   | status, cmd, evt |<->+------+
 OpMode   |   +----------+     ^        | channels         |<->+------+  OBI subordinate
          |   | lpm_utmi |-----+        +------------------+   | regs |<=> (registers)
          |   +----------+                                     |      |--> irq_o
          |       ^ v        aon_clk 32.768 kHz                +------+
 SuspendM |<--+----------+ --> clk_req_o / <-- clk_ack_i
          |   | lpm_aon  | --> wake_irq_o
              +----------+ <-- register port req (access wake)
```

## Features
- High speed with chirp handshake, full-speed fall-back, bus reset detection.
- Bulk, interrupt, control and isochronous (high-bandwidth iso IN, mult 1-3) endpoints;
  toggles, ACK/NAK/NYET/STALL, PING; answers from precomputed per-ring response records.
- Control transfers: SETUP always ACKed and tagged, EP0 locked until the tagged
  acknowledge, SET_ADDRESS after the status stage; SOF tracking with a microframe timer
  that covers lost SOFs.
- Suspend with only the 32.768 kHz domain running: SuspendM, clk_req/clk_ack handshake,
  LineState wake detector, access wake for register reads in suspend, remote wakeup,
  software detach in suspend; clock gates on the dma core and each RAM port.
- Two buffers per ring in a 1R1W dual-clock packet buffer; Gray-coded occupancy and
  handshake-synchronized status words across the utmi/sys boundary; flush markers.
- DMA: per-ring address/length, unaligned byte addresses, short-packet and ZLP
  termination, up to four outstanding OBI transactions, per-ring error halt.
- Shipped configurations: composite (EP0 + 8 IN + 8 OUT, 4 + 4 KiB) and
  single-function (EP0 + 2 IN + 2 OUT, 1 + 1 KiB).
- C register header in `sw/mkv_usbdev_regs.h`; specification in `doc/spec.rst`.

## Use
Tools: Verilator 5.052, slang, Yosys with read_slang, GNU make, g++, Python 3, ccache;
SymbiYosys with yices and abc for `make formal`; the OpenROAD flow at `$FLOW_HOME` for
`make synth` and `make pnr`.

- Test command: `make lint test elab coverage formal mutants`
- `make test` builds each bench once per configuration with line, branch and cover-point
  coverage on (assertions on, random initial state, fixed seeds) and runs every test list;
  `make coverage` merges and reports the coverage data of that same run, so the coverage
  run is the test run. `make mutants` reuses its builds and results.
- Main top-level simulation (one bulk OUT and one bulk IN end to end): `make sim`
- Outside CI: `make synth` (composite: synthesis and slow-corner STA), `make pnr`
  (single-function: layout and sign-off read at both corners), `make gl` (single-function
  netlist: bulk_smoke in the top-level bench, and the reset check from X in Icarus).

`rtl/mkv_usbdev_composite.f` and `rtl/mkv_usbdev_single.f` list the RTL of each
configuration; `dv/` holds the benches (test inputs in `dv/tests/cases/`), the formal
harnesses (`dv/formal`) and the mutant table (`dv/mutants`); `syn/` the elaboration,
synthesis, layout and timing scripts. `doc/` has the specification, the verification plan,
the formal results, the mutant table and the design-review table.

## Measured results
Figures from `make test` (Verilator 5.052, fixed seeds), both configurations unless noted.

| figure | requirement | measured | make target (bench/test) |
|---|---|---|---|
| RxActive falling to TxValid, worst per answer class (IN data, NAK, STALL; iso ZLP; OUT ACK, NYET, NAK, STALL; PING ACK, NAK, STALL; SETUP ACK) | <= 8 utmi_clk cycles, every class seen | @RESP@ | `make test`, `make coverage` (every tb test) |
| device NAKs, 64 back-to-back 512-byte bulk OUT packets, OBI read latency 40, gnt stalled 25 % | 0 | 0 | `make test` (tb_top_*/throughput) |
| device NAKs, 64 back-to-back 512-byte bulk IN packets, same memory | 0 | 0 | `make test` (tb_top_*/throughput) |
| bus-side bulk throughput, same runs | none stated | OUT 52.5-52.8 MB/s, IN 52.3 MB/s | `make test` (tb_top_*/throughput) |
| device NAKs, 512-byte bulk OUT and IN interleaved, both rings' DMA on one OBI port, same memory | 0 | 0 both ways | `make test` (tb_top_*/bulk_both_ways) |
| bus-side throughput, same run | none stated | OUT 26.7 MB/s, IN 26.4 MB/s | `make test` (tb_top_*/bulk_both_ways) |
| DMA words per sys_clk cycle, 512-byte jobs, latency 40, 25 % stall | budget about 4/(L+2) = 0.095 | IN 0.0933, OUT 0.0948 | `make test` (tb_dma_*/throughput_*) |
| turnaround timeout, PhyDelayCycles = 13 | HS 102 + 13, FS 90 + 13 | 115, 103 cycles | `make test` (tb_pkt/timer_*) |
| non-aon clock edges over 10 ms of suspend (utmi_clk, sys_clk, every gated clock) | 0 | 0 | `make test` (tb_top_*/suspend_activity) |
| sys_clk cycles with every dma and regs flop enable low (dma core flops counted while their clock gate is open), HS idle with only SOFs, 4 ms | >= 90 % | 100.00 % (1,599,968 of 1,600,000) | `make test` (tb_top_*/sof_idle_enables) |
| resume K on LineState to clk_req_o and wake_irq_o, K phase swept over the aon_clk period | <= 3 aon_clk cycles | 2 edges; 3 with the synchronizer's first stage resolving late (injected) | `make test` (tb_top_*/wake_latency, wake_sweep_*) |
| iso IN underruns, mult 3, MPS 1024, bulk IN and OUT busy, OBI latency 40, gnt stalled 25 %, two SOFs lost | 0 | 0 | `make test` (tb_top_composite/iso_hibw) |
| device remote-wakeup K | 1-15 ms | 2.0 ms | `make test` (tb_top_*/rwake_race) |
| RTL line / branch coverage, overall | >= 90 % / >= 90 % | @COV@ | `make coverage` |
| RTL line / branch coverage, worst unit | >= 85 % each | @COVUNIT@ | `make coverage` |
| cover points of the verification plan hit | every one | @COVPTS@ | `make coverage` |
| formal proofs (unbounded): mkv_cdc_hs, IN and OUT ring occupancy, dma tag FIFO, register OBI port | proved | @FORMAL@ | `make formal` (doc/formal.rst) |
| one-line RTL mutants killed | 30, at most 2 waived | @MUT@ | `make mutants` (doc/mutants.rst) |
| worst setup slack, composite, ASAP7 slow corner, after synthesis (ideal clocks, no wires) | >= 0 at 400 / 60 / 0.032768 MHz | sys +1126 ps, utmi +12995 ps, aon +24.4 us; TNS 0 (before this release's RTL changes) | `make synth` |
| cell count, composite, after synthesis | none stated | 56,418 standard cells + 8 fakeregfile_128x64 (same run) | `make synth` |
| CI (`bash .ci/run`) on a clean clone | within 120 min on 2 cores | @CI@ | `.ci/run` |

@COVTABLE@

## Known issues
Features not yet built or not yet measured, and weaknesses found and left open:

@KNOWN@

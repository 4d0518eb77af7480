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
| RxActive falling to TxValid, worst per answer class (IN data, NAK, STALL; iso ZLP; OUT ACK, NYET, NAK, STALL; PING ACK, NAK, STALL; SETUP ACK) | <= 8 utmi_clk cycles, every class seen | 4 cycles in each of the 12 classes (every class seen) | `make test`, `make coverage` (every tb test) |
| device NAKs, 64 back-to-back 512-byte bulk OUT packets, OBI read latency 40, gnt stalled 25 % | 0 | 0 | `make test` (tb_top_*/throughput) |
| device NAKs, 64 back-to-back 512-byte bulk IN packets, same memory | 0 | 0 | `make test` (tb_top_*/throughput) |
| bus-side bulk throughput, same runs | none stated | OUT 51.8 MB/s, IN 51.9-52.0 MB/s | `make test` (tb_top_*/throughput) |
| device NAKs, 512-byte bulk OUT and IN interleaved, both rings' DMA on one OBI port, same memory | 0 | 0 both ways | `make test` (tb_top_*/bulk_both_ways) |
| bus-side throughput, same run | none stated | OUT 26.7 MB/s, IN 26.4 MB/s | `make test` (tb_top_*/bulk_both_ways) |
| DMA words per sys_clk cycle, 512-byte jobs, latency 40, 25 % stall | budget about 4/(L+2) = 0.095 | IN 0.0933, OUT 0.0948 | `make test` (tb_dma_*/throughput_*) |
| turnaround timeout, pkt bench at PhyDelayCycles = 13 (the shipped configurations set 16: 118 and 106 cycles by the same rule, not measured at the top level) | HS 102 + 13, FS 90 + 13 | 115, 103 cycles | `make test` (tb_pkt/timer_*) |
| non-aon clock edges over 10 ms of suspend (utmi_clk, sys_clk, every gated clock) | 0 | 0 | `make test` (tb_top_*/suspend_activity) |
| sys_clk cycles with every dma and regs flop enable low (dma core flops counted while their clock gate is open), HS idle with only SOFs, 4 ms | >= 90 % | 100.00 % (1,599,968 of 1,600,000) | `make test` (tb_top_*/sof_idle_enables) |
| resume K on LineState to clk_req_o and wake_irq_o, K phase swept over the aon_clk period | <= 3 aon_clk cycles | 2 edges; 3 with the synchronizer's first stage resolving late (injected) | `make test` (tb_top_*/wake_latency, wake_sweep_*) |
| iso IN underruns, mult 3, MPS 1024, bulk IN and OUT busy, OBI latency 40, gnt stalled 25 %, two SOFs lost | 0 | 0 | `make test` (tb_top_composite/iso_hibw) |
| device remote-wakeup K | 1-15 ms | 2.0 ms | `make test` (tb_top_*/rwake_race) |
| RTL line / branch coverage, overall | >= 90 % / >= 90 % | lines 99.5 %, branches 98.9 % | `make coverage` |
| RTL line / branch coverage, worst unit | >= 85 % each | lpm: lines 97.7 %, branches 96.9 % | `make coverage` |
| cover points of the verification plan hit | every one | 139 of 157 (18 listed misses, below) | `make coverage` |
| formal proofs (unbounded): mkv_cdc_hs, IN and OUT ring occupancy, dma tag FIFO, register OBI port | proved | mkv_cdc_hs, IN ring occupancy, dma tag FIFO, register OBI port proved (abc pdr, k-induction); OUT ring occupancy proved with `FORMAL_LONG=1` only; two expected failures (review R-12) | `make formal` (doc/formal.rst) |
| one-line RTL mutants killed | 30, at most 2 waived | 30 of 30 killed, none waived, no equivalence proof needed | `make mutants` (doc/mutants.rst) |
| worst setup slack, composite, ASAP7 slow corner, after synthesis (ideal clocks, no wires; port delays, uncertainty, drive and load of syn/constraints.sdc) | >= 0 at 400 / 60 / 0.032768 MHz | sys +1057.7 ps, utmi +12656.2 ps, aon +24.4 us; TNS 0 | `make synth` |
| cell count, composite, after synthesis | none stated | 56,911 standard cells + 8 fakeregfile_128x64 (same run) | `make synth` |
| CI (`bash .ci/run`) on a clean clone, empty HOME | within 120 min on 2 cores | 2 cores (taskset, nproc 2): 83.5 min (builds 5 min, test 63.3 min, elab and coverage 8 s, formal 1.4 min, mutants 13.7 min); 8 cores, machine otherwise idle: 21.7 min (builds 1.4 min, test 14.4 min, elab and coverage 6 s, formal 1.3 min, mutants 4.4 min) | `.ci/run` |
| layout, single-function, ASAP7, WC and BC corners, stated clocks, port delays on every port | every net routed, no router DRC violation, no negative setup or hold slack | all nets routed, 0 DRC violations, no slew, cap or fanout violation; worst setup slack WC sys +593.0 ps, utmi +12,204.7 ps, aon +24.4 us; worst hold slack BC sys +9.9 ps, utmi +20.0 ps, aon +23.9 ps (WC +38.3, +72.0, +77.7 ps); recovery +1,350.6 ps, removal +23.4 ps (BC); 42,573 cells (6,270 um2) and 2 macros in a 15,722 um2 core; 2,980 s on 6 cores | `make pnr` |
| reset from X, single-function netlist in Icarus, LineState at SE0 and at J | every control output known after reset | passed | `make gl` |

Coverage per unit (`make coverage`, the same run as `make test`, both configurations merged;
line = lcov line record, branch = decision arm, doc/verification.rst says exactly):

| unit | lines | branches |
|---|---|---|
| pkt | 269/272 98.9 % | 112/114 98.2 % |
| prot | 659/664 99.2 % | 235/240 97.9 % |
| pbuf | 478/478 100.0 % | 192/193 99.5 % |
| dma | 674/674 100.0 % | 316/316 100.0 % |
| lpm | 304/311 97.7 % | 156/161 96.9 % |
| regs | 360/360 100.0 % | 182/182 100.0 % |
| wrappers | 38/38 100.0 % | 15/15 100.0 % |
| overall | 2782/2797 99.5 % | 1208/1221 98.9 % |

No RTL line is excluded. 139 of the 157 cover points are hit; the 18 that no test reaches
yet are listed, each with what it needs, in `dv/coverage_misses.txt` (`make coverage`
fails on any other cover point with no hit, and on a listed one that is hit).

## Known issues
Features not yet built or not yet measured, and weaknesses found and left open:

- Release 1.0 is not done: the per-state power figures are not built, and the netlist has
  passed no top-level test. `make gl` (outside CI) on this RTL: synthesis of the
  single-function netlist (38,802 cells and 2 fakeregfile_128x64) and the Icarus reset
  check from X, which passed with LineState at SE0 and at J (aon_clk run at 1 MHz to keep
  it short): every control output known from the first cycle after its domain leaves
  reset. bulk_smoke on the netlist (Verilator with the platform's cell models) runs at
  under 5 us of simulated time per second and has not finished once (stopped again after
  firmware init), so the netlist test has no result.
- `make synth` times setup only: before clock trees the input ports that go straight into
  flops show hold misses of up to -35 ps with ideal clocks; `make pnr` repairs and times
  hold after the clock trees (table above).
- CI time on 2 cores: 83.5 min (measured, table above); inside the 120 minutes with 36 min
  to spare (8 cores: 21.7 min). Most of it is the power and sweep tests (3-10 ms of simulated time
  each at 400 MHz sys_clk, 2-7 CPU minutes each) and the top-level tests' high-speed
  bring-up (about 1.7 ms, 10-15 CPU seconds per test).
- 18 of the 157 cover points are not reached by any test yet (`dv/coverage_misses.txt`,
  each with what it needs): OUT NAK and PING NAK or STALL on EP0, an interrupt OUT stall,
  single-word err jobs, a reset right after a read err, every cmd slot dirty at once, and
  lpm arcs (detach and wake during suspend entry, detach and reset straight from
  SUSPENDED, events right after a resume EOP, a noise wake, a remote-wakeup grant in the
  wake check).
- `make formal` leaves out the OUT ring occupancy proof by default (about 12 CPU minutes of
  abc pdr; `make formal FORMAL_LONG=1` runs it, and it passed when run). The proof that
  the IN ring's sys-side view holds when sys_clk runs at least twice as fast as utmi_clk is
  undecided and not in the target.
- Gray occupancy (review table R-12; `make formal` expected failures): two releases of one
  ring within one period of the receiving clock can show the code for R + 3 for one cycle.
  IN rings need sys_clk slower than utmi_clk; OUT rings: the misread code implies both
  releases happened, and prot saturates its free count at two, which is then exact.
- SET_ADDRESS: firmware must write DEV_ADDR before acknowledging the SETUP; otherwise the
  new address waits for the next ACKed EP0 IN. The address word is stamped with the
  newest SETUP regs has received: if a new SETUP lands between firmware reading a
  SET_ADDRESS and writing DEV_ADDR, the address is taken for the new SETUP (firmware sees
  the refused acknowledge and must write DEV_ADDR again).
- Detached (RUN = 0): STATUS.SUSPENDED and the dma suspend stop keep their values until
  the bus reset that follows RUN = 1. The host resets a newly attached device before using
  it (USB 2.0 sections 7.1.7.5, 9.1.2) and that reset aborts every ring, so firmware arms
  after BUS_RESET; ABORT works while detached.
- Wake: WAKE_STATUS.HOST_RESUME means "the line left J", within the 3 aon_clk cycles the
  requirement allows; noise (a K shorter than a resume) reports it too, and the device
  returns to SUSPENDED by itself. Firmware takes INT_STATUS.RESUME or BUS_RESET as the
  confirmation. No test drives a noise wake.
- Wake outputs: clk_req_o and wake_irq_o are an AND-OR of state flops and the synchronized
  line; in two same-edge cases (a one-cycle non-J ending as the sticky flop rises, a
  disarm on the edge the synchronized line rises) they stay glitch-free only by gate order,
  and no synthesis constraint keeps that structure.
- Remote wakeup against a host wake: a grant on the aon_clk edge where the synchronized
  line first shows non-J wins (specification, lpm), and lpm_utmi starts the K as soon as
  utmi_clk runs, before its 2.5 us line filter has run: the device K then overlays what
  the host drives, its resume K (harmless) or a reset SE0 (2 ms of K during the reset).
  No top-level test drives that edge; `tb/rwake_race` covers the line winning.
- Clock controller: clk_req_o may rise again before clk_ack_i has fallen, and the register
  port can reopen one aon_clk cycle later, so a controller must complete a stop it has
  begun within that cycle (30.5 us). The bench's controller acts within 50 ns; no test
  has a slower one, and nothing in the design checks it.
- SOF timer: after four predicted microframes in a row the numbers hold until a good SOF;
  five or more lost SOFs in a row leave FRAME behind until the next SOF. Kept on purpose:
  with both clocks at 500 ppm (USB 2.0 sections 7.1.11, 7.1.12) a prediction may drift 7.5
  cycles, so four stay inside the 60-cycle confirm window; a host that sends no SOF for
  five microframes has stopped them (suspend follows after 3 ms of idle, USB 2.0 section
  7.1.7.6), and the next good SOF sets FRAME again.
- Iso: a microframe start (SOF or prediction) in the few cycles between an iso OUT token's
  response record and its decision can drop that packet (not tested); for hi-bw iso IN in
  the same window only a first-of-group buffer may go, so a lost SOF there can cost the
  microframe's data (zero-length DATA0 and UNDERRUN).
- Reference model: for a zero-length IN job or an OUT job with nothing to write, the
  crossing bound starts only once the DMA port is idle, so under constant traffic a NAK on
  such a job is never called an error; the count of words queued ahead is estimated from
  the other rings with work; a NAK before any read response of the job is always
  accepted; a read response left from a failed job could be matched to a new transfer
  armed at the same address (no test does this).
- mixed_random_hs_classes (both configurations) is a known failure: mixed_random's random
  stimulus does not give every answer class on every seed (seed 637 has no OUT NAK, 1637
  no IN NAK); `make coverage` checks every class over the whole suite. Each list line names
  its failure message, and the runner takes the run as that known failure only when it
  ends TEST FAILED with that message and no other failure line.
- The test runner has no wall-clock limit of its own: the benches' watchdogs count
  simulated time, so a model that hung without advancing time would hold `make test`
  until CI's own limit.
- pkt_tx has no TxReady timeout, and prot answers tokens whatever RUN is: a PHY that never
  raised TxReady for a started packet (in non-driving mode right after a detach, say)
  would hold the transmitter and, since UTMI+ modes change only with it idle, lpm_utmi's
  modes too, until reset. No test drives such a PHY.
- Detach while active: the requirements give no time for it; the specification's rule is
  bound W for the run word, then the end of a packet in transmission (up to one
  maximum-size packet) before the UTMI+ modes change. A bus reset seen during a full-speed
  data packet chirps only after the packet (legal, well inside the 7 ms chirp limit).
- The enable checker's bind lists (mkv_enable_checker) are kept by hand; no check links
  them to the elaboration rule that every dma and regs flop has an enable.
- Test weaknesses: the stray OBI response is injected only with nothing outstanding;
  wake_sweep uses 4 K phases per run (each costs a 3.3 ms suspend); the iso framing sweep
  uses MPS 16 only; mixed_random does at most one HS reset and one suspend per seed and
  aborts only transfers the host has not started; wake_latency, access_wake, rwake_race,
  fs_suspend and several later power tests drive a 1 ms host resume K (suspend_activity
  keeps the 20 ms of USB 2.0 section 7.1.7.7); sof_ppm's 1 ps time step gives +1002 and
  -1038 ppm; some single unit-bench seeds pass with real faults (doc/mutants.rst).
- Mutant draw: `shuf --random-source=<(yes 20261219)` is a periodic byte stream, so the 30
  rows are not spread evenly: 20 are in pbuf, and pkt, dma_ctx, dma_regfile and regs have
  none.
- `dv/reset_determinism.sh` (two runs with different initial state, traces compared) is
  run by hand; with two initial-state seeds it misses a one-bit unreset flop about half
  the time. `make elab`'s structural reset check is the CI check.

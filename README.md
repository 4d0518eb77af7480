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
Tools: Verilator 5.052, slang, Yosys with read_slang, GNU make, g++, python3; ccache if
present (`.ci/run` installs it).

- Main top-level simulation (one bulk OUT and one bulk IN end to end): `make sim`
- Test command: `make lint test elab coverage`
- `make test` builds each bench once per configuration, with line, branch and cover-point
  coverage on, and rebuilds it only when a file of its list or a build option changes; it
  runs every list on those binaries, longest test first, `JOBS` simulations at a time over
  all lists (default `NPROC`, the number of cores). `make coverage` then merges and reports
  the coverage data of that run (report in `build/coverage/report.txt`); it runs no
  simulation itself and fails if a test of the lists has no data from the current binaries.
- One bench alone: `make run-tb_pkt` (likewise every `RUNS` entry in the Makefile).

`rtl/mkv_usbdev_composite.f` and `rtl/mkv_usbdev_single.f` list the RTL of each
configuration; `dv/` holds the benches (test inputs in `dv/tests/cases/`), `syn/` the
elaboration, synthesis and timing scripts. `doc/` has the specification, the verification
plan and the design-review table.

## Measured results
Figures from `make test` (Verilator 5.052, fixed seeds), both configurations unless noted.

| figure | requirement | measured | make target (bench/test) |
|---|---|---|---|
| RxActive falling to TxValid, worst over every device answer | <= 8 utmi_clk cycles | 4 cycles | `make test` (tb_top_*/every test) |
| device NAKs, 64 back-to-back 512-byte bulk OUT packets, OBI read latency 40, gnt stalled 25 % | 0 | 0 | `make test` (tb_top_*/throughput) |
| device NAKs, 64 back-to-back 512-byte bulk IN packets, same memory | 0 | 0 | `make test` (tb_top_*/throughput) |
| bus-side bulk throughput, same runs | none stated | OUT 51.7 MB/s, IN 51.9-52.0 MB/s | `make test` (tb_top_*/throughput) |
| DMA words per sys_clk cycle, 512-byte jobs, latency 40, 25 % stall | budget about 4/(L+2) = 0.095 | IN 0.0933, OUT 0.0948 | `make test` (tb_dma_*/throughput_*) |
| turnaround timeout, PhyDelayCycles = 13 | HS 102 + 13, FS 90 + 13 | 115, 103 cycles | `make test` (tb_pkt/timer_*) |
| non-aon clock edges over 10 ms of suspend (utmi_clk, sys_clk, every gated clock) | 0 | 0 | `make test` (tb_top_*/suspend_activity) |
| sys_clk cycles with the dma clock gate off and the register block idle, HS idle with only SOFs, 20 ms | >= 90 % | 100.00 % (7,999,840 of 8,000,000) | `make test` (tb_top_*/sof_idle_enables) |
| resume K on LineState to clk_req_o and wake_irq_o | <= 3 aon_clk cycles | 3 (clk_req_o after 2) | `make test` (tb_top_*/wake_latency) |
| iso IN underruns, mult 3, MPS 1024, bulk IN and OUT busy, OBI latency 40, gnt stalled 25 %, two SOFs lost | 0 | 0 | `make test` (tb_top_composite/iso_hibw) |
| device remote-wakeup K | 1-15 ms | 2.0 ms | `make test` (tb_top_*/rwake_race) |
| worst setup slack, composite, ASAP7 slow corner, after synthesis (ideal clocks, no wires) | >= 0 at 400 / 60 / 0.032768 MHz | sys +1126 ps, utmi +12995 ps, aon +24.4 us; TNS 0 | `make synth` |
| cell count, composite, after synthesis | none stated | 56,418 standard cells + 8 fakeregfile_128x64 | `make synth` |

`make synth` is not part of CI; it needs the OpenROAD flow at `$FLOW_HOME`.

## Known issues
Features not yet built or not yet measured, and weaknesses found and left open:

- Not built: `make coverage` (line and branch figures; the plan's cover points are listed
  in doc/verification.rst with the tests meant to reach them, not measured), `make formal`,
  `make mutants` and `make pnr`.
- Timing is after synthesis only: no placement, clock tree or routing. Reset recovery and
  removal are not timed before the reset tree is built.
- The SOF-idle figure counts cycles with the dma clock-gate enable low and the register
  block idle (no request, no access in flight, no status or event input); it does not
  read every regs flop enable one by one.
- wake_latency, access_wake, rwake_race, fs_suspend and several later power tests drive a
  1 ms host resume K to keep run time down (suspend_activity keeps the 20 ms of USB 2.0
  section 7.1.7.7).
- Run time: `make lint test elab` took 15.3 minutes on 8 cores (179 CPU minutes of
  simulation, measured with `.ci/run` on a clean clone); the power, iso and enumeration
  tests simulate 3-10 ms each (1-3 minutes of wall time), so a 2-core machine needs an
  estimated 90-95 minutes; both are over the 10-minute aim.
- pkt_tx needs TxReady low on the first TxValid cycle (the PHY's SYNC time, UTMI+ transmit
  timing); a PHY that asserts TxReady at once would get a wrong first payload byte.
- SET_ADDRESS: firmware must write DEV_ADDR before acknowledging the SETUP; otherwise the
  new address waits for the next ACKed EP0 IN. The address word is stamped with the
  newest SETUP regs has received: if a new SETUP lands between firmware reading a
  SET_ADDRESS and writing DEV_ADDR, the address is taken for the new SETUP (firmware sees
  the refused acknowledge and must write DEV_ADDR again).
- Detached (RUN = 0): STATUS.SUSPENDED and the dma suspend stop keep their values until
  the bus reset that follows RUN = 1, so an arm written while detached waits for it.
- Hi-bw iso: a predicted microframe start landing exactly on an IN token's last byte can
  still send a buffer that is not first-of-group (needs a lost SOF and exact timing).
- SOF timer: after four predicted microframes in a row the numbers hold until a good SOF;
  five or more lost SOFs in a row leave FRAME behind until the next SOF.
- dma job table: the control fields of a job slot are not reset (masked by the slot's
  valid bit); X can load into commit fields in X-propagating simulation.
- dma: a read response with no transaction outstanding is dropped; no test drives one
  (the bench's memory never answers without a request).
- lpm_aon: a remote-wakeup request written again within about two aon_clk cycles of its
  clear can be missed; a noise wake (K shorter than a resume) still reports HOST_RESUME.
- wake_irq_o is a flop after the LineState synchronizer: it rises at the 3rd aon_clk edge in
  simulation, the 4th if the synchronizer resolves late (clk_req_o meets 3 edges either way).
- A flush sets R := W and may change both Gray bits at once; this is safe only because the
  producer ignores R until the flush ack has returned and the synchronized R equals W. This
  is reasoned and simulated, not proven.
- Top-level model: it accepts a device NAK unless a buffer is provably free (steady NAKs are
  caught by the throughput test and transfer time-outs only); it tells a stale SETUP reply
  by the SETUP bytes, so two identical SETUPs back to back could confuse it; at full speed
  it can see a firmware acknowledge or a DMA write before the host model has seen the
  matching handshake, so mixed_random answers SETUPs from its own loop and waits before
  checking an OBI err; the iso OUT model learns which packets were taken only at DONE;
  bytes done are not checked for an iso IN transfer with dropped packets.
- mixed_random: no bus resets at high speed (a HS reset needs 3 ms of idle first), iso only
  at high speed and at mult 1 (hi-bw iso is in iso_hibw and dr9_cfg_refusal).
- dr7_arm_suspend_entry checks "no DMA request in suspend" with a monitor in the test, not
  a bound checker; dr10_reset_dma_gated cannot force the held-arm path (an idle device has
  little to drain).
- sof_ppm: the 1 ps time step gives +1002 and -1038 ppm for the two runs.

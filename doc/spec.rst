mkv_usbdev specification
========================

USB 2.0 high-speed device controller. UTMI+ Level 0 8-bit PHY port, EP0 plus
``NumIn`` IN and ``NumOut`` OUT data endpoints, a dual-clock packet buffer, a
32-bit OBI register subordinate, a 32-bit OBI DMA manager and an always-on wake
domain. References: *Universal Serial Bus Specification, Revision 2.0* (cited
as USB 2.0), *UTMI+ Specification, Revision 1.0* (cited as UTMI+), *OBI 1.x
Specification* (cited as OBI).

Configurations
--------------

==================  =======  ========  ===========  ===========  ===========
configuration       NumIn    NumOut    TX RAM       RX RAM       EP0 arrays
==================  =======  ========  ===========  ===========  ===========
composite           8        8         4 KiB        4 KiB        2 x 64 B per direction
single-function     2        2         1 KiB        1 KiB        2 x 64 B per direction
==================  =======  ========  ===========  ===========  ===========

Both shipped configurations set ``PhyDelayCycles = 16`` (PHY TX-end plus RX-start
delay): turnaround timeout 118 utmi_clk cycles at high speed, 106 at full speed.

A *ring* is one endpoint direction: IN ring ``n`` is endpoint ``n`` IN, OUT ring
``n`` is endpoint ``n`` OUT, ring 0 is EP0. Each ring has two buffers.
Per-configuration limits: a data ring's two buffers (``2 * ceil(MPS/8)`` words
from ``BASE``) must lie inside its RAM; single-function holds one
double-buffered 512-byte ring per direction; high-bandwidth isochronous IN
(mult 2-3, MPS up to 1024) needs 2 x 1,024 bytes and fits the composite
configuration only. A configuration that does not fit is refused: the ring
stays disabled and its ``CFG_ERR`` bit is set.

Clocks and domains
------------------

======  ==========================  ===============================================
domain  clock                       units
======  ==========================  ===============================================
utmi    ``utmi_clk_i``, 60 MHz      pkt_rx, pkt_tx, prot, lpm_utmi, pbuf utmi side
sys     ``sys_clk_i``, 60-400 MHz   dma, regs, pbuf sys side
aon     ``aon_clk_i``, 32.768 kHz   lpm_aon
======  ==========================  ===============================================

``sys_clk_i`` is never slower than ``utmi_clk_i`` (the IN rings' Gray occupancy needs it);
the crossing bounds in cycles hold at any supported frequency, the bulk throughput figures
are for 400 MHz.

``rst_ni`` is asynchronous, active low; ``mkv_rst_sync`` per domain. Every
utmi <-> sys crossing is inside pbuf; every crossing to or from aon is inside
lpm. Crossing wrappers: ``mkv_sync`` (two flops, a level or one Gray bit) and
``mkv_cdc_hs`` (two-phase toggle handshake, word held until ack).

Crossing bounds
~~~~~~~~~~~~~~~

Worst time from an event at the block's ports until prot answers from the new state (the
state in force when a token's last byte arrives). Each figure is sys_clk cycles plus
utmi_clk cycles, each clock's worst phase included, one register per named pipeline stage;
``k`` counts the words queued ahead in the same channel (other rings' commits, flush
markers). Before the event the old answer is the only legal one, after the bound the new
one; in between either.

=====================  ==========================================  ========  ========
bound                  from                                        sys_clk   utmi_clk
=====================  ==========================================  ========  ========
status or cmd word     request to ack seen, sys -> utmi            5         4
out_status word        request to ack seen, utmi -> sys            4         5
X: IN sendable         last OBI read response of the packet's job  9 + 5k    9 + 4k
X0: IN, no reads       job start condition, DMA port idle          14 + 5k   9 + 4k
Y: OUT buffer free     last OBI write response of its job          3         5
Y0: OUT, no writes     job start condition, DMA port idle          8         5
OUT commit done        RxActive falling on the data packet         4 + 4k    8 + 5k
Z: EP0 unlocked        acknowledge write granted, and the DMA      26 + 5k   21 + 4k
                       transactions in flight then answered
W: register write      gnt of a ring CFG write                     6 + 5k    6 + 4k
                       gnt of a STALL, TOGGLE_CLR, DEV_ADDR or     5 + 5k    6 + 4k
                       CTRL.RUN write
E: event in registers  lpm_utmi or prot flags a bus reset, speed,  5 + 4k    2 + 5k
                       suspend, resume or SOF
S: SETUP in registers  RxActive falling on the SETUP's DATA0, and  8 + 4k    3 + 5k
                       the EP0 OUT job's OBI writes then answered
=====================  ==========================================  ========  ========

* X: tag FIFO, aligner, TX RAM write, commit (4 sys); the in_status word (request flop,
  ack synchronizer, W + 1: 5 sys; request synchronizer, capture and ack: 4 utmi); the W
  Gray bit through ``mkv_sync`` (3 utmi); prot's view and response record (2 utmi).
  X0 adds pick, load, R seen (5 sys) for a zero-length job, which starts once armed, after
  the ring's previous job and with a buffer free.
* Y: response, release, R + 1 (3 sys); the R Gray bit (3 utmi); view and record (2 utmi).
  Y0 adds pick and load (5 sys) for a packet with nothing to write (a ZLP, no room left).
* OUT commit: while it is in flight the ring shows no free buffer (prot).
* Z: EP0 IN flush marker (2 sys) and its in_status word; flush done to regs and the
  unlock slot (2 sys); cmd scanner (1 sys), at most three words ahead (one in flight, run,
  address; 15 sys + 12 utmi) and its own request (1 sys + 3 utmi); prot applies it and
  recomputes the record (2 utmi).
* W: decode (1 sys), register and set pulse (1; ring CFG adds its check stage), cmd dirty
  bit, scanner and request flop (3 sys); request synchronizer (3 utmi), cmd capture,
  prot's ring or device state, response record (3 utmi). k counts cmd words ahead
  (higher-priority dirty slots and one in flight). CTRL.RUN = 0 reaches lpm_utmi's
  state in the same cycles; its UTMI+ modes follow once a packet or K in transmission
  has ended (lpm).
* E: evt pending slot and request flop (2 utmi); request synchronizer, evt pulse and the
  register (INT_STATUS, STATUS, FRAME: 5 sys). k counts evt words ahead (higher
  priority kinds and one in flight).
* S: prot's SETUP register, pbuf's SETUP slot, request flop (3 utmi); request
  synchronizer (3 sys), the flush settle (3 sys), regs' PENDING, TAG, SETUP_LO/HI and
  INT_STATUS.SETUP (2 sys). The SETUP is EP0 OUT's flush marker, so it waits for the
  EP0 OUT job's outstanding OBI writes. It *lands* on the sys_clk edge that sets PENDING
  and TAG: an acknowledge whose decode cycle (the cycle after its gnt) is that edge's
  cycle or later names an older tag and is refused with ACK_ERR.
* At 400 and 60 MHz (k = 0): X 12, Y 7, Z 26, W 8, E 4, S 6 utmi_clk cycles, with one
  cycle for the sampling of the sys-side event.

Unit interfaces
---------------

All types are in ``mkv_pkg``. Pulses are one cycle of the named domain.

pkt_rx (utmi)
~~~~~~~~~~~~~

* UTMI inputs are registered once; ``pkt_rx_active_o`` is that registered
  RxActive and is what every other unit uses.
* ``rx_evt_t.tok_early``: pulse on the cycle after the third token byte is
  received with a good PID check and CRC5 (USB 2.0 section 8.3.5). ``tok`` holds
  the token from then until the next token.
* ``rx_evt_t.done``: pulse on the cycle after registered RxActive falls;
  ``kind``, ``ok``, ``pid``, ``len`` and ``err_*`` describe the packet. ``ok``
  needs: PID check good, known PID, CRC good, no RxError (RxError is also how the
  PHY reports a bit-stuff error), tokens exactly 3 bytes, handshakes exactly 1
  byte, data payload not past ``max_len``.
* Data payload: packed little-endian into 64-bit words (byte ``k`` in bits
  ``8k+7:8k``) and written from ``rx_dest.addr`` upward; the last word is padded
  with zeros. The two CRC16 bytes are never written. With ``wr_en = 0`` nothing
  is written. With ``setup = 1`` the first word goes out with ``rx_wr.setup``
  set and is no RAM write. Bytes past ``max_len`` are dropped and the packet is
  babble (``err_babble``, ``ok = 0``). A bad packet may already have written
  words; prot does not commit it.
* Turnaround timer (USB 2.0 section 7.1.19.1): ``prot_pkt_wait_i`` starts it;
  registered RxActive rising stops it; otherwise ``pkt_prot_timeout_o`` pulses
  after ``HsTimeout = 102 + PhyDelayCycles`` cycles (816 bit times at 8 bits
  per cycle) at high speed or ``FsTimeout = 90 + PhyDelayCycles`` cycles (18 bit
  times at 5 cycles per bit) at full speed.

pkt_tx (utmi)
~~~~~~~~~~~~~

* ``tx_req_t`` is taken on a cycle when ``valid`` is high and
  ``pkt_prot_tx_busy_o`` is low. ``busy`` stays high from the request until
  TxValid falls; ``pkt_prot_tx_done_o`` pulses then.
* Packet: PID byte ``{~pid, pid}``, then for data packets ``len`` payload bytes
  read from the buffer from ``addr`` (words little-endian, as pkt_rx writes them),
  then CRC16 low byte first.
* TxReady pacing (UTMI+ transmit timing): a byte leaves on each cycle with TxValid
  and TxReady high, exactly once; DataOut holds while TxValid is high and TxReady
  low. TxReady may be high from the first TxValid cycle (the PID leaves there) and
  low for any run of cycles later; TxValid stays high from the PID to the last CRC
  byte.
* TxValid rises (take = the cycle ``valid`` is seen with ``busy`` low):

  =========================================  =====================================
  request                                    TxValid first high
  =========================================  =====================================
  handshake, zero-length data                take + 1
  data, early read hit                       take + 1
  data, no early read                        take + 2 (``RamRdLat``)
  =========================================  =====================================

  and never before ``TxGapCycles`` (2) cycles after registered RxActive fell.
* ``pkt_lpm_tx_idle_o``: TxValid is low now and stays low next cycle (idle, no
  request, no drive-K); lpm_utmi changes its UTMI+ modes only then.
* Early read: ``prot_pkt_tx_early_rd_i`` {valid, addr} is prot's word 0 address
  on the cycle it registers a data request with payload. pkt_tx reads it if idle;
  it is a hit when the next cycle takes a data request with payload from that
  ``addr``. Any other early read is dropped (its data is never used).
* Buffer reads: ``ram_rd_t`` with read data ``RamRdLat`` (2) cycles later; TxValid
  waits until payload word 0 is in the two-word prefetch, which then keeps up with
  TxReady high on every cycle.
* ``lpm_pkt_drive_k_i``: while high and no packet is in progress, TxValid = 1
  and DataOut = 0x00 (chirp K and resume K; lpm sets OpMode 2).

prot (utmi)
~~~~~~~~~~~

Every cycle prot computes a registered response record per ring from local
state only (ring configuration from cmd, stall, toggle, lock, the pbuf views).
A token only selects its ring's record; nothing waits on sys_clk. Response
time: the data or handshake PID reaches TxValid within 8 utmi_clk cycles of
RxActive falling on the token (or on the OUT/SETUP data packet), counted in edges
from the first utmi_clk edge that samples RxActive low to the first that samples
TxValid high.

Address filter: tokens whose address differs from the device address are
ignored, except, while a new address is pending, tokens to that address (see
Device address). Tokens for an endpoint above ``NumIn``/``NumOut`` or a disabled
ring get no response.

=========================  ==================================================
token, ring state          response
=========================  ==================================================
IN, stalled                STALL
IN, head ready             DATA0/1 by the ring's toggle, head buffer's bytes
IN, head not ready         NAK (also while status or count is crossing)
OUT, stalled               STALL after good data
OUT, 2 free buffers        ACK after good data with the expected toggle
OUT, 1 free buffer         NYET (HS bulk or control), ACK (interrupt, FS)
OUT, none free             NAK after good data, payload not written
OUT, stale toggle          ACK (or NYET/NAK by the record), no commit, data dropped
PING (HS only), stalled    STALL
PING, >= 1 free buffer     ACK
PING, none free            NAK
data bad (CRC, RxError..)  no response, no commit
=========================  ==================================================

* IN: after the data packet prot starts the turnaround timer. ACK: toggle
  flips, ``prot_pbuf_in_release_o`` for the ring. Timeout, corrupt or other
  handshake: toggle and buffer stay; the retry sends the same data and PID.
  ``prot_pbuf_in_busy_o[ring]`` is high from taking the head until the
  handshake or timeout.
* OUT: the record taken at the token decides the handshake; data goes to the
  free buffer (``out_free.buf_idx``); with a good packet and the expected
  toggle prot sends ``commit_t {ring, buf, len}`` (held until
  ``pbuf_prot_out_commit_ready_i``), flips the toggle and answers. A ring with a
  commit or flush in flight shows ``free = 0``.
* Data PIDs on bulk, control and interrupt rings are DATA0/DATA1 only.
* Iso IN: no handshake; the buffer is released at the end of the packet. No
  buffer ready, stalled or crossing: zero-length DATA0 and underrun. Hi-bw
  (mult 2-3): the head buffer goes with dma's PID; after DATA0 or mult packets
  the ring sends zero-length DATA0 until the next microframe; these raise no
  underrun.
* Iso IN group start: a microframe must begin with a first-of-group buffer
  (``in_head.first``). While the ring has sent nothing in the current
  microframe, a head buffer that is not first-of-group (the rest of a group the
  host stopped reading) is released unsent through the same release as an iso
  packet, one per cycle when no transaction releases, until a first-of-group
  buffer is at the head; buffers committed late are dropped the same way. Each
  drop raises the ring's underrun. Other ring types always see ``first = 1``.
  A first-of-group buffer goes only as the first packet of a microframe; one at
  the head later in the microframe (behind a cut group) gets the zero-length
  DATA0 with underrun and waits for the next microframe.
* Iso IN framing against the microframe start (a good SOF or a prediction,
  ``uframe_start`` on cycle S): an IN token's record is built on the cycle before
  ``tok_early`` (E - 1) and decided on ``done`` (D). The packet belongs to the
  microframe current at D; the ring's packet count counts it there.

  ==================  ==========================================================
  S                   IN token answer
  ==================  ==========================================================
  S < E               record already in the new microframe: by the record
  E <= S <= D         head buffer sent only if it was in the record and is
                      first-of-group; else zero-length DATA0 and underrun (it
                      is the new microframe's DATA0: the ring sends nothing more
                      until the next start)
  S > D               packet counted in the old microframe; the new one starts at
                      count 0, so the rest of the group after the release is
                      dropped as stale
  ==================  ==========================================================
* SOF: good SOF tokens set the 11-bit frame; the microframe counts SOFs with the
  same frame number (0-7) and restarts on a new one. A timer predicts a missed SOF
  at its nominal time (7,500 cycles HS, 60,000 FS, after the last SOF or
  prediction) and steps microframe and frame; a good SOF within 60 cycles (1 us)
  after a prediction is the predicted one, late by jitter and clock tolerance: it
  realigns the timer and is not counted again (DR-17). After four predictions in
  a row the bus is taken as having stopped SOFs and the numbers hold until the
  next good SOF. evt SOF per good SOF and
  per prediction, so ``FRAME`` and ``INT_STATUS.SOF`` follow every (micro)frame
  start, seen or predicted.
* cmd: ``CmdRingCfg``, ``CmdStall``, ``CmdToggleClr`` (toggle to DATA0),
  ``CmdAddress``, ``CmdUnlock``, ``CmdRun``. Words whose epoch is not prot's
  current epoch are dropped, except ``CmdRun``.
* Device address: ``CmdAddress`` carries the tag of the SETUP it was written
  for; prot takes it as pending only if that tag is the newest SETUP's, and
  every accepted SETUP cancels a pending address (SET_ADDRESS abandoned). A
  pending address takes effect after the next ACKed EP0 IN (the SET_ADDRESS
  status stage, USB 2.0 section 9.4.6), or on a good IN, OUT, SETUP or PING
  token to the pending address, which is then answered: the status stage's
  ACK was lost and no other device can own that address. Both are known at
  the token's last byte, inside the response time.
* Bus reset (pulse from lpm_utmi): epoch + 1, address 0, every toggle DATA0,
  every stall and the EP0 lock cleared, data rings disabled (EP0 keeps its
  configuration), a flush request for every OUT ring, evt bus reset with the
  new epoch. In-progress transactions are dropped.
* SETUP (control transfers): only to EP0, DATA0, exactly 8 bytes, good CRC;
  then always ACKed, also when EP0 is stalled or full. It clears both EP0
  stalls, sets both EP0 toggles to DATA1, locks EP0 (NAK on IN, OUT, PING) and
  sends ``setup_t {data, tag}`` (tag + 1 per SETUP) to pbuf, which sends it on
  out_status as EP0 OUT's flush marker. The lock ends on ``CmdUnlock`` whose tag
  equals the newest SETUP's. An EP0 OUT or PING while an EP0 IN packet awaits
  its ACK counts as that ACK (USB 2.0 section 8.5.3.3); a flush of EP0 IN (ABORT,
  SETUP, bus reset) ends the wait, whichever buffer the next packet takes.

pbuf (utmi + sys)
~~~~~~~~~~~~~~~~~

* Arrays: TX RAM (sys writes, utmi reads), RX RAM (utmi writes, sys reads),
  and one 16-word EP0 array per direction. ``pbuf_addr_t`` bit 9 selects the EP0
  array (word = ``{buf, word[2:0]}``), else the main RAM word. Read latency 2.
* Occupancy per ring: producer count W and consumer count R, 2-bit Gray, each
  bit crossing by ``mkv_sync``; ``W - R`` in {0, 1, 2}; buffer index = bit 0 of
  the binary count.
* Commit: the producer sends ``{ring, buf, len, pid, first}`` on its status channel;
  the consumer stores it in its status register ``[ring][buf]`` and acks; the
  producer increments W after the ack. The consumer's view turns ready only
  when it sees the new W.
* Release: the consumer increments R (prot on ACK; dma after its last write
  response).
* Flush: the producer sends ``{ring, W}`` on the same channel as its commits
  (IN: ``dma_pbuf_in_flush_i``, OUT: ``prot_pbuf_out_flush_i`` and SETUP). The
  consumer holds it at the channel head until it holds no buffer of that ring
  (``prot_pbuf_in_busy_i`` or ``dma_pbuf_out_busy_i`` low), then sets R := W and
  acks; while it waits, that ring's view is not ready. A release when R = W does
  nothing. ``pbuf_regs_in_flush_done_o`` pulses when an IN flush is acked.
  ``pbuf_dma_ep0_abort_o`` is high while a SETUP waits at the out_status head.
* cmd (sys -> utmi): regs gives values and one set pulse per slot (ring config,
  stall, toggle clear per ring; address; unlock; run). pbuf keeps a dirty bit per
  slot and sends dirty slots, highest priority first (run, address, unlock, then
  per ring config, stall, toggle clear, IN before OUT, ring 0 first), each with
  the sys-side epoch at the time the slot was set (pbuf takes it from bus reset evt
  words), so a write made before sys learned of a reset is dropped by prot. The
  address and EP0 stall slots are also stamped, when set, with the tag of the
  newest SETUP delivered to regs (pbuf keeps a copy from ``pbuf_regs_setup_o``).
  A slot's word does not leave in the cycle the slot is set, so value and stamps
  agree. A value changed while its word is in flight is sent again. Nothing is
  lost while utmi_clk is stopped.

  ==============  ========  ===========================================================
  channel         kind      fields
  ==============  ========  ===========================================================
  in_status       commit    ring, buf, len, pid (dma's tag, hi-bw iso), first (first
                            buffer of a microframe group: 1 on every buffer except
                            the second and third of a hi-bw iso group)
  in_status       flush     ring, W
  cmd             all       kind, epoch (at the slot's set)
  cmd             ring cfg  dir, ring, cfg
  cmd             stall     dir, ring, stall; EP0: tag (newest SETUP at the set)
  cmd             toggle    dir, ring
  cmd             address   addr, tag (newest SETUP at the set)
  cmd             unlock    tag (the acknowledged SETUP)
  cmd             run       run, hs_en (taken whatever its epoch)
  ==============  ========  ===========================================================
* evt (utmi -> sys): one pending slot per kind; a newer value overwrites a
  pending one, masks and error flags accumulate; fixed priority bus reset,
  speed, suspend, resume, stall cleared, error, underrun, SOF.
  ``pbuf_sys_evt_o`` is a one-cycle pulse per word in sys.

dma (sys)
~~~~~~~~~

Per ring: a transfer (byte address, byte length, ZLP and IRQ flags). A job is
one buffer. Scheduler: periodic rings (iso, interrupt) before bulk and control,
round robin within a class; a ring has at most one job in flight and is skipped
while it does; jobs of different rings overlap. Pipeline: pick, load context,
request generator, OBI, in-order tag FIFO (depth 4), aligner, TX RAM write,
write-back. OBI manager: address phase held from req until gnt; at most four
outstanding transactions, reads and writes together; responses in order and
always accepted.

* IN: MPS packets, the last short; a length of 0, or a multiple of MPS with
  ZLP set, adds one zero-length packet. The transfer is done when its last
  commit has been released (``in_space.empty``).
* Hi-bw iso IN (mult 2-3): packets in microframe groups of
  ``min(mult, packets left)``, tagged DATA2/DATA1/DATA0 down to DATA0; the
  commit's ``first`` is set on a group's first packet. Every packet of other
  rings, and of mult 1 iso rings, is committed with ``first = 1``.
* OUT: done on a short packet (zero length included) or when the length is
  used up; a longer packet writes what fits and sets ``OVERRUN``. The buffer is
  released after the last write response. A transfer of LEN 0 ends on the next
  packet: a zero-length one sets ``SHORT``, one with data sets ``OVERRUN`` (and
  ``SHORT`` if shorter than MPS) and writes nothing.
* Unaligned byte addresses: reads fetch whole words and drop bytes; writes
  use byte enables on the first and last word.
* err response: the ring's job stops issuing, its remaining responses are
  dropped, no commit (IN) or release (OUT); the ring halts with ``ERR`` set and
  its error interrupt; other rings go on. Arming again restarts it.
* Bus reset (evt): every job is aborted, outstanding responses are drained
  and dropped (data and err), every IN ring gets a flush, transfers end with
  ``ABORTED``; arm writes that arrive during the drain take effect after it.
* Held arm: an ARM written while the ring is not armed but still drains (its
  aborted or failed job's responses, or its flush, outstanding; EP0 also while
  a SETUP abort is in force) is held and applied when the drain ends; the ring
  reads BUSY meanwhile. A new SETUP (EP0) or ABORT drops a held arm.
* Core clock gate: enabled from ungated state and inputs, and by a flop set by
  reset that clears a few cycles after it on the free-running clock (the reset
  net reaches only asynchronous pins).

lpm (utmi + aon): power
~~~~~~~~~~~~~~~~~~~~~~~

lpm_utmi detects suspend and drives the resume and remote-wakeup K; lpm_aon
(``aon_clk_i``) owns SuspendM, ``clk_req_o`` and the wake detector. Every aon
input passes ``mkv_sync``.

lpm_utmi changes XcvrSelect, TermSelect and OpMode only while the transmitter is
idle (UTMI+): a state left while a packet or a K is on the bus (RUN = 0, a bus reset)
ends a K at once, lets a packet finish, and takes the new modes once TxValid has
fallen; a K starts only with the transmitter idle. So RUN = 0 while active (bound W)
detaches one cycle after TxValid falls, and a bus reset seen during a full-speed data
packet chirps once the packet has ended. RWAKE_DONE means the grant was given and the K
started, also when a detach then cuts the K.

=====================  ==================================  ===========================
lpm_utmi timing        utmi_clk cycles                     USB 2.0 section 7.1.7
=====================  ==================================  ===========================
bus idle               183,000 (3.05 ms): HS reverts to    3.0-3.125 ms
                       FS terminations, FS suspends
HS revert sample       12,000 (200 us) after the revert:   100-875 us
                       SE0 is a reset, J a suspend
reset SE0, host chirp  150 (2.5 us) filter                 2.5 us
device chirp K         66,000 (1.1 ms)                     >= 1.0 ms, ends <= 7.0 ms
host chirp wait        120,000 (2.0 ms), else FS           1.0-2.5 ms
remote-wakeup K        120,000 (2.0 ms)                    1-15 ms
=====================  ==================================  ===========================

================  ==========  =======  =====================================================
lpm_aon state     SuspendM    clk_req  leaves on
================  ==========  =======  =====================================================
ACTIVE            1           1        utmi suspend flag with RUN = 1 -> SUSPEND_ENTRY
SUSPEND_ENTRY     1           1        non-J, flag low or RUN = 0 -> WAKING;
                                       quiescent -> SUSPENDED
SUSPENDED         0           wake     non-J, remote-wakeup grant or RUN = 0 -> WAKING
WAKING            1           1        ``clk_ack_i`` and flag low -> ACTIVE
================  ==========  =======  =====================================================

* Clock handshake: ``clk_req_o`` / ``clk_ack_i`` is four-phase with the chip's
  clock controller and gates sys_clk only (utmi_clk follows SuspendM at the PHY).
  ``clk_ack_i`` high means sys_clk runs. The controller raises it only while
  ``clk_req_o`` is high, once sys_clk runs, and may stop sys_clk and lower it only
  after ``clk_req_o`` has fallen, which happens only in SUSPENDED with the
  register port closed. ``clk_req_o`` may rise again before ``clk_ack_i`` has
  fallen: the register port can reopen on the next aon_clk edge, so a stop the
  controller has begun must take effect within one aon_clk cycle (30.5 us) of the
  rise, or not at all. lpm_aon reads ``clk_ack_i`` (through ``mkv_sync``) only to
  leave WAKING and never waits for its fall, so an ack that the controller has
  not yet lowered after the last fall of ``clk_req_o`` also ends WAKING.

* Suspend entry: the suspend evt latches dma's stop (no new picks);
  ``dma_lpm_quiescent`` rises once no job, OBI transaction, commit, release or
  flush is left, and falls when a resume or bus reset evt releases the stop.
  Arms written after the evt wait for that release. SuspendM falls about 3
  aon_clk cycles after the suspend flag once dma is quiescent (the flag's and
  quiescent's synchronizers), ``clk_req_o`` 5 aon_clk edges later (port close):
  with the 3.05 ms of idle that detects suspend, far inside the 10 ms of USB 2.0
  section 7.1.7.6.
* Wake detector: LineState armed from suspend entry; any non-J (SE0, K, SE1)
  raises ``clk_req_o`` and ``wake_irq_o`` on the same aon edge, both straight
  from the synchronizer's output through an AND with stable state flops (and,
  for ``wake_irq_o``, an OR with its sticky flop), then sets
  ``WAKE_STATUS.HOST_RESUME`` on the next edge. With A1 the first aon edge after
  the line leaves J, both rise on A2, or on A3 when the synchronizer's first
  stage resolves late: never later than the 3rd edge. ``wake_irq_o`` falls when
  software writes 1 to HOST_RESUME (``regs_lpm_wake_ack``). HOST_RESUME means
  "the line left J": a resume is confirmed by INT_STATUS.RESUME at the end of
  the host's K, or by BUS_RESET; after noise the device returns to SUSPENDED by
  itself. Once utmi_clk runs, lpm_utmi takes a K held for 150 cycles (2.5 us) as a
  resume and an SE0 held as long as a reset; a non-J that ends sooner, followed by
  150 cycles of J, is noise. ``wake_irq_o`` falls within 3 aon_clk cycles of the
  HOST_RESUME write (the acknowledge crosses by ``mkv_cdc_hs``; the line term is off
  from the edge after the wake).
* Access wake: in SUSPENDED ``clk_req_o`` follows the OBI subordinate
  req, ``regs_lpm_busy`` (granted, response pending) and any sys <-> aon
  handshake still open; USB stays suspended. The register port's manager may
  run on a clock that keeps running (sys_clk is that clock, gated): it holds
  req until gnt; gnt and rvalid are one sys_clk cycle each and clk_req stays up
  until the response is given, so a stopped sys_clk never shows either high.
* Port close: before ``clk_req_o`` may fall in SUSPENDED, lpm_aon raises
  ``lpm_regs_stop`` (synchronized into sys); regs then grants nothing and lpm
  reports the port closed once no access, response or sys -> aon handshake is
  open. lpm_aon lets clk_req fall only after stop has been up for three aon
  edges and closed is seen, so the last sys_clk edge can never raise a gnt. A
  req while closed waits, held, for access wake; stop falls when req is seen.
* Remote wakeup: ``RWAKE_REQ`` with ``CTRL.RWAKE_EN``, granted in SUSPENDED
  on the aon_clk edge after lpm_aon's timer has counted 165 cycles (5.04 ms) in
  SUSPEND_ENTRY and SUSPENDED from the edge on which it entered SUSPEND_ENTRY: at
  the earliest the 166th edge after that one, 5.07 ms (USB 2.0 section 7.1.7.7:
  the bus has then been idle for more than 8 ms); lpm_utmi sends a 2 ms K. A
  grant on the edge where the synchronized line first shows a wake (A2, or A3
  with late resolution) still wins: device K, RWAKE_DONE, no HOST_RESUME, no
  ``wake_irq_o``. A line wake shown on an earlier edge wins: no K,
  ``RESUMED_BY_HOST``; so does a request that reaches its synchronizer together
  with the line (``tb/rwake_race``). No grant while ``CTRL.RUN`` = 0.
  ``RWAKE_REQ`` reads 1 from the write until the sys_clk edge on which regs
  takes the RWAKE_DONE or RESUMED_BY_HOST word; a 1 written after that edge is
  a new request (lpm_aon releases the served one only once that word's ack has
  returned), so no request is lost.
* Software detach in suspend: ``CTRL.RUN`` = 0 (written through an access
  wake) reaches lpm_aon as ``regs_lpm_run``; in SUSPEND_ENTRY or SUSPENDED it
  goes to WAKING with the wake detector disarmed, so utmi_clk restarts and the
  run word reaches lpm_utmi, which goes detached (TermSelect 0, OpMode
  non-driving) and drops its suspend flag: about 3 aon cycles after the write
  plus the PHY's clock start. No wake is reported (no ``WAKE_STATUS`` bit, no
  ``wake_irq_o``, no RESUME interrupt): software knows it detached. While RUN =
  0 the device stays ACTIVE with its clocks requested and detects no suspend.
  ``STATUS.SUSPENDED`` and dma's stop keep their values until the bus reset
  that follows RUN = 1: the host resets a newly attached device before using it
  (USB 2.0 sections 7.1.7.5, 9.1.2) and that reset aborts every ring, so
  firmware arms after BUS_RESET.

========================  =====================================================
sys net                   meaning
========================  =====================================================
``dma_lpm_quiescent``     level, flop: stop latched and nothing in flight
``regs_lpm_busy``         level, flop: OBI access granted, response not given
``regs_lpm_rwake_req``    level: ``RWAKE_REQ[0]``
``regs_lpm_rwake_en``     level: ``CTRL.RWAKE_EN``
``regs_lpm_run``          level, flop: ``CTRL.RUN``
``regs_lpm_wake_ack``     pulse: software wrote ``WAKE_STATUS`` with [0] = 1
``lpm_regs_wake_set``     pulses, ``WAKE_STATUS`` bit order
========================  =====================================================

Register map
------------

32-bit registers, byte offsets in a 4 KiB window. Reads of reserved bits return
0. Any access to an unmapped offset, or to a ring above ``NumIn``/``NumOut``,
returns an OBI err response and changes nothing. W1C: write 1 to clear.
gnt is a flop: it rises for one cycle on a sys_clk edge that saw req with no access
in flight, so a stopped sys_clk never grants (access wake starts the clock first).
Counting the cycle in which req rises (port idle) as the first, gnt is high in the
second and rvalid in the fourth; in the fifth for a DMA register (``IN_ADDR`` ..
``OUT_XSTAT``), except an EP0 ``XCTRL`` ARM refused because a SETUP is pending and an
err answer for a ring above ``NumIn``/``NumOut``, which answer in the fourth. Every
field resets to 0 except HS_EN (1) and ID; MULT reads 1 from reset and when 0 is
written.

=========  ===========  ====  ============================================================
offset     name         type  fields
=========  ===========  ====  ============================================================
0x000      ID           RO    [7:0] version 0x01, [11:8] NumIn, [15:12] NumOut,
                              [23:16] TX RAM KiB, [31:24] RX RAM KiB
0x004      CTRL         RW    [0] RUN (soft connect), [1] HS_EN (reset 1),
                              [2] RWAKE_EN
0x008      STATUS       RO    [0] HS, [1] SUSPENDED, [7:4] EPOCH (bus resets mod 16)
0x00C      DEV_ADDR     RW    [6:0] device address (after the next ACKed EP0 IN or a token
                              to it; dropped by a newer SETUP)
0x010      FRAME        RO    [10:0] frame, [13:11] microframe
0x014      INT_STATUS   W1C   [0] BUS_RESET, [1] SUSPEND, [2] RESUME, [3] SOF,
                              [4] SETUP, [5] WAKE, [6] PKT_ERR, [7] CFG_ERR, [8] SPEED
0x018      INT_ENABLE   RW    same bits as INT_STATUS
0x01C      ERR_STATUS   W1C   [0] CRC, [1] PID, [2] RX, [3] BABBLE, [4] TIMEOUT, [5] SEQ
0x020      IN_DONE      W1C   [n] IN ring n transfer done
0x024      IN_DONE_EN   RW
0x028      OUT_DONE     W1C   [n] OUT ring n transfer done
0x02C      OUT_DONE_EN  RW
0x030      IN_ERR       W1C   [n] IN ring n halted on an OBI err
0x034      IN_ERR_EN    RW
0x038      OUT_ERR      W1C   [n] OUT ring n halted on an OBI err
0x03C      OUT_ERR_EN   RW
0x040      UNDERRUN     W1C   [n] iso IN ring n sent a zero-length packet for lack of data,
                              or dropped the rest of a cut hi-bw group
0x044      UNDERRUN_EN  RW
0x048      CFG_ERR_IN   W1C   [n] IN ring n configuration refused
0x04C      CFG_ERR_OUT  W1C   [n] OUT ring n configuration refused
0x050      SETUP_LO     RO    SETUP bytes 0-3 (byte 0 in [7:0])
0x054      SETUP_HI     RO    SETUP bytes 4-7
0x058      SETUP_CTRL   RW    [0] PENDING (RO), [1] ARM_ERR (W1C), [2] ACK_ERR (W1C),
                              [7:4] TAG (RO); write [0] = 1 with [7:4] = TAG: acknowledge
0x060      WAKE_STATUS  W1C   [0] HOST_RESUME (line left J in suspend; writing 1 also
                              clears wake_irq_o), [1] RWAKE_DONE, [2] RESUMED_BY_HOST;
                              any set also sets INT_STATUS.WAKE
0x064      RWAKE_REQ    RW    [0] request remote wakeup; cleared when RWAKE_DONE or
                              RESUMED_BY_HOST is set
0x100+8n   IN_CFG[n]    RW    [10:0] MPS, [12:11] TYPE (0 control, 1 iso, 2 bulk,
                              3 interrupt), [14:13] MULT (0 reads as 1), [15] ENABLE,
                              [24:16] BASE
0x104+8n   IN_CTRL[n]   RW    [0] STALL, [1] TOGGLE_CLR (write 1, reads 0)
0x180+8n   OUT_CFG[n]   RW    as IN_CFG
0x184+8n   OUT_CTRL[n]  RW    as IN_CTRL
0x200+16n  IN_ADDR[n]   RW    [31:0] byte address in system memory
0x204+16n  IN_LEN[n]    RW    [19:0] transfer length in bytes
0x208+16n  IN_XCTRL[n]  RW    [0] ARM (write 1 starts; reads 1 while armed), [1] ZLP,
                              [2] IRQ (raise IN_DONE), [3] ABORT (write 1, reads 0)
0x20C+16n  IN_XSTAT[n]  RO    [19:0] bytes done, [24] DONE, [25] ERR, [26] OVERRUN,
                              [27] SHORT, [28] ABORTED, [29] ARM_ERR, [31] BUSY
0x300+16n  OUT_ADDR[n]  ...   as IN_ADDR .. IN_XSTAT for OUT ring n
=========  ===========  ====  ============================================================

* ``CFG`` writes that set ENABLE are checked: a data ring's region outside its
  RAM, an MPS of 0 or above 1024 (512 for bulk, 64 for control and for EP0), or
  mult above 1 outside the composite iso IN case is refused: the write keeps its
  fields with ENABLE = 0 and sets the ring's ``CFG_ERR`` bit. EP0 ignores BASE.
* ``INT_STATUS``: each bit is an event, set when it happens and cleared only by
  writing 1. PKT_ERR sets with any ``ERR_STATUS`` bit, CFG_ERR with any
  ``CFG_ERR_IN``/``CFG_ERR_OUT`` bit, SPEED when a bus reset's speed is settled (HS
  after the chirp handshake, else FS).
* ``ERR_STATUS``: CRC (CRC5 or CRC16 bad, or a token not 3 bytes, a handshake not 1,
  a data packet under 3), PID (check nibble bad or reserved PID), RX (RxError),
  BABBLE (data past the ring's MPS), TIMEOUT (no handshake or data within the
  turnaround timeout), SEQ (a good packet that does not fit the transaction).
* ``XSTAT``: BUSY reads 1 while the ring is armed, holds an arm, or drains (an ABORT,
  err, SETUP abort or bus reset, until the ring's outstanding OBI responses are in
  and, for IN, its flush marker has gone to pbuf). SHORT: ended on a packet shorter
  than MPS. OVERRUN: the last packet held more bytes than were left. Both may be set.
* ``XCTRL`` ARM while armed or holding an arm, or on a disabled ring, is ignored
  and sets ``ARM_ERR``; a refused ARM changes no register. An ARM while only a drain
  is open is held (dma section) and keeps its own ZLP and IRQ (XCTRL reads them, with
  ARM = 1); the packets of its transfer queue behind the flush marker, so they go once
  the flush is applied (it waits for a packet awaiting its handshake, up to the
  turnaround timeout). ARM clears DONE, ERR, OVERRUN, SHORT, ABORTED, ARM_ERR and the
  byte count; a held ARM does so when it applies. ABORT stops the job (IN: flush of the
  ring's buffers).
* ``ADDR``, ``LEN``, ZLP and IRQ are read while the transfer runs: write them only
  while BUSY = 0. ZLP and IRQ take a write only with an accepted ARM or while BUSY
  = 0.
* EP0 ``XCTRL`` ARM and EP0 ``CTRL`` STALL writes are refused while a SETUP is
  pending (ARM: ``SETUP_CTRL.ARM_ERR``, XCTRL and XSTAT unchanged; STALL: unchanged).
* Firmware reads ``SETUP_CTRL`` first, then ``SETUP_LO``/``SETUP_HI``: a SETUP
  landing between the reads then shows as a refused acknowledge, never as a
  request mixed from two SETUPs. An EP0 STALL write, and a ``DEV_ADDR`` write,
  carries the tag of the newest SETUP regs had when the write was taken (for a
  STALL, which is refused while a SETUP is pending, that is the acknowledged
  one); prot drops it if a newer SETUP has arrived. Firmware writes
  ``DEV_ADDR`` before acknowledging SET_ADDRESS.
* Acknowledge: write [0] = 1 with TAG as read with the SETUP. A TAG other than
  the newest SETUP's (a newer one landed after the read, or lands with the
  write) is ignored and sets ``ACK_ERR``; PENDING stays and firmware reads the
  new SETUP. An accepted acknowledge clears PENDING and sends the unlock with
  its tag after both EP0 flushes of that SETUP are done. A matching TAG with
  nothing pending does nothing.
* irq_o is the OR over every status bit ANDed with its enable.

=========  ==============================================================
event      register effect
=========  ==============================================================
bus reset  ``DEV_ADDR``, every data ring's ENABLE, every STALL and
           ``SUSPENDED`` := 0
SETUP      both EP0 STALLs := 0; PENDING := 1; TAG, ``SETUP_LO/HI`` := its
           tag and data
=========  ==============================================================

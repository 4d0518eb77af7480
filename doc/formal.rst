Formal proofs
=============

SymbiYosys proofs of five blocks, run by ``make formal`` (``dv/formal/run_formal.sh``, one
line per task with its result, wall time and solver CPU time; it fails on a failure, an
undecided or bounded-only proof, a time-out, a tool error or a missing tool). Each block
has a small harness in ``dv/formal`` with free inputs, reset at the first step only, and
assumptions only from the contract in the architecture. The properties are in the bound
checkers in ``dv/sva`` and are written twice: immediate assertions under ``FORMAL`` for
sby (read through ``read_slang``), concurrent SVA otherwise, so the same checks run in
Verilator in the top, dma and pbuf benches.

Two clocks are modelled as free inputs with ``multiclock on``: any interleaving of edges,
either clock may stop for any time, and the checks hold at every solver step, not only at
clock edges. For these tasks ``mkv_sync`` is replaced by a metastability model
(``dv/formal/mkv_sync_meta.sv``): at each edge the first flop may take the value its input
had at the previous edge, so a change crosses in two or three cycles and the bits of a Gray
count may land a cycle apart.

Results
-------

Measured by one ``make formal`` run that included ``pbuf_out_occ prove`` (now added by
``FORMAL_LONG=1``) on 19 Dec 2026 (JOBS = 2, on a shared machine
with a load average of 40-50 on 8 cores, so wall time is 2-4 times the solver CPU time;
the whole run took 24 minutes). Plain ``make formal`` leaves out ``pbuf_out_occ prove``
(704 s of CPU alone): its tasks take about 370 s of solver CPU, 3 to 4 minutes on two
free cores. Each solver process has a CPU limit of 900 s (``FORMAL_CPU_LIMIT``). Engine:
abc pdr (IC3) or smtbmc yices k-induction; depth is the induction depth, or the cover
depth.

============  ==============  ==================  =====  =========  =======  ======
sby file      task            engine              depth  result      wall s   CPU s
============  ==============  ==================  =====  =========  =======  ======
cdc_hs        prove           abc pdr             \-     PASS          50.4      32
cdc_hs        cover           smtbmc yices        40     PASS           2.9       1
pbuf_in_occ   prove           abc pdr             \-     PASS         340.2     109
pbuf_in_occ   sys_view        abc pdr             \-     XFAIL         97.1      31
pbuf_in_occ   cover           smtbmc yices        50     PASS         200.6      75
pbuf_out_occ  prove           abc pdr             \-     PASS        1142.3     704
pbuf_out_occ  free            abc pdr             \-     XFAIL        267.0     112
pbuf_out_occ  cover           smtbmc yices        36     PASS          13.5      10
dma_obi       prove           smtbmc k-induction  8      PASS           4.8       2
dma_obi       cover           smtbmc yices        20     PASS           3.5       1
regs_obi      prove           smtbmc k-induction  6      PASS           2.2       0
regs_obi      cover           smtbmc yices        12     PASS           1.9       0
============  ==============  ==================  =====  =========  =======  ======

XFAIL is a known failure (Findings 1 and 2): the task must fail on that assertion, and
``make formal`` fails if it passes or fails otherwise. Every prove task is unbounded (pdr
or k-induction); every cover task must reach all its covers. Sanity: a copy of
mkv_cdc_hs that loads its word on valid instead of accept, a copy of mkv_dma_obi that
allows five outstanding, and a copy of mkv_regs_obi that grants while the port is closed
each fail their proof (``cdc_word_held``, ``tag_outst_le4``, ``sub_closed_no_gnt``).

Properties
----------

============================  =====================================================================
checker / harness             properties
============================  =====================================================================
mkv_cdc_hs_checker            at most one word in flight; destination valid only with a word owed;
                              source ready only once its word was taken; the word on offer equals
                              the word the source accepted (stable while it crosses)
cdc_hs_harness                the source sends its accept count: the destination sees 0, 1, 2, ...
                              with none lost or repeated
mkv_ring_occ_checker          per IN ring: true W - R (sys W, utmi R) in 0..2; the consumer never
                              sees an uncommitted buffer; space.avail only with a free buffer and
                              the right index; space.empty only when every commit is released; a
                              flush that changes both Gray bits of R happens only while the
                              producer ignores R; a release at R = W leaves R; and (task
                              ``sys_view``) while the producer reads R, its W - R is 0..2 and not
                              below the true occupancy
mkv_dma_tag_checker           granted and presented transactions <= 4; tag FIFO count equals the
                              outstanding count; request tag direction matches we; each response
                              stage result has the tag, err and rdata of the oldest granted
                              transaction; per-slot outstanding is zero exactly when the slot has
                              nothing between issue and response
mkv_ring_occ_out_checker      the same for OUT rings, with prot's free count (``free`` + true
                              W - R <= 2, index = W bit 0) in place of avail and empty; the
                              producer's own view (utmi copy of R) is in no task, as it fails
                              with the free count (finding 2)
mkv_obi_sub_formal_checker    one access in flight; rvalid only when owed; response within three
                              cycles of gnt; one decode-stage access per grant with its address,
                              we, be and wdata; response err and rdata from that access's decode
                              (or dma's read data for a forwarded read); busy from gnt to
                              response; no gnt in the cycle after the port closes for a clock stop
============================  =====================================================================

Assumptions
-----------

- All tasks: reset asserted at the first step only.
- pbuf IN ring (``pbuf_in_env``), architecture section 3: dma commits only to a ring whose
  space view shows a free buffer, into that buffer, and not in the cycle it flushes the
  same ring; prot takes the head only when it is ready, raises busy by the second utmi
  cycle after taking it and keeps it until the release; a release is for the held buffer,
  or arrives when the consumer holds nothing (R = W: a release of a flushed buffer). Two
  rings (NumIn = 1).
- dma OBI: a response comes only for a granted transaction. Slots, load pointer, dead
  flags, write data, gnt, rdata and err are free.
- regs OBI: the manager holds its address phase from req until gnt (OBI); the decode never
  forwards an access to dma and flags err for it at once (err is for unmapped offsets).
- pbuf OUT ring (``pbuf_out_env``): prot commits only to a ring whose free view showed a
  free buffer at the last utmi_clk edge, into that buffer, not with a flush of the same
  ring, and holds a commit or SETUP unchanged until it is taken; dma takes the head only
  when it is available, raises busy by the second sys_clk cycle and keeps it until the
  release; a release is for the held buffer or arrives at R = W. EP0 and one data ring.
- pbuf IN and OUT: payload fields (length, PID, SETUP bytes and tag) are fixed at 0; they
  do not steer occupancy and the crossing that carries them is proven by ``cdc_hs``.
- Task ``sys_view_ratio`` of ``pbuf_in_occ`` (in the sby file, not run by ``make
  formal``): at least two sys_clk edges between utmi_clk edges (architecture section 1:
  400 MHz against 60 MHz while both run). Undecided: abc pdr reached frame 76 in about 5
  minutes of solver CPU and was stopped. An earlier form of this assumption was found
  vacuous by its cover task (``cover_ratio``) and replaced; the cover task stays with it.

Internal names used
-------------------

The checkers read ports where the contract is visible there, and these internal names:
``mkv_pbuf_in_chan`` and ``mkv_pbuf_out_chan``: ``wcnt_gray_q``, ``sys_rcnt_gray`` /
``utmi_rcnt_gray`` (the producer's copy of R), ``utmi_rcnt_gray_q`` / ``sys_rcnt_gray_q``
(R), ``utmi_wcnt_gray`` / ``sys_wcnt_gray`` (the consumer's copy of W), ``flush_req_q``,
``flush_wait_q``, ``chan_busy_q``, ``chan_kind_q``, ``chan_ring_q``, ``flush_apply``,
``chan_dst_word``; ``mkv_dma_obi``: ``req_tag_q``; the dma harness's induction invariants
also read ``outst_q``, ``rsp_valid_q`` and the tag FIFO's
``mem_q``, ``rd_idx_q``, ``wr_idx_q`` (through ``dv/formal/dma_fifo_view.sv``).

Findings
--------

1. IN rings, producer's view (task ``sys_view``, known failure). If prot releases both IN
   buffers of a ring within one sys_clk period, both Gray bits of R change between two
   sys_clk samples, and the two synchronizers may land a cycle apart: the sys side reads
   for one cycle a value R never held (R + 3 instead of R + 2), so its W - R reads 3.
   Counterexample (two rings, 40 steps): ring 1 with W = 2, utmi R steps 0, 1, 2 with no
   sys_clk edge between the two releases; the sys copy of R reads Gray 10 (3) for a
   cycle. The space view stays safe: 3 is taken as "a buffer free" (true: two) and not as
   empty, and ``occ_avail_free`` and ``occ_empty_released`` hold with free clocks. It
   needs sys_clk slower than utmi_clk or stopped while prot releases, which the
   architecture's clocks (400 and 60 MHz, sys_clk stopped only in suspend) do not give;
   task ``sys_view_ratio`` assumes at least two sys_clk edges per utmi_clk cycle.
2. OUT rings, prot's free count (task ``free``, known failure). The same crossing in the
   other direction: when dma releases both OUT buffers of a ring within one utmi_clk
   period (about 6.7 sys_clk cycles; whether the dma pipeline can release one ring twice
   that fast, for example with two zero-length packets, is not checked), the utmi copy of
   R can read R + 3 for a cycle and ``pbuf_prot_out_free_o.free`` reads 3, outside its
   0..2 range. Counterexample (42 steps): ring 1 with W = 2, sys R
   steps 0, 1, 2 within one utmi_clk period, the utmi copy reads Gray 10, free = 3 with
   two buffers truly free. prot treats 3 as two free (ACK, not NYET), so the handshake is
   right; the range is not.
3. The flush R := W (both Gray bits at once) is proven safe with free clocks and
   metastable synchronizers: it happens only while the producer ignores R
   (``occ_flush_jump_ignored``, ``occ_out_flush_jump_ignored``). For IN rings the
   producer's view is also safe at its ports (``occ_avail_free``, ``occ_empty_released``);
   for OUT rings the port property is the known failure of finding 2 and is left out of
   the OUT proof.

Not covered
-----------

``make formal`` runs ``pbuf_out_occ prove`` only with ``FORMAL_LONG=1``. Not in
``make formal`` at all: ``pbuf_in_occ`` ``sys_view_ratio`` (undecided) and its
``cover_ratio`` (not run in its present form); they stay in the sby file for a longer run
(``sby -f pbuf_in_occ.sby <task>`` in ``dv/formal``).

The dma job table and retire logic (``mkv_dma_ctx``: that an err halts only its ring and
drops only its job's responses is checked here only up to the tag and per-slot count it is
retired with), the one-job-per-ring rule, and the cmd and evt channels are not in a proof.

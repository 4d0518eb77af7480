// Bound checker for the link power unit: wake latency, clk_req/clk_ack 4-phase rules, SuspendM
// only in SUSPENDED, wake_irq held until acknowledged, remote-wakeup grant rules, software
// detach in suspend; covers for every lpm_aon arc and the lpm_utmi power and speed states.
module mkv_lpm_checker
  import mkv_lpm_pkg::*;
(
    input logic       aon_clk_i,
    input logic       aon_rst_ni,
    input logic [1:0] utmi_line_state_i,
    input logic       reg_req_i,
    input logic       clk_ack_i,
    input logic       utmi_aon_suspend_i,
    input logic       aon_utmi_rwake_o,
    input logic       utmi_suspend_m_o,
    input logic       clk_req_o,
    input logic       wake_irq_o,
    input logic       regs_lpm_rwake_req_i,
    input logic       regs_lpm_rwake_en_i,
    input logic       regs_lpm_run_i,

    // lpm_aon internals
    input aon_state_e state_q,
    input logic       wake_ack,
    input logic       line_not_j,
    input logic       line_armed_q,
    input logic       line_irq_en_q,
    input logic       wake_irq_q,
    input logic       suspend_sync,
    input logic       sys_busy_sync,
    input logic       status_open_q,
    input logic       run_sync,
    input logic       detach_wake,
    input logic       port_safe_q,
    input logic       rwake_pending,
    input logic       rwake_spent_q,
    input logic       rwake_req_sync,
    input logic       rwake_grant,

    // sys_clk side of the register-port close
    input logic sys_clk_i,
    input logic sys_rst_ni,
    input logic lpm_regs_stop_o,  // for waveforms and covers
    input logic port_closed_q,
    input logic regs_lpm_busy_i,

    // lpm_utmi
    input logic       utmi_clk_i,
    input logic       utmi_rst_ni,
    input lpm_state_e utmi_state_q,
    input logic       utmi_hs_q
);

  localparam logic [1:0] LineJ = 2'b01;
  // 5 ms in aon cycles of 30.52 us (USB 2.0 section 7.1.7.7)
  localparam int unsigned RwakeMinCycles = 164;
  // lpm_aon counts its 5 ms from the synchronized flag, in SUSPEND_ENTRY and SUSPENDED:
  // two synchronizer edges later than this checker's count, one more for late resolution.
  localparam int unsigned RwakeDueCycles = RwakeMinCycles + 1 + 3;
  // Wake latency limit (requirement: 3 aon_clk cycles).
  localparam int unsigned WakeEdges = 3;
  localparam int unsigned CntW = 16;

  logic line_j;
  logic armed;
  logic quiet;

  assign line_j = utmi_line_state_i == LineJ;
  assign armed  = state_q inside {AonSuspendEntry, AonSuspended};
  assign quiet  = line_j & ~reg_req_i;

  // aon cycles since utmi raised its suspend flag, counted here from the raw flag
  logic [CntW-1:0] suspend_cycles_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      suspend_cycles_q <= '0;
    end else if (!utmi_aon_suspend_i) begin
      suspend_cycles_q <= '0;
    end else if (suspend_cycles_q != '1) begin
      suspend_cycles_q <= suspend_cycles_q + 1'b1;
    end
  end

  // req seen low since ack last rose: ack may fall only after that (4-phase)
  logic req_dropped_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      req_dropped_q <= 1'b0;
    end else if (!clk_ack_i) begin
      req_dropped_q <= 1'b0;
    end else if (!clk_req_o) begin
      req_dropped_q <= 1'b1;
    end
  end

  logic [1:0] quiet_hist_q;  // quiet at the last two samples
  logic       line_j_q;  // line J at the last sample
  logic       past_valid_q;  // $past has a sample from after reset
  logic       line_left_j;  // detector armed and LineState left J since the last sample

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      quiet_hist_q <= '0;
      line_j_q     <= 1'b1;
      past_valid_q <= 1'b0;
    end else begin
      quiet_hist_q <= {quiet_hist_q[0], quiet};
      line_j_q     <= line_j;
      past_valid_q <= 1'b1;
    end
  end

  assign line_left_j = armed & line_j_q & ~line_j;

  // A remote wakeup that is due: request, enable and run high at regs, line J, SUSPENDED
  // 5 ms after the suspend flag.
  logic rwake_due;
  assign rwake_due = (state_q == AonSuspended) & (suspend_cycles_q >= CntW'(RwakeDueCycles)) &
                     regs_lpm_rwake_req_i & regs_lpm_rwake_en_i & regs_lpm_run_i & line_j;

  default clocking cb @(posedge aon_clk_i);
  endclocking
  /* verilator lint_off SYNCASYNCNET */  // disable iff reads the asynchronous reset
  default disable iff (!aon_rst_ni || !past_valid_q);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Wake latency (DR-12; architecture, resets and power): LineState leaving J in
  // SUSPEND_ENTRY or SUSPENDED raises clk_req_o and wake_irq_o no later than the 3rd aon
  // edge after the change, a late synchronizer resolution included. Sampled on aon edges:
  // a change before edge 1 is seen at sample 1, the outputs set by edge 3 at sample 4. The
  // detector is disarmed by a remote-wakeup grant or a detach taken before the
  // synchronizer shows the K (the line wins only in the same aon cycle).
  // --------------------------------------------------------------------------
  a_wake_latency :
  assert property (line_left_j ##1 !line_j [* WakeEdges] |->
                   clk_req_o && (wake_irq_o || aon_utmi_rwake_o || !run_sync));

  // Both outputs come from the synchronizer through gates: they rise on the edge where the
  // synchronized line leaves J, never an edge later.
  a_line_clk_req_direct :
  assert property (line_not_j |-> clk_req_o);
  a_line_wake_irq_direct :
  assert property (line_irq_en_q && line_not_j |-> clk_req_o && wake_irq_o);
  a_wake_irq_rise_direct :
  assert property ($rose(wake_irq_o) |-> line_irq_en_q && line_not_j);
  // The sticky flop follows the direct term, so the output does not fall once it has risen.
  a_wake_irq_sticky :
  assert property (line_armed_q && line_not_j |=> wake_irq_q);
  // The direct term's enable outlives the detector's arming only with the sticky flop set,
  // and only by one edge: no enable falls while the sticky flop rises.
  a_irq_en_covered :
  assert property (line_irq_en_q && !line_armed_q |-> wake_irq_q);
  a_irq_en_one_edge :
  assert property (line_irq_en_q && !line_armed_q |=> !line_irq_en_q || line_armed_q);

  // Clock controller side of the 4-phase handshake.
  a_ack_rise_with_req :
  assert property ($rose(clk_ack_i) |-> clk_req_o);
  a_ack_fall_after_req :
  assert property ($fell(clk_ack_i) |-> req_dropped_q || !clk_req_o);

  // lpm side: req falls only once acknowledged; ACTIVE only with the clock running.
  a_req_fall_after_ack :
  assert property ($fell(clk_req_o) |-> $past(clk_ack_i));
  a_req_fall_only_suspended :
  assert property ($fell(clk_req_o) |-> state_q == AonSuspended);
  a_active_with_req :
  assert property (state_q == AonActive |-> clk_req_o);
  a_active_after_ack :
  assert property (state_q == AonActive && $past(state_q) == AonWaking |-> $past(clk_ack_i));

  // SuspendM low exactly in SUSPENDED.
  a_suspend_m_only_suspended :
  assert property (!utmi_suspend_m_o |-> state_q == AonSuspended);
  a_suspended_suspend_m_low :
  assert property (state_q == AonSuspended |-> !utmi_suspend_m_o);

  // Suspended with nothing to serve (line J, no req for the synchronizer depth): clk_req low.
  a_suspended_no_clk :
  assert property (state_q == AonSuspended && quiet && quiet_hist_q == '1 && !sys_busy_sync &&
                   !status_open_q && port_safe_q |-> !clk_req_o);

  // sys_clk may stop only with the register port closed: no grant can be left standing.
  a_clk_fall_port_closed :
  assert property ($fell(clk_req_o) |-> port_safe_q);
  a_port_closed_idle :
  assert property (@(posedge sys_clk_i) disable iff (!sys_rst_ni)
                   port_closed_q |-> !regs_lpm_busy_i);

  // wake_irq_o is held until software's acknowledge arrives.
  a_wake_irq_held :
  assert property ($fell(wake_irq_o) |-> $past(wake_ack));

  // Remote wakeup: granted only from SUSPENDED, after 5 ms, never over a line wake.
  a_rwake_from_suspended :
  assert property ($rose(aon_utmi_rwake_o) |-> $past(state_q) == AonSuspended);
  a_rwake_after_5ms :
  assert property ($rose(aon_utmi_rwake_o) |-> $past(suspend_cycles_q) >= CntW'(RwakeMinCycles));
  a_rwake_host_wins :
  assert property ($rose(aon_utmi_rwake_o) |-> !$past(line_not_j));
  // Never lost: a request that regs holds high while a remote wakeup is due is granted
  // within the synchronizer depth plus one edge, whenever it was written relative to the
  // clear of the one before.
  a_rwake_not_lost :
  assert property (rwake_due [* 4] |=> state_q != AonSuspended);

  // Software detach (CTRL.RUN = 0): no suspend entry while detached; in suspend entry or
  // SUSPENDED it restarts the clocks at the next edge; never a remote-wakeup K.
  a_no_suspend_detached :
  assert property (state_q == AonActive && !run_sync |=> state_q != AonSuspendEntry);
  a_detach_wakes :
  assert property (detach_wake |=> state_q == AonWaking && utmi_suspend_m_o && clk_req_o);
  a_detach_no_rwake :
  assert property ($rose(aon_utmi_rwake_o) |-> $past(run_sync));

  // --------------------------------------------------------------------------
  // Covers: wake detector, remote wakeup, access wake, port close, detach
  // --------------------------------------------------------------------------
  c_line_wake :
  cover property (line_left_j);
  c_rwake :
  cover property ($rose(aon_utmi_rwake_o));
  c_access_wake :
  cover property (state_q == AonSuspended && $rose(clk_req_o));
  c_port_closed_stop :
  cover property (@(posedge sys_clk_i) $rose(port_closed_q) && lpm_regs_stop_o);
  c_detach_wake :
  cover property (state_q == AonSuspended && detach_wake);
  // wake_irq_o up from the direct term alone, before its sticky flop
  c_wake_irq_direct :
  cover property (wake_irq_o && !wake_irq_q);
  // host resume and a pending remote-wakeup request seen in the same aon cycle
  c_rwake_host_same_cycle :
  cover property (line_armed_q && line_not_j && rwake_pending);
  // a served request released with the request level already high again: RWAKE_REQ
  // written within the synchronizer depth of its clear
  c_rwake_rewrite_after_clear :
  cover property ($fell(rwake_spent_q) && rwake_req_sync);

  // --------------------------------------------------------------------------
  // Covers: every arc of the lpm_aon power state machine
  // --------------------------------------------------------------------------
  aon_state_e prev_q;
  logic       prev_suspend_sync_q;
  logic       prev_line_not_j_q;
  logic       prev_detach_q;
  logic       prev_rwake_grant_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      prev_q              <= AonActive;
      prev_suspend_sync_q <= 1'b0;
      prev_line_not_j_q   <= 1'b0;
      prev_detach_q       <= 1'b0;
      prev_rwake_grant_q  <= 1'b0;
    end else begin
      prev_q              <= state_q;
      prev_suspend_sync_q <= suspend_sync;
      prev_line_not_j_q   <= line_not_j;
      prev_detach_q       <= detach_wake;
      prev_rwake_grant_q  <= rwake_grant;
    end
  end

  c_aon_active_to_entry :
  cover property (prev_q == AonActive && state_q == AonSuspendEntry);
  c_aon_entry_to_suspended :
  cover property (prev_q == AonSuspendEntry && state_q == AonSuspended);
  c_aon_entry_to_waking_line :
  cover property (prev_q == AonSuspendEntry && state_q == AonWaking && prev_line_not_j_q);
  c_aon_entry_to_waking_flag_low :
  cover property (prev_q == AonSuspendEntry && state_q == AonWaking && !prev_suspend_sync_q &&
                  !prev_line_not_j_q);
  c_aon_entry_to_waking_detach :
  cover property (prev_q == AonSuspendEntry && state_q == AonWaking && prev_detach_q);
  c_aon_suspended_to_waking_line :
  cover property (prev_q == AonSuspended && state_q == AonWaking && prev_line_not_j_q);
  c_aon_suspended_to_waking_rwake :
  cover property (prev_q == AonSuspended && state_q == AonWaking && prev_rwake_grant_q);
  c_aon_suspended_to_waking_detach :
  cover property (prev_q == AonSuspended && state_q == AonWaking && prev_detach_q);
  c_aon_waking_to_active :
  cover property (prev_q == AonWaking && state_q == AonActive);

  // --------------------------------------------------------------------------
  // Covers: lpm_utmi reset, chirp, speed, suspend, resume and remote-wakeup arcs
  // --------------------------------------------------------------------------
  lpm_state_e utmi_prev_q;
  logic       utmi_past_valid_q;

  always_ff @(posedge utmi_clk_i or negedge utmi_rst_ni) begin
    if (!utmi_rst_ni) begin
      utmi_prev_q       <= LpmDetached;
      utmi_past_valid_q <= 1'b0;
    end else begin
      utmi_prev_q       <= utmi_state_q;
      utmi_past_valid_q <= 1'b1;
    end
  end

  // One cover per arc: the state before and after one utmi_clk edge.
  `define MKV_UTMI_ARC(name, from, to)                                                   \
    name : cover property (@(posedge utmi_clk_i) disable iff (!utmi_rst_ni || !utmi_past_valid_q) \
                           utmi_prev_q == from && utmi_state_q == to);

  `MKV_UTMI_ARC(c_utmi_attach, LpmDetached, LpmAttach)
  `MKV_UTMI_ARC(c_utmi_attach_to_fs, LpmAttach, LpmFs)
  `MKV_UTMI_ARC(c_utmi_fs_reset_chirp, LpmFs, LpmChirpK)
  `MKV_UTMI_ARC(c_utmi_fs_reset_fs, LpmFs, LpmResetFs)
  `MKV_UTMI_ARC(c_utmi_fs_suspend, LpmFs, LpmSuspended)
  `MKV_UTMI_ARC(c_utmi_reset_fs_end, LpmResetFs, LpmFs)
  `MKV_UTMI_ARC(c_utmi_chirp_k_done, LpmChirpK, LpmChirpHost)
  `MKV_UTMI_ARC(c_utmi_chirp_hs, LpmChirpHost, LpmHs)
  `MKV_UTMI_ARC(c_utmi_chirp_fs_fallback, LpmChirpHost, LpmResetFs)
  `MKV_UTMI_ARC(c_utmi_hs_revert, LpmHs, LpmHsRevert)
  `MKV_UTMI_ARC(c_utmi_revert_reset, LpmHsRevert, LpmChirpK)
  `MKV_UTMI_ARC(c_utmi_revert_suspend, LpmHsRevert, LpmSuspended)
  `MKV_UTMI_ARC(c_utmi_suspended_reset, LpmSuspended, LpmChirpK)
  `MKV_UTMI_ARC(c_utmi_suspended_resume_k, LpmSuspended, LpmResumeK)
  `MKV_UTMI_ARC(c_utmi_suspended_wake_check, LpmSuspended, LpmWakeCheck)
  `MKV_UTMI_ARC(c_utmi_suspended_rwake, LpmSuspended, LpmRwakeK)
  `MKV_UTMI_ARC(c_utmi_wake_check_reset, LpmWakeCheck, LpmChirpK)
  `MKV_UTMI_ARC(c_utmi_wake_check_resume_k, LpmWakeCheck, LpmResumeK)
  `MKV_UTMI_ARC(c_utmi_wake_check_rwake, LpmWakeCheck, LpmRwakeK)
  `MKV_UTMI_ARC(c_utmi_wake_check_noise, LpmWakeCheck, LpmSuspended)
  `MKV_UTMI_ARC(c_utmi_rwake_release, LpmRwakeK, LpmRwakeRelease)
  `MKV_UTMI_ARC(c_utmi_rwake_host_k, LpmRwakeRelease, LpmResumeK)
  `MKV_UTMI_ARC(c_utmi_resume_eop, LpmResumeK, LpmResumeEop)
  `MKV_UTMI_ARC(c_utmi_eop_k_again, LpmResumeEop, LpmResumeK)
  `MKV_UTMI_ARC(c_utmi_eop_hs, LpmResumeEop, LpmHs)
  `MKV_UTMI_ARC(c_utmi_eop_fs, LpmResumeEop, LpmFs)
  `MKV_UTMI_ARC(c_utmi_eop_reset, LpmResumeEop, LpmChirpK)
  `MKV_UTMI_ARC(c_utmi_eop_suspend, LpmResumeEop, LpmSuspended)
  `MKV_UTMI_ARC(c_utmi_detach_hs, LpmHs, LpmDetached)
  `MKV_UTMI_ARC(c_utmi_detach_fs, LpmFs, LpmDetached)
  `MKV_UTMI_ARC(c_utmi_detach_suspended, LpmSuspended, LpmDetached)
  `MKV_UTMI_ARC(c_utmi_detach_wake_check, LpmWakeCheck, LpmDetached)

  `undef MKV_UTMI_ARC

  // Resume back to the speed before suspend (USB 2.0 section 7.1.7.7)
  c_utmi_resume_to_hs_after_hs :
  cover property (@(posedge utmi_clk_i) disable iff (!utmi_rst_ni || !utmi_past_valid_q)
                  utmi_prev_q == LpmResumeEop && utmi_state_q == LpmHs && utmi_hs_q);

endmodule

bind mkv_usbdev mkv_lpm_checker u_lpm_checker (
    .aon_clk_i           (aon_clk_i),
    .aon_rst_ni          (u_lpm_aon.aon_rst_ni),
    .utmi_line_state_i   (utmi_line_state_i),
    .reg_req_i           (reg_req_i),
    .clk_ack_i           (clk_ack_i),
    .utmi_aon_suspend_i  (u_lpm_aon.utmi_aon_suspend_i),
    .aon_utmi_rwake_o    (u_lpm_aon.aon_utmi_rwake_o),
    .utmi_suspend_m_o    (utmi_suspend_m_o),
    .clk_req_o           (clk_req_o),
    .wake_irq_o          (wake_irq_o),
    .regs_lpm_rwake_req_i(u_lpm_aon.regs_lpm_rwake_req_i),
    .regs_lpm_rwake_en_i (u_lpm_aon.regs_lpm_rwake_en_i),
    .regs_lpm_run_i      (u_lpm_aon.regs_lpm_run_i),
    .state_q             (u_lpm_aon.state_q),
    .wake_ack            (u_lpm_aon.wake_ack),
    .line_not_j          (u_lpm_aon.line_not_j),
    .line_armed_q        (u_lpm_aon.line_armed_q),
    .line_irq_en_q       (u_lpm_aon.line_irq_en_q),
    .wake_irq_q          (u_lpm_aon.wake_irq_q),
    .suspend_sync        (u_lpm_aon.suspend_sync),
    .sys_busy_sync       (u_lpm_aon.sys_busy_sync),
    .status_open_q       (u_lpm_aon.status_open_q),
    .run_sync            (u_lpm_aon.run_sync),
    .detach_wake         (u_lpm_aon.detach_wake),
    .port_safe_q         (u_lpm_aon.port_safe_q),
    .rwake_pending       (u_lpm_aon.rwake_pending),
    .rwake_spent_q       (u_lpm_aon.rwake_spent_q),
    .rwake_req_sync      (u_lpm_aon.rwake_req_sync),
    .rwake_grant         (u_lpm_aon.rwake_grant),
    .sys_clk_i           (sys_clk_i),
    .sys_rst_ni          (u_lpm_aon.sys_rst_ni),
    .lpm_regs_stop_o     (u_lpm_aon.lpm_regs_stop_o),
    .port_closed_q       (u_lpm_aon.port_closed_q),
    .regs_lpm_busy_i     (u_lpm_aon.regs_lpm_busy_i),
    .utmi_clk_i          (utmi_clk_i),
    .utmi_rst_ni         (u_lpm_utmi.rst_ni),
    .utmi_state_q        (u_lpm_utmi.state_q),
    .utmi_hs_q           (u_lpm_utmi.hs_q)
);

// Link power, always-on side (aon_clk, 32.768 kHz): power state machine, SuspendM,
// clk_req/clk_ack, LineState wake detector, access wake, remote-wakeup grant, wake status.
// Holds the sys_clk halves of the sys <-> aon crossings; lpm_utmi holds the utmi halves.
module mkv_lpm_aon
  import mkv_lpm_pkg::*;
(
    input logic aon_clk_i,
    input logic aon_rst_ni,
    input logic sys_clk_i,
    input logic sys_rst_ni,

    // Asynchronous to aon_clk
    input logic [1:0] utmi_line_state_i,  // valid while the PHY is suspended
    input logic       reg_req_i,          // OBI subordinate req: access wake (DR-3)
    input logic       clk_ack_i,

    // lpm_utmi (utmi_clk flop in, aon_clk flops out)
    input  logic utmi_aon_suspend_i,
    output logic aon_utmi_wake_o,
    output logic aon_utmi_rwake_o,

    // sys_clk domain
    input  logic      dma_lpm_quiescent_i,   // stop latched on the suspend evt, drained (DR-7)
    input  logic      regs_lpm_busy_i,       // response pending
    input  logic      regs_lpm_rwake_req_i,  // RWAKE_REQ
    input  logic      regs_lpm_rwake_en_i,   // CTRL.RWAKE_EN
    input  logic      regs_lpm_run_i,        // CTRL.RUN: 0 in suspend wakes utmi to detach
    input  logic      regs_lpm_wake_ack_i,   // pulse: software acknowledged the wake
    output lpm_wake_t lpm_regs_wake_set_o,   // pulses into WAKE_STATUS
    output logic      lpm_regs_stop_o,       // register port closed: no new grants

    output logic utmi_suspend_m_o,
    output logic clk_req_o,
    output logic wake_irq_o
);

  // 5 ms of bus idle before a remote-wakeup K (USB 2.0 section 7.1.7.7): 164 aon cycles of
  // 30.5 us, plus one, counted from the synchronized suspend flag, so after utmi's entry.
  localparam int unsigned RwakeWaitCycles = 165;
  localparam int unsigned TimerW = $clog2(RwakeWaitCycles + 1);
  localparam logic [1:0] LineJ = 2'b01;

  // ==========================================================================
  // sys_clk side
  // ==========================================================================
  logic ack_pending_q;
  logic ack_src_ready;
  logic ack_src_accept;
  logic sys_busy_q;
  logic sys_busy_d;

  // A second acknowledge while one is crossing merges with it.
  assign ack_src_accept = ack_pending_q & ack_src_ready;

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      ack_pending_q <= 1'b0;
    end else if (regs_lpm_wake_ack_i || ack_src_accept) begin
      ack_pending_q <= regs_lpm_wake_ack_i;
    end
  end

  // Access wake: sys_clk stays requested while a response is pending or the acknowledge
  // is still crossing. Registered, so the synchronizer sees a flop; set in the same edge
  // as ack_pending_q, so a clock stopping right after the acknowledge restarts for it.
  assign sys_busy_d = regs_lpm_busy_i | regs_lpm_wake_ack_i | ack_pending_q | ~ack_src_ready;

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      sys_busy_q <= 1'b0;
    end else if (sys_busy_d != sys_busy_q) begin
      sys_busy_q <= sys_busy_d;
    end
  end

  // Port close before a clock stop: while lpm_aon asks for the stop, regs grants nothing;
  // closed is reported once nothing is in flight, and only then may clk_req fall.
  logic port_stop_q;  // aon
  logic port_stop_sync;
  logic port_closed_q;
  logic port_closed_d;

  mkv_sync u_sync_port_stop (
      .clk_i  (sys_clk_i),
      .rst_ni (sys_rst_ni),
      .async_i(port_stop_q),
      .sync_o (port_stop_sync)
  );

  assign port_closed_d = port_stop_sync & ~sys_busy_d & ~sys_busy_q;

  always_ff @(posedge sys_clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      port_closed_q <= 1'b0;
    end else if (port_closed_d != port_closed_q) begin
      port_closed_q <= port_closed_d;
    end
  end

  assign lpm_regs_stop_o = port_stop_sync;

  logic wake_ack;  // aon pulse
  /* verilator lint_off UNUSEDSIGNAL */
  logic ack_dst_data;  // the acknowledge carries no data
  /* verilator lint_on UNUSEDSIGNAL */

  mkv_cdc_hs #(
      .data_t(logic)
  ) u_cdc_ack (
      .src_clk_i  (sys_clk_i),
      .src_rst_ni (sys_rst_ni),
      .src_valid_i(ack_pending_q),
      .src_ready_o(ack_src_ready),
      .src_data_i (1'b1),
      .dst_clk_i  (aon_clk_i),
      .dst_rst_ni (aon_rst_ni),
      .dst_valid_o(wake_ack),
      .dst_ready_i(1'b1),
      .dst_data_o (ack_dst_data)
  );

  // ==========================================================================
  // Synchronizers into aon_clk
  // ==========================================================================
  logic [1:0] line_sync;
  logic       suspend_sync;
  logic       quiescent_sync;
  logic       reg_req_sync;
  logic       sys_busy_sync;
  logic       rwake_req_sync;
  logic       rwake_en_sync;
  logic       run_sync;
  logic       clk_ack_sync;
  logic       port_closed_sync;

  // Wake detector (DR-12): the two LineState bits each through two flops. Reset to J.
  for (genvar i = 0; i < 2; i++) begin : g_line_sync
    mkv_sync #(
        .ResetValue(LineJ[i])
    ) u_sync (
        .clk_i  (aon_clk_i),
        .rst_ni (aon_rst_ni),
        .async_i(utmi_line_state_i[i]),
        .sync_o (line_sync[i])
    );
  end

  mkv_sync u_sync_suspend (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .async_i(utmi_aon_suspend_i),
      .sync_o (suspend_sync)
  );

  mkv_sync u_sync_quiescent (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .async_i(dma_lpm_quiescent_i),
      .sync_o (quiescent_sync)
  );

  mkv_sync u_sync_reg_req (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .async_i(reg_req_i),
      .sync_o (reg_req_sync)
  );

  mkv_sync u_sync_sys_busy (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .async_i(sys_busy_q),
      .sync_o (sys_busy_sync)
  );

  mkv_sync u_sync_rwake_req (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .async_i(regs_lpm_rwake_req_i),
      .sync_o (rwake_req_sync)
  );

  mkv_sync u_sync_rwake_en (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .async_i(regs_lpm_rwake_en_i),
      .sync_o (rwake_en_sync)
  );

  mkv_sync u_sync_run (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .async_i(regs_lpm_run_i),
      .sync_o (run_sync)
  );

  mkv_sync u_sync_port_closed (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .async_i(port_closed_q),
      .sync_o (port_closed_sync)
  );

  mkv_sync u_sync_clk_ack (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .async_i(clk_ack_i),
      .sync_o (clk_ack_sync)
  );

  // ==========================================================================
  // Power state machine
  // ==========================================================================
  aon_state_e              state_q;
  aon_state_e              state_d;
  logic                    line_not_j;
  logic                    line_armed_q;  // from suspend entry to the first line wake (DR-12)
  logic                    line_armed_d;
  logic                    line_irq_en_q;  // line_armed_q held one edge past a line wake
  logic                    line_irq_en_d;
  logic                    line_wake;
  logic                    detach_wake;  // RUN = 0 while the PHY may be suspended
  logic       [TimerW-1:0] timer_q;  // aon cycles since suspend entry, saturating
  logic                    timer_run;
  logic                    timer_done;
  logic                    rwake_spent_q;  // request served; ignored until regs has cleared it
  logic                    rwake_end_open_q;  // RWAKE_DONE or RESUMED_BY_HOST crossing to regs
  logic                    rwake_end_acked;
  logic                    rwake_end_waiting;  // in wake_pend_q, not yet crossing
  logic                    rwake_pending;
  logic                    rwake_grant;
  logic                    rwake_q;
  logic                    wake_q;
  logic                    clk_req_q;
  logic                    suspend_m_q;
  logic                    wake_irq_q;
  lpm_wake_t               wake_evt;

  assign line_not_j = line_sync[1] | ~line_sync[0];  // SE0, K or SE1
  assign line_wake = line_armed_q & line_not_j;
  // Software detach: the run word waits in cmd for utmi_clk, so restart it. Not a bus
  // wake: the wake detector is disarmed, no wake status, no wake_irq.
  assign detach_wake = ~run_sync & (state_q inside {AonSuspendEntry, AonSuspended});
  assign timer_run = state_q inside {AonSuspendEntry, AonSuspended};
  assign timer_done = timer_q == TimerW'(RwakeWaitCycles);
  assign rwake_pending = rwake_req_sync & ~rwake_spent_q;
  // A line wake in the same aon cycle wins: no K, the request ends as resumed by host. No K
  // once software has detached.
  assign rwake_grant = (state_q == AonSuspended) & rwake_pending & rwake_en_sync & timer_done &
      ~line_not_j & run_sync;

  always_comb begin
    state_d = state_q;
    case (state_q)
      AonActive: begin
        // No suspend while detached: utmi drops its flag once the run word lands.
        if (suspend_sync && run_sync) begin
          state_d = AonSuspendEntry;
        end
      end
      AonSuspendEntry: begin
        // Abort on any non-J, or when lpm_utmi has left suspend on its own.
        if (line_not_j || !suspend_sync || detach_wake) begin
          state_d = AonWaking;
        end else if (quiescent_sync) begin
          state_d = AonSuspended;
        end
      end
      AonSuspended: begin
        if (line_not_j || rwake_grant || detach_wake) begin
          state_d = AonWaking;
        end
      end
      AonWaking: begin
        // utmi runs once it has dropped its suspend flag in answer to the wake level.
        if (clk_ack_sync && !suspend_sync) begin
          state_d = AonActive;
        end
      end
      default: begin
        state_d = AonActive;
      end
    endcase
  end

  assign wake_evt.host_resume     = line_wake;
  assign wake_evt.resumed_by_host = line_wake & rwake_pending;
  assign wake_evt.rwake_done      = (state_q == AonWaking) & (state_d == AonActive) & rwake_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      state_q     <= AonActive;
      clk_req_q   <= 1'b1;
      suspend_m_q <= 1'b1;
      wake_q      <= 1'b0;
    end else if (state_d != state_q) begin
      state_q     <= state_d;
      clk_req_q   <= state_d != AonSuspended;
      suspend_m_q <= state_d != AonSuspended;
      wake_q      <= state_d == AonWaking;
    end
  end

  always_comb begin
    line_armed_d = line_armed_q;
    if (state_q == AonActive && state_d == AonSuspendEntry) begin
      line_armed_d = 1'b1;
    end else if (line_wake || rwake_grant || detach_wake || state_d == AonActive) begin
      line_armed_d = 1'b0;
    end
  end

  // The enable of wake_irq_o's direct line term stays up on the edge where wake_irq_q
  // rises, so the OR never sees one input fall while the other rises.
  assign line_irq_en_d = line_armed_d | line_wake;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      line_armed_q  <= 1'b0;
      line_irq_en_q <= 1'b0;
    end else if (line_armed_d != line_armed_q || line_irq_en_d != line_irq_en_q) begin
      line_armed_q  <= line_armed_d;
      line_irq_en_q <= line_irq_en_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      timer_q <= '0;
    end else if (!timer_run && timer_q != '0) begin
      timer_q <= '0;
    end else if (timer_run && !timer_done) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rwake_q <= 1'b0;
    end else if (rwake_grant) begin
      rwake_q <= 1'b1;
    end else if (state_d == AonActive && rwake_q) begin
      rwake_q <= 1'b0;
    end
  end

  // Wake interrupt, sticky half: set at the edge after the line wake, held until
  // acknowledged. wake_irq_o also takes the line term directly (see Outputs).
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      wake_irq_q <= 1'b0;
    end else if (line_wake) begin
      wake_irq_q <= 1'b1;
    end else if (wake_ack) begin
      wake_irq_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Wake status to sys: events merge while one word is crossing
  // ==========================================================================
  lpm_wake_t wake_pend_q;
  lpm_wake_t wake_pend_d;
  lpm_wake_t wake_dst_word;
  logic      wake_src_ready;
  logic      wake_src_accept;
  logic      wake_dst_valid;
  logic      status_open_q;
  logic      status_open_d;

  assign wake_src_accept = (wake_pend_q != '0) & wake_src_ready;
  assign wake_pend_d     = wake_src_accept ? wake_evt : (wake_pend_q | wake_evt);
  assign status_open_d   = (wake_pend_d != '0) | ~wake_src_ready | wake_src_accept;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      wake_pend_q <= '0;
    end else if (wake_pend_d != wake_pend_q) begin
      wake_pend_q <= wake_pend_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      status_open_q <= 1'b0;
    end else if (status_open_d != status_open_q) begin
      status_open_q <= status_open_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rwake_end_open_q <= 1'b0;
    end else if (wake_src_accept && rwake_end_waiting) begin
      rwake_end_open_q <= 1'b1;
    end else if (rwake_end_acked) begin
      rwake_end_open_q <= 1'b0;
    end
  end

  // A served request stays spent until regs has cleared RWAKE_REQ: regs clears it on the
  // sys edge that takes the RWAKE_DONE or RESUMED_BY_HOST word and toggles that word's ack
  // on the same edge. Both cross by two flops; one aon edge after the ack is seen, the
  // request synchronizer shows RWAKE_REQ as it was after the clear, late resolution
  // included. A 1 written after the clear, however soon, is then a new request.
  assign rwake_end_waiting = wake_pend_q.rwake_done | wake_pend_q.resumed_by_host;
  assign rwake_end_acked   = rwake_end_open_q & wake_src_ready;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rwake_spent_q <= 1'b0;
    end else if (rwake_grant || wake_evt.resumed_by_host) begin
      rwake_spent_q <= 1'b1;
    end else if (rwake_end_acked && !rwake_end_waiting && !wake_evt.rwake_done) begin
      rwake_spent_q <= 1'b0;
    end
  end

  mkv_cdc_hs #(
      .data_t(lpm_wake_t)
  ) u_cdc_wake (
      .src_clk_i  (aon_clk_i),
      .src_rst_ni (aon_rst_ni),
      .src_valid_i(wake_pend_q != '0),
      .src_ready_o(wake_src_ready),
      .src_data_i (wake_pend_q),
      .dst_clk_i  (sys_clk_i),
      .dst_rst_ni (sys_rst_ni),
      .dst_valid_o(wake_dst_valid),
      .dst_ready_i(1'b1),
      .dst_data_o (wake_dst_word)
  );

  assign lpm_regs_wake_set_o = wake_dst_valid ? wake_dst_word : '0;

  // ==========================================================================
  // Register port close before sys_clk stops (SUSPENDED only). closed_sync at an edge
  // shows closed_q as sampled two edges earlier, so it counts only once stop has been up
  // for three edges: by then sys has seen stop and either closed after its last access or
  // had no clock since it last closed.
  // ==========================================================================
  localparam logic [1:0] PortAgeDone = 2'd3;
  logic       port_stop_d;
  logic [1:0] port_age_q;
  logic       port_safe_q;

  assign port_stop_d = (state_q == AonSuspended) & ~reg_req_sync & ~sys_busy_sync & ~status_open_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      port_stop_q <= 1'b0;
    end else if (port_stop_d != port_stop_q) begin
      port_stop_q <= port_stop_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      port_age_q <= '0;
    end else if (!port_stop_q && port_age_q != '0) begin
      port_age_q <= '0;
    end else if (port_stop_q && port_age_q != PortAgeDone) begin
      port_age_q <= port_age_q + 1'b1;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      port_safe_q <= 1'b0;
    end else begin
      port_safe_q <= port_stop_q & port_stop_d & port_closed_sync & (port_age_q == PortAgeDone);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // clk_req: an OR of flop outputs, glitch-free. The line terms come straight from the
  // synchronizer, so a wake raises it on the 2nd-3rd edge after LineState leaves J (they
  // are 0 while suspended, since any non-J ends SUSPENDED); clk_req_q follows an edge later.
  // In SUSPENDED it falls only once the register port is closed.
  assign clk_req_o = clk_req_q | line_sync[1] | ~line_sync[0] | reg_req_sync | sys_busy_sync |
                     status_open_q | ~port_safe_q;

  // wake_irq: the same line terms, ANDed with an enable that is stable around a wake, ORed
  // with the sticky flop, so it rises on the same edge as clk_req_o. Every line term passes
  // one gate more than the flops it meets, so an enable or sticky flop changing on the edge
  // where the synchronizer changes reaches the gate first.
  assign wake_irq_o = wake_irq_q | (line_irq_en_q & line_not_j);

  assign utmi_suspend_m_o = suspend_m_q;
  assign aon_utmi_wake_o = wake_q;
  assign aon_utmi_rwake_o = rwake_q;

endmodule

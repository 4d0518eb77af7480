// Link power unit types: the utmi-side and always-on power states, the wake status events
// to regs.
package mkv_lpm_pkg;

  typedef enum logic [1:0] {
    AonActive       = 2'd0,  // USB side running, clocks requested
    AonSuspendEntry = 2'd1,  // utmi flagged suspend, waiting for dma quiescent (DR-7)
    AonSuspended    = 2'd2,  // SuspendM = 0; clk_req only for an access wake (DR-3)
    AonWaking       = 2'd3   // clocks requested, SuspendM = 1, waiting for utmi to run
  } aon_state_e;

  // lpm_utmi: soft connect, reset, chirp, speed, suspend, resume and remote wakeup
  typedef enum logic [3:0] {
    LpmDetached,      // no pull-up, non-driving, until software sets run
    LpmAttach,        // pull-up on, waiting for the line to leave SE0
    LpmFs,            // full speed: SE0 -> reset, J idle -> suspend
    LpmResetFs,       // reset detected, staying FS: wait for the end of SE0
    LpmChirpK,        // device chirp K
    LpmChirpHost,     // looking for host K-J pairs
    LpmHs,            // high speed: idle -> revert to FS terminations
    LpmHsRevert,      // FS terminations, sample the line: SE0 reset or J suspend
    LpmSuspended,     // flagged to lpm_aon; utmi_clk stops once SuspendM falls
    LpmWakeCheck,     // woken by lpm_aon: K resume, SE0 reset, or J back to suspend
    LpmRwakeK,        // remote-wakeup K
    LpmRwakeRelease,  // K off, OpMode 2 until TxValid has fallen
    LpmResumeK,       // resume K (host, or host after our remote wakeup)
    LpmResumeEop      // end of the resume K: HS on SE0, FS on J
  } lpm_state_e;

  // Wake status events, in WAKE_STATUS bit order (one-cycle pulses in sys).
  typedef struct packed {
    logic resumed_by_host;  // a pending remote-wakeup request ended by a line wake
    logic rwake_done;       // remote wakeup granted and the K started
    logic host_resume;      // LineState left J in suspend: host resume or reset
  } lpm_wake_t;

endpackage

// ============================================================================
// bya_recovery_seq.sv : rollback sequencer, retry budget and escalation
// ============================================================================

module bya_recovery_seq
  import bya_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic          [ RETRY_W-1:0] cfg_budget_i,
    input  logic          [WINDOW_W-1:0] cfg_window_i,
    input  logic                         pri_rcv_halt_q_i,
    input  bya_fault_t                   sig_rcv_fault_q_i,
    input  bya_fault_t                   sync_rcv_fault_q_i,
    input  bya_fault_t                   mem_rcv_fault_q_i,
    input  logic                         sig_rcv_confirm_q_i,
    input  logic                         ckpt_rcv_restore_done_q_i,
    input  logic                         ckpt_rcv_ecc_fatal_q_i,
    output bya_rollback_t                rcv_all_ctl_q_o,
    output bya_fault_t                   seq_regs_fault_d_o,
    output logic                         seq_regs_rollback_d_o
);

  // ==========================================================================
  // States
  // ==========================================================================
  typedef enum logic [2:0] {
    SEQ_RUN     = 3'd0,
    SEQ_HALT    = 3'd1,
    SEQ_FLUSH   = 3'd2,
    SEQ_RESTORE = 3'd3,
    SEQ_WAIT    = 3'd4,
    SEQ_RELEASE = 3'd5,
    SEQ_RECOVER = 3'd6,
    SEQ_SAFE    = 3'd7
  } seq_state_e;

  localparam int unsigned TIMER_W = $clog2(RESTORE_BOUND + 1);

  seq_state_e                state_q;
  seq_state_e                state_d;
  logic       [ TIMER_W-1:0] timer_q;
  logic       [WINDOW_W-1:0] window_left_q;
  logic       [ RETRY_W-1:0] window_count_q;

  // ==========================================================================
  // Fault events
  // ==========================================================================
  bya_fault_t                first_fault;
  logic                      fault_any;

  // The fault record keeps one source when several report in the same cycle
  always_comb begin
    if (sig_rcv_fault_q_i.valid) begin
      first_fault = sig_rcv_fault_q_i;
    end else if (sync_rcv_fault_q_i.valid) begin
      first_fault = sync_rcv_fault_q_i;
    end else begin
      first_fault = mem_rcv_fault_q_i;
    end
  end

  assign fault_any = sig_rcv_fault_q_i.valid | sync_rcv_fault_q_i.valid | mem_rcv_fault_q_i.valid;

  // ==========================================================================
  // Escalation decision
  // ==========================================================================
  // Faults up to the cycle after the flush report on work that the flush discards, so they
  // join the rollback already under way. From the restore wait on, a fault escalates.
  // A rollback still unrestored RESTORE_BOUND cycles after its fault escalates too, so a
  // stalled restore cannot leave both cores halted without a safe-state request.
  logic over_budget;
  logic overdue;
  logic in_recovery;
  logic escalate_budget;
  logic escalate;
  logic rollback;

  assign over_budget = window_count_q >= cfg_budget_i;
  assign overdue = state_q inside {SEQ_HALT, SEQ_FLUSH, SEQ_RESTORE, SEQ_WAIT} &&
      timer_q >= TIMER_W'(RESTORE_BOUND) && !ckpt_rcv_restore_done_q_i;
  assign in_recovery = state_q == SEQ_WAIT || state_q == SEQ_RELEASE || state_q == SEQ_RECOVER;

  assign escalate_budget = state_q == SEQ_RUN && fault_any && over_budget;
  assign escalate = state_q != SEQ_SAFE &&
      (ckpt_rcv_ecc_fatal_q_i || overdue || (fault_any && in_recovery) || escalate_budget);
  assign rollback = state_q == SEQ_RUN && fault_any && !escalate;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SEQ_RUN:     if (rollback) state_d = SEQ_HALT;
      SEQ_HALT:    if (pri_rcv_halt_q_i) state_d = SEQ_FLUSH;
      SEQ_FLUSH:   state_d = SEQ_RESTORE;
      SEQ_RESTORE: state_d = SEQ_WAIT;
      SEQ_WAIT:    if (ckpt_rcv_restore_done_q_i) state_d = SEQ_RELEASE;
      SEQ_RELEASE: state_d = SEQ_RECOVER;
      SEQ_RECOVER: if (sig_rcv_confirm_q_i) state_d = SEQ_RUN;
      SEQ_SAFE:    state_d = SEQ_SAFE;
    endcase
    if (escalate) begin
      state_d = SEQ_SAFE;
    end
  end

  function automatic bya_rollback_t ctl_of(seq_state_e state);
    bya_rollback_t ctl;
    ctl = '0;
    ctl.hold_confirm = state inside {SEQ_HALT, SEQ_FLUSH, SEQ_RESTORE, SEQ_WAIT, SEQ_SAFE};
    ctl.halt_both = state inside {SEQ_HALT, SEQ_FLUSH, SEQ_RESTORE, SEQ_WAIT, SEQ_SAFE};
    ctl.flush = state == SEQ_FLUSH;
    ctl.restore_start = state == SEQ_RESTORE;
    ctl.preload = state == SEQ_RELEASE;
    ctl.release_cores = state == SEQ_RELEASE;
    ctl.recovery      = state inside {SEQ_HALT, SEQ_FLUSH, SEQ_RESTORE, SEQ_WAIT, SEQ_RELEASE,
                                      SEQ_RECOVER};
    ctl.safe_state = state == SEQ_SAFE;
    return ctl;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SEQ_RUN;
      rcv_all_ctl_q_o <= '0;
    end else begin
      state_q         <= state_d;
      rcv_all_ctl_q_o <= ctl_of(state_d);
    end
  end

  // Cycles since the fault event, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (rollback) begin
      timer_q <= TIMER_W'(1);
    end else if (timer_q != TIMER_W'(RESTORE_BOUND)) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Retry budget
  // ==========================================================================
  // Fixed window: the first rollback opens a window of RETRY_WINDOW cycles, and every
  // rollback inside it counts against RETRY_BUDGET until the window closes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_left_q  <= '0;
      window_count_q <= '0;
    end else if (rollback) begin
      if (window_left_q <= WINDOW_W'(1'b1)) begin
        window_left_q  <= cfg_window_i;
        window_count_q <= RETRY_W'(1);
      end else begin
        window_left_q  <= window_left_q - 1'b1;
        window_count_q <= window_count_q + 1'b1;
      end
    end else if (window_left_q != '0) begin
      window_left_q <= window_left_q - 1'b1;
      if (window_left_q == WINDOW_W'(1'b1)) begin
        window_count_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Record and counter events
  // ==========================================================================
  always_comb begin
    seq_regs_fault_d_o = '{valid: 1'b0, cause: CAUSE_NONE, pri_sig: '0, chk_sig: '0};
    if (fault_any) begin
      seq_regs_fault_d_o.valid = 1'b1;
      seq_regs_fault_d_o.cause = escalate_budget ? CAUSE_BUDGET : first_fault.cause;
      if (first_fault.cause == CAUSE_MISMATCH) begin
        seq_regs_fault_d_o.pri_sig = first_fault.pri_sig;
        seq_regs_fault_d_o.chk_sig = first_fault.chk_sig;
      end
    end else if (ckpt_rcv_ecc_fatal_q_i) begin
      seq_regs_fault_d_o.valid = 1'b1;
      seq_regs_fault_d_o.cause = CAUSE_ECC;
    end else if (overdue) begin
      seq_regs_fault_d_o.valid = 1'b1;
      seq_regs_fault_d_o.cause = CAUSE_TIMEOUT;
    end
  end

  assign seq_regs_rollback_d_o = rollback;

  // verilator lint_off UNUSEDSIGNAL
  // The valid bit of the chosen fault is implied by fault_any
  wire unused_valid;
  assign unused_valid = first_fault.valid;
  // verilator lint_on UNUSEDSIGNAL

endmodule

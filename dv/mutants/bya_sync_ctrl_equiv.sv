// ============================================================================
// bya_sync_ctrl_equiv.sv : sync controller and its mutant side by side
// ============================================================================

module bya_sync_ctrl_equiv
  import bya_pkg::*;
#(
    parameter string ROW = ""
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input bya_cfg_t                        cfg_i,
    input bya_commit_beat_t                pri_sync_commit_i,
    input bya_core_in_t                    pri_core_in_i,
    input bya_commit_beat_t                sig_sync_pri_commit_q_i,
    input bya_commit_beat_t                sig_sync_chk_commit_q_i,
    input bya_epoch_event_t                sig_sync_confirm_q_i,
    input bya_epoch_event_t                sig_sync_chk_close_q_i,
    input bya_mem_status_t                 mem_sync_status_q_i,
    input logic                            log_sync_high_water_q_i,
    input logic                            log_sync_irq_halt_d_i,
    input logic                            log_sync_replay_q_i,
    input logic                            ckpt_sync_merge_busy_q_i,
    input logic                            rcv_sync_apply_req_q_i,
    input logic             [ RETRY_W-1:0] rcv_budget_i,
    input logic             [WINDOW_W-1:0] rcv_window_i,
    input bya_fault_t                      rcv_sig_fault_i,
    input bya_fault_t                      rcv_sync_fault_i,
    input bya_fault_t                      rcv_mem_fault_i,
    input logic                            rcv_confirm_i,
    input logic                            rcv_restore_done_i,
    input logic                            rcv_ecc_fatal_i
);

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  typedef struct packed {
    logic            stg_halt;
    logic            stg_preload;
    bya_close_t      sig_close;
    bya_epoch_id_t   mem_epoch;
    bya_instr_idx_t  all_pri_idx;
    bya_instr_idx_t  mem_chk_idx;
    bya_fault_t      rcv_fault;
    bya_epoch_info_t rcv_oldest;
    logic            rcv_apply_load;
    logic            rcv_idle;
    logic [1:0]      rcv_unconfirmed;
    logic            rcv_stall;
    logic            mem_confirmed;
    logic            mem_apply_hold;
  } sync_out_t;

  sync_out_t     gold;
  sync_out_t     gate;

  // ==========================================================================
  // Primary halt and rollback control
  // ==========================================================================
  // The primary's halt is the controller's halt registered, as in the stagger
  // line, which resets it low. The sequencer sees that same halt, as in the
  // block, and its other inputs are free.
  bya_core_in_t  pri_sync_core_in_i;
  bya_rollback_t rcv_sync_ctl_q_i;
  bya_fault_t    unused_fault;
  logic          unused_rollback;
  logic          pri_halt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pri_halt_q <= 1'b0;
    end else begin
      pri_halt_q <= gold.stg_halt;
    end
  end

  always_comb begin
    pri_sync_core_in_i      = pri_core_in_i;
    pri_sync_core_in_i.halt = pri_halt_q;
  end

  bya_recovery_seq u_seq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cfg_budget_i             (rcv_budget_i),
      .cfg_window_i             (rcv_window_i),
      .pri_rcv_halt_q_i         (pri_halt_q),
      .sig_rcv_fault_q_i        (rcv_sig_fault_i),
      .sync_rcv_fault_q_i       (rcv_sync_fault_i),
      .mem_rcv_fault_q_i        (rcv_mem_fault_i),
      .sig_rcv_confirm_q_i      (rcv_confirm_i),
      .ckpt_rcv_restore_done_q_i(rcv_restore_done_i),
      .ckpt_rcv_ecc_fatal_q_i   (rcv_ecc_fatal_i),
      .rcv_all_ctl_q_o          (rcv_sync_ctl_q_i),
      .seq_regs_fault_d_o       (unused_fault),
      .seq_regs_rollback_d_o    (unused_rollback)
  );

  // ==========================================================================
  // Both copies
  // ==========================================================================
  // The copies differ only in the record that takes their outputs
  `define BYA_SYNC_CTRL_PORTS(side) \
      .clk_i                   (clk_i), \
      .rst_ni                  (rst_ni), \
      .cfg_i                   (cfg_i), \
      .pri_sync_commit_i       (pri_sync_commit_i), \
      .pri_sync_core_in_i      (pri_sync_core_in_i), \
      .sig_sync_pri_commit_q_i (sig_sync_pri_commit_q_i), \
      .sig_sync_chk_commit_q_i (sig_sync_chk_commit_q_i), \
      .sig_sync_confirm_q_i    (sig_sync_confirm_q_i), \
      .sig_sync_chk_close_q_i  (sig_sync_chk_close_q_i), \
      .mem_sync_status_q_i     (mem_sync_status_q_i), \
      .log_sync_high_water_q_i (log_sync_high_water_q_i), \
      .log_sync_irq_halt_d_i   (log_sync_irq_halt_d_i), \
      .log_sync_replay_q_i     (log_sync_replay_q_i), \
      .ckpt_sync_merge_busy_q_i(ckpt_sync_merge_busy_q_i), \
      .rcv_sync_ctl_q_i        (rcv_sync_ctl_q_i), \
      .rcv_sync_apply_req_q_i  (rcv_sync_apply_req_q_i), \
      .sync_stg_halt_d_o       (side.stg_halt), \
      .sync_stg_preload_d_o    (side.stg_preload), \
      .sync_sig_close_d_o      (side.sig_close), \
      .sync_mem_epoch_q_o      (side.mem_epoch), \
      .sync_all_pri_idx_q_o    (side.all_pri_idx), \
      .sync_mem_chk_idx_q_o    (side.mem_chk_idx), \
      .sync_rcv_fault_q_o      (side.rcv_fault), \
      .sync_rcv_oldest_q_o     (side.rcv_oldest), \
      .sync_rcv_apply_load_d_o (side.rcv_apply_load), \
      .sync_rcv_idle_q_o       (side.rcv_idle), \
      .sync_rcv_unconfirmed_q_o(side.rcv_unconfirmed), \
      .sync_rcv_stall_q_o      (side.rcv_stall), \
      .sync_mem_confirmed_q_o  (side.mem_confirmed), \
      .sync_mem_apply_hold_q_o (side.mem_apply_hold)

  bya_sync_ctrl u_gold (`BYA_SYNC_CTRL_PORTS(gold));

  bya_sync_ctrl_mutant u_gate (`BYA_SYNC_CTRL_PORTS(gate));

  `undef BYA_SYNC_CTRL_PORTS

  bya_miter #(
      .WIDTH($bits(sync_out_t))
  ) u_miter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .gold_i(gold),
      .gate_i(gate)
  );

  // ==========================================================================
  // Port rules
  // ==========================================================================
  // A halted core presents no commit beat (lockstep port rule 2). The
  // INTERVAL register refuses values outside 16 to 65,536, so the active copy
  // stays in that range.
  always_comb begin
    if (pri_halt_q) assume (!pri_sync_commit_i.valid);
    assume (cfg_i.interval >= ICOUNT_W'(16) && cfg_i.interval <= ICOUNT_W'(65536));
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Encoding of the sequencer's states
  localparam logic [2:0] SEQ_HALT = 3'd1;
  localparam logic [2:0] SEQ_FLUSH = 3'd2;
  localparam logic [2:0] SEQ_RESTORE = 3'd3;
  localparam logic [2:0] SEQ_WAIT = 3'd4;
  localparam logic [2:0] SEQ_SAFE = 3'd7;

  logic [2:0] seq_state;
  logic       seq_halted;
  logic       seq_restoring;

  assign seq_state = u_seq.state_q;
  assign seq_halted = seq_state inside {SEQ_HALT, SEQ_FLUSH, SEQ_RESTORE, SEQ_WAIT, SEQ_SAFE};
  assign seq_restoring = seq_state inside {SEQ_RESTORE, SEQ_WAIT};

  // The sequencer's registered control is a function of its state
  always_comb begin
    assert (rcv_sync_ctl_q_i.halt_both == seq_halted);
    assert (rcv_sync_ctl_q_i.hold_confirm == seq_halted);
    assert (rcv_sync_ctl_q_i.flush == (seq_state == SEQ_FLUSH));
    assert (rcv_sync_ctl_q_i.safe_state == (seq_state == SEQ_SAFE));
  end

  // Registers that neither M10 nor M11 changes are equal in both copies
  if (ROW == "M10" || ROW == "M11") begin : g_same
    always_comb begin
      assert (u_gate.open_id_q == u_gold.open_id_q);
      assert (u_gate.oldest_id_q == u_gold.oldest_id_q);
      assert (u_gate.open_busy_q == u_gold.open_busy_q);
      assert (u_gate.open_ready_q == u_gold.open_ready_q);
      assert (u_gate.count_q == u_gold.count_q);
      assert (u_gate.age_left_q == u_gold.age_left_q);
      assert (u_gate.age_due_q == u_gold.age_due_q);
      assert (u_gate.store_cnt_q == u_gold.store_cnt_q);
      assert (u_gate.pri_idx_q == u_gold.pri_idx_q);
      assert (u_gate.next_pc_q == u_gold.next_pc_q);
      assert (u_gate.chk_cnt_q == u_gold.chk_cnt_q);
      assert (u_gate.chk_cnt_inc_q == u_gold.chk_cnt_inc_q);
      assert (u_gate.wfi_idle_q == u_gold.wfi_idle_q);
      assert (u_gate.pri_committed_q == u_gold.pri_committed_q);
      assert (u_gate.fault_mute_q == u_gold.fault_mute_q);
      assert (u_gate.apply_state_q == u_gold.apply_state_q);
      assert (u_gate.settle_q == u_gold.settle_q);
      for (int slot = 0; slot < 4; slot++) begin
        assert (u_gate.start_idx_q[slot] == u_gold.start_idx_q[slot]);
        assert (u_gate.start_pc_q[slot] == u_gold.start_pc_q[slot]);
      end
    end
  end

  // M10 clears the checker timers and the watchdog on a flush alone, not on
  // halt_both. The copies may differ only while the sequencer halts, flushes
  // or holds safe state, where every fault report is masked. The flush
  // clears both, and until the release the halted primary commits nothing,
  // so the empty open epoch starts no timer.
  if (ROW == "M10") begin : g_m10
    always_comb begin
      assert (u_gate.remain_q == u_gold.remain_q);
      assert (u_gate.count_hit_q == u_gold.count_hit_q);
      if (seq_restoring) begin
        assert (pri_halt_q);
        assert (!u_gold.open_busy_q && !u_gold.open_ready_q);
        assert (u_gold.tmo_active_q == '0);
        assert (u_gold.wd_count_q == '0);
      end
      if (!(seq_state inside {SEQ_HALT, SEQ_FLUSH, SEQ_SAFE})) begin
        assert (u_gate.tmo_active_q == u_gold.tmo_active_q);
        assert (u_gate.wd_count_q == u_gold.wd_count_q);
        for (int slot = 0; slot < 4; slot++) begin
          if (u_gold.tmo_active_q[slot]) begin
            assert (u_gate.tmo_timer_q[slot] == u_gold.tmo_timer_q[slot]);
          end
        end
      end
    end
  end

  // M11 counts the remaining instructions up, so its count trigger never
  // fires. The original's fires only where the age trigger is already due,
  // because at most one beat commits per cycle: the remaining count stays
  // above the age counter, and the count trigger is flagged at a remaining
  // count of one. The mutant's count is the interval plus the epoch's
  // instructions, less two when the first beat was an instruction's last.
  if (ROW == "M11") begin : g_m11
    logic [ICOUNT_W:0] loaded;
    logic [ICOUNT_W:0] gold_span;
    logic [ICOUNT_W:0] gate_span;

    assign loaded    = (ICOUNT_W + 1)'(u_gold.remain_q) + (ICOUNT_W + 1)'(u_gold.count_q);
    assign gold_span = loaded + (ICOUNT_W + 1)'(u_gold.count_q);
    assign gate_span = (ICOUNT_W + 1)'(u_gate.remain_q);

    always_comb begin
      assert (u_gate.tmo_active_q == u_gold.tmo_active_q);
      assert (u_gate.wd_count_q == u_gold.wd_count_q);
      for (int slot = 0; slot < 4; slot++) begin
        assert (u_gate.tmo_timer_q[slot] == u_gold.tmo_timer_q[slot]);
      end
      assert (!u_gate.count_hit_q);
      if (u_gold.open_busy_q) begin
        assert (loaded >= (ICOUNT_W + 1)'(16) && loaded <= (ICOUNT_W + 1)'(65536));
        assert (gate_span == gold_span || gate_span + (ICOUNT_W + 1)'(2) == gold_span);
        assert (u_gold.remain_q != '0);
        assert (u_gold.age_left_q < u_gold.remain_q);
        assert (u_gold.age_due_q == (u_gold.age_left_q == '0));
        assert (u_gold.count_hit_q == (u_gold.remain_q == ICOUNT_W'(1)));
      end
    end
  end

endmodule

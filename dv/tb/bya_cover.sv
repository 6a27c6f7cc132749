// ============================================================================
// bya_cover.sv : test plan cover points, counted per run
// ============================================================================

`timescale 1ns / 1ps

// Bound into the design, so that the points can watch unit boundaries and a
// few internal flags. Each count is printed as a COVER line at the end of the
// run, and make coverage adds them up over the passing runs.
module bya_cover
  import bya_pkg::bya_commit_beat_t;
  import bya_tb_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // Parameters in force
    input logic             [     ICOUNT_W-1:0] cfg_interval_i,
    input logic             [      DELAY_W-1:0] cfg_delay_i,
    input logic             [             31:0] cfg_dev_base_i,
    input logic             [             31:0] cfg_dev_mask_i,
    input logic             [             31:0] cfg_act_base_i,
    input logic             [             31:0] cfg_act_mask_i,
    input logic                                 cfg_spec_en_i,
    input logic             [             31:0] cfg_spec_base_i,
    input logic             [             31:0] cfg_spec_mask_i,
    // Rollback control, fault record and memory path status
    input logic                                 halt_both_i,
    input logic                                 safe_state_i,
    input logic                                 flush_i,
    input logic                                 fault_valid_i,
    input logic             [              3:0] fault_cause_i,
    input logic                                 fifo_high_water_i,
    input logic                                 store_wait_i,
    input logic                                 devload_wait_unconfirmed_i,
    input logic                                 devload_wait_log_i,
    input logic                                 devload_wait_confirm_i,
    input logic             [STORE_COUNT_W-1:0] store_count_i,
    input logic             [              1:0] unconfirmed_i,
    input logic                                 close_i,
    input logic                                 confirm_i,
    // Close triggers inside the sync controller
    input logic                                 beat_last_i,
    input logic                                 count_hit_i,
    input logic                                 store_hit_i,
    input logic                                 beat_store_i,
    input logic                                 beat_actuator_i,
    input logic                                 beat_irq_entry_i,
    input logic                                 age_due_i,
    input logic                                 open_busy_i,
    input logic                                 apply_force_i,
    // Queues, forwarding, restore and replay
    input logic                                 forward_i,
    input logic                                 log_full_i,
    input logic                                 log_high_water_i,
    input logic                                 log_diff_i,
    input logic                                 ecc_event_i,
    input logic                                 restore_active_i,
    input bya_commit_beat_t                     pri_commit_i,
    input bya_commit_beat_t                     chk_commit_i,
    // AXI read address and APB
    input logic                                 arvalid_i,
    input logic                                 arready_i,
    input logic             [       ADDR_W-1:0] araddr_i,
    input logic             [              2:0] arprot_i,
    input logic                                 psel_i,
    input logic                                 penable_i,
    input logic                                 pwrite_i,
    input logic             [   APB_ADDR_W-1:0] paddr_i,
    input logic                                 pready_i,
    input logic                                 pslverr_i
);

  localparam int unsigned DELAYS[3] = '{1, 8, 32};
  localparam int unsigned INTERVALS[3] = '{16, 256, 65536};

  // ==========================================================================
  // Point table
  // ==========================================================================
  int unsigned hits[string];

  function automatic void hit(string name);
    hits[name] = hits.exists(name) ? hits[name] + 1 : 1;
  endfunction

  // Every point is printed, also at zero, so a missing one shows in the sum
  string points[$];

  typedef struct {
    logic [11:0] addr;
    string       name;
    bit          readable;
    bit          writable;
  } reg_info_t;

  reg_info_t registers[$];

  function automatic void add_register(logic [11:0] addr, string name, bit readable, bit writable);
    registers.push_back('{addr: addr, name: name, readable: readable, writable: writable});
    if (readable) points.push_back({"reg_read_", name});
    if (writable) points.push_back({"reg_write_", name});
  endfunction

  initial begin
    points = '{
        "corner_mismatch_later_epoch",
        "corner_rollback_forwarded_store",
        "corner_ecc_mid_restore",
        "corner_irq_in_stagger",
        "corner_fifo_full_i16_d32",
        "close_count",
        "close_age",
        "close_store_count",
        "close_actuator",
        "close_irq_entry",
        "close_high_water_fifo",
        "close_high_water_log",
        "close_forced_store_wait",
        "close_forced_devload_unconfirmed",
        "close_forced_devload_log",
        "close_forced_checked_read",
        "close_forced_apply",
        "close_forced_rollback",
        "fault_mismatch",
        "fault_timeout",
        "fault_watchdog",
        "fault_checker_ahead",
        "fault_devreq",
        "fault_ecc",
        "fault_budget",
        "store_fifo_full",
        "replay_log_full",
        "replay_log_high_water",
        "rollback_later_0",
        "rollback_later_1",
        "rollback_later_2",
        "read_speculative",
        "read_checked",
        "replay_difference"
    };
    foreach (DELAYS[d]) begin
      foreach (INTERVALS[i]) points.push_back($sformatf("cfg_d%0d_i%0d", DELAYS[d], INTERVALS[i]));
    end
    add_register(12'h000, "ID", 1, 0);
    add_register(12'h004, "VERSION", 1, 0);
    add_register(12'h008, "CTRL", 0, 1);
    add_register(12'h00C, "STATUS", 1, 0);
    add_register(12'h010, "DELAY", 1, 1);
    add_register(12'h014, "INTERVAL", 1, 1);
    add_register(12'h018, "DEV_BASE", 1, 1);
    add_register(12'h01C, "DEV_MASK", 1, 1);
    add_register(12'h020, "ACT_BASE", 1, 1);
    add_register(12'h024, "ACT_MASK", 1, 1);
    add_register(12'h028, "RETRY_BUDGET", 1, 1);
    add_register(12'h02C, "RETRY_WINDOW", 1, 1);
    add_register(12'h030, "WATCHDOG", 1, 1);
    add_register(12'h034, "ECC_INJECT", 1, 1);
    add_register(12'h038, "SPEC_BASE", 1, 1);
    add_register(12'h03C, "SPEC_MASK", 1, 1);
    add_register(12'h050, "ACT_DELAY", 1, 0);
    add_register(12'h054, "ACT_INTERVAL", 1, 0);
    add_register(12'h058, "ACT_DEV_BASE", 1, 0);
    add_register(12'h05C, "ACT_DEV_MASK", 1, 0);
    add_register(12'h060, "ACT_ACT_BASE", 1, 0);
    add_register(12'h064, "ACT_ACT_MASK", 1, 0);
    add_register(12'h068, "ACT_RETRY_BUDGET", 1, 0);
    add_register(12'h06C, "ACT_RETRY_WINDOW", 1, 0);
    add_register(12'h070, "ACT_WATCHDOG", 1, 0);
    add_register(12'h078, "ACT_SPEC_BASE", 1, 0);
    add_register(12'h07C, "ACT_SPEC_MASK", 1, 0);
    add_register(12'h080, "FAULT_CAUSE", 1, 0);
    add_register(12'h084, "FAULT_INSTR_IDX", 1, 0);
    add_register(12'h088, "FAULT_PC", 1, 0);
    add_register(12'h08C, "FAULT_PRI_SIG_LO", 1, 0);
    add_register(12'h090, "FAULT_PRI_SIG_HI", 1, 0);
    add_register(12'h094, "FAULT_CHK_SIG_LO", 1, 0);
    add_register(12'h098, "FAULT_CHK_SIG_HI", 1, 0);
    add_register(12'h09C, "FAULT_CYCLE_LO", 1, 0);
    add_register(12'h0A0, "FAULT_CYCLE_HI", 1, 0);
    add_register(12'h0A4, "WERR_ADDR", 1, 0);
    add_register(12'h0C0, "CYCLES_LO", 1, 0);
    add_register(12'h0C4, "CYCLES_HI", 1, 0);
    add_register(12'h0C8, "STALL_CYCLES", 1, 0);
    add_register(12'h0CC, "CONFIRMED_EPOCHS", 1, 0);
    add_register(12'h0D0, "ROLLBACKS", 1, 0);
    add_register(12'h0D4, "ECC_CORRECTED", 1, 0);
    add_register(12'h0D8, "REPLAY_DIFFS", 1, 0);
  end

  final begin
    foreach (points[p])
    $display("COVER %s %0d", points[p], hits.exists(points[p]) ? hits[points[p]] : 0);
  end

  // ==========================================================================
  // Observed signals
  // ==========================================================================
  params_t       cfg;
  logic    [1:0] unconfirmed;
  logic          close;

  assign cfg         = '{
      interval:  cfg_interval_i,
      delay:     cfg_delay_i,
      dev_base:  cfg_dev_base_i,
      dev_mask:  cfg_dev_mask_i,
      act_base:  cfg_act_base_i,
      act_mask:  cfg_act_mask_i,
      spec_en:   cfg_spec_en_i,
      spec_base: cfg_spec_base_i,
      spec_mask: cfg_spec_mask_i
  };
  assign unconfirmed = unconfirmed_i;
  assign close       = close_i;

  // ==========================================================================
  // Close triggers
  // ==========================================================================
  always @(posedge clk_i) begin
    if (rst_ni && close) begin
      if (beat_last_i) begin
        if (count_hit_i) hit("close_count");
        if (beat_store_i && store_hit_i) hit("close_store_count");
        if (beat_actuator_i) hit("close_actuator");
        if (beat_irq_entry_i) hit("close_irq_entry");
      end
      if (age_due_i && open_busy_i) hit("close_age");
      if (fifo_high_water_i) hit("close_high_water_fifo");
      if (log_high_water_i) hit("close_high_water_log");
      if (store_wait_i) hit("close_forced_store_wait");
      if (devload_wait_unconfirmed_i) hit("close_forced_devload_unconfirmed");
      if (devload_wait_log_i) hit("close_forced_devload_log");
      if (devload_wait_confirm_i) hit("close_forced_checked_read");
      if (apply_force_i) hit("close_forced_apply");
      if (halt_both_i || safe_state_i) hit("close_forced_rollback");
    end
  end

  // ==========================================================================
  // Fault causes and rollbacks
  // ==========================================================================
  logic halt_both_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) halt_both_q <= 1'b0;
    else halt_both_q <= halt_both_i;
  end

  always @(posedge clk_i) begin
    if (rst_ni && fault_valid_i) begin
      case (fault_cause_i)
        CAUSE_MISMATCH: begin
          hit("fault_mismatch");
          if (unconfirmed >= 2) hit("corner_mismatch_later_epoch");
        end
        CAUSE_TIMEOUT:       hit("fault_timeout");
        CAUSE_WATCHDOG:      hit("fault_watchdog");
        CAUSE_CHECKER_AHEAD: hit("fault_checker_ahead");
        CAUSE_DEVREQ:        hit("fault_devreq");
        CAUSE_ECC:           hit("fault_ecc");
        CAUSE_BUDGET:        hit("fault_budget");
        default:             hit($sformatf("fault_cause_%0d", fault_cause_i));
      endcase
    end

    // Later epochs behind the failed one when the rollback halts both cores
    if (rst_ni && halt_both_i && !halt_both_q) begin
      case (unconfirmed)
        2'd1:    hit("rollback_later_0");
        2'd2:    hit("rollback_later_1");
        2'd3:    hit("rollback_later_2");
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Directed corners
  // ==========================================================================
  // Rollback of a forwarded store: a load took bytes from the store FIFO
  // since every epoch was last confirmed, and the flush drops stores.
  logic                                      forwarded_q;
  logic                                      forwarded_at_flush_q;
  logic                                      flush_q;
  logic        [$bits(store_count_i)-1:0] count_before_flush_q;
  logic        [$bits(store_count_i)-1:0] count_at_flush_q;
  int unsigned                               settle_q;
  int unsigned                               pri_irq_entries;
  int unsigned                               chk_irq_entries;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q          <= 1'b0;
      forwarded_at_flush_q <= 1'b0;
      flush_q              <= 1'b0;
      count_before_flush_q <= '0;
      count_at_flush_q     <= '0;
      settle_q             <= 0;
      pri_irq_entries      <= 0;
      chk_irq_entries      <= 0;
    end else begin
      flush_q <= flush_i;
      if (!flush_i) count_before_flush_q <= store_count_i;
      if (forward_i) forwarded_q <= 1'b1;
      else if (unconfirmed == '0) forwarded_q <= 1'b0;
      // The store count is registered, so it is read a few cycles after the flush
      if (flush_i && !flush_q) begin
        forwarded_at_flush_q <= forwarded_q;
        count_at_flush_q     <= count_before_flush_q;
        forwarded_q          <= 1'b0;
        settle_q             <= 4;
      end else if (settle_q != 0) begin
        settle_q <= settle_q - 1;
        if (settle_q == 1 && forwarded_at_flush_q && store_count_i < count_at_flush_q) begin
          hit("corner_rollback_forwarded_store");
        end
      end

      // Interrupt entries the primary has made and the checker not yet
      if (restore_active_i) begin
        pri_irq_entries <= 0;
        chk_irq_entries <= 0;
      end else begin
        if (pri_commit_i.valid && pri_commit_i.last && pri_commit_i.trap && pri_commit_i.interrupt) begin
          pri_irq_entries <= pri_irq_entries + 1;
        end
        if (chk_commit_i.valid && chk_commit_i.last && chk_commit_i.trap && chk_commit_i.interrupt) begin
          chk_irq_entries <= chk_irq_entries + 1;
        end
      end
      if (halt_both_i && !halt_both_q && pri_irq_entries > chk_irq_entries) begin
        hit("corner_irq_in_stagger");
      end

      if (restore_active_i && ecc_event_i) begin
        hit("corner_ecc_mid_restore");
      end
    end
  end

  // ==========================================================================
  // Queues, configurations and reads
  // ==========================================================================
  logic [ADDR_W-1:0] read_addr;
  logic              read_device;

  assign read_addr = araddr_i;
  assign read_device = in_region(
      read_addr, cfg.dev_base, cfg.dev_mask
  ) || in_region(
      read_addr, cfg.act_base, cfg.act_mask
  );

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (store_count_i == STORE_FIFO_DEPTH) begin
        hit("store_fifo_full");
        if (cfg.interval == 16 && cfg.delay == 32) hit("corner_fifo_full_i16_d32");
      end
      if (log_full_i) hit("replay_log_full");
      if (log_high_water_i) hit("replay_log_high_water");
      if (log_diff_i) hit("replay_difference");
      if (confirm_i) hit($sformatf("cfg_d%0d_i%0d", cfg.delay, cfg.interval));
      if (arvalid_i && arready_i && arprot_i == 3'b000 && read_device) begin
        if (in_spec_window(read_addr, cfg.spec_en, cfg.spec_base, cfg.spec_mask))
          hit("read_speculative");
        else hit("read_checked");
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk_i) begin
    if (rst_ni && psel_i && penable_i && pready_i && !pslverr_i) begin
      foreach (registers[r]) begin
        if (registers[r].addr == paddr_i[11:0]) begin
          if (pwrite_i && registers[r].writable) hit({"reg_write_", registers[r].name});
          if (!pwrite_i && registers[r].readable) hit({"reg_read_", registers[r].name});
        end
      end
    end
  end

endmodule

bind bya_dcls bya_cover u_cover (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .cfg_interval_i             (rcv_all_cfg_q.interval),
    .cfg_delay_i                (rcv_all_cfg_q.delay),
    .cfg_dev_base_i             (rcv_all_cfg_q.dev_base),
    .cfg_dev_mask_i             (rcv_all_cfg_q.dev_mask),
    .cfg_act_base_i             (rcv_all_cfg_q.act_base),
    .cfg_act_mask_i             (rcv_all_cfg_q.act_mask),
    .cfg_spec_en_i              (rcv_all_cfg_q.spec_en),
    .cfg_spec_base_i            (rcv_all_cfg_q.spec_base),
    .cfg_spec_mask_i            (rcv_all_cfg_q.spec_mask),
    .halt_both_i                (rcv_all_ctl_q.halt_both),
    .safe_state_i               (rcv_all_ctl_q.safe_state),
    .flush_i                    (rcv_all_ctl_q.flush),
    .fault_valid_i              (u_recovery.seq_regs_fault_d.valid),
    .fault_cause_i              (u_recovery.seq_regs_fault_d.cause),
    .fifo_high_water_i          (mem_sync_status_q.high_water),
    .store_wait_i               (mem_sync_status_q.store_wait),
    .devload_wait_unconfirmed_i (mem_sync_status_q.devload_wait_unconf),
    .devload_wait_log_i         (mem_sync_status_q.devload_wait_log),
    .devload_wait_confirm_i     (mem_sync_status_q.devload_wait_confirm),
    .store_count_i              (mem_sync_status_q.count),
    .unconfirmed_i              (sync_rcv_unconfirmed_q),
    .close_i                    (sync_sig_close_d.valid),
    .confirm_i                  (sig_all_confirm_q.valid),
    .beat_last_i                (u_sync_ctrl.beat_last),
    .count_hit_i                (u_sync_ctrl.count_hit),
    .store_hit_i                (u_sync_ctrl.store_hit),
    .beat_store_i               (u_sync_ctrl.beat_store),
    .beat_actuator_i            (u_sync_ctrl.beat_actuator),
    .beat_irq_entry_i           (u_sync_ctrl.beat_irq_entry),
    .age_due_i                  (u_sync_ctrl.age_due_q),
    .open_busy_i                (u_sync_ctrl.open_busy_q),
    .apply_force_i              (u_sync_ctrl.apply_force),
    .forward_i                  (u_store_fifo.u_fwd.s1_valid_q && (u_store_fifo.u_fwd.mask_s2 != '0)),
    .log_full_i                 (log_mem_full_q),
    .log_high_water_i           (log_sync_high_water_q),
    .log_diff_i                 (log_rcv_diff_q),
    .ecc_event_i                (ckpt_rcv_ecc_corrected_q || ckpt_rcv_ecc_fatal_q),
    .restore_active_i           (pri_restore_o.active),
    .pri_commit_i               (pri_commit_i),
    .chk_commit_i               (chk_commit_i),
    .arvalid_i                  (axi_arvalid_o),
    .arready_i                  (axi_arready_i),
    .araddr_i                   (axi_araddr_o),
    .arprot_i                   (axi_arprot_o),
    .psel_i                     (apb_psel_i),
    .penable_i                  (apb_penable_i),
    .pwrite_i                   (apb_pwrite_i),
    .paddr_i                    (apb_paddr_i),
    .pready_i                   (apb_pready_o),
    .pslverr_i                  (apb_pslverr_o)
);

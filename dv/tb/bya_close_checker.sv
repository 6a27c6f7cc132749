// ============================================================================
// bya_close_checker.sv : epoch close rules against every close event
// ============================================================================

module bya_close_checker
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_data_req_t;
  import bya_pkg::bya_core_in_t;
  import bya_pkg::bya_restore_t;
  import bya_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] cycle_i,

    // Lockstep ports of the block
    input bya_commit_beat_t pri_commit_i,
    input bya_data_req_t    pri_data_req_i,
    input bya_core_in_t     pri_core_in_i,
    input bya_restore_t     pri_restore_i,
    input bya_commit_beat_t chk_commit_i,

    // AXI handshakes
    input logic              bvalid_i,
    input logic              bready_i,
    input logic              arvalid_i,
    input logic              arready_i,
    input logic [ADDR_W-1:0] araddr_i,
    input logic [       2:0] arprot_i,

    // APB writes
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [    DATA_W-1:0] pwdata_i,
    input logic [    STRB_W-1:0] pstrb_i,
    input logic                  pready_i,
    input logic                  pslverr_i,

    input logic safe_state_i,

    // Seen inside the block: the close event and the parameters in force
    input logic                close_i,
    input logic [ICOUNT_W-1:0] close_count_i,
    input params_t             cfg_i
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  // A fault event can precede the restore by up to this many cycles, because
  // the restore streams 84 words and ends within 128 cycles of the event.
  localparam int unsigned FAULT_LOOKAHEAD = RESTORE_BOUND - IMAGE_WORDS;

  // The cycle of a confirm after the checker's close is the design's choice.
  // The detection budget of 12 cycles past D + INTERVAL bounds it.
  localparam int unsigned CONFIRM_SLACK = 12;

  // The specification gives the high-water levels but not the cycle in which
  // an occupancy change reaches the trigger, so a level reached within the
  // last few cycles counts as due.
  localparam int unsigned LEVEL_SLACK = 3;

  localparam int unsigned PRINT_LIMIT = 12;

  bit enable = 1'b1;
  bit verbose;
  int error_count;

  // ==========================================================================
  // Records
  // ==========================================================================
  typedef enum int unsigned {
    TRIG_COUNT,
    TRIG_AGE,
    TRIG_STORES,
    TRIG_ACTUATOR,
    TRIG_INTERRUPT,
    TRIG_HIGH_WATER,
    TRIG_STORE_SLOT,
    TRIG_DEVICE_STORE,
    TRIG_CHECKED_READ,
    TRIG_APPLY,
    TRIG_ROLLBACK,
    TRIG_KINDS
  } trigger_e;

  typedef struct {
    longint unsigned end_idx;
    longint          checker_cycle;
  } epoch_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned deadline;
    longint unsigned count;
    string           text;
  } open_close_t;

  typedef struct {
    longint unsigned idx;
    bit              committed;
  } slot_t;

  typedef enum int unsigned {
    ENTRY_DEVICE,
    ENTRY_INTERRUPT,
    ENTRY_WFI
  } entry_kind_e;

  // A WFI entry is sure once the core's next commit is not a trap entry
  typedef struct {
    longint unsigned idx;
    entry_kind_e     kind;
    bit              sure;
  } log_entry_t;

  // Parameters: shadows from APB writes, in force from the block
  params_t                shadow;
  params_t                active_q;
  bit                     apply_wait;
  bit                     apply_parked;
  bit                     apply_blocked;

  // Open epoch
  longint unsigned        epoch_count;
  longint unsigned        epoch_stores;
  longint unsigned        epoch_first_cycle;
  bit                     mid_instruction;
  bit                     age_reported;

  // Instruction indices and closed epochs
  longint unsigned        pri_idx;
  longint unsigned        chk_idx;
  epoch_t                 epochs                  [         $];
  longint unsigned        confirmed_end;

  // Store FIFO slots, oldest first, and stores to device-class addresses
  slot_t                  slots                   [         $];
  longint unsigned        device_store_idx        [         $];
  longint unsigned        store_level_cycle;
  longint unsigned        log_level_cycle;
  longint unsigned        store_full_cycle;

  // Replay log entries, oldest first. An epoch's entries are freed at its
  // confirm, which the ports do not show. It lies between the checker's
  // close and the confirm slack, so the occupancy is known as a range: the
  // most with every free as late as possible, the fewest with every free as
  // early as possible and only sure entries.
  log_entry_t             log_entries             [         $];
  longint unsigned        early_end;
  int unsigned            log_most;
  int unsigned            log_fewest;
  longint unsigned        log_due_cycle;
  bit                     log_due;
  bit                     log_overrun_reported;
  bit                     after_wfi;
  longint unsigned        log_window_closes;
  longint unsigned        log_overruns;

  // Data request of the primary
  bit                     request_open;
  bit                     request_write;
  bit                     request_issued;
  logic            [31:0] request_addr;
  longint unsigned        request_idx;

  // Rollback and safe state
  bit                     restore_q;
  bit                     safe_q;
  bit                     halt_q;
  longint                 last_fault_sign;
  open_close_t            waiting                 [         $];

  // End of the first epoch after each rollback, for tests that place faults
  longint unsigned        first_end_after_rollback[         $];
  bit                     rollback_seen;

  // Statistics
  longint unsigned        closes;
  longint unsigned        closes_by               [TRIG_KINDS];
  longint unsigned        mandatory_checked;
  longint unsigned        age_overrun;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic void fail(string text);
    if (error_count < int'(PRINT_LIMIT)) $display("ERROR: close: %s (cycle %0d)", text, cycle_i);
    error_count++;
  endfunction

  function automatic string trigger_name(trigger_e kind);
    case (kind)
      TRIG_COUNT:        return "count";
      TRIG_AGE:          return "age";
      TRIG_STORES:       return "store count";
      TRIG_ACTUATOR:     return "actuator write";
      TRIG_INTERRUPT:    return "interrupt entry";
      TRIG_HIGH_WATER:   return "high water";
      TRIG_STORE_SLOT:   return "store waits for a slot";
      TRIG_DEVICE_STORE: return "device load waits on an unconfirmed store";
      TRIG_CHECKED_READ: return "checked read";
      TRIG_APPLY:        return "apply pending";
      TRIG_ROLLBACK:     return "rollback or escalation";
      default:           return "?";
    endcase
  endfunction

  function automatic bit device_class(logic [31:0] addr);
    return in_region(addr, active_q.dev_base, active_q.dev_mask) ||
        in_region(addr, active_q.act_base, active_q.act_mask);
  endfunction

  function automatic bit interval_reached(longint unsigned count);
    longint unsigned limit;
    limit = (active_q.interval == 0) ? 64'(INTERVAL_MAX) : 64'(active_q.interval);
    return count >= limit;
  endfunction

  function automatic longint unsigned interval_cycles();
    return (active_q.interval == 0) ? 64'(INTERVAL_MAX) : 64'(active_q.interval);
  endfunction

  // A device-class store is unconfirmed until the checker has passed the end
  // of its epoch and the confirm slack has run out.
  function automatic void update_confirmed();
    while (epochs.size() != 0 && epochs[0].checker_cycle >= 0 &&
           cycle_i >= 64'(epochs[0].checker_cycle) + CONFIRM_SLACK) begin
      confirmed_end = epochs[0].end_idx;
      void'(epochs.pop_front());
    end
    while (device_store_idx.size() != 0 && device_store_idx[0] < confirmed_end) begin
      void'(device_store_idx.pop_front());
    end
    log_entries = log_entries.find(item) with (item.idx >= confirmed_end);
    early_end   = confirmed_end;
    foreach (epochs[i]) begin
      if (epochs[i].checker_cycle < 0) break;
      early_end = epochs[i].end_idx;
    end
  endfunction

  function automatic void count_log();
    log_most   = 0;
    log_fewest = 0;
    foreach (log_entries[i]) begin
      log_most++;
      if (log_entries[i].idx >= early_end && log_entries[i].sure) log_fewest++;
    end
  endfunction

  function automatic bit entry_at(longint unsigned idx, entry_kind_e kind);
    foreach (log_entries[i])
    if (log_entries[i].idx == idx && log_entries[i].kind == kind) return 1'b1;
    return 1'b0;
  endfunction

  // A replayed instruction consumes its entry, and a device read issued
  // where the log still holds one is a replay difference, which discards
  // that entry and every younger one
  function automatic void log_device_read(longint unsigned idx);
    if (entry_at(idx, ENTRY_DEVICE)) log_entries = log_entries.find(item) with (item.idx < idx);
    log_entries.push_back('{idx, ENTRY_DEVICE, 1'b1});
  endfunction

  function automatic bit unconfirmed_device_store();
    foreach (device_store_idx[i]) if (device_store_idx[i] < request_idx) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Rollback notice from the testbench, with both cores' restored positions
  // ==========================================================================
  function automatic void rollback(longint unsigned restart_idx, longint unsigned checker_idx);
    slot_t kept[$];
    foreach (slots[i])
    if (slots[i].committed && slots[i].idx < restart_idx) kept.push_back(slots[i]);
    slots            = kept;
    device_store_idx = device_store_idx.find(item) with (item < restart_idx);
    epochs           = epochs.find(item) with (item.end_idx <= restart_idx);
    // A mismatching epoch that the checker passed is not confirmed, so the
    // confirmed end may step back here
    confirmed_end    = restart_idx;
    log_entries      = log_entries.find(item) with (item.idx >= restart_idx);
    early_end        = restart_idx;
    pri_idx          = restart_idx;
    chk_idx          = checker_idx;
    rollback_seen    = 1'b1;
  endfunction

  // ==========================================================================
  // Triggers due in this cycle
  // ==========================================================================
  function automatic void triggers_due(output bit due[TRIG_KINDS], input bit with_beat,
                                       input bya_commit_beat_t beat);
    bit store;
    foreach (due[i]) due[i] = 1'b0;
    store = beat.mem_valid && beat.mem_write && !beat.trap;

    // Triggers of the closing instruction
    if (with_beat && beat.last) begin
      due[TRIG_COUNT]     = interval_reached(epoch_count);
      due[TRIG_STORES]    = store && epoch_stores >= EPOCH_STORE_LIMIT;
      due[TRIG_ACTUATOR]  = store && in_region(beat.mem_addr, active_q.act_base, active_q.act_mask);
      due[TRIG_INTERRUPT] = beat.trap && beat.interrupt;
    end

    // Triggers at the last instruction. The cycle of the first commit counts
    // as the first of the INTERVAL cycles, as the first instruction counts
    // toward INTERVAL instructions.
    due[TRIG_AGE] = epoch_count != 0 && cycle_i + 1 >= epoch_first_cycle + interval_cycles();
    due[TRIG_HIGH_WATER] = epoch_count != 0 && (cycle_i <= store_level_cycle + LEVEL_SLACK ||
                                                 cycle_i <= log_level_cycle + LEVEL_SLACK);
    due[TRIG_STORE_SLOT] = request_open && request_write && cycle_i <= store_full_cycle + LEVEL_SLACK;
    if (request_open && !request_write && !request_issued && device_class(request_addr)) begin
      due[TRIG_DEVICE_STORE] = unconfirmed_device_store();
      due[TRIG_CHECKED_READ] =
          !in_spec_window(request_addr, active_q.spec_en, active_q.spec_base, active_q.spec_mask);
    end
    due[TRIG_APPLY] = apply_wait;

    // Safe state rises within 8 cycles of the fault event, so an escalation
    // close may follow it by as much
    due[TRIG_ROLLBACK] = last_fault_sign >= 0 && safe_state_i &&
        cycle_i <= 64'(last_fault_sign) + SAFE_STATE_BOUND;
  endfunction

  // ==========================================================================
  // Shadow registers
  // ==========================================================================
  function automatic void apb_write(logic [11:0] addr, logic [31:0] data);
    case (addr)
      REG_CTRL:      if (data[0]) apply_wait = 1'b1;
      REG_DELAY:     shadow.delay = data[DELAY_W-1:0];
      REG_INTERVAL:  shadow.interval = data[ICOUNT_W-1:0];
      REG_DEV_BASE:  shadow.dev_base = data;
      REG_DEV_MASK:  shadow.dev_mask = data;
      REG_ACT_BASE:  shadow.act_base = data;
      REG_ACT_MASK:  shadow.act_mask = data;
      REG_SPEC_BASE: begin
        shadow.spec_base = {data[31:2], 2'b00};
        shadow.spec_en   = data[0];
      end
      REG_SPEC_MASK: shadow.spec_mask = data;
      default:       ;
    endcase
  endfunction

  // The parameters in force change only at an apply, with no instruction in
  // the open epoch, and to the values written
  function automatic void check_cfg_change();
    if (cfg_i.interval == active_q.interval && cfg_i.delay == active_q.delay &&
        cfg_i.dev_base == active_q.dev_base && cfg_i.dev_mask == active_q.dev_mask &&
        cfg_i.act_base == active_q.act_base && cfg_i.act_mask == active_q.act_mask &&
        cfg_i.spec_en == active_q.spec_en && cfg_i.spec_base == active_q.spec_base &&
        cfg_i.spec_mask == active_q.spec_mask) begin
      return;
    end
    if (!apply_wait) fail("parameters in force changed with no apply pending");
    if (epoch_count != 0 || mid_instruction) begin
      fail($sformatf(
           "parameters in force changed with %0d instructions in the open epoch", epoch_count));
    end
    if (cfg_i.interval != shadow.interval || cfg_i.delay != shadow.delay ||
        cfg_i.dev_base != shadow.dev_base || cfg_i.dev_mask != shadow.dev_mask ||
        cfg_i.act_base != shadow.act_base || cfg_i.act_mask != shadow.act_mask) begin
      fail("parameters in force differ from the values written");
    end
    apply_wait   = 1'b0;
    apply_parked = 1'b0;
  endfunction

  // ==========================================================================
  // Close check
  // ==========================================================================
  function automatic void check_close(bit with_beat, bya_commit_beat_t beat);
    bit    due[TRIG_KINDS];
    bit    any;
    string names;
    string where;
    closes++;
    if (with_beat && !beat.last) fail("epoch closed between two beats of one instruction");
    if (!with_beat && mid_instruction) fail("epoch closed between two beats of one instruction");
    if (epoch_count == 0) begin
      fail("epoch with no instruction closed");
      return;
    end
    if (64'(close_count_i) != (epoch_count & ((64'd1 << ICOUNT_W) - 1))) begin
      fail($sformatf(
           "close event counts %0d instructions, the epoch holds %0d", close_count_i, epoch_count));
    end

    triggers_due(due, with_beat, beat);
    if (due[TRIG_HIGH_WATER] && cycle_i > store_level_cycle + LEVEL_SLACK &&
        log_fewest < REPLAY_HIGH_WATER)
      log_window_closes++;
    any   = 1'b0;
    names = "";
    for (int i = 0; i < int'(TRIG_KINDS); i++) begin
      if (due[i]) begin
        if (!any) closes_by[i]++;
        any   = 1'b1;
        names = {names, " ", trigger_name(trigger_e'(i))};
      end
    end
    if (verbose) begin
      $display("close: cycle %0d, %0d instructions ending at %0d %s, FIFO %0d, log %0d to %0d,%s",
               cycle_i, epoch_count, pri_idx, with_beat ? "after a beat" : "without a beat",
               slots.size(), log_fewest, log_most, any ? names : " nothing due yet");
      if (log_due) $display("close: log high water owed since cycle %0d", log_due_cycle);
    end
    if (!any) begin
      where = with_beat ? "after a beat" : "in a cycle without a beat";
      waiting.push_back('{cycle_i, cycle_i + FAULT_LOOKAHEAD, epoch_count,
                        $sformatf(
                            "epoch of %0d instructions ending at instruction %0d closed at cycle %0d %s with no trigger due (%0d stores, age %0d of %0d, FIFO %0d slots, log %0d to %0d entries)",
                            epoch_count,
                            pri_idx,
                            cycle_i,
                            where,
                            epoch_stores,
                            cycle_i
                            -
                            epoch_first_cycle,
                            interval_cycles
                            (),
                            slots.size
                            (),
                            log_fewest,
                            log_most
                        )
                        });
    end

    if (rollback_seen) first_end_after_rollback.push_back(pri_idx);
    apply_blocked = 1'b0;
    rollback_seen = 1'b0;
    epochs.push_back('{pri_idx, -1});
    epoch_count = 0;
    epoch_stores = 0;
    age_reported = 1'b0;
    log_overrun_reported = 1'b0;
  endfunction

  initial verbose = $test$plusargs("CLOSE_VERBOSE");

  // ==========================================================================
  // Cycle behaviour
  // ==========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    bit with_beat;
    bit due[TRIG_KINDS];
    bit fault_sign;
    if (!rst_ni) begin
      shadow            = PARAMS_RESET;
      active_q          = PARAMS_RESET;
      apply_wait        = 1'b0;
      apply_parked      = 1'b0;
      apply_blocked     = 1'b0;
      epoch_count       = 0;
      epoch_stores      = 0;
      epoch_first_cycle = 0;
      mid_instruction   = 1'b0;
      age_reported      = 1'b0;
      pri_idx           = 0;
      chk_idx           = 0;
      confirmed_end     = 0;
      epochs.delete();
      slots.delete();
      device_store_idx.delete();
      log_entries.delete();
      early_end            = 0;
      log_most             = 0;
      log_fewest           = 0;
      log_due              = 1'b0;
      log_due_cycle        = 0;
      log_overrun_reported = 1'b0;
      after_wfi            = 1'b0;
      store_level_cycle    = 0;
      log_level_cycle      = 0;
      store_full_cycle     = 0;
      request_open         = 1'b0;
      request_write        = 1'b0;
      request_issued       = 1'b0;
      request_addr         = '0;
      request_idx          = 0;
      rollback_seen        = 1'b0;
      first_end_after_rollback.delete();
      restore_q       = 1'b0;
      safe_q          = 1'b0;
      last_fault_sign = -1;
      halt_q          = 1'b0;
      // Closes still waiting for a fault at a reset are judged now
      foreach (waiting[i]) fail(waiting[i].text);
      waiting.delete();
    end else if (enable) begin
      with_beat = pri_commit_i.valid;

      // Parameters
      if (psel_i && penable_i && pready_i && pwrite_i && !pslverr_i && pstrb_i == '1) begin
        apb_write(paddr_i, pwdata_i);
      end
      check_cfg_change();
      active_q   = cfg_i;

      // A fault event shows as a restore or safe state within the lookahead
      fault_sign = (pri_restore_i.active && !restore_q) || (safe_state_i && !safe_q);
      if (fault_sign) begin
        last_fault_sign = longint'(cycle_i);
        foreach (waiting[i]) closes_by[TRIG_ROLLBACK]++;
        waiting.delete();
        apply_parked  = 1'b0;
        apply_blocked = 1'b1;
      end
      while (waiting.size() != 0 && cycle_i > waiting[0].deadline) begin
        fail(waiting[0].text);
        void'(waiting.pop_front());
      end

      // Apply parked: open epoch empty and the primary halted. Its release
      // ends the apply when no change of the parameters showed the load. A
      // fault aborts the apply, which cannot finish before an epoch after the
      // restore is confirmed, so it parks again only after that epoch closed.
      if (apply_wait && !apply_parked && !apply_blocked && epoch_count == 0 && !mid_instruction &&
          pri_core_in_i.halt)
        apply_parked = 1'b1;
      if (apply_parked && halt_q && !pri_core_in_i.halt && !pri_restore_i.active) begin
        apply_wait   = 1'b0;
        apply_parked = 1'b0;
      end

      // Store FIFO slots: taken at the store's response, freed at B
      if (bvalid_i && bready_i) begin
        if (slots.size() == 0) fail("write response with no store slot held");
        else void'(slots.pop_front());
      end
      if (slots.size() >= STORE_HIGH_WATER) store_level_cycle = cycle_i;

      if (slots.size() >= STORE_FIFO_DEPTH) store_full_cycle = cycle_i;

      // Primary data request
      if (pri_data_req_i.valid && !request_open) begin
        request_open   = 1'b1;
        request_write  = pri_data_req_i.write;
        request_addr   = pri_data_req_i.addr;
        request_issued = 1'b0;
        request_idx    = pri_idx;
      end
      if (request_open && !request_write && arvalid_i && arready_i && !arprot_i[2] && device_class(
              araddr_i
          )) begin
        request_issued = 1'b1;
        log_device_read(request_idx);
      end

      // Checker progress
      if (chk_commit_i.valid && chk_commit_i.last) begin
        chk_idx++;
        foreach (epochs[i])
        if (epochs[i].checker_cycle < 0 && chk_idx >= epochs[i].end_idx) begin
          epochs[i].checker_cycle = longint'(cycle_i);
        end
      end
      update_confirmed();

      // Primary beat
      if (with_beat) begin
        if (epoch_count == 0 && !mid_instruction) epoch_first_cycle = cycle_i;
        mid_instruction = !pri_commit_i.last;
        if (pri_commit_i.last) begin
          epoch_count++;
          if (pri_commit_i.mem_valid && pri_commit_i.mem_write && !pri_commit_i.trap) begin
            epoch_stores++;
            foreach (slots[i])
            if (!slots[i].committed) begin
              slots[i].committed = 1'b1;
              slots[i].idx       = pri_idx;
              break;
            end
            if (device_class(pri_commit_i.mem_addr)) device_store_idx.push_back(pri_idx);
          end
          // A WFI woken by a trap leaves only the trap's entry
          if (after_wfi && log_entries.size() != 0 && log_entries[$].kind == ENTRY_WFI &&
              !log_entries[$].sure) begin
            if (pri_commit_i.trap && pri_commit_i.interrupt) void'(log_entries.pop_back());
            else log_entries[$].sure = 1'b1;
          end
          after_wfi = pri_commit_i.wfi;
          if (pri_commit_i.trap && pri_commit_i.interrupt && !entry_at(
                  pri_idx, ENTRY_INTERRUPT
              )) begin
            log_entries.push_back('{pri_idx, ENTRY_INTERRUPT, 1'b1});
          end
          if (pri_commit_i.wfi && !entry_at(pri_idx, ENTRY_WFI)) begin
            log_entries.push_back('{pri_idx, ENTRY_WFI, 1'b0});
          end else if (pri_commit_i.wfi) begin
            after_wfi = 1'b0;
          end
          pri_idx++;
        end
      end

      // Log high water: a close is allowed while the most entries the log
      // can hold reach the mark, and owed once the fewest do
      count_log();
      if (log_most >= REPLAY_HIGH_WATER) log_level_cycle = cycle_i;
      if (log_fewest >= REPLAY_HIGH_WATER && epoch_count != 0 && !mid_instruction && !pri_restore_i.active) begin
        if (!log_due) log_due_cycle = cycle_i;
        log_due = 1'b1;
      end else begin
        log_due = 1'b0;
      end
      if (log_due && !close_i && cycle_i > log_due_cycle + LEVEL_SLACK && !log_overrun_reported) begin
        fail($sformatf(
             "epoch of %0d instructions ran past the log's high water (at least %0d entries since cycle %0d)",
             epoch_count,
             log_fewest,
             log_due_cycle
             ));
        log_overruns++;
        log_overrun_reported = 1'b1;
      end

      // Mandatory closes after this beat
      triggers_due(due, with_beat, pri_commit_i);
      if (due[TRIG_COUNT] || due[TRIG_STORES] || due[TRIG_ACTUATOR] || due[TRIG_INTERRUPT]) begin
        mandatory_checked++;
        if (!close_i) begin
          for (int i = 0; i <= int'(TRIG_INTERRUPT); i++) begin
            if (due[i] && i != int'(TRIG_AGE)) begin
              fail($sformatf(
                   "epoch of %0d instructions ran past its %s trigger at instruction %0d (pc 0x%08x)",
                   epoch_count,
                   trigger_name(
                       trigger_e'(i)
                   ),
                   pri_idx - 1,
                   pri_commit_i.pc
                   ));
            end
          end
        end
      end

      // The age trigger closes at the last instruction in the cycle it is due
      if (due[TRIG_AGE] && !mid_instruction && !close_i && !pri_restore_i.active &&
          !age_reported) begin
        fail($sformatf(
             "epoch of %0d instructions ran past its age trigger (first commit at cycle %0d)",
             epoch_count,
             epoch_first_cycle
             ));
        age_overrun++;
        age_reported = 1'b1;
      end

      if (close_i) check_close(with_beat, pri_commit_i);

      // Store response: the slot is held from here
      if (request_open && pri_core_in_i.data_rsp_valid) begin
        if (request_write) slots.push_back('{0, 1'b0});
        request_open = 1'b0;
      end

      // A restore drops the open epoch and the core's request
      if (pri_restore_i.active) begin
        epoch_count     = 0;
        epoch_stores    = 0;
        mid_instruction = 1'b0;
        age_reported    = 1'b0;
        request_open    = 1'b0;
        after_wfi       = 1'b0;
      end

      restore_q = pri_restore_i.active;
      safe_q    = safe_state_i;
      halt_q    = pri_core_in_i.halt;
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  function automatic void final_check();
    foreach (waiting[i]) fail(waiting[i].text);
    waiting.delete();
  endfunction

  function automatic void summary();
    string text;
    text = "";
    for (int i = 0; i < int'(TRIG_KINDS); i++) begin
      if (closes_by[i] != 0)
        text = {text, $sformatf(", %s %0d", trigger_name(trigger_e'(i)), closes_by[i])};
    end
    $display(
        "close: %0d closes%s; %0d mandatory closes checked, %0d age overruns, %0d log high-water overruns, %0d closes allowed only by the confirm window of the log; errors %0d",
        closes, text, mandatory_checked, age_overrun, log_overruns, log_window_closes, error_count);
  endfunction

endmodule

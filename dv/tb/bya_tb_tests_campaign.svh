// ============================================================================
// bya_tb_tests_campaign.svh : top-level tests, random fault campaign
// ============================================================================

  // ==========================================================================
  // Campaign draws
  // ==========================================================================
  // Registers inside the speculative-read window read back a pattern and may
  // be read again. Each checked read has a register of its own that holds one
  // value, so the device model flags a second read.
  localparam logic [31:0] CAMPAIGN_SPEC_BASE    = SENSOR_BASE;
  localparam logic [31:0] CAMPAIGN_SPEC_MASK    = 32'hFFFF_FF00;
  localparam logic [31:0] CAMPAIGN_CHECKED_BASE = SENSOR_BASE + 32'h1000;
  localparam logic [31:0] CAMPAIGN_CONTROL_BASE = SENSOR_BASE + 32'h2000;

  typedef enum int unsigned {
    FAULT_REGISTER,
    FAULT_COMMIT,
    FAULT_LOAD
  } campaign_fault_e;

  typedef enum int unsigned {
    SECOND_NONE,
    SECOND_STAGGER,
    SECOND_REPLAY,
    SECOND_LATER
  } campaign_second_e;

  typedef struct {
    bit              valid;
    int unsigned     run;
    int unsigned     idx;
    longint          cycle;
    bit              control;
  } campaign_divergence_t;

  campaign_divergence_t campaign_divergences[$];
  int unsigned          campaign_run;
  bit                   campaign_fault_word[2][IMAGE_WORDS];

  // INTERVAL from 16 to 65,536, mostly small
  function int unsigned campaign_interval();
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < 45) return 16 + $urandom % 49;
    if (roll < 75) return 65 + $urandom % 448;
    if (roll < 92) return 513 + $urandom % 3584;
    return 4097 + $urandom % 61440;
  endfunction

  function string campaign_fault_name(campaign_fault_e kind);
    case (kind)
      FAULT_REGISTER: return "register";
      FAULT_COMMIT:   return "commit";
      default:        return "load";
    endcase
  endfunction

  function void campaign_program(ref seq_op_t ops[$], input int unsigned count,
                                 input bit interrupts, ref int unsigned loads[$]);
    int unsigned roll;
    int unsigned checked;
    logic [1:0]  size;
    logic [31:0] addr;
    ops.delete();
    loads.delete();
    checked = 0;
    if (interrupts) ops.push_back(op_irq_enable());
    for (int i = 0; i < count; i++) begin
      roll = $urandom % 100;
      if (roll < 30) begin
        ops.push_back(op_alu(1 + $urandom % 30, $urandom, $urandom % 31));
      end else if (roll < 46) begin
        ops.push_back(op_store(DATA_BASE + 4 * ($urandom % 16), $urandom, random_strobe(),
                               $urandom % 31));
      end else if (roll < 64) begin
        size = 2'($urandom % 3);
        addr = DATA_BASE + 4 * ($urandom % 16);
        if (size == 2'd0) addr[1:0] = 2'($urandom);
        if (size == 2'd1) addr[1] = 1'($urandom);
        loads.push_back(ops.size());
        ops.push_back(op_load(1 + $urandom % 30, addr, size));
      end else if (roll < 71) begin
        loads.push_back(ops.size());
        ops.push_back(op_load(1 + $urandom % 30, CAMPAIGN_SPEC_BASE + 4 * ($urandom % 32)));
      end else if (roll < 75) begin
        addr = CAMPAIGN_CHECKED_BASE + 4 * checked;
        u_mem.preload_sensor(addr, 32'hC4EC_0000 + checked);
        checked++;
        loads.push_back(ops.size());
        ops.push_back(op_load(1 + $urandom % 30, addr));
      end else if (roll < 78) begin
        ops.push_back(op_store(ACTUATOR_BASE + 4 * ($urandom % 8), $urandom, 4'hF, $urandom % 31));
      end else if (roll < 80) begin
        ops.push_back(op_store(CAMPAIGN_CONTROL_BASE + 4 * ($urandom % 4), $urandom, 4'hF,
                               $urandom % 31));
      end else if (roll < 85) begin
        ops.push_back(op_csr_multi(33 + $urandom % 28, $urandom));
      end else if (roll < 87 && interrupts) begin
        ops.push_back(op_wfi());
      end else begin
        ops.push_back(op_alu(1 + $urandom % 30, $urandom, $urandom % 31, 1 + $urandom % 12));
      end
    end
  endfunction

  function void campaign_inject(bit on_checker, campaign_fault_e kind, int unsigned at_instr);
    logic [31:0] mask;
    int unsigned index;
    mask  = 32'h1 << ($urandom % 32);
    index = 1 + $urandom % 30;
    $display("tb: campaign fault: %s in the %s at instruction %0d, mask 0x%08x%s",
             campaign_fault_name(kind), on_checker ? "checker" : "primary", at_instr, mask,
             (kind == FAULT_REGISTER) ? $sformatf(", x%0d", index) : "");
    if (kind == FAULT_REGISTER) campaign_fault_word[on_checker][index] = 1'b1;
    case (kind)
      FAULT_REGISTER:
      if (on_checker) u_seq_chk.corrupt_register(at_instr, index, mask);
      else u_seq_pri.corrupt_register(at_instr, index, mask);
      FAULT_COMMIT:
      if (on_checker) u_seq_chk.corrupt_commit(at_instr, mask);
      else u_seq_pri.corrupt_commit(at_instr, mask);
      default:
      if (on_checker) u_seq_chk.corrupt_load(at_instr, mask);
      else u_seq_pri.corrupt_load(at_instr, mask);
    endcase
  endfunction

  // ==========================================================================
  // Divergence of the two commit streams
  // ==========================================================================
  // The checker repeats every primary beat, so the first pair of beats that
  // differ after a restore is where a fault became visible. Control-flow
  // divergences (PC, beat structure) can also end in a timeout or a checker
  // that passes the primary.
  function bit campaign_beats_differ(bya_commit_beat_t primary_beat,
                                     bya_commit_beat_t checker_beat, output bit control);
    control = primary_beat.pc != checker_beat.pc || primary_beat.next_pc != checker_beat.next_pc ||
        primary_beat.last != checker_beat.last || primary_beat.trap != checker_beat.trap ||
        primary_beat.interrupt != checker_beat.interrupt || primary_beat.wfi != checker_beat.wfi;
    return primary_beat != checker_beat;
  endfunction

  // After a divergence the faulty run can leave the program, so the checker
  // may pass the primary and its PCs need not repeat: the reference model's
  // checks of both are relaxed from then on. A control-flow difference later
  // in the same run still marks the divergence, because its fault event may
  // then be a timeout, watchdog or checker-ahead instead of a mismatch.
  task campaign_watch(ref bit done);
    bya_commit_beat_t primary_beats[$];
    int unsigned      primary_idx[$];
    longint           primary_cycle[$];
    bit               seen;
    bit               restore_q;
    bit               trace;
    bit               control;
    trace        = $test$plusargs("CAMPAIGN_TRACE");
    campaign_run = 0;
    seen         = 1'b0;
    restore_q    = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (pri_restore.active) begin
        if (!restore_q) begin
          campaign_run++;
          seen = 1'b0;
          if (trace) $display("tb: trace: restore at cycle %0d, primary at %0d, checker at %0d", cycle,
                              pri_retired(), chk_retired());
        end
        if (trace && pri_restore.write) begin
          $display("tb: trace: restore word %0d 0x%08x (primary clean 0x%08x, checker clean 0x%08x)%s",
                   pri_restore.index, pri_restore.value, u_seq_pri.clean_image[pri_restore.index],
                   u_seq_chk.clean_image[pri_restore.index],
                   (chk_restore != pri_restore) ? " checker port differs" : "");
        end
        primary_beats.delete();
        primary_idx.delete();
        primary_cycle.delete();
      end
      restore_q = pri_restore.active;
      if (pri_restore.active) continue;
      if (pri_commit.valid) begin
        if (trace && pri_commit.last && (pri_commit.trap || pri_commit.wfi ||
                                         (pri_commit.mem_valid && u_ref.device_class(pri_commit.mem_addr)))) begin
          $display("tb: trace: run %0d instruction %0d pc 0x%08x%s%s%s at cycle %0d", campaign_run,
                   pri_retired(), pri_commit.pc, pri_commit.interrupt ? " interrupt" : "",
                   pri_commit.wfi ? " wfi" : "",
                   pri_commit.mem_valid ? $sformatf(" device 0x%08x", pri_commit.mem_addr) : "", cycle);
        end
        primary_beats.push_back(pri_commit);
        primary_idx.push_back(pri_retired());
        primary_cycle.push_back(longint'(cycle));
      end
      if (!chk_commit.valid) continue;
      if (primary_beats.size() == 0) begin
        if (!seen) begin
          campaign_divergences.push_back('{1'b1, campaign_run, chk_retired(), longint'(cycle), 1'b1});
          $display("tb: campaign divergence in run %0d: checker beat at %0d with no primary beat",
                   campaign_run, chk_retired());
          seen = 1'b1;
        end else if (campaign_divergences[$].run == campaign_run) begin
          campaign_divergences[$].control = 1'b1;
        end
        u_ref.checker_may_lead = 1'b1;
        u_ref.strict_replay    = 1'b0;
        continue;
      end
      if (campaign_beats_differ(primary_beats[0], chk_commit, control)) begin
        if (!seen) begin
          campaign_divergences.push_back('{1'b1, campaign_run, primary_idx[0], primary_cycle[0],
                                           control});
          $display("tb: campaign divergence in run %0d at instruction %0d (primary commit at cycle %0d)%s",
                   campaign_run, primary_idx[0], primary_cycle[0], control ? ", control flow" : "");
          seen = 1'b1;
        end else if (control && campaign_divergences[$].run == campaign_run &&
                     !campaign_divergences[$].control) begin
          campaign_divergences[$].control = 1'b1;
          $display("tb: campaign control-flow difference in run %0d at instruction %0d",
                   campaign_run, primary_idx[0]);
        end
        u_ref.checker_may_lead = 1'b1;
        u_ref.strict_replay    = 1'b0;
      end
      void'(primary_beats.pop_front());
      void'(primary_idx.pop_front());
      void'(primary_cycle.pop_front());
    end
  endtask

  // Instruction index of a program operation, read from the core a few
  // operations ahead; zero when the core has passed it
  task campaign_load_index(bit on_checker, int unsigned op, output int unsigned at_instr);
    int unsigned op_now;
    int unsigned retired_now;
    bit          in_handler;
    at_instr = 0;
    forever begin
      @(negedge clk);
      op_now      = on_checker ? u_seq_chk.op_index : u_seq_pri.op_index;
      retired_now = on_checker ? u_seq_chk.retired() : u_seq_pri.retired();
      in_handler  = on_checker ? (u_seq_chk.handler_step >= 0) : (u_seq_pri.handler_step >= 0);
      if (op_now > op || (on_checker ? u_seq_chk.finished() : u_seq_pri.finished())) return;
      if (!in_handler && op_now + 4 >= op) begin
        at_instr = retired_now + (op - op_now);
        return;
      end
    end
  endtask

  // Cores done, every epoch confirmed and every store on AXI, or safe state
  task campaign_wait(longint limit);
    logic [31:0] status;
    longint start;
    start = longint'(cycle);
    do begin
      wait_cycles(8);
      if (cores_finished()) apb_read(REG_STATUS, status);
      else status = '0;
    end while (!safe_state && longint'(cycle) - start < limit &&
               (!cores_finished() || !status[STATUS_IDLE] || status[9:8] != 0 ||
                status[STATUS_RECOVERY] || !u_ref.drained() || pri_restore.active));
    if (safe_state) wait_cycles(cfg_delay + 20);
    else if (longint'(cycle) - start >= limit) begin
      tb_error($sformatf("not quiet after %0d cycles (primary %0d, checker %0d)", limit,
                         pri_retired(), chk_retired()));
    end
  endtask

  // ==========================================================================
  // Random fault campaign
  // ==========================================================================
  task test_campaign();
    seq_op_t          ops[$];
    int unsigned      loads[$];
    int unsigned      delay;
    int unsigned      interval;
    int unsigned      budget;
    int unsigned      count;
    int unsigned      first_at;
    int unsigned      load_op;
    int unsigned      stagger_offset;
    int unsigned      roll;
    bit               interrupts;
    bit               window;
    bit               first_checker;
    bit               second_checker;
    campaign_fault_e  first_kind;
    campaign_fault_e  second_kind;
    campaign_second_e second;
    int unsigned      expect_rollbacks;
    bit               expect_safe;
    bit               expect_budget_cause;
    bit               control;
    bit               done;
    string            outcome;
    longint           fault_cycle;
    logic [31:0]      value;
    logic [31:0]      cause;
    logic [31:0]      instr_idx;
    campaign_divergence_t first_div;
    campaign_divergence_t second_div;

    // Parameters and bus timing
    max_cycles = 600_000;
    delay      = 1 + $urandom % 32;
    interval   = campaign_interval();
    roll       = $urandom % 100;
    budget     = (roll < 10) ? 0 : (roll < 35) ? 1 : 3;
    interrupts = ($urandom % 3) != 0;
    window     = ($urandom % 2) != 0;
    u_mem.ready_percent     = 35 + $urandom % 66;
    u_mem.valid_percent     = 40 + $urandom % 61;
    u_mem.read_latency_max  = 1 + $urandom % 16;
    u_mem.write_latency_max = 1 + $urandom % 16;
    u_mem.device_latency    = (($urandom % 3) == 0) ? $urandom % 40 : 0;
    $display("tb: campaign D %0d INTERVAL %0d budget %0d interrupts %0b window %0b ready %0d%% valid %0d%% latency %0d/%0d/%0d",
             delay, interval, budget, interrupts, window, u_mem.ready_percent, u_mem.valid_percent,
             u_mem.read_latency_max, u_mem.write_latency_max, u_mem.device_latency);
    if (window) begin
      apb_write(REG_SPEC_MASK, CAMPAIGN_SPEC_MASK);
      apb_write(REG_SPEC_BASE, CAMPAIGN_SPEC_BASE | 32'h1);
    end
    configure(delay, interval, WATCHDOG_RESET, budget, RETRY_WINDOW_RESET);

    // Program
    random_data_init(16);
    count = 300 + $urandom % 300;
    campaign_program(ops, count, interrupts, loads);
    if (interrupts) begin
      wfi_wake_delay     = 5 + $urandom % 40;
      irq_random_percent = 2 + $urandom % 6;
    end

    // Faults: a first one, then one inside the stagger window, during the
    // replay that follows the first rollback, or after the recovery
    first_kind    = campaign_fault_e'($urandom % 3);
    first_checker = 1'($urandom);
    second         = campaign_second_e'($urandom % 4);
    second_kind    = campaign_fault_e'($urandom % 3);
    second_checker = 1'($urandom);
    stagger_offset = $urandom % (delay + 1);
    load_op        = (loads.size() != 0) ? loads[$urandom % ((loads.size() + 1) / 2)] : 0;
    first_at       = 5 + $urandom % (count / 2);
    if (first_kind != FAULT_LOAD || loads.size() == 0) begin
      if (first_kind == FAULT_LOAD) first_kind = FAULT_COMMIT;
      campaign_inject(first_checker, first_kind, first_at);
      if (second == SECOND_STAGGER) campaign_inject(second_checker, second_kind, first_at + stagger_offset);
    end

    done = 1'b0;
    fork
      campaign_watch(done);
      if (first_kind == FAULT_LOAD && loads.size() != 0) begin
        // A load fault needs the instruction index of a load, which the
        // interrupts taken before it shift, so it is placed shortly before
        int unsigned at_instr;
        campaign_load_index(first_checker, load_op, at_instr);
        if (at_instr != 0) begin
          campaign_inject(first_checker, first_kind, at_instr);
          if (second == SECOND_STAGGER) begin
            campaign_inject(second_checker, second_kind, at_instr + stagger_offset);
          end
        end
      end
      begin
        start_program(ops, 1'($urandom));
        if (second == SECOND_REPLAY || second == SECOND_LATER) begin
          int unsigned offset;
          while (restore_count == 0 && !safe_state && !cores_finished()) @(posedge clk);
          if (restore_count != 0) begin
            // The primary may already have committed one or two instructions
            offset = (second == SECOND_REPLAY) ? 2 + $urandom % 4 : 20 + $urandom % (count / 2);
            campaign_inject(second_checker, second_kind, pri_retired() + offset);
          end
        end
        campaign_wait(400_000);
        done = 1'b1;
      end
    join

    // Expected outcome from the divergences seen
    first_div  = '{1'b0, 0, 0, -1, 1'b0};
    second_div = '{1'b0, 0, 0, -1, 1'b0};
    foreach (campaign_divergences[i]) begin
      if (campaign_divergences[i].run == 0 && !first_div.valid) first_div = campaign_divergences[i];
      if (campaign_divergences[i].run == 1 && !second_div.valid) second_div = campaign_divergences[i];
    end
    expect_rollbacks    = 0;
    expect_safe         = 1'b0;
    expect_budget_cause = 1'b0;
    control             = first_div.control;
    outcome             = "no divergence, no rollback";
    if (first_div.valid) begin
      if (budget == 0) begin
        expect_safe         = 1'b1;
        expect_budget_cause = 1'b1;
        outcome             = "budget overflow at the first fault";
      end else begin
        expect_rollbacks = 1;
        outcome          = "one rollback";
        if (second_div.valid) begin
          int unsigned first_end;
          first_end = first_end_after_rollback();
          control |= second_div.control;
          if (second_div.idx < first_end) begin
            expect_safe = 1'b1;
            outcome     = $sformatf("safe state, second fault at %0d inside recovery (first epoch ends at %0d)",
                                    second_div.idx, first_end);
          end else if (budget < 2) begin
            expect_safe = 1'b1;
            outcome     = "budget overflow at the second fault";
          end else begin
            expect_rollbacks = 2;
            outcome          = "two rollbacks";
          end
        end
      end
    end
    $display("tb: campaign expects %s; seen %0d restores, safe state %0b", outcome, restore_count,
             safe_state);

    if (expect_safe) begin
      if (!safe_state) begin
        tb_error($sformatf("no safe state, expected %s", outcome));
        return;
      end
      apb_expect(REG_ROLLBACKS, 32'(expect_rollbacks), "ROLLBACKS");
      if (u_ref.rollbacks != expect_rollbacks) begin
        tb_error($sformatf("%0d restores at the core ports, expected %0d", u_ref.rollbacks,
                           expect_rollbacks));
      end
      read_fault(cause, instr_idx, fault_cycle);
      if (!cause[31]) tb_error("no fault recorded");
      else if (expect_budget_cause && cause[3:0] != CAUSE_BUDGET) begin
        tb_error($sformatf("FAULT_CAUSE %0d, expected BUDGET", cause[3:0]));
      end
      check_quiet_after_safe();
      return;
    end

    if (safe_state) begin
      tb_error($sformatf("safe state raised, expected %s", outcome));
      return;
    end
    check_end(expect_rollbacks, expect_rollbacks != 0);
    if (expect_rollbacks != 0) begin
      read_fault(cause, instr_idx, fault_cycle);
      if (!control && cause[3:0] != CAUSE_MISMATCH) begin
        tb_error($sformatf("FAULT_CAUSE %0d, expected MISMATCH", cause[3:0]));
      end
      if (control && !(cause[3:0] inside {CAUSE_MISMATCH, CAUSE_TIMEOUT, CAUSE_WATCHDOG,
                                          CAUSE_CHECKER_AHEAD, CAUSE_DEVREQ})) begin
        tb_error($sformatf("FAULT_CAUSE %0d after a control-flow divergence", cause[3:0]));
      end
      if (!control) begin
        expect_fault(CAUSE_MISMATCH, fault_cycle);
        measure("campaign_detection", fault_cycle - first_div.cycle, cfg_delay + cfg_interval + 12);
        if (expect_rollbacks == 1) measure_restore(fault_cycle);
      end
    end

    // End state: both cores equal, equal to their fault-free images, and
    // memory equal to in-order memory
    for (int i = 0; i < IMAGE_WORDS; i++) begin
      // A corrupted register that is overwritten or never read is not seen
      // by any commit, so no rule catches it
      if (campaign_fault_word[0][i] || campaign_fault_word[1][i]) continue;
      if (u_seq_pri.image[i] !== u_seq_chk.image[i]) begin
        tb_error($sformatf("image word %0d: primary 0x%08x, checker 0x%08x", i, u_seq_pri.image[i],
                           u_seq_chk.image[i]));
      end else if (u_seq_pri.image[i] !== u_seq_pri.clean_image[i]) begin
        tb_error($sformatf("image word %0d: 0x%08x in both cores, fault-free run 0x%08x", i,
                           u_seq_pri.image[i], u_seq_pri.clean_image[i]));
      end
    end
    for (int i = 0; i < 16; i++) begin
      value = DATA_BASE + 32'(4 * i);
      if (u_mem.read_word(value) != u_ref.mem_word(value[31:2])) begin
        tb_error($sformatf("memory 0x%08x holds 0x%08x, in-order memory 0x%08x", value,
                           u_mem.read_word(value), u_ref.mem_word(value[31:2])));
      end
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run_test_campaign(string name, output bit found);
    found = 1'b1;
    case (name)
      "campaign": test_campaign();
      default:    found = 1'b0;
    endcase
  endtask

// ============================================================================
// bya_tb_tests_reqpath.svh : top-level tests, request-path upsets
// ============================================================================

  // ==========================================================================
  // Request divergence
  // ==========================================================================
  // A fault-free checker presents the primary's requests in the same order,
  // so the first request that differs marks a request-path upset. Its
  // diverging commit is the primary's commit of that instruction, or, when the
  // fault event comes first (a checked read), the primary's request. As after
  // a commit divergence, the reference model then stops asking the
  // re-execution to repeat the faulty run's PCs, because a live interrupt
  // raised in between can be taken at another instruction.
  typedef struct {
    bit          valid;
    int unsigned run;
    int unsigned idx;
    longint      cycle;
    string       what;
  } reqpath_divergence_t;

  typedef struct {
    bya_data_req_t request;
    longint        cycle;
  } reqpath_data_t;

  typedef struct {
    logic [31:0] addr;
    int unsigned idx;
    longint      cycle;
  } reqpath_fetch_t;

  reqpath_divergence_t reqpath_divergences[$];

  task reqpath_watch(ref bit done);
    reqpath_data_t  primary_data  [int unsigned];
    reqpath_fetch_t primary_fetch [$];
    longint         primary_commit[int unsigned];
    int unsigned    checker_fetches;
    int unsigned    run;
    bit             seen;
    bit             restore_q;
    run       = 0;
    seen      = 1'b0;
    restore_q = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (pri_restore.active) begin
        if (!restore_q) begin
          run++;
          seen = 1'b0;
        end
        primary_data.delete();
        primary_fetch.delete();
        primary_commit.delete();
        checker_fetches = 0;
      end
      restore_q = pri_restore.active;
      if (pri_restore.active) continue;

      // Primary side
      if (pri_commit.valid && pri_commit.last) primary_commit[pri_retired()] = longint'(cycle);
      if (pri_data_req.valid && pri_core_in.data_ready) begin
        primary_data[pri_retired()] = '{pri_data_req, longint'(cycle)};
      end
      if (pri_fetch_req.valid && pri_core_in.fetch_ready) begin
        primary_fetch.push_back('{pri_fetch_req.addr, pri_retired(), longint'(cycle)});
      end

      // Checker side against the primary's
      if (chk_data_req.valid && chk_core_in.data_ready && !seen) begin
        int unsigned idx;
        idx = chk_retired();
        if (!primary_data.exists(idx) || primary_data[idx].request != chk_data_req) begin
          longint at;
          at = primary_commit.exists(idx) ? primary_commit[idx] :
              primary_data.exists(idx) ? primary_data[idx].cycle : longint'(cycle);
          reqpath_divergences.push_back('{1'b1, run, idx, at, "data request"});
          u_ref.strict_replay = 1'b0;
          $display("tb: request divergence in run %0d: data request of instruction %0d (primary 0x%08x size %0d, checker 0x%08x size %0d)",
                   run, idx, primary_data.exists(idx) ? primary_data[idx].request.addr : '0,
                   primary_data.exists(idx) ? primary_data[idx].request.size : '0,
                   chk_data_req.addr, chk_data_req.size);
          seen = 1'b1;
        end
      end
      if (chk_fetch_req.valid && chk_core_in.fetch_ready) begin
        if (!seen && (checker_fetches >= primary_fetch.size() ||
                      primary_fetch[checker_fetches].addr != chk_fetch_req.addr)) begin
          int unsigned idx;
          longint at;
          idx = (checker_fetches < primary_fetch.size()) ? primary_fetch[checker_fetches].idx :
              chk_retired();
          at  = primary_commit.exists(idx) ? primary_commit[idx] :
              (checker_fetches < primary_fetch.size()) ? primary_fetch[checker_fetches].cycle :
              longint'(cycle);
          reqpath_divergences.push_back('{1'b1, run, idx, at, "fetch"});
          u_ref.strict_replay = 1'b0;
          $display("tb: request divergence in run %0d: fetch for instruction %0d (checker 0x%08x)",
                   run, idx, chk_fetch_req.addr);
          seen = 1'b1;
        end
        checker_fetches++;
      end
    end
  endtask

  function reqpath_divergence_t reqpath_first(int unsigned run);
    foreach (reqpath_divergences[i]) begin
      if (reqpath_divergences[i].run == run) return reqpath_divergences[i];
    end
    return '{1'b0, 0, 0, -1, ""};
  endfunction

  // ==========================================================================
  // Programs
  // ==========================================================================
  localparam logic [31:0] REQPATH_RIGHT      = DATA_BASE + 32'h08;
  localparam logic [31:0] REQPATH_WRONG      = DATA_BASE + 32'h18;
  localparam logic [31:0] REQPATH_STORE      = DATA_BASE + 32'h24;
  localparam logic [31:0] REQPATH_COPY       = DATA_BASE + 32'h30;
  localparam logic [31:0] REQPATH_DATA_MASK  = 32'h0000_0010;
  localparam logic [31:0] REQPATH_FETCH_MASK = 32'h0000_0040;
  localparam logic [31:0] REQPATH_DEVICE     = SENSOR_BASE + 32'h500;
  localparam logic [31:0] REQPATH_SAMPLE     = 32'h5E45_0C4E;

  function logic [31:0] reqpath_word(int unsigned index);
    return 32'hDA7A_0000 | 32'(index * 32'h0111);
  endfunction

  // Distinct instruction words at every PC, known to both cores, so a fetch
  // from a wrong address returns another word
  function void reqpath_program_words(int unsigned count);
    logic [31:0] word;
    for (int unsigned i = 0; i < count; i++) begin
      word = 32'h0000_0013 | (32'(i) << 12) | 32'hA000_0000;
      init_memory(op_pc(i), word);
      u_seq_pri.set_program_word(op_pc(i), word);
      u_seq_chk.set_program_word(op_pc(i), word);
    end
  endfunction

  // With a gap of 3 each instruction takes at least four cycles, so no epoch
  // reaches INTERVAL instructions before INTERVAL cycles
  function void reqpath_filler(ref seq_op_t ops[$], input int unsigned count,
                               input int unsigned gap);
    for (int unsigned i = 0; i < count; i++) begin
      ops.push_back(op_alu(1 + i % 8, 32'(i) * 32'h0104_0081, i % 5, gap));
    end
  endfunction

  function string reqpath_core_name(bit on_checker);
    string name;
    if (on_checker) name = "chk";
    else name = "pri";
    return name;
  endfunction

  function string reqpath_close_name(bit by_age);
    string name;
    if (by_age) name = "age";
    else name = "count";
    return name;
  endfunction

  // ==========================================================================
  // One request-path upset
  // ==========================================================================
  // Kinds: load and load_size (normal load, address or size of the request),
  // store (store request address), fetch (fetch address of a load), spec
  // (device load in the speculative-read window) and checked (device load
  // outside it). Only the request changes; the commit keeps the program's
  // address and size. Expected: one rollback and a correct run. A checked
  // read is compared before it is issued, so it ends in DEVREQ before its
  // instruction commits, and every other kind is a mismatch at the sync point.
  task test_reqpath(string kind, bit on_checker, int unsigned delay, bit by_age);
    seq_op_t     ops[$];
    int unsigned interval;
    int unsigned gap;
    int unsigned target;
    int unsigned cause;
    int unsigned expect_diffs;
    int unsigned wrong_writes;
    longint      fault_cycle;
    longint      request_cycle;
    longint      reference_cycle;
    logic [31:0] right_addr;
    logic [31:0] wrong_addr;
    logic [31:0] want;
    bit          with_fetch;
    bit          done;
    string       label;

    interval = by_age ? 64 : 32;
    gap      = by_age ? 3 : 0;
    target   = by_age ? 40 : 2 * interval + 7;
    label    = $sformatf("%s_%s_d%0d_%s", kind, reqpath_core_name(on_checker), delay,
                         reqpath_close_name(by_age));
    for (int i = 0; i < 16; i++) init_memory(DATA_BASE + 32'(4 * i), reqpath_word(i));

    // Setup of the device kinds
    right_addr = REQPATH_RIGHT;
    case (kind)
      "spec": begin
        right_addr = REQPATH_DEVICE;
        declare_latched(LATCHED_BASE, LATCHED_MASK);
        set_spec_window(LATCHED_BASE, LATCHED_MASK);
      end
      "checked": begin
        right_addr = REQPATH_DEVICE;
        u_mem.preload_sensor(right_addr, REQPATH_SAMPLE);
      end
      "store": right_addr = REQPATH_STORE;
      default: ;
    endcase
    wrong_addr = right_addr ^ REQPATH_DATA_MASK;
    configure(delay, interval);

    // Filler, the upset instruction, a store of its result, filler
    reqpath_filler(ops, target, gap);
    if (kind == "store") ops.push_back(op_store(right_addr, 32'h5707_E000, 4'hF, 0, gap));
    else ops.push_back(op_load(20, right_addr, 2'd2, gap));
    ops.push_back(op_store(REQPATH_COPY, 32'd0, 4'hF, 20, gap));
    reqpath_filler(ops, 3 * interval, gap);
    with_fetch = (kind == "fetch");
    if (with_fetch) reqpath_program_words(ops.size() + 2);

    case (kind)
      "load", "store", "spec", "checked":
      if (on_checker) u_seq_chk.corrupt_request(target, REQPATH_DATA_MASK);
      else u_seq_pri.corrupt_request(target, REQPATH_DATA_MASK);
      "load_size":
      if (on_checker) u_seq_chk.corrupt_request_size(target, 2'b10);
      else u_seq_pri.corrupt_request_size(target, 2'b10);
      "fetch":
      if (on_checker) u_seq_chk.corrupt_fetch(target, REQPATH_FETCH_MASK);
      else u_seq_pri.corrupt_fetch(target, REQPATH_FETCH_MASK);
      default: tb_error($sformatf("unknown request-path kind %s", kind));
    endcase
    $display("tb: request-path upset %s in the %s at instruction %0d, D %0d, INTERVAL %0d, gap %0d",
             kind, on_checker ? "checker" : "primary", target, delay, interval, gap);

    watch_instr   = target;
    request_cycle = -1;
    wrong_writes  = 0;
    done          = 1'b0;
    fork
      reqpath_watch(done);
      while (!done) begin
        @(negedge clk);
        if (request_cycle < 0 && pri_data_req.valid && pri_core_in.data_ready &&
            pri_retired() == target) begin
          request_cycle = longint'(cycle);
        end
        if (axi_awvalid && axi_awready && axi_awaddr[31:2] == wrong_addr[31:2]) wrong_writes++;
      end
      begin
        start_program(ops, with_fetch);
        wait_quiet(60_000);
        done = 1'b1;
      end
    join

    // Outcome
    cause = (kind == "checked") ? CAUSE_DEVREQ : CAUSE_MISMATCH;
    check_end(1, 1'b1);
    expect_fault(cause, fault_cycle);
    measure_restore(fault_cycle);

    // Detection from the upset instruction's commit, or from its request when
    // the fault event comes before the commit
    reference_cycle = watch_commit_cycle;
    if (u_ref.rollbacks == 0) begin
      $display("tb: no rollback, so no detection to measure");
      reference_cycle = -2;
    end else if (reference_cycle < 0 || reference_cycle > fault_cycle) begin
      $display("tb: fault event before the upset instruction committed");
      reference_cycle = request_cycle;
    end
    if (reference_cycle == -1) begin
      tb_error("the upset instruction never presented its request");
    end else if (reference_cycle >= 0) begin
      measure($sformatf("detection_reqpath_%s", label), fault_cycle - reference_cycle,
              delay + interval + 12);
    end
    if (reqpath_first(0).valid == 0) tb_error("no request of the faulty run differed");

    // Correct run
    case (kind)
      "store": begin
        if (wrong_writes != 0) tb_error($sformatf("%0d AXI writes at the wrong address", wrong_writes));
        if (u_mem.read_word(right_addr) != 32'h5707_E000) begin
          tb_error($sformatf("memory 0x%08x holds 0x%08x", right_addr, u_mem.read_word(right_addr)));
        end
      end
      "spec": begin
        want         = latched_value(right_addr);
        expect_diffs = on_checker ? 0 : 1;
        expect_reads(right_addr, 1, "right register");
        expect_reads(wrong_addr, on_checker ? 0 : 1, "wrong register");
        expect_register(20, want, "device load");
        expect_replay_diffs(expect_diffs);
      end
      "checked": begin
        expect_reads(right_addr, 1, "checked register");
        expect_reads(wrong_addr, 0, "wrong register");
        expect_register(20, REQPATH_SAMPLE, "checked read");
      end
      default: begin
        want = reqpath_word(2);
        expect_register(20, want, "load");
        if (u_mem.read_word(REQPATH_COPY) != want) begin
          tb_error($sformatf("copy of the load 0x%08x, expected 0x%08x", u_mem.read_word(REQPATH_COPY),
                             want));
        end
      end
    endcase
    if (kind == "fetch") begin
      $display("tb: wrong instruction words: primary %0d, checker %0d", u_seq_pri.wrong_fetch_words,
               u_seq_chk.wrong_fetch_words);
      if (u_seq_pri.wrong_fetch_words != (on_checker ? 0 : 1) ||
          u_seq_chk.wrong_fetch_words != (on_checker ? 0 : 1)) begin
        tb_error("wrong instruction words not received as the upset predicts");
      end
    end
  endtask

  // ==========================================================================
  // Upset inside the stagger window
  // ==========================================================================
  // The primary's load request is upset at instruction 88. The checker's load
  // request at 88 - D / 2 is upset too, which the checker reaches D / 2
  // cycles after the primary's upset, while the primary's diverging commit is
  // still inside the stagger window. Both are in one epoch: one rollback.
  task test_reqpath_stagger(int unsigned delay);
    seq_op_t     ops[$];
    int unsigned primary_at;
    int unsigned checker_at;
    longint      fault_cycle;
    reqpath_divergence_t first;
    bit          done;
    primary_at = 88;
    checker_at = primary_at - delay / 2;
    for (int i = 0; i < 16; i++) init_memory(DATA_BASE + 32'(4 * i), reqpath_word(i));
    configure(delay, 64);
    for (int unsigned i = 0; i < 200; i++) begin
      if (i == primary_at) ops.push_back(op_load(20, REQPATH_RIGHT));
      else if (i == checker_at) ops.push_back(op_load(21, DATA_BASE + 32'h04));
      else ops.push_back(op_alu(1 + i % 8, 32'(i) * 32'h0104_0081, i % 5));
    end
    u_seq_pri.corrupt_request(primary_at, REQPATH_DATA_MASK);
    u_seq_chk.corrupt_request(checker_at, 32'h0000_0020);
    done = 1'b0;
    fork
      reqpath_watch(done);
      begin
        start_program(ops, 1'b0);
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    first = reqpath_first(0);
    if (!first.valid) begin
      tb_error("no request of the faulty run differed");
    end else if (u_ref.rollbacks != 0) begin
      measure($sformatf("detection_reqpath_stagger_d%0d", delay), fault_cycle - first.cycle,
              delay + 64 + 12);
    end
    expect_register(20, reqpath_word(2), "primary's upset load");
    expect_register(21, reqpath_word(1), "checker's upset load");
  endtask

  // ==========================================================================
  // Upset during the replay after a rollback
  // ==========================================================================
  // A commit fault at instruction 45 rolls back to 32. In the re-execution the
  // primary's request of the logged window load at 40 is upset, so replay ends
  // at that entry and the load reads the wrong register. The signatures of
  // the first epoch after the restore differ, a fault during recovery, so
  // safe state follows within 8 cycles and the store of that epoch never
  // reaches AXI.
  task test_reqpath_recovery();
    seq_op_t     ops[$];
    logic [31:0] first_cause;
    logic [31:0] first_idx;
    logic [31:0] sensor;
    longint      first_cycle;
    longint      second_cycle;
    int unsigned copy_writes;
    bit          done;
    sensor = LATCHED_BASE + 32'h540;
    declare_latched(LATCHED_BASE, LATCHED_MASK);
    set_spec_window(LATCHED_BASE, LATCHED_MASK);
    configure(8, 32);
    alu_program(ops, 40);
    ops.push_back(op_load(20, sensor));
    ops.push_back(op_store(REQPATH_COPY, 32'd0, 4'hF, 20));
    alu_program(ops, 120);
    u_seq_pri.corrupt_commit(45, 32'h0000_0100);
    u_seq_pri.corrupt_request(40, REQPATH_DATA_MASK, 1);
    copy_writes = 0;
    done        = 1'b0;
    start_program(ops, 1'b0);
    fork
      while (!done) begin
        @(negedge clk);
        if (axi_awvalid && axi_awready && axi_awaddr[31:2] == REQPATH_COPY[31:2]) copy_writes++;
      end
      begin
        while (restore_count == 0 && !safe_state) @(posedge clk);
        read_fault(first_cause, first_idx, first_cycle);
        if (!first_cause[31] || first_cause[3:0] != CAUSE_MISMATCH) begin
          tb_error($sformatf("first FAULT_CAUSE 0x%08x, expected MISMATCH", first_cause));
        end
        apb_write(REG_CTRL, CTRL_CLR_FAULT);
        wait_quiet(20_000, 1'b1);
        wait_cycles(50);
        done = 1'b1;
      end
    join
    if (!safe_state) begin
      tb_error("no safe state after a request upset during recovery");
      return;
    end
    expect_fault(CAUSE_MISMATCH, second_cycle);
    measure("reqpath_recovery_to_safe_state", safe_state_cycle - second_cycle, SAFE_STATE_BOUND);
    apb_expect(REG_ROLLBACKS, 32'd1, "ROLLBACKS");
    if (copy_writes != 0) tb_error("a store of an unconfirmed epoch reached AXI");
    expect_reads(sensor, 1, "window register");
    expect_reads(sensor ^ REQPATH_DATA_MASK, 1, "wrong window register");
    check_quiet_after_safe();
  endtask

  // ==========================================================================
  // Trace-driven cores
  // ==========================================================================
  // Request upset of the first load of a global after record 2000 of
  // pitch_main, away from the stack, so the wrong address holds other data. A
  // fetch upset gives the load another instruction word, which the model
  // executes as the trace's load with its result XORed by the difference.
  task test_reqpath_trace(string kind, bit on_checker);
    logic [31:0] done_word;
    logic [31:0] want;
    longint      fault_cycle;
    int          target;
    bya_core_model_pkg::record_t record;
    set_spec_window(LATCHED_BASE, LATCHED_MASK);
    configure(8, 256);
    start_trace("pitch_main");
    target = -1;
    for (int i = 2000; i < int'(u_model_pri.trace.size()); i++) begin
      record = u_model_pri.trace[i];
      if (record.mem_valid && !record.mem_write && record.mem_addr < 32'h8000_F000 &&
          record.mem_addr >= 32'h8000_0000 && record.dest != 0) begin
        target = i;
        break;
      end
    end
    if (target < 0) begin
      tb_error("pitch_main has no normal load after record 2000");
      return;
    end
    $display("tb: %s upset in the %s at record %0d, pc 0x%08x, address 0x%08x", kind,
             on_checker ? "checker" : "primary", target, u_model_pri.trace[target].pc,
             u_model_pri.trace[target].mem_addr);
    case (kind)
      "data":
      if (on_checker) u_model_chk.corrupt_data_request(target, 32'h0000_0100);
      else u_model_pri.corrupt_data_request(target, 32'h0000_0100);
      "fetch":
      if (on_checker) u_model_chk.corrupt_fetch(target, 32'h0000_0100);
      else u_model_pri.corrupt_fetch(target, 32'h0000_0100);
      default: tb_error($sformatf("unknown kind %s", kind));
    endcase
    watch_instr = target;
    wait_quiet(400_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    if (watch_commit_cycle < 0) tb_error("the upset record never committed");
    else if (u_ref.rollbacks != 0) measure($sformatf("detection_reqpath_trace_%s_%s", kind, reqpath_core_name(on_checker)),
                 fault_cycle - watch_commit_cycle, 8 + 256 + 12);
    done_word = u_mem.read_word(32'h8000_FFFC);
    want      = trace_done_word();
    if (done_word != want) tb_error($sformatf("done word 0x%08x, expected 0x%08x", done_word, want));
  endtask

  // ==========================================================================
  // Random campaign with request upsets
  // ==========================================================================
  // One upset per seed: a register, commit or load fault as in the fault
  // campaign, or a data request (address or size) or fetch address upset of
  // a random instruction, in either core. Request upsets keep the address in
  // its region. Every upset that made the two cores' commits or requests
  // differ must end in exactly one rollback and a correct run.
  typedef enum int unsigned {
    REQPATH_FAULT_REGISTER,
    REQPATH_FAULT_COMMIT,
    REQPATH_FAULT_LOAD,
    REQPATH_FAULT_ADDRESS,
    REQPATH_FAULT_SIZE,
    REQPATH_FAULT_FETCH
  } reqpath_fault_e;

  function string reqpath_fault_name(reqpath_fault_e kind);
    case (kind)
      REQPATH_FAULT_REGISTER: return "register";
      REQPATH_FAULT_COMMIT:   return "commit";
      REQPATH_FAULT_LOAD:     return "load";
      REQPATH_FAULT_ADDRESS:  return "request address";
      REQPATH_FAULT_SIZE:     return "request size";
      default:                return "fetch address";
    endcase
  endfunction

  task test_reqpath_campaign();
    seq_op_t        ops[$];
    int unsigned    loads[$];
    int unsigned    memory_ops[$];
    int unsigned    delay;
    int unsigned    interval;
    int unsigned    count;
    int unsigned    op;
    int unsigned    first_at;
    bit             interrupts;
    bit             window;
    bit             on_checker;
    bit             checked_target;
    bit             done;
    bit             control;
    reqpath_fault_e kind;
    logic [31:0]    mask;
    logic [1:0]     old_size;
    logic [1:0]     new_size;
    logic [1:0]     size_flip;
    logic [31:0]    value;
    logic [31:0]    cause;
    logic [31:0]    instr_idx;
    longint         fault_cycle;
    longint         first_cycle;
    campaign_divergence_t beat_div;
    reqpath_divergence_t  request_div;

    max_cycles = 600_000;
    delay      = 1 + $urandom % 32;
    interval   = campaign_interval();
    interrupts = ($urandom % 3) != 0;
    window     = ($urandom % 2) != 0;
    u_mem.ready_percent     = 35 + $urandom % 66;
    u_mem.valid_percent     = 40 + $urandom % 61;
    u_mem.read_latency_max  = 1 + $urandom % 16;
    u_mem.write_latency_max = 1 + $urandom % 16;
    u_mem.device_latency    = (($urandom % 3) == 0) ? $urandom % 40 : 0;
    $display("tb: reqpath campaign D %0d INTERVAL %0d interrupts %0b window %0b ready %0d%% valid %0d%%",
             delay, interval, interrupts, window, u_mem.ready_percent, u_mem.valid_percent);
    if (window) begin
      apb_write(REG_SPEC_MASK, CAMPAIGN_SPEC_MASK);
      apb_write(REG_SPEC_BASE, CAMPAIGN_SPEC_BASE | 32'h1);
    end
    configure(delay, interval);

    // Program, with instruction words for the fetch upsets
    random_data_init(16);
    count = 300 + $urandom % 300;
    campaign_program(ops, count, interrupts, loads);
    foreach (ops[i]) if (ops[i].kind inside {OP_LOAD, OP_STORE}) memory_ops.push_back(i);
    reqpath_program_words(ops.size() + 2);
    if (interrupts) begin
      wfi_wake_delay     = 5 + $urandom % 40;
      irq_random_percent = 2 + $urandom % 6;
    end

    // Upset: target operation and mask. Address bits 2 to 5 keep every
    // address of the program in its region and window.
    kind       = reqpath_fault_e'($urandom % 6);
    on_checker = 1'($urandom);
    if (kind == REQPATH_FAULT_LOAD && loads.size() == 0) kind = REQPATH_FAULT_COMMIT;
    case (kind)
      REQPATH_FAULT_LOAD:    op = loads[$urandom % ((loads.size() + 1) / 2)];
      REQPATH_FAULT_ADDRESS, REQPATH_FAULT_SIZE:
      op = memory_ops[$urandom % ((memory_ops.size() + 1) / 2)];
      default:               op = 5 + $urandom % (count / 2);
    endcase
    mask = (kind inside {REQPATH_FAULT_ADDRESS, REQPATH_FAULT_FETCH}) ? 32'h4 << ($urandom % 4) :
        32'h1 << ($urandom % 32);
    // A size upset gives another legal size, never 3
    old_size  = (ops[op].kind == OP_STORE) ? u_seq_pri.store_size(ops[op].wstrb) : ops[op].size;
    new_size  = 2'((32'(old_size) + 1 + $urandom % 2) % 3);
    size_flip = old_size ^ new_size;
    checked_target = (kind inside {REQPATH_FAULT_ADDRESS, REQPATH_FAULT_SIZE}) &&
        (ops[op].addr & 32'hFFFF_F000) == CAMPAIGN_CHECKED_BASE;
    $display("tb: reqpath campaign upset: %s in the %s at operation %0d, mask 0x%08x%s",
             reqpath_fault_name(kind), on_checker ? "checker" : "primary", op, mask,
             checked_target ? ", a checked read" : "");
    if (kind == REQPATH_FAULT_REGISTER) campaign_fault_word[on_checker][1 + op % 30] = 1'b1;

    done = 1'b0;
    fork
      campaign_watch(done);
      reqpath_watch(done);
      begin
        // The instruction index of an operation moves with the interrupts
        // taken before it, so the upset is placed shortly before it runs
        if (kind == REQPATH_FAULT_REGISTER || kind == REQPATH_FAULT_COMMIT) begin
          first_at = op;
        end else begin
          campaign_load_index(on_checker, op, first_at);
        end
        if (first_at != 0) begin
          $display("tb: reqpath campaign upset placed at instruction %0d", first_at);
          case (kind)
            REQPATH_FAULT_REGISTER:
            if (on_checker) u_seq_chk.corrupt_register(first_at, 1 + op % 30, mask);
            else u_seq_pri.corrupt_register(first_at, 1 + op % 30, mask);
            REQPATH_FAULT_COMMIT:
            if (on_checker) u_seq_chk.corrupt_commit(first_at, mask);
            else u_seq_pri.corrupt_commit(first_at, mask);
            REQPATH_FAULT_LOAD:
            if (on_checker) u_seq_chk.corrupt_load(first_at, mask);
            else u_seq_pri.corrupt_load(first_at, mask);
            REQPATH_FAULT_ADDRESS:
            if (on_checker) u_seq_chk.corrupt_request(first_at, mask);
            else u_seq_pri.corrupt_request(first_at, mask);
            REQPATH_FAULT_SIZE:
            if (on_checker) u_seq_chk.corrupt_request_size(first_at, size_flip);
            else u_seq_pri.corrupt_request_size(first_at, size_flip);
            default:
            if (on_checker) u_seq_chk.corrupt_fetch(first_at, mask);
            else u_seq_pri.corrupt_fetch(first_at, mask);
          endcase
        end
      end
      begin
        start_program(ops, 1'b1);
        campaign_wait(400_000);
        done = 1'b1;
      end
    join

    // Expected outcome from the divergences of the faulty run
    beat_div = '{1'b0, 0, 0, -1, 1'b0};
    foreach (campaign_divergences[i]) begin
      if (campaign_divergences[i].run == 0 && !beat_div.valid) beat_div = campaign_divergences[i];
    end
    request_div = reqpath_first(0);
    control     = beat_div.valid && beat_div.control;
    $display("tb: reqpath campaign: commit divergence %0b, request divergence %0b; seen %0d restores, safe state %0b",
             beat_div.valid, request_div.valid, restore_count, safe_state);
    if (safe_state) begin
      tb_error("safe state raised after one upset");
      return;
    end
    if (!beat_div.valid && !request_div.valid) begin
      check_end(0, 1'b0);
      $display("tb: the upset changed no commit and no request");
    end else begin
      check_end(1, 1'b1);
      read_fault(cause, instr_idx, fault_cycle);
      if (control) begin
        if (!(cause[3:0] inside {CAUSE_MISMATCH, CAUSE_TIMEOUT, CAUSE_WATCHDOG,
                                 CAUSE_CHECKER_AHEAD, CAUSE_DEVREQ})) begin
          tb_error($sformatf("FAULT_CAUSE %0d after a control-flow divergence", cause[3:0]));
        end
      end else begin
        expect_fault(checked_target ? CAUSE_DEVREQ : CAUSE_MISMATCH, fault_cycle);
        first_cycle = !beat_div.valid ? request_div.cycle :
            !request_div.valid ? beat_div.cycle :
            (beat_div.cycle < request_div.cycle) ? beat_div.cycle : request_div.cycle;
        if (u_ref.rollbacks != 0) begin
          measure("reqpath_campaign_detection", fault_cycle - first_cycle,
                  cfg_delay + cfg_interval + 12);
          measure_restore(fault_cycle);
        end
      end
    end

    // Both cores equal and fault-free, memory equal to in-order memory
    for (int i = 0; i < IMAGE_WORDS; i++) begin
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
  // Store presented as a load
  // ==========================================================================
  // The upset core asks for a load at one store of a random program and then
  // commits the store. The primary holds no FIFO slot for it, so the store
  // must never be pushed. An actuator store outside the window is a checked
  // read for the block, which may refuse it as DEVREQ before the commit.
  task test_reqpath_direction(bit on_checker, bit device_target);
    seq_op_t     ops[$];
    int unsigned targets[$];
    int unsigned count;
    int unsigned target;
    int unsigned stores;
    int unsigned actuator_stores;
    int unsigned axi_writes;
    logic [31:0] cause;
    logic [31:0] instr_idx;
    logic [31:0] addr;
    longint      fault_cycle;
    bit          done;

    max_cycles = 600_000;
    u_mem.ready_percent     = 50 + $urandom % 51;
    u_mem.read_latency_max  = 1 + $urandom % 12;
    u_mem.write_latency_max = 1 + $urandom % 12;
    configure(1 + $urandom % 32, campaign_interval());
    random_data_init(16);
    count = 400;
    random_program(ops, count, 1'b1, 1'b0);

    // Target store in the first half, so its epoch is confirmed well before the end
    stores          = 0;
    actuator_stores = 0;
    foreach (ops[i]) begin
      if (ops[i].kind != OP_STORE) continue;
      stores++;
      if (u_ref.device_class(ops[i].addr)) actuator_stores++;
      if (i < 5 || i > int'(count / 2)) continue;
      if (u_ref.device_class(ops[i].addr) == device_target) targets.push_back(i);
    end
    if (targets.size() == 0) begin
      tb_error("the program holds no store to flip");
      return;
    end
    target = targets[$urandom % targets.size()];
    if (on_checker) u_seq_chk.corrupt_request_direction(target);
    else u_seq_pri.corrupt_request_direction(target);
    $display("tb: store %0d to 0x%08x asks as a load in the %s, D %0d, INTERVAL %0d, %0d stores, %0d to actuators",
             target, ops[target].addr, on_checker ? "checker" : "primary", cfg_delay, cfg_interval, stores,
             actuator_stores);

    axi_writes = 0;
    done       = 1'b0;
    fork
      reqpath_watch(done);
      while (!done) begin
        @(negedge clk);
        if (axi_awvalid && axi_awready) axi_writes++;
      end
      begin
        start_program(ops, 1'b1);
        wait_quiet(200_000);
        done = 1'b1;
      end
    join

    // One rollback found at the sync point
    if (safe_state) begin
      tb_error("safe state raised after one upset");
      return;
    end
    check_end(1, 1'b1);
    read_fault(cause, instr_idx, fault_cycle);
    if (!cause[31] || !(cause[3:0] == CAUSE_MISMATCH || (device_target && !on_checker &&
                                                        cause[3:0] == CAUSE_DEVREQ))) begin
      tb_error($sformatf("FAULT_CAUSE 0x%08x after a flipped store request", cause));
    end
    if (instr_idx > target) tb_error($sformatf("FAULT_INSTR_IDX %0d, after the flipped store %0d", instr_idx, target));
    expect_fault(cause[3:0], fault_cycle);
    measure_restore(fault_cycle);
    if (!reqpath_first(0).valid) tb_error("no request of the faulty run differed");

    // Every store leaves once, and memory and both cores end as in-order execution
    if (axi_writes != stores) tb_error($sformatf("%0d AXI writes for %0d stores", axi_writes, stores));
    if (u_mem.device_writes.size() != actuator_stores) begin
      tb_error($sformatf("%0d actuator writes on AXI for %0d actuator stores", u_mem.device_writes.size(),
                         actuator_stores));
    end
    for (int i = 0; i < IMAGE_WORDS; i++) begin
      if (u_seq_pri.image[i] !== u_seq_chk.image[i] || u_seq_pri.image[i] !== u_seq_pri.clean_image[i]) begin
        tb_error($sformatf("image word %0d: primary 0x%08x, checker 0x%08x, fault-free run 0x%08x", i,
                           u_seq_pri.image[i], u_seq_chk.image[i], u_seq_pri.clean_image[i]));
      end
    end
    for (int i = 0; i < 16; i++) begin
      addr = DATA_BASE + 32'(4 * i);
      if (u_mem.read_word(addr) != u_ref.mem_word(addr[31:2])) begin
        tb_error($sformatf("memory 0x%08x holds 0x%08x, in-order memory 0x%08x", addr, u_mem.read_word(addr),
                           u_ref.mem_word(addr[31:2])));
      end
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  function string reqpath_kind(int unsigned index);
    case (index)
      0:       return "load";
      1:       return "load_size";
      2:       return "store";
      3:       return "fetch";
      4:       return "spec";
      default: return "checked";
    endcase
  endfunction

  function int unsigned reqpath_delay(int unsigned index);
    case (index)
      0:       return 1;
      1:       return 8;
      default: return 32;
    endcase
  endfunction

  // Position of a name reqpath_KIND_CORE_dD_CLOSE in the table, or -1
  function int reqpath_find(string name);
    for (int unsigned position = 0; position < 72; position++) begin
      if (name == $sformatf("reqpath_%s_%s_d%0d_%s", reqpath_kind(position / 12),
                            reqpath_core_name(1'((position / 6) % 2)),
                            reqpath_delay((position / 2) % 3),
                            reqpath_close_name(1'(position % 2)))) begin
        return int'(position);
      end
    end
    return -1;
  endfunction

  task run_test_reqpath(string name, output bit found);
    int position;
    found    = 1'b1;
    position = reqpath_find(name);
    if (position >= 0) begin
      test_reqpath(reqpath_kind(position / 12), 1'((position / 6) % 2),
                   reqpath_delay((position / 2) % 3), 1'(position % 2));
      return;
    end
    case (name)
      "reqpath_stagger_d8":      test_reqpath_stagger(8);
      "reqpath_stagger_d32":     test_reqpath_stagger(32);
      "reqpath_recovery":        test_reqpath_recovery();
      "reqpath_trace_data_pri":  test_reqpath_trace("data", 1'b0);
      "reqpath_trace_data_chk":  test_reqpath_trace("data", 1'b1);
      "reqpath_trace_fetch_pri": test_reqpath_trace("fetch", 1'b0);
      "reqpath_trace_fetch_chk": test_reqpath_trace("fetch", 1'b1);
      "reqpath_campaign":        test_reqpath_campaign();
      "reqpath_direction_pri":   test_reqpath_direction(1'b0, 1'b0);
      "reqpath_direction_chk":   test_reqpath_direction(1'b1, 1'b0);
      "reqpath_direction_device": test_reqpath_direction(1'b0, 1'b1);
      default:                   found = 1'b0;
    endcase
  endtask

// ============================================================================
// bya_ref_model.sv : transaction-level reference model and scoreboard
// ============================================================================

module bya_ref_model
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_data_req_t;
  import bya_pkg::bya_core_in_t;
  import bya_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] cycle_i,

    input bya_commit_beat_t pri_commit_i,
    input bya_commit_beat_t chk_commit_i,
    input bya_data_req_t    pri_data_req_i,
    input bya_core_in_t     pri_core_in_i,

    input logic        awvalid_i,
    input logic        awready_i,
    input logic [31:0] awaddr_i,
    input logic        wvalid_i,
    input logic        wready_i,
    input logic [31:0] wdata_i,
    input logic [ 3:0] wstrb_i,
    input logic        arvalid_i,
    input logic        arready_i,
    input logic [31:0] araddr_i,
    input logic [ 2:0] arprot_i,
    input logic        rvalid_i,
    input logic        rready_i,
    input logic [31:0] rdata_i,
    input logic [ 1:0] rresp_i
);

  // ==========================================================================
  // Configuration seen by the model
  // ==========================================================================
  logic        [31:0] dev_base = DEV_BASE_RESET;
  logic        [31:0] dev_mask = DEV_MASK_RESET;
  logic        [31:0] act_base = ACT_BASE_RESET;
  logic        [31:0] act_mask = ACT_MASK_RESET;
  int unsigned        interval = INTERVAL_RESET;
  bit                 verbose;
  localparam int unsigned NO_INSTR = 32'hFFFF_FFFF;
  localparam int unsigned HALT_SPANS_KEPT = 16;
  bit                 strict_replay = 1'b1;
  bit                 checker_may_lead;

  int                 error_count;
  int unsigned        delay = DELAY_RESET;
  logic        [63:0] pri_beat_cycles      [$];
  int unsigned        lag_errors;

  // ==========================================================================
  // Records
  // ==========================================================================
  typedef struct {
    int unsigned idx;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [63:0] commit_cycle;
    logic [63:0] aw_cycle;
    bit          actuator;
  } store_t;

  typedef struct {
    int unsigned idx;
    logic [29:0] word;
    logic [31:0] old;
    bit          existed;
  } undo_t;

  // A device read belongs to the primary's load request that it serves
  typedef struct {
    logic [31:0] addr;
    logic [31:0] data;
    logic [1:0]  resp;
    logic [63:0] cycle;
    int unsigned idx;
    bit          side_effect;
    bit          reported;
  } devread_t;

  typedef struct {
    logic [31:0] addr;
    bit          device;
    bit          side_effect;
    int unsigned idx;
    bit          reported;
  } ar_t;

  typedef struct {
    int unsigned idx;
    logic [31:0] addr;
    bit          valid;
    bit          issued;
    bit          device;
  } load_request_t;

  typedef struct {
    int unsigned idx;
    string       text;
  } suspect_t;

  // Close triggers of one instruction of the confirmed run
  typedef struct {
    bit          store;
    bit          actuator;
    bit          interrupt;
    int unsigned interval;
  } run_instr_t;

  typedef struct {
    logic [63:0] start;
    logic [63:0] stop;
    bit          open;
    int unsigned idx;
  } halt_span_t;

  logic          [31:0] memory                [logic          [29:0]];
  undo_t                undo_log              [$];
  store_t               expected              [$];
  store_t               released              [$];
  suspect_t             suspects              [$];

  logic          [31:0] aw_pending            [$];
  logic          [63:0] aw_pending_at         [$];
  store_t               w_pending             [$];

  ar_t                  ar_pending            [$];
  devread_t             device_reads          [$];
  int                   final_read            [int unsigned];
  int unsigned          device_loads;
  load_request_t        load_request;

  // A restore that escalates never resumes, so its restore point is judged
  // only once the primary commits again
  int unsigned          restart_check_idx;
  bit                   restart_check_pending;

  // Side-effect-free device ranges, as the device model declares them
  logic          [31:0] latched_base          [$];
  logic          [31:0] latched_mask          [$];

  logic          [31:0] first_pc              [int unsigned];
  bit                   first_irq             [int unsigned];

  int unsigned          pri_idx;
  int unsigned          chk_idx;
  int unsigned          pri_max_idx;
  int unsigned          committed_stores;
  int unsigned          committed_loads;
  int unsigned          rollbacks;
  int unsigned          interrupts;
  int unsigned          actuator_stores;

  // Confirmed run, by instruction index, and the indices where the block
  // must have ended an epoch (restore points and parameter loads)
  run_instr_t           run_instrs            [$];
  int unsigned          run_boundaries        [$];
  halt_span_t           halt_spans            [$];

  // Epoch prediction from the triggers that the port shows
  int unsigned          epoch_count;
  int unsigned          epoch_stores;
  logic          [63:0] epoch_first_cycle;
  int unsigned          predicted_closes;
  int unsigned          lower_bound_closes;

  // Release latency of actuator writes
  int unsigned          release_max;
  int unsigned          release_count;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic void fail(string text);
    $display("ERROR: ref: %s (cycle %0d)", text, cycle_i);
    error_count++;
  endfunction

  function automatic bit device_class(logic [31:0] addr);
    return in_region(addr, dev_base, dev_mask) || in_region(addr, act_base, act_mask);
  endfunction

  function automatic void add_latched(logic [31:0] base, logic [31:0] mask);
    latched_base.push_back(base);
    latched_mask.push_back(mask);
  endfunction

  function automatic bit side_effecting(logic [31:0] addr);
    if (!device_class(addr)) return 1'b0;
    foreach (latched_base[i]) if ((addr & latched_mask[i]) == latched_base[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Newest device read of this instruction at this word, or -1
  function automatic int find_device_read(int unsigned idx, logic [31:0] addr);
    for (int i = int'(device_reads.size()) - 1; i >= 0; i--) begin
      if (device_reads[i].idx == idx && device_reads[i].addr[31:2] == addr[31:2]) return i;
    end
    return -1;
  endfunction

  function automatic logic [31:0] mem_word(logic [29:0] word);
    if (memory.exists(word)) return memory[word];
    return 32'h0;
  endfunction

  function automatic void load_word(logic [31:0] addr, logic [31:0] data);
    memory[addr[31:2]] = data;
  endfunction

  function automatic bit load_matches(logic [31:0] value, logic [31:0] word, logic [1:0] size,
                                      logic [1:0] offset);
    logic [31:0] zext;
    logic [31:0] sext;
    zext = extract_load(word, size, offset);
    case (size)
      2'd0:    sext = {{24{zext[7]}}, zext[7:0]};
      2'd1:    sext = {{16{zext[15]}}, zext[15:0]};
      default: sext = zext;
    endcase
    return value == zext || value == sext;
  endfunction

  // ==========================================================================
  // Primary commit stream
  // ==========================================================================
  function automatic void primary_store(bya_commit_beat_t beat);
    store_t store;
    logic [31:0] data;
    store = '{
        pri_idx,
        {beat.mem_addr[31:2], 2'b00},
        beat.mem_wdata,
        beat.mem_wstrb,
        cycle_i,
        '0,
        in_region(beat.mem_addr, act_base, act_mask)
    };
    expected.push_back(store);
    committed_stores++;
    if (store.actuator) actuator_stores++;
    undo_log.push_back('{pri_idx, beat.mem_addr[31:2], mem_word(beat.mem_addr[31:2]),
                       memory.exists(beat.mem_addr[31:2])});
    data = mem_word(beat.mem_addr[31:2]);
    for (int i = 0; i < 4; i++) if (beat.mem_wstrb[i]) data[8*i+:8] = beat.mem_wdata[8*i+:8];
    memory[beat.mem_addr[31:2]] = data;
  endfunction

  // A device load takes the newest read made for its instruction at its
  // address: a fresh read, or the logged one that replay answers with.
  // A load is classed by the regions in force when its read was issued,
  // because a parameter load can move its address between issue and commit.
  function automatic void primary_load(bya_commit_beat_t beat);
    logic     [31:0] word;
    devread_t        read;
    int              position;
    bit              device;
    committed_loads++;
    device = device_class(beat.mem_addr);
    if (load_request.valid && load_request.issued && load_request.idx == pri_idx) begin
      device = load_request.device;
    end
    if (device) begin
      device_loads++;
      position = find_device_read(pri_idx, beat.mem_addr);
      if (position < 0) begin
        suspects.push_back('{pri_idx,
                           $sformatf(
                               "device load at instruction %0d (0x%08x) has no AXI read",
                               pri_idx,
                               beat.mem_addr
                           )
                           });
        return;
      end
      final_read[pri_idx] = position;
      read = device_reads[position];
      if (beat.rd_valid && !load_matches(
              beat.rd_value, read.data, beat.mem_size, beat.mem_addr[1:0]
          )) begin
        suspects.push_back('{pri_idx,
                           $sformatf(
                               "device load at instruction %0d got 0x%08x, device returned 0x%08x",
                               pri_idx,
                               beat.rd_value,
                               read.data
                           )
                           });
      end
      return;
    end
    if (!beat.rd_valid) return;
    word = mem_word(beat.mem_addr[31:2]);
    if (!load_matches(beat.rd_value, word, beat.mem_size, beat.mem_addr[1:0])) begin
      suspects.push_back('{pri_idx,
                         $sformatf(
                             "load at instruction %0d from 0x%08x got 0x%08x, in-order memory 0x%08x",
                             pri_idx,
                             beat.mem_addr,
                             beat.rd_value,
                             word
                         )
                         });
    end
  endfunction

  // A load access fault consumes the failed read of its instruction
  function automatic void primary_fault_trap();
    for (int i = int'(device_reads.size()) - 1; i >= 0; i--) begin
      if (device_reads[i].idx == pri_idx && device_reads[i].resp != RESP_OKAY) begin
        final_read[pri_idx] = i;
        return;
      end
    end
  endfunction

  function automatic void predict_close(bya_commit_beat_t beat, bit is_store, bit is_actuator);
    bit close;
    if (epoch_count == 0) epoch_first_cycle = cycle_i;
    epoch_count++;
    if (is_store) epoch_stores++;
    close = (epoch_count >= interval) || (epoch_stores >= EPOCH_STORE_LIMIT) || is_actuator ||
            (beat.trap && beat.interrupt);
    if (close) begin
      predicted_closes++;
      epoch_count  = 0;
      epoch_stores = 0;
    end
  endfunction

  // An epoch whose age passes the interval closes without a commit
  function automatic void predict_age();
    if (epoch_count != 0 && cycle_i - epoch_first_cycle >= 64'(interval)) begin
      predicted_closes++;
      epoch_count  = 0;
      epoch_stores = 0;
    end
  endfunction

  // The last execution of each instruction index is the confirmed one
  function automatic void record_run(bya_commit_beat_t beat);
    run_instr_t instr;
    instr.store     = beat.mem_valid && beat.mem_write && !beat.trap;
    instr.actuator  = instr.store && in_region(beat.mem_addr, act_base, act_mask);
    instr.interrupt = beat.trap && beat.interrupt;
    instr.interval  = (interval == 0) ? INTERVAL_MAX : interval;
    while (run_instrs.size() > pri_idx) void'(run_instrs.pop_back());
    while (run_instrs.size() < pri_idx) run_instrs.push_back('{1'b0, 1'b0, 1'b0, INTERVAL_MAX});
    run_instrs.push_back(instr);
  endfunction

  // A parameter load happens with the primary halted and its open epoch
  // empty, somewhere after the last poll that saw the apply pending and no
  // later than the first that saw it done. The longest halt that overlaps
  // those polls holds it, and instructions from that halt on ran under the
  // new interval.
  function automatic void apply_loaded(logic [63:0] pending_seen, logic [63:0] done_seen,
                                       int unsigned new_interval);
    int          best;
    int unsigned boundary;
    best = -1;
    foreach (halt_spans[i]) begin
      if (halt_spans[i].start <= done_seen && (halt_spans[i].open || halt_spans[i].stop > pending_seen)) begin
        if (best < 0 || halt_spans[i].stop - halt_spans[i].start >
                        halt_spans[best].stop - halt_spans[best].start)
          best = i;
      end
    end
    interval = new_interval;
    if (best < 0) begin
      fail("parameter load with no halt of the primary around it");
      return;
    end
    boundary = halt_spans[best].idx;
    for (int i = int'(boundary); i < int'(run_instrs.size()); i++) begin
      run_instrs[i].interval = (new_interval == 0) ? INTERVAL_MAX : new_interval;
    end
    run_boundaries.push_back(boundary);
  endfunction

  // Re-executed instructions repeat the first run's PCs and interrupt entries
  function automatic void check_replay(bya_commit_beat_t beat);
    bit is_irq;
    is_irq = beat.trap && beat.interrupt;
    if (!first_pc.exists(pri_idx)) begin
      first_pc[pri_idx]  = beat.pc;
      first_irq[pri_idx] = is_irq;
      return;
    end
    if (!strict_replay) return;
    if (first_pc[pri_idx] != beat.pc || first_irq[pri_idx] != is_irq) begin
      fail($sformatf(
           "re-executed instruction %0d: pc 0x%08x interrupt %0b, first run 0x%08x %0b",
           pri_idx,
           beat.pc,
           is_irq,
           first_pc[pri_idx],
           first_irq[pri_idx]
           ));
    end
  endfunction

  // ==========================================================================
  // Rollback
  // ==========================================================================
  function automatic void restore_started();
    pri_beat_cycles.delete();
    load_request.valid = 1'b0;
  endfunction

  function automatic void rollback(int unsigned restart_idx, int unsigned checker_idx);
    int unsigned dropped;
    rollbacks++;
    if (verbose) $display("ref: rollback to instruction %0d at cycle %0d", restart_idx, cycle_i);
    if (restart_idx > pri_idx)
      fail($sformatf("rollback to %0d ahead of the primary at %0d", restart_idx, pri_idx));
    foreach (released[i]) begin
      if (released[i].idx >= restart_idx) begin
        fail($sformatf(
             "store of instruction %0d reached AXI and was then rolled back", released[i].idx));
      end
    end
    dropped = 0;
    while (expected.size() > released.size() && expected[$].idx >= restart_idx) begin
      void'(expected.pop_back());
      dropped++;
    end
    while (undo_log.size() != 0 && undo_log[$].idx >= restart_idx) begin
      if (undo_log[$].existed) memory[undo_log[$].word] = undo_log[$].old;
      else memory.delete(undo_log[$].word);
      void'(undo_log.pop_back());
    end
    suspects = suspects.find(item) with (item.idx < restart_idx);
    while (run_instrs.size() > restart_idx) void'(run_instrs.pop_back());
    run_boundaries = run_boundaries.find(item) with (item < restart_idx);
    run_boundaries.push_back(restart_idx);
    foreach (final_read[idx]) if (idx >= restart_idx) final_read.delete(idx);
    restart_check_idx     = restart_idx;
    restart_check_pending = 1'b1;
    pri_idx               = restart_idx;
    chk_idx               = checker_idx;
    epoch_count           = 0;
    epoch_stores          = 0;
    if (verbose) $display("ref: %0d unconfirmed stores discarded", dropped);
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    store_t   store;
    devread_t read;
    if (!rst_ni) begin
      aw_pending.delete();
      aw_pending_at.delete();
      w_pending.delete();
      ar_pending.delete();
      load_request = '{0, '0, 1'b0, 1'b0, 1'b0};
    end else begin
      // Load request of the primary, for the instruction that commits next
      if (pri_data_req_i.valid && pri_core_in_i.data_ready && !pri_core_in_i.halt &&
          !pri_data_req_i.write) begin
        load_request = '{pri_idx, pri_data_req_i.addr, 1'b1, 1'b0, 1'b0};
      end

      // Stretches of the primary's halt, for the cycle of a parameter load
      if (pri_core_in_i.halt && (halt_spans.size() == 0 || !halt_spans[$].open)) begin
        halt_spans.push_back('{cycle_i, cycle_i, 1'b1, pri_idx});
        if (halt_spans.size() > HALT_SPANS_KEPT) void'(halt_spans.pop_front());
      end
      if (halt_spans.size() != 0 && halt_spans[$].open) begin
        halt_spans[$].stop = cycle_i;
        if (!pri_core_in_i.halt) halt_spans[$].open = 1'b0;
      end

      // The checker repeats every primary beat exactly D cycles later
      if (pri_commit_i.valid) pri_beat_cycles.push_back(cycle_i);
      if (chk_commit_i.valid) begin
        if (pri_beat_cycles.size() == 0) begin
          if (!checker_may_lead) fail("checker beat with no primary beat ahead of it");
        end else if (cycle_i - pri_beat_cycles[0] != 64'(delay)) begin
          if (lag_errors < 5)
            fail($sformatf(
                 "checker beat %0d cycles after the primary's, D is %0d",
                 cycle_i - pri_beat_cycles[0],
                 delay
                 ));
          lag_errors++;
          void'(pri_beat_cycles.pop_front());
        end else begin
          void'(pri_beat_cycles.pop_front());
        end
      end

      // Primary commits
      if (pri_commit_i.valid && pri_commit_i.last && restart_check_pending) begin
        check_unconfirmed_reads(restart_check_idx);
        restart_check_pending = 1'b0;
      end
      if (pri_commit_i.valid && pri_commit_i.last) begin
        check_replay(pri_commit_i);
        if (pri_commit_i.trap && pri_commit_i.interrupt) interrupts++;
        if (pri_commit_i.trap && !pri_commit_i.interrupt) primary_fault_trap();
        if (pri_commit_i.mem_valid && !pri_commit_i.trap) begin
          if (pri_commit_i.mem_write) primary_store(pri_commit_i);
          else primary_load(pri_commit_i);
        end
        predict_close(pri_commit_i, pri_commit_i.mem_valid && pri_commit_i.mem_write,
                      pri_commit_i.mem_valid && pri_commit_i.mem_write && in_region(
                      pri_commit_i.mem_addr, act_base, act_mask));
        record_run(pri_commit_i);
        pri_idx++;
        if (pri_idx > pri_max_idx) pri_max_idx = pri_idx;
      end else begin
        predict_age();
      end
      if (chk_commit_i.valid && chk_commit_i.last) begin
        chk_idx++;
        if (chk_idx > pri_idx && !checker_may_lead) begin
          fail($sformatf("checker at %0d passed the primary at %0d", chk_idx, pri_idx));
        end
      end

      // Write channels, paired in order
      if (awvalid_i && awready_i) begin
        aw_pending.push_back(awaddr_i);
        aw_pending_at.push_back(cycle_i);
      end
      if (wvalid_i && wready_i) w_pending.push_back('{0, '0, wdata_i, wstrb_i, cycle_i, '0, 1'b0});
      while (aw_pending.size() != 0 && w_pending.size() != 0) begin
        store          = w_pending.pop_front();
        store.addr     = aw_pending.pop_front();
        store.aw_cycle = aw_pending_at.pop_front();
        check_write(store);
      end

      // Read channels, for device reads
      if (arvalid_i && arready_i) begin
        ar_t ar;
        ar = '{araddr_i, !arprot_i[2] && device_class(araddr_i), 1'b0, NO_INSTR, 1'b0};
        if (!arprot_i[2] && load_request.valid && !load_request.issued) begin
          ar.idx = load_request.idx;
          load_request.issued = 1'b1;
          load_request.device = ar.device;
        end
        if (ar.device) begin
          ar.side_effect = side_effecting(araddr_i);
          check_device_ar(ar);
        end
        ar_pending.push_back(ar);
      end
      if (rvalid_i && rready_i) begin
        if (ar_pending.size() == 0) begin
          fail("read response with no read outstanding");
        end else begin
          ar_t ar;
          ar   = ar_pending.pop_front();
          read = '{ar.addr, rdata_i, rresp_i, cycle_i, ar.idx, ar.side_effect, ar.reported};
          if (ar.device) device_reads.push_back(read);
        end
      end
    end
  end

  // A restore point is the last confirmed boundary. A rollback to a point
  // before a side-effecting read's instruction shows that an older
  // instruction was unconfirmed when the read was issued.
  function automatic void check_unconfirmed_reads(int unsigned restart_idx);
    foreach (device_reads[i]) begin
      if (device_reads[i].side_effect && !device_reads[i].reported &&
          device_reads[i].idx != NO_INSTR && device_reads[i].idx > restart_idx) begin
        fail($sformatf(
             "device: side-effecting register 0x%08x read for instruction %0d while older instructions were unconfirmed (rollback to %0d)",
             device_reads[i].addr,
             device_reads[i].idx,
             restart_idx
             ));
        device_reads[i].reported = 1'b1;
      end
    end
    foreach (ar_pending[i]) begin
      if (ar_pending[i].side_effect && !ar_pending[i].reported && ar_pending[i].idx != NO_INSTR &&
          ar_pending[i].idx > restart_idx) begin
        fail($sformatf(
             "device: side-effecting register 0x%08x read for instruction %0d while older instructions were unconfirmed (rollback to %0d)",
             ar_pending[i].addr,
             ar_pending[i].idx,
             restart_idx
             ));
        ar_pending[i].reported = 1'b1;
      end
    end
  endfunction

  // A side-effecting register is read at most once per program read, and
  // only for the primary's current load request
  function automatic void check_device_ar(ar_t ar);
    if (!ar.side_effect) return;
    if (ar.idx == NO_INSTR) begin
      fail($sformatf("device: read of side-effecting register 0x%08x with no load request", ar.addr
           ));
      return;
    end
    foreach (ar_pending[i]) begin
      if (ar_pending[i].side_effect && ar_pending[i].idx == ar.idx &&
          ar_pending[i].addr[31:2] == ar.addr[31:2]) begin
        fail($sformatf(
             "device: second read of side-effecting register 0x%08x for instruction %0d",
             ar.addr,
             ar.idx
             ));
        return;
      end
    end
    if (find_device_read(
            ar.idx, ar.addr
        ) >= 0 && device_reads[find_device_read(
            ar.idx, ar.addr
        )].side_effect) begin
      fail($sformatf(
           "device: second read of side-effecting register 0x%08x for instruction %0d",
           ar.addr,
           ar.idx
           ));
    end
  endfunction

  function automatic void check_write(store_t seen);
    store_t want;
    int unsigned position;
    position = released.size();
    if (position >= expected.size()) begin
      fail($sformatf(
           "AXI write 0x%08x data 0x%08x strobes %b matches no committed store",
           seen.addr,
           seen.data,
           seen.strb
           ));
      return;
    end
    want = expected[position];
    if (seen.addr[31:2] != want.addr[31:2] || seen.strb != want.strb ||
        ((seen.data ^ want.data) & {{8{want.strb[3]}}, {8{want.strb[2]}}, {8{want.strb[1]}},
                                    {8{want.strb[0]}}}) != 0) begin
      fail($sformatf(
           "AXI write %0d: 0x%08x/0x%08x/%b, expected store of instruction %0d 0x%08x/0x%08x/%b",
           position,
           seen.addr,
           seen.data,
           seen.strb,
           want.idx,
           want.addr,
           want.data,
           want.strb
           ));
    end
    if (chk_idx <= want.idx) begin
      fail($sformatf(
           "store of instruction %0d on AXI before the checker committed it (checker at %0d)",
           want.idx,
           chk_idx
           ));
    end
    want.aw_cycle = seen.aw_cycle;
    released.push_back(want);
    if (want.actuator) begin
      release_count++;
      if (int'(seen.aw_cycle - want.commit_cycle) > int'(release_max)) begin
        release_max = int'(seen.aw_cycle - want.commit_cycle);
      end
    end
  endfunction

  // Fresh start after a reset of the whole system
  function automatic void reset_state();
    expected.delete();
    released.delete();
    undo_log.delete();
    suspects.delete();
    device_reads.delete();
    final_read.delete();
    restart_check_pending = 1'b0;
    latched_base.delete();
    latched_mask.delete();
    load_request.valid = 1'b0;
    first_pc.delete();
    first_irq.delete();
    pri_beat_cycles.delete();
    run_instrs.delete();
    run_boundaries.delete();
    halt_spans.delete();
    device_loads     = 0;
    pri_idx          = 0;
    chk_idx          = 0;
    pri_max_idx      = 0;
    epoch_count      = 0;
    epoch_stores     = 0;
    predicted_closes = 0;
    interrupts       = 0;
    actuator_stores  = 0;
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  function automatic bit drained();
    return released.size() == expected.size() && aw_pending.size() == 0 && w_pending.size() == 0;
  endfunction

  function automatic int unsigned release_latency(int unsigned store_number);
    int unsigned seen;
    seen = 0;
    foreach (released[i]) begin
      if (released[i].actuator) begin
        if (seen == store_number) return int'(released[i].aw_cycle - released[i].commit_cycle);
        seen++;
      end
    end
    return 0;
  endfunction

  function automatic void final_check();
    if (!drained()) begin
      fail($sformatf("%0d committed stores never reached AXI", expected.size() - released.size()));
      for (int i = released.size(); i < expected.size() && i < released.size() + 4; i++) begin
        $display("  missing: instruction %0d 0x%08x 0x%08x %b", expected[i].idx, expected[i].addr,
                 expected[i].data, expected[i].strb);
      end
    end
    foreach (suspects[i]) fail(suspects[i].text);
    check_side_effects();
    lower_bound_closes = minimum_epochs();
  endfunction

  // Fewest epochs that can hold the confirmed run. Each instruction counts
  // once, however often it was executed. An epoch is extended as far as the
  // count, store count, actuator and interrupt triggers allow, and ends at
  // every restore point and parameter load. The other triggers only close
  // epochs earlier, so no legal run confirms fewer.
  function automatic int unsigned minimum_epochs();
    int unsigned epochs;
    int unsigned count;
    int unsigned stores;
    bit          boundary[int unsigned];
    epochs = 0;
    count  = 0;
    stores = 0;
    foreach (run_boundaries[i]) boundary[run_boundaries[i]] = 1'b1;
    foreach (run_instrs[i]) begin
      if (boundary.exists(i) && count != 0) begin
        epochs++;
        count  = 0;
        stores = 0;
      end
      count++;
      if (run_instrs[i].store) stores++;
      if (count >= run_instrs[i].interval || stores >= EPOCH_STORE_LIMIT || run_instrs[i].actuator ||
          run_instrs[i].interrupt) begin
        epochs++;
        count  = 0;
        stores = 0;
      end
    end
    if (count != 0) epochs++;
    return epochs;
  endfunction

  // Every read of a side-effecting register feeds the committed instruction
  // that made it. At the end of a test every epoch is confirmed, so a read
  // that no final commit took came from a run that was rolled back.
  function automatic void check_side_effects();
    int unsigned lost;
    lost = 0;
    foreach (device_reads[i]) begin
      if (!device_reads[i].side_effect) continue;
      if (!final_read.exists(device_reads[i].idx) || final_read[device_reads[i].idx] != i) begin
        if (lost < 8) begin
          fail($sformatf(
               "device: read of side-effecting register 0x%08x (data 0x%08x) for instruction %0d is not taken by a confirmed commit",
               device_reads[i].addr,
               device_reads[i].data,
               device_reads[i].idx
               ));
        end
        lost++;
      end
    end
  endfunction

  function automatic int unsigned side_effect_reads();
    int unsigned count;
    count = 0;
    foreach (device_reads[i]) if (device_reads[i].side_effect) count++;
    return count;
  endfunction

  function automatic int unsigned reads_at(logic [31:0] addr);
    int unsigned count;
    count = 0;
    foreach (device_reads[i]) if (device_reads[i].addr[31:2] == addr[31:2]) count++;
    return count;
  endfunction

  function automatic void summary();
    $display("ref: instructions %0d, stores %0d (released %0d, actuator %0d), loads %0d", pri_idx,
             committed_stores, released.size(), actuator_stores, committed_loads);
    $display(
        "ref: device reads %0d (%0d side-effecting), interrupts %0d, rollbacks %0d, predicted closes %0d",
        device_reads.size(), side_effect_reads(), interrupts, rollbacks, predicted_closes);
    $display("ref: errors %0d", error_count);
  endfunction

endmodule

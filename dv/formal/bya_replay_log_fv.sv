// ============================================================================
// bya_replay_log_fv.sv : proof harness for the replay log
// ============================================================================

module bya_replay_log_fv
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH      = 4,
    parameter int unsigned PROGRAM    = 8,
    parameter int unsigned WAIT_BOUND = 6
) (
    input logic clk_i,

    // core choices
    input logic              step_i,
    input logic              devload_i,
    input logic [ADDR_W-1:0] addr_i,
    input logic [SIZE_W-1:0] size_i,
    input logic              done_i,
    input logic [DATA_W-1:0] data_i,
    input logic              close_i,
    input logic              diverge_i,
    input logic              devstore_i,
    input logic              wfi_i,

    // epoch and rollback choices
    input logic confirm_i,
    input logic rollback_i,
    input logic restore_end_i
);

  localparam int unsigned IDX_W = $clog2(PROGRAM + 1);
  localparam int unsigned BOUND_W = $clog2(WAIT_BOUND + 1);

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  bya_commit_beat_t               pri_beat;
  bya_commit_beat_t               reg_beat_q;
  bya_close_t                     reg_close_q;
  bya_epoch_event_t               confirm;
  bya_devread_alloc_t             alloc;
  bya_devread_done_t              done;
  bya_devread_alloc_t             replay_req;
  bya_rollback_t                  ctl;

  logic               [IRQ_W-1:0] log_stg_irq_d_o;
  logic                           log_sync_irq_halt_d_o;
  logic                           log_sync_high_water_q_o;
  logic                           log_mem_full_q_o;
  logic                           log_mem_replay_q_o;
  bya_replay_rsp_t                log_mem_rsp_q_o;
  logic                           log_all_replay_active_q_o;
  logic                           log_rcv_diff_q_o;
  logic               [IDX_W-1:0] pri_idx_q;

  bya_replay_log #(
      .DEPTH(DEPTH)
  ) u_replay_log (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .irq_i                    ('0),
      .cfg_i                    (CFG_RESET),
      .pri_log_commit_i         (pri_beat),
      .sig_log_commit_q_i       (reg_beat_q),
      .sig_log_close_q_i        (reg_close_q),
      .sig_log_confirm_q_i      (confirm),
      .sync_log_pri_idx_q_i     (bya_instr_idx_t'(pri_idx_q)),
      .mem_log_alloc_d_i        (alloc),
      .mem_log_done_d_i         (done),
      .mem_log_replay_req_d_i   (replay_req),
      .rcv_log_ctl_q_i          (ctl),
      .log_stg_irq_d_o          (log_stg_irq_d_o),
      .log_sync_irq_halt_d_o    (log_sync_irq_halt_d_o),
      .log_sync_high_water_q_o  (log_sync_high_water_q_o),
      .log_mem_full_q_o         (log_mem_full_q_o),
      .log_mem_replay_q_o       (log_mem_replay_q_o),
      .log_mem_rsp_q_o          (log_mem_rsp_q_o),
      .log_all_replay_active_q_o(log_all_replay_active_q_o),
      .log_rcv_diff_q_o         (log_rcv_diff_q_o)
  );

  // ==========================================================================
  // Rollback sequence: halt, flush, restore, release
  // ==========================================================================
  typedef enum logic [2:0] {
    RB_IDLE,
    RB_HALT,
    RB_FLUSH,
    RB_RESTORE,
    RB_RELEASE
  } rb_state_e;

  rb_state_e rb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rb_q <= RB_IDLE;
    else begin
      unique case (rb_q)
        RB_IDLE:    if (rollback_i) rb_q <= RB_HALT;
        RB_HALT:    rb_q <= RB_FLUSH;
        RB_FLUSH:   rb_q <= RB_RESTORE;
        RB_RESTORE: if (restore_end_i) rb_q <= RB_RELEASE;
        RB_RELEASE: rb_q <= RB_IDLE;
        default:    rb_q <= RB_IDLE;
      endcase
    end
  end

  always_comb begin
    ctl               = '0;
    ctl.hold_confirm  = rb_q != RB_IDLE;
    ctl.halt_both     = rb_q != RB_IDLE;
    ctl.flush         = rb_q == RB_FLUSH;
    ctl.restore_start = rb_q == RB_RESTORE && !restore_end_i;
    ctl.preload       = rb_q == RB_RELEASE;
    ctl.release_cores = rb_q == RB_RELEASE;
    ctl.recovery      = rb_q != RB_IDLE;
  end

  // ==========================================================================
  // Program: each instruction is a device load or not, fixed at first run
  // ==========================================================================
  // A re-executed instruction may diverge from its first run: a logged device
  // load then asks for another address or size, or commits without a load.
  typedef struct packed {
    logic              known;
    logic              devload;
    logic [ADDR_W-1:0] addr;
    logic [SIZE_W-1:0] size;
    logic              logged;
    logic              done;
    logic [DATA_W-1:0] data;
  } instr_t;

  instr_t             program_q       [PROGRAM];
  logic   [IDX_W-1:0] confirmed_idx_q;

  // ==========================================================================
  // Core: one instruction at a time
  // ==========================================================================
  typedef enum logic [2:0] {
    CORE_NEXT,
    CORE_WAIT_DATA,
    CORE_WAIT_LOG,
    CORE_COMMIT,
    CORE_END
  } core_state_e;

  // Device reads on the bus in issue order; late data of a flushed or discarded read
  // is still delivered, and the core waits for the youngest
  logic        [        1:0] read_count_q;
  logic        [  IDX_W-1:0] read_idx_q   [2];
  logic                      read_latest;

  core_state_e               core_q;
  instr_t                    current;
  logic                      halted;
  logic                      at_end;
  logic                      new_instr;
  logic                      recorded;
  logic                      skip_load;
  logic                      kind_load;
  logic                      is_devload;
  logic        [ ADDR_W-1:0] req_addr;
  logic        [ SIZE_W-1:0] req_size;
  logic                      req_differs;
  logic                      issue_read;
  logic                      issue_replay;
  logic                      commit;
  logic                      data_back;
  logic        [BOUND_W-1:0] wait_q;

  // The log's halt reaches the core one cycle later, as through the stagger line
  logic                      log_halt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) log_halt_q <= 1'b0;
    else log_halt_q <= log_sync_irq_halt_d_o;
  end

  assign halted = rb_q != RB_IDLE || log_halt_q;
  assign at_end = pri_idx_q == IDX_W'(PROGRAM);
  assign current = !at_end ? program_q[pri_idx_q[IDX_W-2:0]] : '0;

  // A known instruction repeats its kind, address and size unless it diverges
  assign new_instr = !current.known;
  assign recorded = current.known && current.logged;
  assign skip_load   = recorded && diverge_i && !devload_i && log_mem_replay_q_o
                     && core_q == CORE_NEXT;
  assign kind_load = new_instr ? devload_i : current.devload;
  assign is_devload = kind_load && !skip_load;
  assign req_addr = diverge_i ? addr_i : current.addr;
  assign req_size = diverge_i ? size_i : current.size;
  assign req_differs = req_addr != current.addr || req_size != current.size;

  assign issue_read   = core_q == CORE_NEXT && !halted && step_i && is_devload && !recorded
                      && !log_mem_replay_q_o && !log_mem_full_q_o && !at_end && read_count_q != 2'd2;
  assign issue_replay = core_q == CORE_NEXT && !halted && step_i && is_devload && recorded
                      && log_mem_replay_q_o;
  assign commit       = !halted && step_i
                      && ((core_q == CORE_NEXT && !is_devload && !at_end) || core_q == CORE_COMMIT);

  // Device reads on the bus in issue order; late data of a flushed or discarded read
  // is still delivered, and the core waits for the youngest
  assign data_back = read_count_q != 2'd0 && done_i;
  assign read_latest = read_count_q == 2'd1 || read_idx_q[0] != read_idx_q[1];

  always_comb begin
    alloc            = '0;
    alloc.valid      = issue_read;
    alloc.size       = new_instr ? size_i : current.size;
    alloc.addr       = new_instr ? addr_i : current.addr;
    alloc.idx        = bya_instr_idx_t'(pri_idx_q);
    done             = '0;
    done.valid       = data_back;
    done.data        = data_i;
    replay_req       = '0;
    replay_req.valid = issue_replay;
    replay_req.size  = req_size;
    replay_req.addr  = req_addr;
    replay_req.idx   = bya_instr_idx_t'(pri_idx_q);
  end

  // ==========================================================================
  // Commit beats and epochs
  // ==========================================================================
  logic          [      1:0] unconf_q;
  logic          [      1:0] visible_q;
  bya_epoch_id_t             open_epoch_q;
  bya_icount_t               open_count_q;
  logic          [IDX_W-1:0] closed_end_q [3];
  logic                      do_close;
  logic                      do_confirm;

  assign do_close   = commit && close_i && unconf_q != 2'd3;
  // A confirm comes at the earliest in the cycle after the log saw the close
  assign do_confirm = confirm_i && visible_q != 2'd0 && rb_q == RB_IDLE;

  // Other instructions may be device stores or WFIs, whatever the first run did
  logic plain_commit;

  assign plain_commit = commit && core_q == CORE_NEXT;

  always_comb begin
    pri_beat           = '0;
    pri_beat.valid     = commit;
    pri_beat.last      = commit;
    pri_beat.mem_valid = commit && (is_devload || (plain_commit && devstore_i));
    pri_beat.mem_write = plain_commit && devstore_i;
    pri_beat.wfi       = plain_commit && !devstore_i && wfi_i;
    pri_beat.mem_size  = current.size;
    pri_beat.mem_addr  = pri_beat.mem_write ? DEV_BASE_RESET : current.addr;
    if (!commit) pri_beat = '0;
    confirm       = '0;
    confirm.valid = do_confirm;
    confirm.epoch = open_epoch_q - bya_epoch_id_t'(unconf_q);
  end

  // ==========================================================================
  // Expected differences
  // ==========================================================================
  // A differing request, a skipped load, a device store or a WFI with no wake entry
  // ends replay. The log may answer only a request that repeats its first run.
  logic diverged;
  logic diff_due_q;
  logic req_differs_q;
  logic beat_diverged_q;
  logic [1:0] diff_age_q;

  assign diverged = (issue_replay && req_differs) || (commit && skip_load) ||
      (plain_commit && (devstore_i || wfi_i) && log_mem_replay_q_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_due_q      <= 1'b0;
      req_differs_q   <= 1'b0;
      beat_diverged_q <= 1'b0;
      diff_age_q      <= '0;
    end else begin
      diff_age_q <= diff_due_q && diff_age_q != 2'd3 ? diff_age_q + 1'b1 : '0;
      if (diverged) diff_due_q <= 1'b1;
      else if (log_rcv_diff_q_o || rb_q == RB_FLUSH) diff_due_q <= 1'b0;
      if (issue_replay) req_differs_q <= req_differs;
      beat_diverged_q <= plain_commit && (devstore_i || wfi_i) && log_mem_replay_q_o;
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q          <= CORE_NEXT;
      pri_idx_q       <= '0;
      confirmed_idx_q <= '0;
      unconf_q        <= '0;
      visible_q       <= '0;
      open_epoch_q    <= '0;
      open_count_q    <= '0;
      reg_beat_q      <= '0;
      reg_close_q     <= '0;
      read_count_q    <= '0;
      for (int i = 0; i < PROGRAM; i++) program_q[i] <= '0;
    end else begin
      reg_beat_q        <= pri_beat;
      reg_close_q       <= '0;
      reg_close_q.valid <= do_close;
      reg_close_q.epoch <= open_epoch_q;
      reg_close_q.count <= open_count_q + 1'b1;

      // record the kind of a new instruction
      if (core_q == CORE_NEXT && !halted && step_i && new_instr && !at_end
          && (issue_read || commit)) begin
        program_q[pri_idx_q].known   <= 1'b1;
        program_q[pri_idx_q].devload <= devload_i;
        program_q[pri_idx_q].addr    <= addr_i;
        program_q[pri_idx_q].size    <= size_i;
      end

      // a divergence discards the log from this instruction on
      if (diverged) begin
        for (int i = 0; i < PROGRAM; i++) begin
          if (IDX_W'(i) >= pri_idx_q) program_q[i].logged <= 1'b0;
        end
      end
      if (commit && skip_load) program_q[pri_idx_q].devload <= 1'b0;
      if (issue_replay && req_differs) begin
        program_q[pri_idx_q].addr <= req_addr;
        program_q[pri_idx_q].size <= req_size;
      end

      if (data_back) begin
        if (read_latest) begin
          program_q[read_idx_q[0]].done <= 1'b1;
          program_q[read_idx_q[0]].data <= data_i;
        end
        read_idx_q[0] <= read_idx_q[1];
      end
      if (issue_read) begin
        program_q[pri_idx_q].logged <= 1'b1;
        program_q[pri_idx_q].done <= 1'b0;
        read_idx_q[read_count_q-2'(data_back)] <= pri_idx_q;
      end
      read_count_q <= read_count_q + 2'(issue_read) - 2'(data_back);

      unique case (core_q)
        CORE_NEXT: begin
          if (issue_read) core_q <= CORE_WAIT_DATA;
          else if (issue_replay) core_q <= CORE_WAIT_LOG;
        end
        CORE_WAIT_DATA: if (data_back && read_count_q == 2'd1) core_q <= CORE_COMMIT;
        CORE_WAIT_LOG: begin
          if (log_mem_rsp_q_o.valid) core_q <= log_mem_rsp_q_o.miss ? CORE_NEXT : CORE_COMMIT;
        end
        CORE_COMMIT: if (commit) core_q <= CORE_NEXT;
        default: core_q <= CORE_NEXT;
      endcase

      if (commit) begin
        pri_idx_q    <= pri_idx_q + 1'b1;
        open_count_q <= do_close ? '0 : open_count_q + 1'b1;
      end

      if (do_close) begin
        closed_end_q[unconf_q] <= pri_idx_q + 1'b1;
        open_epoch_q <= open_epoch_q + 1'b1;
      end
      if (do_confirm) begin
        confirmed_idx_q <= closed_end_q[0];
        closed_end_q[0] <= closed_end_q[1];
        closed_end_q[1] <= closed_end_q[2];
        if (do_close) closed_end_q[unconf_q-1] <= pri_idx_q + 1'b1;
      end
      unconf_q  <= unconf_q + 2'(do_close) - 2'(do_confirm);
      visible_q <= visible_q + 2'(reg_close_q.valid) - 2'(do_confirm);

      // rollback: restart at the confirmed point, keep the reads in flight; the
      // index is restored with the flush, as the sync controller does
      if (rb_q == RB_FLUSH) begin
        unconf_q     <= '0;
        visible_q    <= '0;
        open_count_q <= '0;
        pri_idx_q    <= confirmed_idx_q;
      end
      if (rb_q == RB_RELEASE) begin
        core_q <= CORE_NEXT;
      end
    end
  end


  // ==========================================================================
  // Strengthening invariants of the induction
  // ==========================================================================
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef logic [PTR_W:0] ptr_t;
  typedef bya_replay_log_pkg::bya_log_entry_t entry_t;

  ptr_t   log_tail;
  ptr_t   log_commit;
  ptr_t   log_free;
  ptr_t   log_end;
  ptr_t   log_fill;
  ptr_t   stored_n;
  ptr_t   consumed_n;
  ptr_t   fetched_n;
  logic   log_armed;
  logic   pend_open;
  logic   pend_valid;
  ptr_t   pend_ptr;
  entry_t pend_entry;
  ptr_t   slots_n;

  assign log_tail   = u_replay_log.tail_q;
  assign log_commit = u_replay_log.commit_q;
  assign log_free   = u_replay_log.free_q;
  assign log_end    = u_replay_log.end_q;
  assign log_fill   = u_replay_log.u_replay.fill_q;
  assign log_armed  = u_replay_log.armed_q;
  assign stored_n   = log_tail - log_free;
  assign consumed_n = log_commit - log_free;
  assign fetched_n  = log_fill - log_commit;
  assign pend_valid = u_replay_log.u_record.pend_valid_q;
  assign pend_open  = pend_valid && !u_replay_log.u_record.pend_done_q;
  assign pend_ptr   = u_replay_log.u_record.pend_ptr_q;
  assign pend_entry = u_replay_log.u_record.pend_entry_q;
  assign slots_n    = ptr_t'(u_replay_log.u_replay.slot_q[0].valid)
                    + ptr_t'(u_replay_log.u_replay.slot_q[1].valid)
                    + ptr_t'(u_replay_log.u_replay.inflight_q && log_armed);

  // Entry at a pointer, the pending read taken from its flops
  function automatic entry_t entry_at(ptr_t ptr);
    if (pend_valid && pend_ptr == ptr) return pend_entry;
    return entry_t'(u_replay_log.u_ram.gen_flops.mem_q[ptr[PTR_W-1:0]][$bits(entry_t)-1:0]);
  endfunction

  function automatic logic entry_open(ptr_t ptr);
    return pend_open && pend_ptr == ptr;
  endfunction

  // The core's state holds until the flush restores the index
  logic core_live;

  assign core_live = rb_q inside {RB_IDLE, RB_HALT, RB_FLUSH};

  // A differing replay request clears the program's log marks a cycle before
  // the unit discards its entries
  logic discard_due;

  assign discard_due = core_live && core_q == CORE_WAIT_LOG
                     && req_differs_q && u_replay_log.u_replay.req_q.valid;

  // Harness bookkeeping
  always_comb begin
    if (rst_ni) begin
      assert (core_q <= CORE_COMMIT);
      assert (rb_q <= RB_RELEASE);
      assert (pri_idx_q <= IDX_W'(PROGRAM));
      assert (confirmed_idx_q <= pri_idx_q);
      assert (read_count_q != 2'd3);
      assert (3'(visible_q) + 3'(reg_close_q.valid) == 3'(unconf_q));
      assert (!reg_close_q.valid || reg_close_q.epoch == open_epoch_q - 1'b1);
      assert (rb_q != RB_FLUSH || !reg_close_q.valid);
      assert (!(rb_q inside {RB_RESTORE, RB_RELEASE}) || unconf_q == '0);
      assert (diff_age_q <= 2'd2);
      assert (!diff_due_q || diff_age_q <= 2'd1);
      assert (!(diff_due_q && diff_age_q == 2'd1) || u_replay_log.diff_q);
      assert (!u_replay_log.diff_q || diff_due_q);
      assert (!(diff_age_q == 2'd2) || !diff_due_q);
      for (int j = 0; j < 3; j++) begin
        if (2'(j) < unconf_q) begin
          assert (closed_end_q[j] <= pri_idx_q);
          assert (closed_end_q[j] > confirmed_idx_q);
          if (j > 0) assert (closed_end_q[j] > closed_end_q[j-1]);
        end
      end
      for (int i = 1; i < PROGRAM; i++) begin
        if (program_q[i].known) assert (program_q[i-1].known);
      end
      for (int i = 0; i < PROGRAM; i++) begin
        if (program_q[i].logged) assert (program_q[i].known && program_q[i].devload);
        if (IDX_W'(i) < pri_idx_q) assert (program_q[i].known);
      end
      if (!at_end && !program_q[pri_idx_q[IDX_W-2:0]].known) begin
        for (int i = 0; i < PROGRAM; i++) assert (!program_q[i].known || IDX_W'(i) < pri_idx_q);
      end
    end
  end

  // Unit flags and pointers
  always_comb begin
    if (rst_ni) begin
      assert (consumed_n <= stored_n);
      assert (stored_n <= ptr_t'(DEPTH));
      assert (u_replay_log.full_q == (stored_n == ptr_t'(DEPTH)));
      assert (u_replay_log.high_water_q
              == (stored_n >= ptr_t'(REPLAY_HIGH_WATER * DEPTH / REPLAY_DEPTH)));
      assert (u_replay_log.irq_mask_q == (stored_n >= ptr_t'(DEPTH - 2)));
      assert (!u_replay_log.u_record.irq_wr_valid_q);
      assert (u_replay_log.u_record.pri_irq_q == '0);
      assert (!u_replay_log.u_replay.wake_valid_q);
      assert (u_replay_log.u_record.mcause_q == '0);
      if (rb_q inside {RB_RESTORE, RB_RELEASE}) begin
        assert (!log_mem_replay_q_o);
        assert (log_commit == log_free);
        assert (log_armed == (log_commit != log_tail));
        assert (pri_idx_q == confirmed_idx_q);
        assert (!u_replay_log.u_replay.req_q.valid);
        assert (!log_mem_rsp_q_o.valid);
      end else begin
        assert (log_mem_replay_q_o == log_armed);
      end
      if (log_armed) begin
        assert (log_end == log_tail);
        assert (log_commit != log_tail);
        assert (fetched_n <= log_tail - log_commit);
        assert (fetched_n == slots_n);
      end else begin
        assert (!u_replay_log.u_replay.slot_q[0].valid);
        assert (!u_replay_log.u_replay.slot_q[1].valid);
        assert (!u_replay_log.u_replay.req_q.valid || rb_q == RB_IDLE);
      end
      assert (!u_replay_log.u_replay.slot_q[1].valid || u_replay_log.u_replay.slot_q[0].valid);
      if (u_replay_log.u_replay.inflight_q) begin
        assert (u_replay_log.u_replay.inflight_ptr_q == log_fill - 1'b1 || !log_armed);
        assert (u_replay_log.u_ram.rdata_o
                == u_replay_log.u_ram.gen_flops.mem_q[u_replay_log.u_replay.inflight_ptr_q[PTR_W-1:0]]
                || !log_armed);
      end
      if (rb_q == RB_IDLE && log_armed && !log_halt_q) begin
        assert (u_replay_log.u_replay.slot_q[0].valid);
      end
    end
  end

  // Lookahead slots hold the entries at commit and commit + 1
  always_comb begin
    if (rst_ni) begin
      for (int k = 0; k < 2; k++) begin
        if (u_replay_log.u_replay.slot_q[k].valid) begin
          assert (u_replay_log.u_replay.slot_q[k].ptr == log_commit + ptr_t'(k));
          assert (u_replay_log.u_replay.slot_q[k].entry.idx == entry_at(log_commit + ptr_t'(k)).idx);
          assert (u_replay_log.u_replay.slot_q[k].entry.kind == bya_replay_log_pkg::KIND_DEVREAD);
          assert (u_replay_log.u_replay.slot_q[k].entry.lines == '0);
          assert (u_replay_log.u_replay.slot_q[k].entry.addr == entry_at(log_commit + ptr_t'(k)).addr);
          assert (u_replay_log.u_replay.slot_q[k].entry.size == entry_at(log_commit + ptr_t'(k)).size);
          assert (u_replay_log.u_replay.slot_q[k].idx_m1
                  == u_replay_log.u_replay.slot_q[k].entry.idx - 1'b1);
          assert (u_replay_log.u_replay.slot_q[k].pending == entry_open(log_commit + ptr_t'(k)));
          if (!u_replay_log.u_replay.slot_q[k].pending) begin
            assert (u_replay_log.u_replay.slot_q[k].entry.data
                    == entry_at(log_commit + ptr_t'(k)).data);
            assert (!u_replay_log.u_replay.slot_q[k].entry.err);
          end
        end
      end
      assert (!u_replay_log.u_replay.slot_q[1].answered);
      if (!core_live) begin
        assert (!u_replay_log.u_replay.slot_q[0].answered);
      end else if (u_replay_log.u_replay.slot_q[0].answered) begin
        assert (u_replay_log.u_replay.slot_q[0].valid);
        assert (u_replay_log.u_replay.slot_q[0].entry.idx == 32'(pri_idx_q));
        assert (core_q == CORE_COMMIT || (core_q == CORE_WAIT_LOG && log_mem_rsp_q_o.valid
                                          && !log_mem_rsp_q_o.miss));
      end else if (rb_q == RB_IDLE) begin
        assert (core_q != CORE_COMMIT || !log_armed);
        assert (!(core_q == CORE_WAIT_LOG && log_mem_rsp_q_o.valid && !log_mem_rsp_q_o.miss));
      end
    end
  end

  // Log against the program: device reads in rising index order from the
  // confirmed point, each with its first run's request and data
  always_comb begin
    if (rst_ni) begin
      for (int k = 0; k < DEPTH; k++) begin
        automatic ptr_t   ptr;
        automatic entry_t entry;
        ptr   = log_free + ptr_t'(k);
        entry = entry_at(ptr);
        if (ptr_t'(k) < stored_n) begin
          assert (entry.kind == bya_replay_log_pkg::KIND_DEVREAD);
          assert (entry.lines == '0);
          assert (entry.idx < 32'(PROGRAM));
          assert (entry.idx >= 32'(confirmed_idx_q));
          if (ptr_t'(k) < consumed_n) assert (entry.idx < 32'(pri_idx_q));
          else assert (entry.idx >= 32'(pri_idx_q));
          if (ptr_t'(k) < consumed_n || !discard_due) begin
            assert (program_q[entry.idx[IDX_W-2:0]].logged);
            assert (program_q[entry.idx[IDX_W-2:0]].addr == entry.addr);
            assert (program_q[entry.idx[IDX_W-2:0]].size == entry.size);
          end
          assert (!entry.err);
          if (!entry_open(ptr)) begin
            assert (program_q[entry.idx[IDX_W-2:0]].done);
            assert (program_q[entry.idx[IDX_W-2:0]].data == entry.data);
          end
          if (ptr_t'(k + 1) < stored_n) begin
            assert (entry_at(ptr + 1'b1).idx > entry.idx);
          end
          for (int j = 0; j < 3; j++) begin
            if (2'(j) < visible_q) begin
              if (ptr_t'(k) < ptr_t'(u_replay_log.bound_q[open_epoch_q - unconf_q + 2'(j)] - log_free)) begin
                assert (entry.idx < 32'(closed_end_q[j]));
              end else begin
                assert (entry.idx >= 32'(closed_end_q[j]));
              end
            end
          end
        end
      end
      for (int j = 0; j < 3; j++) begin
        if (2'(j) < visible_q) begin
          assert (ptr_t'(u_replay_log.bound_q[open_epoch_q - unconf_q + 2'(j)] - log_free) <= consumed_n);
        end
      end
      for (int i = 0; i < PROGRAM; i++) begin
        if (IDX_W'(i) >= confirmed_idx_q && (IDX_W'(i) < pri_idx_q || !discard_due)) begin
          automatic logic has_entry;
          has_entry = 1'b0;
          for (int k = 0; k < DEPTH; k++) begin
            if (ptr_t'(k) < stored_n && entry_at(log_free + ptr_t'(k)).idx == 32'(i)) has_entry = 1'b1;
          end
          assert (program_q[i].logged == has_entry);
          if (((stored_n != '0 && 32'(i) < entry_at(log_tail - 1'b1).idx) || IDX_W'(i) < pri_idx_q)
              && program_q[i].devload) begin
            assert (program_q[i].logged);
          end
        end
      end
      if (pend_valid) assert (ptr_t'(pend_ptr - log_free) < stored_n);
      if (pend_open) assert (ptr_t'(pend_ptr - log_free) >= consumed_n);
    end
  end

  // Reads on the bus against the pending read and the discarded ones
  logic [31:0] orphan_count;

  assign orphan_count = 32'(u_replay_log.u_record.orphan_q);

  always_comb begin
    if (rst_ni) begin
      assert (32'(read_count_q) == orphan_count + 32'(pend_open));
      if (pend_open) begin
        assert (read_idx_q[read_count_q - 2'd1] == IDX_W'(pend_entry.idx));
        assert (!program_q[pend_entry.idx[IDX_W-2:0]].done);
      end
      if (pend_valid) assert (pend_ptr == log_tail - 1'b1 || log_armed);
      // a discarded read is of an instruction no longer logged, or of one
      // read again behind it
      if (orphan_count != '0) begin
        assert (!program_q[read_idx_q[0][IDX_W-2:0]].logged
                || (read_count_q == 2'd2 && read_idx_q[1] == read_idx_q[0]));
        assert (read_idx_q[0] < IDX_W'(PROGRAM));
      end
      if (orphan_count == 32'd2) begin
        assert (!program_q[read_idx_q[1][IDX_W-2:0]].logged);
        assert (read_idx_q[1] < IDX_W'(PROGRAM));
      end
    end
  end

  // Core state against the log, until the flush restores the index
  always_comb begin
    if (rst_ni && core_live) begin
      if (core_q == CORE_WAIT_DATA) begin
        assert (pend_valid && pend_entry.idx == 32'(pri_idx_q));
        assert (current.logged);
        assert (!log_armed);
        assert (ptr_t'(log_tail - log_commit) == ptr_t'(1));
        if (!pend_open) assert (read_count_q == '0 || orphan_count == 32'(read_count_q));
      end
      if (core_q == CORE_WAIT_LOG) begin
        assert (current.known && current.devload);
        assert (req_differs_q == !current.logged);
        assert (u_replay_log.u_replay.req_q.valid || log_mem_rsp_q_o.valid);
        assert (!(u_replay_log.u_replay.req_q.valid && log_mem_rsp_q_o.valid));
        if (u_replay_log.u_replay.req_q.valid) begin
          assert (u_replay_log.u_replay.req_q.idx == 32'(pri_idx_q));
          assert (u_replay_log.u_replay.req_q.addr == current.addr);
          assert (u_replay_log.u_replay.req_q.size == current.size);
          assert (!diff_due_q || req_differs_q);
        end
        if (current.logged) assert (log_armed);
        if (u_replay_log.u_replay.req_q.valid && (current.logged || discard_due)) begin
          assert (log_armed);
          assert (u_replay_log.u_replay.slot_q[0].valid);
          assert (u_replay_log.u_replay.slot_q[0].entry.idx == 32'(pri_idx_q));
        end
        if (discard_due) begin
          assert (rb_q inside {RB_IDLE, RB_HALT});
          assert (u_replay_log.u_replay.slot_q[0].entry.addr != current.addr
                  || u_replay_log.u_replay.slot_q[0].entry.size != current.size);
        end
      end else begin
        assert (!u_replay_log.u_replay.req_q.valid);
      end
      if (core_q == CORE_COMMIT) begin
        assert (current.logged && current.done && current.known && current.devload);
        if (!log_armed) assert (ptr_t'(log_tail - log_commit) == ptr_t'(1));
      end
      if (core_q == CORE_NEXT && !log_armed) assert (log_tail == log_commit);
      if (log_armed) assert (entry_at(log_commit).idx >= 32'(pri_idx_q));
      if (rb_q == RB_IDLE && core_q == CORE_NEXT && !at_end && current.known
          && current.devload) begin
        assert (current.logged == log_armed);
      end
      if (!at_end && !current.known) assert (!(log_armed && rb_q == RB_IDLE));
      assert (wait_q == '0);
      assert (!u_replay_log.u_replay.fresh_q || !u_replay_log.u_replay.slot_q[0].valid
              || u_replay_log.u_replay.slot_q[0].entry.idx >= 32'(pri_idx_q));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic replay_due;
  logic read_due;

  // The log must be in replay exactly while recorded loads remain
  assign replay_due = core_q == CORE_NEXT && rb_q == RB_IDLE && kind_load && recorded
                    && !log_mem_replay_q_o;
  assign read_due   = core_q == CORE_NEXT && rb_q == RB_IDLE && kind_load && !recorded
                    && log_mem_replay_q_o && !at_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (!(replay_due || read_due)) wait_q <= '0;
    else if (wait_q != BOUND_W'(WAIT_BOUND)) wait_q <= wait_q + 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      // replayed data is the data first read, once per request, for the same load only
      assert (!log_mem_rsp_q_o.valid || core_q == CORE_WAIT_LOG);
      assert (!(log_mem_rsp_q_o.valid && !log_mem_rsp_q_o.miss && core_q == CORE_WAIT_LOG)
              || (!req_differs_q && current.done && log_mem_rsp_q_o.data == current.data
                  && !log_mem_rsp_q_o.err));
      // a differing request is answered with a miss that ends replay
      assert (!(log_mem_rsp_q_o.valid && core_q == CORE_WAIT_LOG) || log_mem_rsp_q_o.miss == req_differs_q);
      assert (!(log_mem_rsp_q_o.valid && log_mem_rsp_q_o.miss) || !log_mem_replay_q_o);
      // a difference is reported once per divergence
      assert (!log_rcv_diff_q_o || diff_due_q);
      assert (!(diff_due_q && diff_age_q == 2'd2));
      assert (wait_q != BOUND_W'(WAIT_BOUND));
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (log_mem_rsp_q_o.valid && !log_mem_rsp_q_o.miss && core_q == CORE_WAIT_LOG);
      cover (log_mem_rsp_q_o.valid && core_q == CORE_WAIT_LOG && rollback_i);
      cover (data_back && rb_q == RB_RESTORE);
      cover (log_mem_rsp_q_o.valid && log_mem_rsp_q_o.miss);
      cover (log_rcv_diff_q_o && !req_differs_q);
      cover (issue_read && read_count_q == 2'd1);
      cover (log_rcv_diff_q_o && beat_diverged_q);
    end
  end

endmodule

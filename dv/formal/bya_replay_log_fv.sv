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

// ============================================================================
// bya_pkg.sv : shared types and constants of the lockstep checker
// ============================================================================

package bya_pkg;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned XLEN = 32;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned SIZE_W = 2;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned SIG_W = 64;
  localparam int unsigned EPOCH_ID_W = 2;
  localparam int unsigned ICOUNT_W = 17;
  localparam int unsigned INSTR_IDX_W = 32;
  localparam int unsigned DELAY_W = 6;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned WINDOW_W = 32;
  localparam int unsigned WDOG_W = 20;
  localparam int unsigned CYCLE_W = 64;
  localparam int unsigned APB_ADDR_W = 12;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned IMAGE_WORDS = 84;
  localparam int unsigned IMAGE_IDX_W = 7;
  localparam int unsigned ECC_W = 7;
  localparam int unsigned CODE_W = XLEN + ECC_W;
  localparam int unsigned MAX_UNCONFIRMED = 3;
  localparam int unsigned SYNC_FIFO_DEPTH = MAX_UNCONFIRMED;
  localparam int unsigned STAGGER_DEPTH = 32;
  localparam int unsigned STORE_FIFO_DEPTH = 64;
  localparam int unsigned STORE_HIGH_WATER = 48;
  localparam int unsigned EPOCH_STORE_LIMIT = 8;
  localparam int unsigned REPLAY_DEPTH = 256;
  localparam int unsigned REPLAY_HIGH_WATER = 192;
  localparam int unsigned READ_OUTSTANDING = 8;
  localparam int unsigned WRITE_OUTSTANDING = 8;
  localparam int unsigned CHECKER_MARGIN = 8;
  localparam int unsigned DEVREQ_MARGIN = 16;
  localparam int unsigned SAFE_STATE_BOUND = 8;
  localparam int unsigned RESTORE_BOUND = 128;

  // ==========================================================================
  // Parameter ranges and reset values
  // ==========================================================================
  localparam int unsigned DELAY_MIN = 1;
  localparam int unsigned DELAY_MAX = STAGGER_DEPTH;
  localparam int unsigned INTERVAL_MIN = 16;
  localparam int unsigned INTERVAL_MAX = 65536;
  localparam int unsigned WATCHDOG_MIN = 64;

  localparam logic [DELAY_W-1:0] DELAY_RESET = DELAY_W'(8);
  localparam logic [ICOUNT_W-1:0] INTERVAL_RESET = ICOUNT_W'(256);
  localparam logic [ADDR_W-1:0] DEV_BASE_RESET = 32'h4000_0000;
  localparam logic [ADDR_W-1:0] DEV_MASK_RESET = 32'hF000_0000;
  localparam logic [ADDR_W-1:0] ACT_BASE_RESET = 32'h5000_0000;
  localparam logic [ADDR_W-1:0] ACT_MASK_RESET = 32'hFFFF_0000;
  localparam logic [RETRY_W-1:0] RETRY_BUDGET_RESET = RETRY_W'(3);
  localparam logic [WINDOW_W-1:0] RETRY_WINDOW_RESET = 32'd1_000_000;
  localparam logic [WDOG_W-1:0] WATCHDOG_RESET = WDOG_W'(4096);
  localparam logic SPEC_EN_RESET = 1'b0;
  localparam logic [ADDR_W-1:0] SPEC_BASE_RESET = 32'h0000_0000;
  localparam logic [ADDR_W-1:0] SPEC_MASK_RESET = 32'h0000_0000;

  localparam logic [XLEN-1:0] RESET_PC = 32'h8000_0000;
  localparam logic [XLEN-1:0] MISA_RESET = 32'h4000_1120;

  // ==========================================================================
  // Image word indices
  // ==========================================================================
  // Index 0 holds the PC because x0 is never written.
  localparam logic [IMAGE_IDX_W-1:0] IMG_PC = 7'd0;
  localparam logic [IMAGE_IDX_W-1:0] IMG_X_BASE = 7'd0;
  localparam logic [IMAGE_IDX_W-1:0] IMG_F_BASE = 7'd32;
  localparam logic [IMAGE_IDX_W-1:0] IMG_FCSR = 7'd64;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MSTATUS = 7'd65;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MSTATUSH = 7'd66;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MISA = 7'd67;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MIE = 7'd68;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MTVEC = 7'd69;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MCOUNTEN = 7'd70;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MCOUNTINH = 7'd71;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MSCRATCH = 7'd72;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MEPC = 7'd73;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MCAUSE = 7'd74;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MTVAL = 7'd75;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MIP = 7'd76;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MENVCFG = 7'd77;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MENVCFGH = 7'd78;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MSECCFG = 7'd79;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MSECCFGH = 7'd80;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MTINST = 7'd81;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MTVAL2 = 7'd82;
  localparam logic [IMAGE_IDX_W-1:0] IMG_MCONFIGPTR = 7'd83;

  // ==========================================================================
  // Lockstep port
  // ==========================================================================
  // Inputs of one core, delayed as a whole by the stagger line
  typedef struct packed {
    logic              halt;
    logic [IRQ_W-1:0]  irq;
    logic              fetch_ready;
    logic              fetch_rsp_valid;
    logic              fetch_rsp_err;
    logic [DATA_W-1:0] fetch_rsp_data;
    logic              data_ready;
    logic              data_rsp_valid;
    logic              data_rsp_err;
    logic [DATA_W-1:0] data_rsp_data;
  } bya_core_in_t;

  localparam int unsigned CORE_IN_W = $bits(bya_core_in_t);

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
  } bya_fetch_req_t;

  typedef struct packed {
    logic              valid;
    logic              write;
    logic [SIZE_W-1:0] size;
    logic [ADDR_W-1:0] addr;
  } bya_data_req_t;

  // One commit beat; the memory fields and the flags sit on the last beat
  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic                   trap;
    logic                   interrupt;
    logic                   wfi;
    logic [XLEN-1:0]        pc;
    logic [XLEN-1:0]        next_pc;
    logic                   rd_valid;
    logic [IMAGE_IDX_W-1:0] rd_index;
    logic [XLEN-1:0]        rd_value;
    logic                   mem_valid;
    logic                   mem_write;
    logic [SIZE_W-1:0]      mem_size;
    logic [ADDR_W-1:0]      mem_addr;
    logic [DATA_W-1:0]      mem_wdata;
    logic [STRB_W-1:0]      mem_wstrb;
  } bya_commit_beat_t;

  localparam int unsigned COMMIT_BEAT_W = $bits(bya_commit_beat_t);

  localparam int unsigned DATA_REQ_W = $bits(bya_data_req_t);

  // One signature word per commit beat, with the requests folded since the last beat
  typedef struct packed {
    bya_commit_beat_t      beat;
    logic [DATA_REQ_W-1:0] data_fold;
    logic [ADDR_W-1:0]     fetch_fold;
  } bya_sig_word_t;

  localparam int unsigned SIG_WORD_W = $bits(bya_sig_word_t);

  typedef struct packed {
    logic                   active;
    logic                   write;
    logic [IMAGE_IDX_W-1:0] index;
    logic [XLEN-1:0]        value;
  } bya_restore_t;

  // ==========================================================================
  // Epochs and events
  // ==========================================================================
  typedef logic [EPOCH_ID_W-1:0] bya_epoch_id_t;
  typedef logic [ICOUNT_W-1:0] bya_icount_t;
  typedef logic [INSTR_IDX_W-1:0] bya_instr_idx_t;
  typedef logic [SIG_W-1:0] bya_sig_t;

  // Epoch close, aligned with the beat it follows
  typedef struct packed {
    logic          valid;
    bya_epoch_id_t epoch;
    bya_icount_t   count;
  } bya_close_t;

  typedef struct packed {
    bya_sig_t      signature;
    bya_icount_t   count;
    bya_epoch_id_t epoch;
  } bya_sync_entry_t;

  typedef struct packed {
    logic          valid;
    bya_epoch_id_t epoch;
  } bya_epoch_event_t;

  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_MISMATCH      = 4'd1,
    CAUSE_TIMEOUT       = 4'd2,
    CAUSE_WATCHDOG      = 4'd3,
    CAUSE_CHECKER_AHEAD = 4'd4,
    CAUSE_DEVREQ        = 4'd5,
    CAUSE_REPLAY        = 4'd6,
    CAUSE_ECC           = 4'd7,
    CAUSE_BUDGET        = 4'd8
  } bya_cause_e;

  typedef struct packed {
    logic       valid;
    bya_cause_e cause;
    bya_sig_t   pri_sig;
    bya_sig_t   chk_sig;
  } bya_fault_t;

  // Oldest unconfirmed epoch, the restart point of a rollback
  typedef struct packed {
    bya_epoch_id_t   epoch;
    bya_instr_idx_t  start_idx;
    logic [XLEN-1:0] start_pc;
  } bya_epoch_info_t;

  // ==========================================================================
  // Run-time parameters
  // ==========================================================================
  typedef struct packed {
    logic [DELAY_W-1:0]  delay;
    logic [ICOUNT_W-1:0] interval;
    logic [ADDR_W-1:0]   dev_base;
    logic [ADDR_W-1:0]   dev_mask;
    logic [ADDR_W-1:0]   act_base;
    logic [ADDR_W-1:0]   act_mask;
    logic [RETRY_W-1:0]  retry_budget;
    logic [WINDOW_W-1:0] retry_window;
    logic [WDOG_W-1:0]   watchdog;
    logic                spec_en;
    logic [ADDR_W-1:0]   spec_base;
    logic [ADDR_W-1:0]   spec_mask;
  } bya_cfg_t;

  localparam bya_cfg_t CFG_RESET = '{
      delay: DELAY_RESET,
      interval: INTERVAL_RESET,
      dev_base: DEV_BASE_RESET,
      dev_mask: DEV_MASK_RESET,
      act_base: ACT_BASE_RESET,
      act_mask: ACT_MASK_RESET,
      retry_budget: RETRY_BUDGET_RESET,
      retry_window: RETRY_WINDOW_RESET,
      watchdog: WATCHDOG_RESET,
      spec_en: SPEC_EN_RESET,
      spec_base: SPEC_BASE_RESET,
      spec_mask: SPEC_MASK_RESET
  };

  // ECC error injection, applied once when the sequencer reads the word
  typedef struct packed {
    logic                   armed;
    logic                   double_bit;
    logic [IMAGE_IDX_W-1:0] index;
    logic [5:0]             bit_a;
    logic [5:0]             bit_b;
  } bya_ecc_inject_t;

  // ==========================================================================
  // Unit status and control
  // ==========================================================================
  // Memory path toward the sync controller and registers
  typedef struct packed {
    logic                                  request_held;
    logic                                  store_wait;
    logic                                  devload_wait_unconf;
    logic                                  devload_wait_log;
    logic                                  devload_wait_confirm;
    logic                                  device_busy;
    logic                                  high_water;
    logic                                  owed;
    logic [$clog2(STORE_FIFO_DEPTH+1)-1:0] count;
  } bya_mem_status_t;

  // Device read toward the replay log
  typedef struct packed {
    logic              valid;
    logic [SIZE_W-1:0] size;
    logic [ADDR_W-1:0] addr;
    bya_instr_idx_t    idx;
  } bya_devread_alloc_t;

  typedef struct packed {
    logic              valid;
    logic              err;
    logic [DATA_W-1:0] data;
  } bya_devread_done_t;

  // Replayed device load answer toward the memory path; a miss ends replay
  // and leaves the load to be issued as in normal operation
  typedef struct packed {
    logic              valid;
    logic              miss;
    logic              err;
    logic [DATA_W-1:0] data;
  } bya_replay_rsp_t;

  // Rollback control from the recovery manager
  typedef struct packed {
    logic hold_confirm;
    logic halt_both;
    logic flush;
    logic restore_start;
    logic preload;
    logic release_cores;
    logic recovery;
    logic safe_state;
  } bya_rollback_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic in_region(logic [ADDR_W-1:0] addr, logic [ADDR_W-1:0] base,
                                     logic [ADDR_W-1:0] mask);
    return (addr & mask) == base;
  endfunction

  function automatic logic in_spec_window(logic [ADDR_W-1:0] addr, logic enable,
                                          logic [ADDR_W-1:0] base, logic [ADDR_W-1:0] mask);
    return enable && in_region(addr, base, mask);
  endfunction

  // Device and actuator regions are both device class. Only the region fields
  // of the configuration are read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic device_class(logic [ADDR_W-1:0] addr, bya_cfg_t cfg);
    return in_region(addr, cfg.dev_base, cfg.dev_mask) ||
        in_region(addr, cfg.act_base, cfg.act_mask);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage

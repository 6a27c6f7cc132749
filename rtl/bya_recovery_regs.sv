// ============================================================================
// bya_recovery_regs.sv : APB register block, counters and fault record
// ============================================================================

module bya_recovery_regs
  import bya_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             apb_psel_i,
    input  logic                             apb_penable_i,
    input  logic                             apb_pwrite_i,
    input  logic            [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic            [    DATA_W-1:0] apb_pwdata_i,
    input  logic            [    STRB_W-1:0] apb_pstrb_i,
    output logic            [    DATA_W-1:0] apb_prdata_o,
    output logic                             apb_pready_o,
    output logic                             apb_pslverr_o,
    input  logic                             seq_regs_safe_state_q_i,
    input  logic                             seq_regs_recovery_q_i,
    input  bya_fault_t                       seq_regs_fault_d_i,
    input  logic                             seq_regs_rollback_d_i,
    input  logic                             sig_rcv_confirm_q_i,
    input  bya_epoch_info_t                  sync_rcv_oldest_q_i,
    input  logic                             sync_rcv_apply_load_d_i,
    input  logic                             sync_rcv_idle_q_i,
    input  logic            [           1:0] sync_rcv_unconfirmed_q_i,
    input  logic                             sync_rcv_stall_q_i,
    input  logic                             mem_rcv_werr_q_i,
    input  logic            [    ADDR_W-1:0] mem_rcv_werr_addr_q_i,
    input  logic                             log_rcv_replay_q_i,
    input  logic                             log_rcv_diff_q_i,
    input  logic                             ckpt_rcv_ecc_corrected_q_i,
    input  logic                             ckpt_rcv_inject_done_q_i,
    output bya_cfg_t                         rcv_all_cfg_q_o,
    output logic                             rcv_sync_apply_req_q_o,
    output bya_ecc_inject_t                  rcv_ckpt_inject_q_o
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_VERSION = 12'h004;
  localparam reg_addr_t REG_CTRL = 12'h008;
  localparam reg_addr_t REG_STATUS = 12'h00C;
  localparam reg_addr_t REG_DELAY = 12'h010;
  localparam reg_addr_t REG_INTERVAL = 12'h014;
  localparam reg_addr_t REG_DEV_BASE = 12'h018;
  localparam reg_addr_t REG_DEV_MASK = 12'h01C;
  localparam reg_addr_t REG_ACT_BASE = 12'h020;
  localparam reg_addr_t REG_ACT_MASK = 12'h024;
  localparam reg_addr_t REG_RETRY_BUDGET = 12'h028;
  localparam reg_addr_t REG_RETRY_WINDOW = 12'h02C;
  localparam reg_addr_t REG_WATCHDOG = 12'h030;
  localparam reg_addr_t REG_ECC_INJECT = 12'h034;
  localparam reg_addr_t REG_SPEC_BASE = 12'h038;
  localparam reg_addr_t REG_SPEC_MASK = 12'h03C;
  localparam reg_addr_t REG_ACTIVE_DELAY = 12'h050;
  localparam reg_addr_t REG_ACTIVE_INTERVAL = 12'h054;
  localparam reg_addr_t REG_ACTIVE_DEV_BASE = 12'h058;
  localparam reg_addr_t REG_ACTIVE_DEV_MASK = 12'h05C;
  localparam reg_addr_t REG_ACTIVE_ACT_BASE = 12'h060;
  localparam reg_addr_t REG_ACTIVE_ACT_MASK = 12'h064;
  localparam reg_addr_t REG_ACTIVE_BUDGET = 12'h068;
  localparam reg_addr_t REG_ACTIVE_WINDOW = 12'h06C;
  localparam reg_addr_t REG_ACTIVE_WATCHDOG = 12'h070;
  localparam reg_addr_t REG_ACTIVE_SPEC_BASE = 12'h078;
  localparam reg_addr_t REG_ACTIVE_SPEC_MASK = 12'h07C;
  localparam reg_addr_t REG_FAULT_CAUSE = 12'h080;
  localparam reg_addr_t REG_FAULT_INSTR_IDX = 12'h084;
  localparam reg_addr_t REG_FAULT_PC = 12'h088;
  localparam reg_addr_t REG_FAULT_PRI_SIG_LO = 12'h08C;
  localparam reg_addr_t REG_FAULT_PRI_SIG_HI = 12'h090;
  localparam reg_addr_t REG_FAULT_CHK_SIG_LO = 12'h094;
  localparam reg_addr_t REG_FAULT_CHK_SIG_HI = 12'h098;
  localparam reg_addr_t REG_FAULT_CYCLE_LO = 12'h09C;
  localparam reg_addr_t REG_FAULT_CYCLE_HI = 12'h0A0;
  localparam reg_addr_t REG_WERR_ADDR = 12'h0A4;
  localparam reg_addr_t REG_CYCLES_LO = 12'h0C0;
  localparam reg_addr_t REG_CYCLES_HI = 12'h0C4;
  localparam reg_addr_t REG_STALL_CYCLES = 12'h0C8;
  localparam reg_addr_t REG_CONFIRMED_EPOCHS = 12'h0CC;
  localparam reg_addr_t REG_ROLLBACKS = 12'h0D0;
  localparam reg_addr_t REG_ECC_CORRECTED = 12'h0D4;
  localparam reg_addr_t REG_REPLAY_DIFFS = 12'h0D8;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4259_4443;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Control bits
  localparam int unsigned CTRL_APPLY = 0;
  localparam int unsigned CTRL_CLR_FAULT = 1;
  localparam int unsigned CTRL_CLR_COUNTERS = 2;
  localparam int unsigned CTRL_CLR_WERR = 3;
  localparam int unsigned CTRL_W = CTRL_CLR_WERR + 1;

  // Parameter ranges
  localparam logic [DATA_W-1:0] WATCHDOG_MAX = DATA_W'({WDOG_W{1'b1}});
  localparam logic [DATA_W-1:0] BUDGET_MAX = DATA_W'({RETRY_W{1'b1}});
  localparam logic [DATA_W-1:0] INDEX_MAX = IMAGE_WORDS - 1;
  localparam logic [DATA_W-1:0] CODE_BIT_MAX = CODE_W - 1;

  // ==========================================================================
  // State
  // ==========================================================================
  bya_cfg_t                      shadow_q;
  bya_cfg_t                      active_q;
  logic                          apply_req_q;
  bya_ecc_inject_t               inject_q;

  logic                          fault_valid_q;
  bya_cause_e                    fault_cause_q;
  bya_epoch_id_t                 fault_epoch_q;
  bya_instr_idx_t                fault_idx_q;
  logic            [   XLEN-1:0] fault_pc_q;
  bya_sig_t                      fault_pri_sig_q;
  bya_sig_t                      fault_chk_sig_q;
  logic            [CYCLE_W-1:0] fault_cycle_q;

  logic                          werr_valid_q;
  logic            [ ADDR_W-1:0] werr_addr_q;

  logic            [CYCLE_W-1:0] cycles_q;
  logic            [ DATA_W-1:0] cycles_hi_q;
  logic            [ DATA_W-1:0] stall_cycles_q;
  logic            [ DATA_W-1:0] confirmed_q;
  logic            [ DATA_W-1:0] rollbacks_q;
  logic            [ DATA_W-1:0] ecc_corrected_q;
  logic            [ DATA_W-1:0] replay_diffs_q;
  logic                          replay_diff_seen_q;

  // ==========================================================================
  // APB phases
  // ==========================================================================
  // The access check is registered in the setup phase, where address and write data are
  // already stable. Read data is driven in the access phase from the registers as they are.
  logic                          pready_q;
  logic                          access;
  logic                          capture;
  logic                          err_q;

  assign access  = apb_psel_i & apb_penable_i & pready_q;
  assign capture = apb_psel_i & ~access;

  // ==========================================================================
  // Read decode
  // ==========================================================================
  logic [DATA_W-1:0] status;
  logic [DATA_W-1:0] rdata_d;
  logic              read_hit;

  always_comb begin
    status      = '0;
    status[0]   = seq_regs_safe_state_q_i;
    status[1]   = seq_regs_recovery_q_i;
    status[2]   = log_rcv_replay_q_i;
    status[3]   = apply_req_q;
    status[4]   = fault_valid_q;
    status[5]   = werr_valid_q;
    status[6]   = sync_rcv_idle_q_i;
    status[7]   = replay_diff_seen_q;
    status[9:8] = sync_rcv_unconfirmed_q_i;
  end

  function automatic logic [DATA_W-1:0] inject_word(bya_ecc_inject_t inject);
    logic [DATA_W-1:0] word;
    word        = '0;
    word[6:0]   = inject.index;
    word[13:8]  = inject.bit_a;
    word[21:16] = inject.bit_b;
    word[24]    = inject.double_bit;
    word[31]    = inject.armed;
    return word;
  endfunction

  // The window base shares its word with the enable bit
  logic [DATA_W-1:0] spec_base_shadow;
  logic [DATA_W-1:0] spec_base_active;

  assign spec_base_shadow = {shadow_q.spec_base[ADDR_W-1:2], 1'b0, shadow_q.spec_en};
  assign spec_base_active = {active_q.spec_base[ADDR_W-1:2], 1'b0, active_q.spec_en};

  always_comb begin
    rdata_d  = '0;
    read_hit = 1'b1;
    case (apb_paddr_i)
      REG_ID:               rdata_d = ID_VALUE;
      REG_VERSION:          rdata_d = VERSION_VALUE;
      REG_CTRL:             rdata_d = '0;
      REG_STATUS:           rdata_d = status;
      REG_DELAY:            rdata_d = DATA_W'(shadow_q.delay);
      REG_INTERVAL:         rdata_d = DATA_W'(shadow_q.interval);
      REG_DEV_BASE:         rdata_d = shadow_q.dev_base;
      REG_DEV_MASK:         rdata_d = shadow_q.dev_mask;
      REG_ACT_BASE:         rdata_d = shadow_q.act_base;
      REG_ACT_MASK:         rdata_d = shadow_q.act_mask;
      REG_RETRY_BUDGET:     rdata_d = DATA_W'(shadow_q.retry_budget);
      REG_RETRY_WINDOW:     rdata_d = shadow_q.retry_window;
      REG_WATCHDOG:         rdata_d = DATA_W'(shadow_q.watchdog);
      REG_ECC_INJECT:       rdata_d = inject_word(inject_q);
      REG_SPEC_BASE:        rdata_d = spec_base_shadow;
      REG_SPEC_MASK:        rdata_d = shadow_q.spec_mask;
      REG_ACTIVE_DELAY:     rdata_d = DATA_W'(active_q.delay);
      REG_ACTIVE_INTERVAL:  rdata_d = DATA_W'(active_q.interval);
      REG_ACTIVE_DEV_BASE:  rdata_d = active_q.dev_base;
      REG_ACTIVE_DEV_MASK:  rdata_d = active_q.dev_mask;
      REG_ACTIVE_ACT_BASE:  rdata_d = active_q.act_base;
      REG_ACTIVE_ACT_MASK:  rdata_d = active_q.act_mask;
      REG_ACTIVE_BUDGET:    rdata_d = DATA_W'(active_q.retry_budget);
      REG_ACTIVE_WINDOW:    rdata_d = active_q.retry_window;
      REG_ACTIVE_WATCHDOG:  rdata_d = DATA_W'(active_q.watchdog);
      REG_ACTIVE_SPEC_BASE: rdata_d = spec_base_active;
      REG_ACTIVE_SPEC_MASK: rdata_d = active_q.spec_mask;
      REG_FAULT_CAUSE:      rdata_d = {fault_valid_q, 21'd0, fault_epoch_q, 4'd0, fault_cause_q};
      REG_FAULT_INSTR_IDX:  rdata_d = fault_idx_q;
      REG_FAULT_PC:         rdata_d = fault_pc_q;
      REG_FAULT_PRI_SIG_LO: rdata_d = fault_pri_sig_q[31:0];
      REG_FAULT_PRI_SIG_HI: rdata_d = fault_pri_sig_q[63:32];
      REG_FAULT_CHK_SIG_LO: rdata_d = fault_chk_sig_q[31:0];
      REG_FAULT_CHK_SIG_HI: rdata_d = fault_chk_sig_q[63:32];
      REG_FAULT_CYCLE_LO:   rdata_d = fault_cycle_q[31:0];
      REG_FAULT_CYCLE_HI:   rdata_d = fault_cycle_q[63:32];
      REG_WERR_ADDR:        rdata_d = werr_addr_q;
      REG_CYCLES_LO:        rdata_d = cycles_q[31:0];
      REG_CYCLES_HI:        rdata_d = cycles_hi_q;
      REG_STALL_CYCLES:     rdata_d = stall_cycles_q;
      REG_CONFIRMED_EPOCHS: rdata_d = confirmed_q;
      REG_ROLLBACKS:        rdata_d = rollbacks_q;
      REG_ECC_CORRECTED:    rdata_d = ecc_corrected_q;
      REG_REPLAY_DIFFS:     rdata_d = replay_diffs_q;
      default:              read_hit = 1'b0;
    endcase
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  // A region mask is a run of ones from bit 31, and its base has no bit outside the mask.
  // A narrower mask can always be reached by widening the mask, then moving the base.
  function automatic logic mask_ok(logic [ADDR_W-1:0] mask);
    return ~|(mask[ADDR_W-2:0] & ~mask[ADDR_W-1:1]);
  endfunction

  logic [DATA_W-1:0] wdata;
  logic              write_ok;
  logic              err_d;

  assign wdata = apb_pwdata_i;

  always_comb begin
    write_ok = 1'b0;
    case (apb_paddr_i)
      REG_CTRL: write_ok = wdata[DATA_W-1:CTRL_W] == '0;
      REG_DELAY: write_ok = wdata >= DELAY_MIN && wdata <= DELAY_MAX;
      REG_INTERVAL: write_ok = wdata >= INTERVAL_MIN && wdata <= INTERVAL_MAX;
      REG_DEV_BASE: write_ok = (wdata & ~shadow_q.dev_mask) == '0;
      REG_DEV_MASK: write_ok = mask_ok(wdata) && (shadow_q.dev_base & ~wdata) == '0;
      REG_ACT_BASE: write_ok = (wdata & ~shadow_q.act_mask) == '0;
      REG_ACT_MASK: write_ok = mask_ok(wdata) && (shadow_q.act_base & ~wdata) == '0;
      REG_RETRY_BUDGET: write_ok = wdata <= BUDGET_MAX;
      REG_RETRY_WINDOW: write_ok = wdata != '0;
      REG_WATCHDOG: write_ok = wdata >= WATCHDOG_MIN && wdata <= WATCHDOG_MAX;
      REG_ECC_INJECT:
      write_ok = DATA_W'(wdata[6:0]) <= INDEX_MAX &&
          DATA_W'(wdata[13:8]) <= CODE_BIT_MAX && DATA_W'(wdata[21:16]) <= CODE_BIT_MAX;
      REG_SPEC_BASE:
      write_ok = !wdata[1] && (wdata[ADDR_W-1:2] & ~shadow_q.spec_mask[ADDR_W-1:2]) == '0;
      REG_SPEC_MASK:
      write_ok = mask_ok(wdata) && wdata[1:0] == '0 && (shadow_q.spec_base & ~wdata) == '0;
      default: write_ok = 1'b0;
    endcase
  end

  // Partial writes are refused as a whole
  assign err_d = apb_pwrite_i ? !write_ok || apb_pstrb_i != '1 : !read_hit;

  // ==========================================================================
  // Write and read selects
  // ==========================================================================
  // Decoded in the setup phase with the access check, so that the access phase adds a single
  // gate in front of the enables and clears of the wide registers.
  typedef struct packed {
    logic apply;
    logic clr_fault;
    logic clr_counters;
    logic clr_werr;
    logic delay;
    logic interval;
    logic dev_base;
    logic dev_mask;
    logic act_base;
    logic act_mask;
    logic retry_budget;
    logic retry_window;
    logic watchdog;
    logic ecc_inject;
    logic spec_base;
    logic spec_mask;
    logic read_cycles_lo;
  } sel_t;

  logic write_d;
  sel_t sel_d;
  sel_t sel_q;
  sel_t sel;

  assign write_d = apb_pwrite_i & ~err_d;

  always_comb begin
    sel_d                = '0;
    sel_d.apply          = write_d && apb_paddr_i == REG_CTRL && wdata[CTRL_APPLY];
    sel_d.clr_fault      = write_d && apb_paddr_i == REG_CTRL && wdata[CTRL_CLR_FAULT];
    sel_d.clr_counters   = write_d && apb_paddr_i == REG_CTRL && wdata[CTRL_CLR_COUNTERS];
    sel_d.clr_werr       = write_d && apb_paddr_i == REG_CTRL && wdata[CTRL_CLR_WERR];
    sel_d.delay          = write_d && apb_paddr_i == REG_DELAY;
    sel_d.interval       = write_d && apb_paddr_i == REG_INTERVAL;
    sel_d.dev_base       = write_d && apb_paddr_i == REG_DEV_BASE;
    sel_d.dev_mask       = write_d && apb_paddr_i == REG_DEV_MASK;
    sel_d.act_base       = write_d && apb_paddr_i == REG_ACT_BASE;
    sel_d.act_mask       = write_d && apb_paddr_i == REG_ACT_MASK;
    sel_d.retry_budget   = write_d && apb_paddr_i == REG_RETRY_BUDGET;
    sel_d.retry_window   = write_d && apb_paddr_i == REG_RETRY_WINDOW;
    sel_d.watchdog       = write_d && apb_paddr_i == REG_WATCHDOG;
    sel_d.ecc_inject     = write_d && apb_paddr_i == REG_ECC_INJECT;
    sel_d.spec_base      = write_d && apb_paddr_i == REG_SPEC_BASE;
    sel_d.spec_mask      = write_d && apb_paddr_i == REG_SPEC_MASK;
    sel_d.read_cycles_lo = !apb_pwrite_i && apb_paddr_i == REG_CYCLES_LO;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      err_q    <= 1'b0;
      sel_q    <= '0;
    end else begin
      pready_q <= 1'b1;
      if (capture) begin
        err_q <= err_d;
        sel_q <= sel_d;
      end
    end
  end

  assign apb_pready_o = pready_q;
  assign apb_prdata_o = access && !apb_pwrite_i ? rdata_d : '0;
  assign apb_pslverr_o = access & err_q;

  assign sel = access ? sel_q : '0;

  // ==========================================================================
  // Parameters, apply and ECC injection
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q    <= CFG_RESET;
      active_q    <= CFG_RESET;
      apply_req_q <= 1'b0;
      inject_q    <= '0;
    end else begin
      if (sel.delay) begin
        shadow_q.delay <= wdata[DELAY_W-1:0];
      end
      if (sel.interval) begin
        shadow_q.interval <= wdata[ICOUNT_W-1:0];
      end
      if (sel.dev_base) begin
        shadow_q.dev_base <= wdata;
      end
      if (sel.dev_mask) begin
        shadow_q.dev_mask <= wdata;
      end
      if (sel.act_base) begin
        shadow_q.act_base <= wdata;
      end
      if (sel.act_mask) begin
        shadow_q.act_mask <= wdata;
      end
      if (sel.retry_budget) begin
        shadow_q.retry_budget <= wdata[RETRY_W-1:0];
      end
      if (sel.retry_window) begin
        shadow_q.retry_window <= wdata;
      end
      if (sel.watchdog) begin
        shadow_q.watchdog <= wdata[WDOG_W-1:0];
      end
      if (sel.spec_base) begin
        shadow_q.spec_base <= {wdata[ADDR_W-1:2], 2'b00};
        shadow_q.spec_en   <= wdata[0];
      end
      if (sel.spec_mask) begin
        shadow_q.spec_mask <= wdata;
      end

      if (sync_rcv_apply_load_d_i) begin
        active_q    <= shadow_q;
        apply_req_q <= 1'b0;
      end else if (sel.apply) begin
        apply_req_q <= 1'b1;
      end

      if (sel.ecc_inject) begin
        inject_q <= '{
            armed: wdata[31],
            double_bit: wdata[24],
            index: wdata[6:0],
            bit_a: wdata[13:8],
            bit_b: wdata[21:16]
        };
      end else if (ckpt_rcv_inject_done_q_i) begin
        inject_q.armed <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Fault and write error records
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q   <= 1'b0;
      fault_cause_q   <= CAUSE_NONE;
      fault_epoch_q   <= '0;
      fault_idx_q     <= '0;
      fault_pc_q      <= '0;
      fault_pri_sig_q <= '0;
      fault_chk_sig_q <= '0;
      fault_cycle_q   <= '0;
    end else if (seq_regs_fault_d_i.valid && (!fault_valid_q || sel.clr_fault)) begin
      fault_valid_q   <= 1'b1;
      fault_cause_q   <= seq_regs_fault_d_i.cause;
      fault_epoch_q   <= sync_rcv_oldest_q_i.epoch;
      fault_idx_q     <= sync_rcv_oldest_q_i.start_idx;
      fault_pc_q      <= sync_rcv_oldest_q_i.start_pc;
      fault_pri_sig_q <= seq_regs_fault_d_i.pri_sig;
      fault_chk_sig_q <= seq_regs_fault_d_i.chk_sig;
      fault_cycle_q   <= cycles_q;
    end else if (sel.clr_fault) begin
      fault_valid_q   <= 1'b0;
      fault_cause_q   <= CAUSE_NONE;
      fault_epoch_q   <= '0;
      fault_idx_q     <= '0;
      fault_pc_q      <= '0;
      fault_pri_sig_q <= '0;
      fault_chk_sig_q <= '0;
      fault_cycle_q   <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      werr_valid_q <= 1'b0;
      werr_addr_q  <= '0;
    end else if (mem_rcv_werr_q_i && (!werr_valid_q || sel.clr_werr)) begin
      werr_valid_q <= 1'b1;
      werr_addr_q  <= mem_rcv_werr_addr_q_i;
    end else if (sel.clr_werr) begin
      werr_valid_q <= 1'b0;
      werr_addr_q  <= '0;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Reading CYCLES_LO also latches the upper half, so a LO then HI pair never tears
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q        <= '0;
      cycles_hi_q     <= '0;
      stall_cycles_q  <= '0;
      confirmed_q     <= '0;
      rollbacks_q     <= '0;
      ecc_corrected_q <= '0;
    end else if (sel.clr_counters) begin
      cycles_q        <= '0;
      cycles_hi_q     <= '0;
      stall_cycles_q  <= '0;
      confirmed_q     <= '0;
      rollbacks_q     <= '0;
      ecc_corrected_q <= '0;
    end else begin
      cycles_q <= cycles_q + 1'b1;
      if (sel.read_cycles_lo) begin
        cycles_hi_q <= cycles_q[CYCLE_W-1:DATA_W];
      end
      if (sync_rcv_stall_q_i) begin
        stall_cycles_q <= stall_cycles_q + 1'b1;
      end
      if (sig_rcv_confirm_q_i) begin
        confirmed_q <= confirmed_q + 1'b1;
      end
      if (seq_regs_rollback_d_i) begin
        rollbacks_q <= rollbacks_q + 1'b1;
      end
      if (ckpt_rcv_ecc_corrected_q_i) begin
        ecc_corrected_q <= ecc_corrected_q + 1'b1;
      end
    end
  end

  // A difference in the cycle of a clear is kept, so that no replay difference goes uncounted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_diffs_q     <= '0;
      replay_diff_seen_q <= 1'b0;
    end else if (sel.clr_counters) begin
      replay_diffs_q     <= DATA_W'(log_rcv_diff_q_i);
      replay_diff_seen_q <= log_rcv_diff_q_i;
    end else if (log_rcv_diff_q_i) begin
      replay_diffs_q     <= replay_diffs_q + 1'b1;
      replay_diff_seen_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rcv_all_cfg_q_o        = active_q;
  assign rcv_sync_apply_req_q_o = apply_req_q;
  assign rcv_ckpt_inject_q_o    = inject_q;

endmodule

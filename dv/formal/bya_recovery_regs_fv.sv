// ============================================================================
// bya_recovery_regs_fv.sv : proof harness for the recovery register file
// ============================================================================

module bya_recovery_regs_fv
  import bya_pkg::*;
(
    input logic clk_i,

    // APB requester
    input logic                  apb_psel_i,
    input logic                  apb_penable_i,
    input logic                  apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_paddr_i,
    input logic [    DATA_W-1:0] apb_pwdata_i,
    input logic [    STRB_W-1:0] apb_pstrb_i,

    // rest of the block
    input logic                         seq_regs_safe_state_q_i,
    input logic                         seq_regs_recovery_q_i,
    input bya_fault_t                   seq_regs_fault_d_i,
    input logic                         seq_regs_rollback_d_i,
    input logic                         sig_rcv_confirm_q_i,
    input bya_epoch_info_t              sync_rcv_oldest_q_i,
    input logic                         sync_rcv_apply_load_d_i,
    input logic                         sync_rcv_idle_q_i,
    input logic            [       1:0] sync_rcv_unconfirmed_q_i,
    input logic                         sync_rcv_stall_q_i,
    input logic                         mem_rcv_werr_q_i,
    input logic            [ADDR_W-1:0] mem_rcv_werr_addr_q_i,
    input logic                         log_rcv_replay_q_i,
    input logic                         log_rcv_diff_q_i,
    input logic                         ckpt_rcv_ecc_corrected_q_i,
    input logic                         ckpt_rcv_inject_done_q_i
);

  typedef logic [APB_ADDR_W-1:0] offset_t;
  typedef logic [DATA_W-1:0] word_t;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam offset_t ID = 12'h000;
  localparam offset_t VERSION = 12'h004;
  localparam offset_t CTRL = 12'h008;
  localparam offset_t STATUS = 12'h00C;
  localparam offset_t DELAY = 12'h010;
  localparam offset_t INTERVAL = 12'h014;
  localparam offset_t DEV_BASE = 12'h018;
  localparam offset_t DEV_MASK = 12'h01C;
  localparam offset_t ACT_BASE = 12'h020;
  localparam offset_t ACT_MASK = 12'h024;
  localparam offset_t RETRY_BUDGET = 12'h028;
  localparam offset_t RETRY_WINDOW = 12'h02C;
  localparam offset_t WATCHDOG = 12'h030;
  localparam offset_t ECC_INJECT = 12'h034;
  localparam offset_t SPEC_BASE = 12'h038;
  localparam offset_t SPEC_MASK = 12'h03C;
  localparam offset_t ACTIVE_OFFSET = 12'h040;
  localparam offset_t FAULT_CAUSE = 12'h080;
  localparam offset_t FAULT_INSTR_IDX = 12'h084;
  localparam offset_t FAULT_PC = 12'h088;
  localparam offset_t FAULT_PRI_SIG_LO = 12'h08C;
  localparam offset_t FAULT_PRI_SIG_HI = 12'h090;
  localparam offset_t FAULT_CHK_SIG_LO = 12'h094;
  localparam offset_t FAULT_CHK_SIG_HI = 12'h098;
  localparam offset_t FAULT_CYCLE_LO = 12'h09C;
  localparam offset_t FAULT_CYCLE_HI = 12'h0A0;
  localparam offset_t WERR_ADDR = 12'h0A4;
  localparam offset_t CYCLES_LO = 12'h0C0;
  localparam offset_t CYCLES_HI = 12'h0C4;
  localparam offset_t STALL_CYCLES = 12'h0C8;
  localparam offset_t CONFIRMED_EPOCHS = 12'h0CC;
  localparam offset_t ROLLBACKS = 12'h0D0;
  localparam offset_t ECC_CORRECTED = 12'h0D4;
  localparam offset_t REPLAY_DIFFS = 12'h0D8;

  // Shadow registers, DELAY to SPEC_MASK, by word index from DELAY
  localparam int unsigned SHADOWS = 12;
  localparam int unsigned SHADOW_IDX_W = $clog2(SHADOWS);

  localparam word_t SHADOW_RESET[SHADOWS] = '{
      32'd8,
      32'd256,
      32'h4000_0000,
      32'hF000_0000,
      32'h5000_0000,
      32'hFFFF_0000,
      32'd3,
      32'd1_000_000,
      32'd4096,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  localparam word_t SHADOW_FIELDS[SHADOWS] = '{
      32'h0000_003F,
      32'h0001_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_000F,
      32'hFFFF_FFFF,
      32'h000F_FFFF,
      32'h013F_3F7F,
      32'hFFFF_FFFD,
      32'hFFFF_FFFF
  };

  // CTRL and STATUS bits
  localparam int unsigned APPLY = 0;
  localparam int unsigned CLR_FAULT = 1;
  localparam int unsigned CLR_COUNTERS = 2;
  localparam int unsigned CLR_WERR = 3;
  localparam int unsigned ARMED = 31;
  localparam int unsigned APPLY_PENDING = 3;
  localparam int unsigned FAULT_VALID = 4;
  localparam int unsigned WRITE_ERROR = 5;
  localparam int unsigned REPLAY_DIFFERENCE = 7;

  // ==========================================================================
  // Map and range rules
  // ==========================================================================
  function automatic logic is_shadow(offset_t addr);
    return addr[1:0] == 2'b00 && addr >= DELAY && addr <= SPEC_MASK;
  endfunction

  function automatic logic [SHADOW_IDX_W-1:0] shadow_index(offset_t addr);
    return SHADOW_IDX_W'((addr - DELAY) >> 2);
  endfunction

  function automatic logic is_active(offset_t addr);
    return is_shadow(addr - ACTIVE_OFFSET) && addr != ECC_INJECT + ACTIVE_OFFSET;
  endfunction

  function automatic logic is_mapped(offset_t addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr <= SPEC_MASK || is_active(addr)) return 1'b1;
    if (addr >= FAULT_CAUSE && addr <= WERR_ADDR) return 1'b1;
    return addr >= CYCLES_LO && addr <= REPLAY_DIFFS;
  endfunction

  // A run of ones from bit 31 down, then zeros (none at all is legal)
  function automatic logic top_run(word_t mask);
    logic below_zero;
    below_zero = 1'b0;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      if (!mask[i]) below_zero = 1'b1;
      else if (below_zero) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic in_range(offset_t addr, word_t value, word_t shadow[SHADOWS]);
    word_t dev_base;
    word_t dev_mask;
    word_t act_base;
    word_t act_mask;
    word_t spec_base;
    word_t spec_mask;
    dev_base  = shadow[shadow_index(DEV_BASE)];
    dev_mask  = shadow[shadow_index(DEV_MASK)];
    act_base  = shadow[shadow_index(ACT_BASE)];
    act_mask  = shadow[shadow_index(ACT_MASK)];
    spec_base = shadow[shadow_index(SPEC_BASE)] & 32'hFFFF_FFFC;
    spec_mask = shadow[shadow_index(SPEC_MASK)];
    unique case (addr)
      CTRL:         return value[DATA_W-1:CLR_WERR+1] == '0;
      DELAY:        return value >= 32'd1 && value <= 32'd32;
      INTERVAL:     return value >= 32'd16 && value <= 32'd65_536;
      DEV_BASE:     return (value & ~dev_mask) == '0;
      DEV_MASK:     return top_run(value) && (dev_base & ~value) == '0;
      ACT_BASE:     return (value & ~act_mask) == '0;
      ACT_MASK:     return top_run(value) && (act_base & ~value) == '0;
      RETRY_BUDGET: return value <= 32'd15;
      RETRY_WINDOW: return value >= 32'd1;
      WATCHDOG:     return value >= 32'd64 && value <= 32'h000F_FFFF;
      ECC_INJECT:   return value[6:0] <= 7'd83 && value[13:8] <= 6'd38 && value[21:16] <= 6'd38;
      SPEC_BASE:    return !value[1] && (value & ~spec_mask & 32'hFFFF_FFFC) == '0;
      SPEC_MASK:    return top_run(value) && value[1:0] == 2'b00 && (spec_base & ~value) == '0;
      default:      return 1'b0;
    endcase
  endfunction

  // Defined fields of a run-time parameter set, and its register words
  function automatic bya_cfg_t cfg_fields(bya_cfg_t cfg);
    bya_cfg_t fields;
    fields = cfg;
    fields.spec_base[1:0] = 2'b00;
    return fields;
  endfunction

  function automatic bya_cfg_t cfg_of(word_t shadow[SHADOWS]);
    bya_cfg_t cfg;
    cfg.delay        = shadow[0][DELAY_W-1:0];
    cfg.interval     = shadow[1][ICOUNT_W-1:0];
    cfg.dev_base     = shadow[2];
    cfg.dev_mask     = shadow[3];
    cfg.act_base     = shadow[4];
    cfg.act_mask     = shadow[5];
    cfg.retry_budget = shadow[6][RETRY_W-1:0];
    cfg.retry_window = shadow[7];
    cfg.watchdog     = shadow[8][WDOG_W-1:0];
    cfg.spec_en      = shadow[10][0];
    cfg.spec_base    = {shadow[10][31:2], 2'b00};
    cfg.spec_mask    = shadow[11];
    return cfg;
  endfunction

  function automatic word_t active_word(offset_t addr, bya_cfg_t cfg);
    unique case (addr - ACTIVE_OFFSET)
      DELAY:        return DATA_W'(cfg.delay);
      INTERVAL:     return DATA_W'(cfg.interval);
      DEV_BASE:     return cfg.dev_base;
      DEV_MASK:     return cfg.dev_mask;
      ACT_BASE:     return cfg.act_base;
      ACT_MASK:     return cfg.act_mask;
      RETRY_BUDGET: return DATA_W'(cfg.retry_budget);
      RETRY_WINDOW: return cfg.retry_window;
      WATCHDOG:     return DATA_W'(cfg.watchdog);
      SPEC_BASE:    return {cfg.spec_base[31:2], 1'b0, cfg.spec_en};
      default:      return cfg.spec_mask;
    endcase
  endfunction

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic init_q = 1'b1;
  logic rst_ni;
  logic past_q;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) past_q <= 1'b0;
    else past_q <= 1'b1;
  end

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  word_t           apb_prdata_o;
  logic            apb_pready_o;
  logic            apb_pslverr_o;
  bya_cfg_t        rcv_all_cfg_q_o;
  logic            rcv_sync_apply_req_q_o;
  bya_ecc_inject_t rcv_ckpt_inject_q_o;

  bya_recovery_regs u_regs (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .apb_psel_i                (apb_psel_i),
      .apb_penable_i             (apb_penable_i),
      .apb_pwrite_i              (apb_pwrite_i),
      .apb_paddr_i               (apb_paddr_i),
      .apb_pwdata_i              (apb_pwdata_i),
      .apb_pstrb_i               (apb_pstrb_i),
      .apb_prdata_o              (apb_prdata_o),
      .apb_pready_o              (apb_pready_o),
      .apb_pslverr_o             (apb_pslverr_o),
      .seq_regs_safe_state_q_i   (seq_regs_safe_state_q_i),
      .seq_regs_recovery_q_i     (seq_regs_recovery_q_i),
      .seq_regs_fault_d_i        (seq_regs_fault_d_i),
      .seq_regs_rollback_d_i     (seq_regs_rollback_d_i),
      .sig_rcv_confirm_q_i       (sig_rcv_confirm_q_i),
      .sync_rcv_oldest_q_i       (sync_rcv_oldest_q_i),
      .sync_rcv_apply_load_d_i   (sync_rcv_apply_load_d_i),
      .sync_rcv_idle_q_i         (sync_rcv_idle_q_i),
      .sync_rcv_unconfirmed_q_i  (sync_rcv_unconfirmed_q_i),
      .sync_rcv_stall_q_i        (sync_rcv_stall_q_i),
      .mem_rcv_werr_q_i          (mem_rcv_werr_q_i),
      .mem_rcv_werr_addr_q_i     (mem_rcv_werr_addr_q_i),
      .log_rcv_replay_q_i        (log_rcv_replay_q_i),
      .log_rcv_diff_q_i          (log_rcv_diff_q_i),
      .ckpt_rcv_ecc_corrected_q_i(ckpt_rcv_ecc_corrected_q_i),
      .ckpt_rcv_inject_done_q_i  (ckpt_rcv_inject_done_q_i),
      .rcv_all_cfg_q_o           (rcv_all_cfg_q_o),
      .rcv_sync_apply_req_q_o    (rcv_sync_apply_req_q_o),
      .rcv_ckpt_inject_q_o       (rcv_ckpt_inject_q_o)
  );

  // ==========================================================================
  // APB4 requester
  // ==========================================================================
  logic                 setup_q;
  logic                 wait_q;
  logic                 write_q;
  offset_t              addr_q;
  word_t                wdata_q;
  logic    [STRB_W-1:0] strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
      wait_q  <= 1'b0;
    end else begin
      setup_q <= apb_psel_i && !apb_penable_i;
      wait_q  <= apb_psel_i && apb_penable_i && !apb_pready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q <= apb_pwrite_i;
    addr_q  <= apb_paddr_i;
    wdata_q <= apb_pwdata_i;
    strb_q  <= apb_pstrb_i;
  end

  // Setup, then access until ready, then idle or the next setup
  always_comb begin
    if (!rst_ni) assume (!apb_psel_i && !apb_penable_i);
    if (setup_q || wait_q) begin
      assume (apb_psel_i && apb_penable_i);
      assume (apb_pwrite_i == write_q && apb_paddr_i == addr_q && apb_pstrb_i == strb_q);
      assume (!write_q || apb_pwdata_i == wdata_q);
    end else begin
      assume (!apb_penable_i);
    end
    if (apb_psel_i && !apb_pwrite_i) assume (apb_pstrb_i == '0);
  end

  // ==========================================================================
  // Reference: transfers
  // ==========================================================================
  word_t shadow_ref_q[SHADOWS];

  logic  access;
  logic  done;
  logic  legal;
  logic  write_ok;
  logic  refused;
  logic  read;
  logic  ctrl_ok;
  logic  shadow_ok;

  assign access = rst_ni && apb_psel_i && apb_penable_i;
  assign done = access && apb_pready_o;
  assign legal = in_range(apb_paddr_i, apb_pwdata_i, shadow_ref_q);
  assign write_ok = apb_pwrite_i && apb_pstrb_i == '1 && legal;
  assign refused = apb_pwrite_i ? !write_ok : !is_mapped(apb_paddr_i);
  assign read = done && !apb_pwrite_i;
  assign ctrl_ok = done && write_ok && apb_paddr_i == CTRL;
  assign shadow_ok = done && write_ok && is_shadow(apb_paddr_i);

  // ==========================================================================
  // Reference: shadows, apply pending and ARMED
  // ==========================================================================
  // ARMED and apply pending are left open after a cycle in which a write
  // meets the restore's read of the word or the apply load, because neither
  // order is defined
  logic apply_pending_q;
  logic pending_known_q;
  logic armed_q;
  logic armed_known_q;
  logic load;
  logic apply;
  logic inject_write;

  assign load         = sync_rcv_apply_load_d_i;
  assign apply        = ctrl_ok && apb_pwdata_i[APPLY];
  assign inject_write = shadow_ok && apb_paddr_i == ECC_INJECT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_ref_q    <= SHADOW_RESET;
      apply_pending_q <= 1'b0;
      pending_known_q <= 1'b1;
      armed_q         <= 1'b0;
      armed_known_q   <= 1'b1;
    end else begin
      if (shadow_ok) shadow_ref_q[shadow_index(apb_paddr_i)] <= apb_pwdata_i;

      if (apply && load) pending_known_q <= 1'b0;
      else if (apply || load) begin
        apply_pending_q <= apply;
        pending_known_q <= 1'b1;
      end

      if (inject_write && ckpt_rcv_inject_done_q_i) armed_known_q <= 1'b0;
      else if (inject_write || ckpt_rcv_inject_done_q_i) begin
        armed_q       <= inject_write && apb_pwdata_i[ARMED];
        armed_known_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reference: cycle count and CYCLES_HI latch
  // ==========================================================================
  logic                clear_counters;
  logic  [CYCLE_W-1:0] cycles_ref_q;
  word_t               cycles_hi_ref_q;

  assign clear_counters = ctrl_ok && apb_pwdata_i[CLR_COUNTERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_ref_q    <= '0;
      cycles_hi_ref_q <= '0;
    end else if (clear_counters) begin
      cycles_ref_q    <= '0;
      cycles_hi_ref_q <= '0;
    end else begin
      cycles_ref_q <= cycles_ref_q + 1'b1;
      if (read && apb_paddr_i == CYCLES_LO) cycles_hi_ref_q <= cycles_ref_q[CYCLE_W-1:DATA_W];
    end
  end

  // ==========================================================================
  // Previous cycle of the unit's records and counters
  // ==========================================================================
  typedef struct packed {
    logic               valid;
    bya_cause_e         cause;
    bya_epoch_id_t      epoch;
    bya_instr_idx_t     idx;
    logic [XLEN-1:0]    pc;
    bya_sig_t           pri_sig;
    bya_sig_t           chk_sig;
    logic [CYCLE_W-1:0] cycle;
  } fault_record_t;

  typedef struct packed {
    word_t stall;
    word_t confirmed;
    word_t rollbacks;
    word_t ecc_corrected;
    word_t replay_diffs;
  } counters_t;

  fault_record_t              fault;
  counters_t                  counters;
  fault_record_t              fault_q;
  counters_t                  counters_q;
  logic                       werr_valid_q;
  logic          [ADDR_W-1:0] werr_addr_q;
  logic                       diff_seen_q;
  bya_cfg_t                   active_q;
  bya_cfg_t                   shadow_cfg_q;
  logic                       load_q;
  logic                       clear_fault_q;
  logic                       clear_counters_q;
  logic                       clear_werr_q;
  logic                       fault_event_q;
  logic                       werr_event_q;
  logic                       diff_event_q;

  assign fault = '{
          valid: u_regs.fault_valid_q,
          cause: u_regs.fault_cause_q,
          epoch: u_regs.fault_epoch_q,
          idx: u_regs.fault_idx_q,
          pc: u_regs.fault_pc_q,
          pri_sig: u_regs.fault_pri_sig_q,
          chk_sig: u_regs.fault_chk_sig_q,
          cycle: u_regs.fault_cycle_q
      };

  assign counters = '{
          stall: u_regs.stall_cycles_q,
          confirmed: u_regs.confirmed_q,
          rollbacks: u_regs.rollbacks_q,
          ecc_corrected: u_regs.ecc_corrected_q,
          replay_diffs: u_regs.replay_diffs_q
      };

  always_ff @(posedge clk_i) begin
    fault_q          <= fault;
    counters_q       <= counters;
    werr_valid_q     <= u_regs.werr_valid_q;
    werr_addr_q      <= u_regs.werr_addr_q;
    diff_seen_q      <= u_regs.replay_diff_seen_q;
    active_q         <= rcv_all_cfg_q_o;
    shadow_cfg_q     <= cfg_of(shadow_ref_q);
    load_q           <= load;
    clear_fault_q    <= ctrl_ok && apb_pwdata_i[CLR_FAULT];
    clear_counters_q <= clear_counters;
    clear_werr_q     <= ctrl_ok && apb_pwdata_i[CLR_WERR];
    fault_event_q    <= seq_regs_fault_d_i.valid;
    werr_event_q     <= mem_rcv_werr_q_i;
    diff_event_q     <= log_rcv_diff_q_i;
  end

  function automatic logic count_step(word_t value, word_t previous);
    return value == previous || value == previous + 1'b1;
  endfunction

  // ==========================================================================
  // Properties: APB target
  // ==========================================================================
  // Ready rises at the first clock edge after reset ends, so the first cycle
  // out of reset may still show it low
  always_comb begin
    if (!rst_ni) begin
      assert (!apb_pready_o);
    end else begin
      if (past_q) assert (apb_pready_o);
      assert (apb_pslverr_o == (access && refused));
    end
  end

  // ==========================================================================
  // Properties: shadows and active copies
  // ==========================================================================
  always_comb begin
    assert (cfg_fields(u_regs.shadow_q) == cfg_of(shadow_ref_q));
    assert (rcv_ckpt_inject_q_o.index == shadow_ref_q[9][6:0]);
    assert (rcv_ckpt_inject_q_o.bit_a == shadow_ref_q[9][13:8]);
    assert (rcv_ckpt_inject_q_o.bit_b == shadow_ref_q[9][21:16]);
    assert (rcv_ckpt_inject_q_o.double_bit == shadow_ref_q[9][24]);
    if (armed_known_q) assert (rcv_ckpt_inject_q_o.armed == armed_q);
    if (!past_q) begin
      assert (cfg_fields(rcv_all_cfg_q_o) == cfg_of(SHADOW_RESET));
    end else if (load_q) begin
      assert (cfg_fields(rcv_all_cfg_q_o) == shadow_cfg_q);
    end else begin
      assert (rcv_all_cfg_q_o == active_q);
    end
  end

  // ==========================================================================
  // Properties: CTRL actions
  // ==========================================================================
  always_comb begin
    if (pending_known_q) assert (u_regs.apply_req_q == apply_pending_q);
    if (past_q) begin
      // fault record
      if (clear_fault_q) begin
        assert (fault.valid == fault_event_q);
      end else if (fault_q.valid) begin
        assert (fault == fault_q);
      end

      // write error record
      if (clear_werr_q) begin
        assert (u_regs.werr_valid_q == werr_event_q);
      end else if (werr_valid_q) begin
        assert (u_regs.werr_valid_q && u_regs.werr_addr_q == werr_addr_q);
      end

      // counters and the replay difference
      if (clear_counters_q) begin
        assert (counters.stall == '0 && counters.confirmed == '0);
        assert (counters.rollbacks == '0 && counters.ecc_corrected == '0);
        assert (counters.replay_diffs == DATA_W'(diff_event_q));
        assert (u_regs.replay_diff_seen_q == diff_event_q);
      end else begin
        assert (count_step(counters.stall, counters_q.stall));
        assert (count_step(counters.confirmed, counters_q.confirmed));
        assert (count_step(counters.rollbacks, counters_q.rollbacks));
        assert (count_step(counters.ecc_corrected, counters_q.ecc_corrected));
        assert (count_step(counters.replay_diffs, counters_q.replay_diffs));
        assert (!diff_seen_q || u_regs.replay_diff_seen_q);
      end
    end
  end

  // ==========================================================================
  // Properties: read data
  // ==========================================================================
  always_comb begin
    if (read && !refused) begin
      unique case (apb_paddr_i)
        ID:               assert (apb_prdata_o == 32'h4259_4443);
        VERSION:          assert (apb_prdata_o == 32'h0001_0000);
        CTRL:             assert (apb_prdata_o == '0);
        STATUS: begin
          if (pending_known_q) assert (apb_prdata_o[APPLY_PENDING] == apply_pending_q);
          assert (apb_prdata_o[FAULT_VALID] == fault.valid);
          assert (apb_prdata_o[WRITE_ERROR] == u_regs.werr_valid_q);
          assert (apb_prdata_o[REPLAY_DIFFERENCE] == u_regs.replay_diff_seen_q);
        end
        FAULT_CAUSE: begin
          assert (apb_prdata_o[31] == fault.valid);
          assert (apb_prdata_o[9:8] == fault.epoch);
          assert (apb_prdata_o[3:0] == fault.cause);
        end
        FAULT_INSTR_IDX:  assert (apb_prdata_o == fault.idx);
        FAULT_PC:         assert (apb_prdata_o == fault.pc);
        FAULT_PRI_SIG_LO: assert (apb_prdata_o == fault.pri_sig[31:0]);
        FAULT_PRI_SIG_HI: assert (apb_prdata_o == fault.pri_sig[63:32]);
        FAULT_CHK_SIG_LO: assert (apb_prdata_o == fault.chk_sig[31:0]);
        FAULT_CHK_SIG_HI: assert (apb_prdata_o == fault.chk_sig[63:32]);
        FAULT_CYCLE_LO:   assert (apb_prdata_o == fault.cycle[31:0]);
        FAULT_CYCLE_HI:   assert (apb_prdata_o == fault.cycle[63:32]);
        WERR_ADDR:        assert (apb_prdata_o == u_regs.werr_addr_q);
        CYCLES_LO:        assert (apb_prdata_o == cycles_ref_q[DATA_W-1:0]);
        CYCLES_HI:        assert (apb_prdata_o == cycles_hi_ref_q);
        STALL_CYCLES:     assert (apb_prdata_o == counters.stall);
        CONFIRMED_EPOCHS: assert (apb_prdata_o == counters.confirmed);
        ROLLBACKS:        assert (apb_prdata_o == counters.rollbacks);
        ECC_CORRECTED:    assert (apb_prdata_o == counters.ecc_corrected);
        REPLAY_DIFFS:     assert (apb_prdata_o == counters.replay_diffs);
        default: begin
          if (is_shadow(apb_paddr_i)) begin
            automatic word_t fields = SHADOW_FIELDS[shadow_index(apb_paddr_i)];
            automatic word_t expected = shadow_ref_q[shadow_index(apb_paddr_i)];
            if (apb_paddr_i == ECC_INJECT) begin
              fields[ARMED]   = armed_known_q;
              expected[ARMED] = armed_q;
            end
            assert ((apb_prdata_o & fields) == (expected & fields));
          end else if (is_active(apb_paddr_i)) begin
            assert (apb_prdata_o == active_word(apb_paddr_i, rcv_all_cfg_q_o));
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The shadows hold legal values only, and the unit keeps the two low bits
  // of its SPEC_BASE copies clear. The cycle count and its latch are kept by
  // the reference, so the unit's copies are tied to them.
  always_comb begin
    for (int i = 0; i < SHADOWS; i++) begin
      assert (in_range(DELAY + offset_t'(4 * i), shadow_ref_q[i], shadow_ref_q));
    end
    assert (u_regs.shadow_q.spec_base[1:0] == 2'b00);
    assert (rcv_all_cfg_q_o.spec_base[1:0] == 2'b00);
    if (rst_ni) begin
      assert (u_regs.cycles_q == cycles_ref_q);
      assert (u_regs.cycles_hi_q == cycles_hi_ref_q);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  logic delay_written_q;
  logic done_q;
  logic cycles_lo_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_written_q  <= 1'b0;
      done_q           <= 1'b0;
      cycles_lo_read_q <= 1'b0;
    end else begin
      if (shadow_ok && apb_paddr_i == DELAY && apb_pwdata_i != 32'd8) delay_written_q <= 1'b1;
      done_q <= done;
      if (done) cycles_lo_read_q <= read && apb_paddr_i == CYCLES_LO;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (read && apb_paddr_i == DELAY && delay_written_q);
      cover (access && apb_pwrite_i && apb_paddr_i == CTRL && apb_pwdata_i[4] && apb_pslverr_o);
      cover (clear_counters_q && clear_fault_q && clear_werr_q && counters_q.confirmed != '0);
      cover (read && apb_paddr_i == CYCLES_HI && cycles_lo_read_q);
      cover (done_q && apb_psel_i && !apb_penable_i && apb_paddr_i == addr_q);
      cover (shadow_ok && apb_paddr_i == SPEC_MASK && apb_pwdata_i != '0);
      cover (load_q && rcv_all_cfg_q_o.delay != 6'd8);
      cover (pending_known_q && apply_pending_q && setup_q);
    end
  end

endmodule

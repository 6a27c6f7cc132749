// ============================================================================
// bya_tb_pkg.sv : specification constants, memory map and program operations
// ============================================================================

package bya_tb_pkg;
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_data_req_t;

  // ==========================================================================
  // Sizes and formats
  // ==========================================================================
  // Kept apart from the design's package, so that a wrong limit, map, field
  // or reset value in the RTL fails a test instead of moving the expected
  // values with it.
  localparam int unsigned XLEN          = 32;
  localparam int unsigned ADDR_W        = 32;
  localparam int unsigned DATA_W        = 32;
  localparam int unsigned STRB_W        = 4;
  localparam int unsigned SIZE_W        = 2;
  localparam int unsigned IRQ_W         = 3;
  localparam int unsigned APB_ADDR_W    = 12;
  localparam int unsigned DELAY_W       = 6;
  localparam int unsigned ICOUNT_W      = 17;
  localparam int unsigned RETRY_W       = 4;
  localparam int unsigned WDOG_W        = 20;
  localparam int unsigned EPOCH_ID_W    = 2;
  localparam int unsigned SIG_W         = 64;
  localparam int unsigned IMAGE_WORDS   = 84;
  localparam int unsigned IMAGE_IDX_W   = 7;
  localparam int unsigned COMMIT_BEAT_W = 181;
  localparam int unsigned DATA_REQ_W    = 36;
  localparam int unsigned SIG_WORD_W    = 249;

  // ==========================================================================
  // Limits
  // ==========================================================================
  localparam int unsigned RESTORE_BOUND     = 128;
  localparam int unsigned SAFE_STATE_BOUND  = 8;
  localparam int unsigned CHECKER_MARGIN    = 8;
  localparam int unsigned DEVREQ_MARGIN     = 16;
  localparam int unsigned MAX_UNCONFIRMED   = 3;
  localparam int unsigned EPOCH_STORE_LIMIT = 8;
  localparam int unsigned STORE_FIFO_DEPTH  = 64;
  localparam int unsigned STORE_HIGH_WATER  = 48;
  localparam int unsigned REPLAY_DEPTH      = 256;
  localparam int unsigned REPLAY_HIGH_WATER = 192;
  localparam int unsigned STORE_COUNT_W     = $clog2(STORE_FIFO_DEPTH + 1);

  localparam int unsigned DELAY_MIN         = 1;
  localparam int unsigned DELAY_MAX         = 32;
  localparam int unsigned INTERVAL_MIN      = 16;
  localparam int unsigned INTERVAL_MAX      = 65_536;
  localparam int unsigned WATCHDOG_MIN      = 64;

  // ==========================================================================
  // Image words
  // ==========================================================================
  localparam int unsigned IMG_PC         = 0;
  localparam int unsigned IMG_X_BASE     = 1;
  localparam int unsigned IMG_F_BASE     = 32;
  localparam int unsigned IMG_FCSR       = 64;
  localparam int unsigned IMG_MSTATUS    = 65;
  localparam int unsigned IMG_MSTATUSH   = 66;
  localparam int unsigned IMG_MISA       = 67;
  localparam int unsigned IMG_MIE        = 68;
  localparam int unsigned IMG_MTVEC      = 69;
  localparam int unsigned IMG_MCOUNTEN   = 70;
  localparam int unsigned IMG_MCOUNTINH  = 71;
  localparam int unsigned IMG_MSCRATCH   = 72;
  localparam int unsigned IMG_MEPC       = 73;
  localparam int unsigned IMG_MCAUSE     = 74;
  localparam int unsigned IMG_MTVAL      = 75;
  localparam int unsigned IMG_MIP        = 76;
  localparam int unsigned IMG_MENVCFG    = 77;
  localparam int unsigned IMG_MENVCFGH   = 78;
  localparam int unsigned IMG_MSECCFG    = 79;
  localparam int unsigned IMG_MSECCFGH   = 80;
  localparam int unsigned IMG_MTINST     = 81;
  localparam int unsigned IMG_MTVAL2     = 82;
  localparam int unsigned IMG_MCONFIGPTR = 83;

  localparam logic [31:0] RESET_PC       = 32'h8000_0000;
  localparam logic [31:0] MISA_RESET     = 32'h4000_1120;

  // ==========================================================================
  // Memory map of the testbench system
  // ==========================================================================
  localparam logic [31:0] PROG_BASE = 32'h8000_0000;
  localparam logic [31:0] HANDLER_BASE = 32'h8001_0000;
  localparam logic [31:0] DATA_BASE = 32'h8010_0000;
  localparam logic [31:0] SENSOR_BASE = 32'h4000_0000;
  localparam logic [31:0] ACTUATOR_BASE = 32'h5000_0000;

  // Device registers: latched samples read without side effect, a sample
  // sequence FIFO that pops on a read anywhere in its window, and a status
  // that clears on read
  localparam logic [31:0] LATCHED_BASE = 32'h4000_0000;
  localparam logic [31:0] LATCHED_MASK = 32'hFFFF_F000;
  localparam logic [31:0] SEQUENCE_BASE = 32'h4000_1000;
  localparam int unsigned SEQUENCE_BYTES = 256;
  localparam logic [31:0] EVENTS_ADDR = 32'h4000_1100;
  localparam logic [31:0] SELECT_ADDR = 32'h4000_1200;
  localparam logic [31:0] RESULT_ADDR = 32'h4000_1204;
  localparam logic [31:0] SPEC_ENABLE = 32'h0000_0001;

  localparam int unsigned HANDLER_LEN = 3;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Register offsets
  // ==========================================================================
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_DELAY = 12'h010;
  localparam logic [11:0] REG_INTERVAL = 12'h014;
  localparam logic [11:0] REG_DEV_BASE = 12'h018;
  localparam logic [11:0] REG_DEV_MASK = 12'h01C;
  localparam logic [11:0] REG_ACT_BASE = 12'h020;
  localparam logic [11:0] REG_ACT_MASK = 12'h024;
  localparam logic [11:0] REG_RETRY_BUDGET = 12'h028;
  localparam logic [11:0] REG_RETRY_WINDOW = 12'h02C;
  localparam logic [11:0] REG_WATCHDOG = 12'h030;
  localparam logic [11:0] REG_ECC_INJECT = 12'h034;
  localparam logic [11:0] REG_SPEC_BASE = 12'h038;
  localparam logic [11:0] REG_SPEC_MASK = 12'h03C;
  localparam logic [11:0] REG_ACTIVE_OFFSET = 12'h040;
  localparam logic [11:0] REG_FAULT_CAUSE = 12'h080;
  localparam logic [11:0] REG_FAULT_INSTR_IDX = 12'h084;
  localparam logic [11:0] REG_FAULT_PC = 12'h088;
  localparam logic [11:0] REG_FAULT_PRI_SIG_LO = 12'h08C;
  localparam logic [11:0] REG_FAULT_PRI_SIG_HI = 12'h090;
  localparam logic [11:0] REG_FAULT_CHK_SIG_LO = 12'h094;
  localparam logic [11:0] REG_FAULT_CHK_SIG_HI = 12'h098;
  localparam logic [11:0] REG_FAULT_CYCLE_LO = 12'h09C;
  localparam logic [11:0] REG_FAULT_CYCLE_HI = 12'h0A0;
  localparam logic [11:0] REG_WERR_ADDR = 12'h0A4;
  localparam logic [11:0] REG_CYCLES_LO = 12'h0C0;
  localparam logic [11:0] REG_CYCLES_HI = 12'h0C4;
  localparam logic [11:0] REG_STALL_CYCLES = 12'h0C8;
  localparam logic [11:0] REG_CONFIRMED_EPOCHS = 12'h0CC;
  localparam logic [11:0] REG_ROLLBACKS = 12'h0D0;
  localparam logic [11:0] REG_ECC_CORRECTED = 12'h0D4;
  localparam logic [11:0] REG_REPLAY_DIFFS = 12'h0D8;

  localparam logic [31:0] CTRL_APPLY = 32'h1;
  localparam logic [31:0] CTRL_CLR_FAULT = 32'h2;
  localparam logic [31:0] CTRL_CLR_COUNTERS = 32'h4;
  localparam logic [31:0] CTRL_CLR_WERR = 32'h8;

  localparam int unsigned STATUS_SAFE_STATE = 0;
  localparam int unsigned STATUS_RECOVERY = 1;
  localparam int unsigned STATUS_REPLAY = 2;
  localparam int unsigned STATUS_APPLY_PENDING = 3;
  localparam int unsigned STATUS_FAULT_VALID = 4;
  localparam int unsigned STATUS_WRITE_ERROR = 5;
  localparam int unsigned STATUS_IDLE = 6;
  localparam int unsigned STATUS_REPLAY_DIFF = 7;

  // ==========================================================================
  // Reset values
  // ==========================================================================
  localparam int unsigned DELAY_RESET        = 8;
  localparam int unsigned INTERVAL_RESET     = 256;
  localparam logic [31:0] DEV_BASE_RESET     = 32'h4000_0000;
  localparam logic [31:0] DEV_MASK_RESET     = 32'hF000_0000;
  localparam logic [31:0] ACT_BASE_RESET     = 32'h5000_0000;
  localparam logic [31:0] ACT_MASK_RESET     = 32'hFFFF_0000;
  localparam int unsigned RETRY_BUDGET_RESET = 3;
  localparam int unsigned RETRY_WINDOW_RESET = 1_000_000;
  localparam int unsigned WATCHDOG_RESET     = 4096;
  localparam logic        SPEC_EN_RESET      = 1'b0;
  localparam logic [31:0] SPEC_BASE_RESET    = 32'h0000_0000;
  localparam logic [31:0] SPEC_MASK_RESET    = 32'h0000_0000;

  // ==========================================================================
  // Fault causes
  // ==========================================================================
  localparam int unsigned CAUSE_MISMATCH      = 1;
  localparam int unsigned CAUSE_TIMEOUT       = 2;
  localparam int unsigned CAUSE_WATCHDOG      = 3;
  localparam int unsigned CAUSE_CHECKER_AHEAD = 4;
  localparam int unsigned CAUSE_DEVREQ        = 5;
  localparam int unsigned CAUSE_REPLAY        = 6;
  localparam int unsigned CAUSE_ECC           = 7;
  localparam int unsigned CAUSE_BUDGET        = 8;

  // ==========================================================================
  // Parameters in force
  // ==========================================================================
  typedef struct packed {
    logic [ICOUNT_W-1:0] interval;
    logic [DELAY_W-1:0]  delay;
    logic [31:0]         dev_base;
    logic [31:0]         dev_mask;
    logic [31:0]         act_base;
    logic [31:0]         act_mask;
    logic                spec_en;
    logic [31:0]         spec_base;
    logic [31:0]         spec_mask;
  } params_t;

  localparam params_t PARAMS_RESET = '{
      interval:  ICOUNT_W'(INTERVAL_RESET),
      delay:     DELAY_W'(DELAY_RESET),
      dev_base:  DEV_BASE_RESET,
      dev_mask:  DEV_MASK_RESET,
      act_base:  ACT_BASE_RESET,
      act_mask:  ACT_MASK_RESET,
      spec_en:   SPEC_EN_RESET,
      spec_base: SPEC_BASE_RESET,
      spec_mask: SPEC_MASK_RESET
  };

  // Device and actuator regions, and the speculative-read window. The window
  // base is compared without the SPEC_EN bit.
  function automatic bit in_region(logic [ADDR_W-1:0] addr, logic [31:0] base, logic [31:0] mask);
    return (addr & mask) == base;
  endfunction

  function automatic bit in_spec_window(logic [ADDR_W-1:0] addr, logic enable, logic [31:0] base,
                                        logic [31:0] mask);
    return enable && ((addr & mask) == {base[31:2], 2'b00});
  endfunction

  // ==========================================================================
  // Operations of the sequence core
  // ==========================================================================
  typedef enum logic [2:0] {
    OP_ALU,
    OP_LOAD,
    OP_STORE,
    OP_WFI,
    OP_IRQ_ENABLE,
    OP_CSR_MULTI
  } op_kind_e;

  // One instruction. The value written is imm + x[src], so a corrupted source
  // register reaches later commits.
  typedef struct {
    op_kind_e    kind;
    logic [6:0]  rd;
    logic [6:0]  src;
    logic [31:0] imm;
    logic [31:0] addr;
    logic [1:0]  size;
    logic [3:0]  wstrb;
    int unsigned gap;
  } seq_op_t;

  function automatic seq_op_t op_alu(int unsigned rd, logic [31:0] imm, int unsigned src = 0,
                                     int unsigned gap = 0);
    seq_op_t op;
    op = '{
        kind: OP_ALU,
        rd: 7'(rd),
        src: 7'(src),
        imm: imm,
        addr: '0,
        size: 2'd2,
        wstrb: '0,
        gap: gap
    };
    return op;
  endfunction

  function automatic seq_op_t op_load(int unsigned rd, logic [31:0] addr, logic [1:0] size = 2'd2,
                                      int unsigned gap = 0);
    seq_op_t op;
    op = '{
        kind: OP_LOAD,
        rd: 7'(rd),
        src: 7'd0,
        imm: '0,
        addr: addr,
        size: size,
        wstrb: '0,
        gap: gap
    };
    return op;
  endfunction

  function automatic seq_op_t op_store(logic [31:0] addr, logic [31:0] imm, logic [3:0] wstrb,
                                       int unsigned src = 0, int unsigned gap = 0);
    seq_op_t op;
    op = '{
        kind: OP_STORE,
        rd: 7'd0,
        src: 7'(src),
        imm: imm,
        addr: addr,
        size: 2'd2,
        wstrb: wstrb,
        gap: gap
    };
    return op;
  endfunction

  function automatic seq_op_t op_wfi(int unsigned gap = 0);
    seq_op_t op;
    op = '{
        kind: OP_WFI,
        rd: 7'd0,
        src: 7'd0,
        imm: '0,
        addr: '0,
        size: 2'd2,
        wstrb: '0,
        gap: gap
    };
    return op;
  endfunction

  function automatic seq_op_t op_irq_enable(int unsigned gap = 0);
    seq_op_t op;
    op = '{
        kind: OP_IRQ_ENABLE,
        rd: 7'(IMG_MSTATUS),
        src: 7'd0,
        imm: 32'h8,
        addr: '0,
        size: 2'd2,
        wstrb: '0,
        gap: gap
    };
    return op;
  endfunction

  // WFI that is skipped while x[src] is not zero, as in while (!flag) wfi
  function automatic seq_op_t op_wfi_unless(int unsigned src, int unsigned gap = 0);
    seq_op_t op;
    op = '{
        kind: OP_WFI,
        rd: 7'd0,
        src: 7'(src),
        imm: '0,
        addr: '0,
        size: 2'd2,
        wstrb: '0,
        gap: gap
    };
    return op;
  endfunction

  // Writes rd, rd+1 and rd+2 in three beats of one instruction
  function automatic seq_op_t op_csr_multi(int unsigned rd, logic [31:0] imm, int unsigned gap = 0);
    seq_op_t op;
    op = '{
        kind: OP_CSR_MULTI,
        rd: 7'(rd),
        src: 7'd0,
        imm: imm,
        addr: '0,
        size: 2'd2,
        wstrb: '0,
        gap: gap
    };
    return op;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [31:0] op_pc(int unsigned index);
    return PROG_BASE + 32'(index) * 4;
  endfunction

  function automatic logic [3:0] size_strobe(logic [1:0] size, logic [1:0] offset);
    case (size)
      2'd0:    return 4'b0001 << offset;
      2'd1:    return 4'b0011 << {offset[1], 1'b0};
      default: return 4'b1111;
    endcase
  endfunction

  // Zero-extended bytes of a bus word, as the sequence core loads them
  function automatic logic [31:0] extract_load(logic [31:0] word, logic [1:0] size,
                                               logic [1:0] offset);
    case (size)
      2'd0:    return {24'd0, word[8*offset+:8]};
      2'd1:    return {16'd0, word[16*offset[1]+:16]};
      default: return word;
    endcase
  endfunction

  // ==========================================================================
  // Signature words
  // ==========================================================================
  localparam logic [63:0] SIG_POLY = 64'h42F0_E1EB_A9EA_3693;

  typedef logic [SIG_W-1:0] signature_t;

  typedef struct packed {
    bya_commit_beat_t      beat;
    logic [DATA_REQ_W-1:0] data_fold;
    logic [ADDR_W-1:0]     fetch_fold;
  } bya_sig_word_t;

  // Bit-serial CRC-64 of one signature word, most significant bit first
  function automatic logic [63:0] sig_word_fold(logic [63:0] crc, bya_sig_word_t word);
    logic [SIG_WORD_W-1:0] bits;
    logic                  feedback;
    bits = word;
    for (int i = SIG_WORD_W - 1; i >= 0; i--) begin
      feedback = crc[63] ^ bits[i];
      crc      = {crc[62:0], 1'b0} ^ (feedback ? SIG_POLY : 64'd0);
    end
    return crc;
  endfunction

  // Each request rotates a span's fold left by one bit, then is XORed in
  function automatic logic [DATA_REQ_W-1:0] sig_data_fold_next(logic [DATA_REQ_W-1:0] fold,
                                                               bya_data_req_t request);
    return {fold[DATA_REQ_W-2:0], fold[DATA_REQ_W-1]} ^ request;
  endfunction

  function automatic logic [ADDR_W-1:0] sig_fetch_fold_next(logic [ADDR_W-1:0] fold,
                                                            logic [ADDR_W-1:0] addr);
    return {fold[ADDR_W-2:0], fold[ADDR_W-1]} ^ addr;
  endfunction

endpackage

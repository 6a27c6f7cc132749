// ============================================================================
// bya_tb_tests_regs.svh : top-level tests, registers, parameter apply and reset
// ============================================================================

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef enum {
    KIND_UNMAPPED,
    KIND_RO,
    KIND_WO,
    KIND_RW,
    KIND_ACTIVE
  } reg_kind_e;

  function automatic reg_kind_e reg_kind(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return KIND_UNMAPPED;
    if (addr == REG_CTRL) return KIND_WO;
    if (addr == REG_ID || addr == REG_VERSION || addr == REG_STATUS) return KIND_RO;
    if (addr >= REG_DELAY && addr <= REG_SPEC_MASK) return KIND_RW;
    if ((addr >= REG_DELAY + REG_ACTIVE_OFFSET && addr <= REG_WATCHDOG + REG_ACTIVE_OFFSET) ||
        addr == REG_SPEC_BASE + REG_ACTIVE_OFFSET || addr == REG_SPEC_MASK + REG_ACTIVE_OFFSET) begin
      return KIND_ACTIVE;
    end
    if (addr >= REG_FAULT_CAUSE && addr <= REG_WERR_ADDR) return KIND_RO;
    if (addr >= REG_CYCLES_LO && addr <= REG_REPLAY_DIFFS) return KIND_RO;
    return KIND_UNMAPPED;
  endfunction

  // Reset value of a parameter register or of its active copy
  function automatic logic [31:0] param_reset(logic [11:0] addr);
    logic [11:0] shadow;
    shadow = (reg_kind(addr) == KIND_ACTIVE) ? addr - REG_ACTIVE_OFFSET : addr;
    case (shadow)
      REG_DELAY:        return 32'(DELAY_RESET);
      REG_INTERVAL:     return 32'(INTERVAL_RESET);
      REG_DEV_BASE:     return DEV_BASE_RESET;
      REG_DEV_MASK:     return DEV_MASK_RESET;
      REG_ACT_BASE:     return ACT_BASE_RESET;
      REG_ACT_MASK:     return ACT_MASK_RESET;
      REG_RETRY_BUDGET: return 32'(RETRY_BUDGET_RESET);
      REG_RETRY_WINDOW: return RETRY_WINDOW_RESET;
      REG_WATCHDOG:     return 32'(WATCHDOG_RESET);
      REG_ECC_INJECT:   return 32'h0;
      REG_SPEC_BASE:    return 32'h0;
      REG_SPEC_MASK:    return 32'h0;
      default:          return 32'hXXXX_XXXX;
    endcase
  endfunction

  function automatic string reg_name(logic [11:0] addr);
    if (reg_kind(addr) == KIND_ACTIVE) return {"active ", reg_name(addr - REG_ACTIVE_OFFSET)};
    case (addr)
      REG_ID:               return "ID";
      REG_VERSION:          return "VERSION";
      REG_CTRL:             return "CTRL";
      REG_STATUS:           return "STATUS";
      REG_DELAY:            return "DELAY";
      REG_INTERVAL:         return "INTERVAL";
      REG_DEV_BASE:         return "DEV_BASE";
      REG_DEV_MASK:         return "DEV_MASK";
      REG_ACT_BASE:         return "ACT_BASE";
      REG_ACT_MASK:         return "ACT_MASK";
      REG_RETRY_BUDGET:     return "RETRY_BUDGET";
      REG_RETRY_WINDOW:     return "RETRY_WINDOW";
      REG_WATCHDOG:         return "WATCHDOG";
      REG_ECC_INJECT:       return "ECC_INJECT";
      REG_SPEC_BASE:        return "SPEC_BASE";
      REG_SPEC_MASK:        return "SPEC_MASK";
      REG_FAULT_CAUSE:      return "FAULT_CAUSE";
      REG_FAULT_INSTR_IDX:  return "FAULT_INSTR_IDX";
      REG_FAULT_PC:         return "FAULT_PC";
      REG_FAULT_PRI_SIG_LO: return "FAULT_PRI_SIG_LO";
      REG_FAULT_PRI_SIG_HI: return "FAULT_PRI_SIG_HI";
      REG_FAULT_CHK_SIG_LO: return "FAULT_CHK_SIG_LO";
      REG_FAULT_CHK_SIG_HI: return "FAULT_CHK_SIG_HI";
      REG_FAULT_CYCLE_LO:   return "FAULT_CYCLE_LO";
      REG_FAULT_CYCLE_HI:   return "FAULT_CYCLE_HI";
      REG_WERR_ADDR:        return "WERR_ADDR";
      REG_CYCLES_LO:        return "CYCLES_LO";
      REG_CYCLES_HI:        return "CYCLES_HI";
      REG_STALL_CYCLES:     return "STALL_CYCLES";
      REG_CONFIRMED_EPOCHS: return "CONFIRMED_EPOCHS";
      REG_ROLLBACKS:        return "ROLLBACKS";
      REG_ECC_CORRECTED:    return "ECC_CORRECTED";
      REG_REPLAY_DIFFS:     return "REPLAY_DIFFS";
      default:              return $sformatf("0x%03x", addr);
    endcase
  endfunction

  // Parameter registers with an active copy
  function automatic void active_params(ref logic [11:0] list[$]);
    list.delete();
    for (int unsigned offset = REG_DELAY; offset <= REG_WATCHDOG; offset += 4) list.push_back(12'(offset));
    list.push_back(REG_SPEC_BASE);
    list.push_back(REG_SPEC_MASK);
  endfunction

  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
  } reg_write_t;

  task apb_write_strobe(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe, bit expect_error);
    logic [31:0] unused;
    logic slverr;
    apb_driver.access(addr, 1'b1, data, strobe, unused, slverr);
    if (slverr !== expect_error) begin
      tb_error($sformatf("write %s = 0x%08x strobes %b: PSLVERR %b, expected %b", reg_name(addr), data,
                         strobe, slverr, expect_error));
    end
  endtask

  // Write, expect it accepted or refused, then read the shadow
  task write_check(logic [11:0] addr, logic [31:0] data, bit refuse, logic [31:0] after);
    apb_write(addr, data, refuse);
    apb_expect(addr, after, $sformatf("%s after writing 0x%08x", reg_name(addr), data));
  endtask

  task expect_active_equal_shadow(string when);
    logic [11:0] list[$];
    logic [31:0] shadow;
    active_params(list);
    foreach (list[i]) begin
      apb_read(list[i], shadow);
      apb_expect(list[i] + REG_ACTIVE_OFFSET, shadow, $sformatf("active %s %s", reg_name(list[i]), when));
    end
  endtask

  // ==========================================================================
  // Reset values and access types
  // ==========================================================================
  task test_regs_reset_values();
    logic [31:0] value;
    logic [31:0] status;
    logic [11:0] list[$];
    logic [63:0] cycles;

    // First access right after reset, then every register of the map
    apb_expect(REG_ID, 32'h4259_4443, "ID");
    apb_expect(REG_VERSION, 32'h0001_0000, "VERSION");
    apb_read(REG_CTRL, value);
    if (value != 32'h0) tb_error($sformatf("CTRL reads 0x%08x, the register header gives 0", value));
    active_params(list);
    list.push_back(REG_ECC_INJECT);
    foreach (list[i]) apb_expect(list[i], param_reset(list[i]), reg_name(list[i]));
    foreach (list[i]) begin
      if (list[i] == REG_ECC_INJECT) continue;
      apb_expect(list[i] + REG_ACTIVE_OFFSET, param_reset(list[i]), reg_name(list[i] + REG_ACTIVE_OFFSET));
    end
    apb_read(REG_STATUS, status);
    if (status[5:0] != 0 || status[STATUS_REPLAY_DIFF] || status[9:8] != 0 || !status[STATUS_IDLE]) begin
      tb_error($sformatf("STATUS 0x%08x after reset, expected only idle set", status));
    end
    for (int unsigned offset = REG_FAULT_CAUSE; offset <= REG_WERR_ADDR; offset += 4) begin
      apb_expect(12'(offset), 32'h0, reg_name(12'(offset)));
    end
    for (int unsigned offset = REG_STALL_CYCLES; offset <= REG_REPLAY_DIFFS; offset += 4) begin
      apb_expect(12'(offset), 32'h0, reg_name(12'(offset)));
    end
    apb_read(REG_CYCLES_LO, value);
    cycles = apb_last_cycle;
    if (longint'(value) != longint'(cycles[31:0]) && longint'(value) + 1 != longint'(cycles[31:0])) begin
      tb_error($sformatf("CYCLES_LO %0d, testbench counted %0d since reset", value, cycles));
    end
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI");
  endtask

  task test_regs_access();
    logic [11:0] list[$];
    logic [31:0] value;
    logic [31:0] value_before;
    reg_write_t  legal_writes[];
    logic [31:0] last[logic [11:0]];
    longint offset_before;
    longint offset_after;

    // Legal values at both edges, in an order that keeps each base inside its mask
    legal_writes = '{
        '{REG_DELAY, 32'd1}, '{REG_DELAY, 32'd32}, '{REG_DELAY, 32'd17},
        '{REG_INTERVAL, 32'd16}, '{REG_INTERVAL, 32'd65536}, '{REG_INTERVAL, 32'd1000},
        '{REG_DEV_MASK, 32'hFFFF_FFFF}, '{REG_DEV_MASK, 32'hC000_0000}, '{REG_DEV_MASK, 32'hFF00_0000},
        '{REG_DEV_BASE, 32'h6000_0000}, '{REG_DEV_BASE, 32'h0000_0000}, '{REG_DEV_BASE, 32'h6100_0000},
        '{REG_ACT_MASK, 32'hFFFF_FFFF}, '{REG_ACT_MASK, 32'hFFFF_F000},
        '{REG_ACT_BASE, 32'h7000_0000}, '{REG_ACT_BASE, 32'h7000_1000},
        '{REG_RETRY_BUDGET, 32'd0}, '{REG_RETRY_BUDGET, 32'd15}, '{REG_RETRY_BUDGET, 32'd7},
        '{REG_RETRY_WINDOW, 32'd1}, '{REG_RETRY_WINDOW, 32'hFFFF_FFFF}, '{REG_RETRY_WINDOW, 32'd5000},
        '{REG_WATCHDOG, 32'd64}, '{REG_WATCHDOG, 32'h000F_FFFF}, '{REG_WATCHDOG, 32'd200},
        '{REG_SPEC_MASK, 32'hFFFF_FFFC}, '{REG_SPEC_MASK, 32'h8000_0000}, '{REG_SPEC_MASK, 32'hFFFF_FF00},
        '{REG_SPEC_BASE, 32'h4000_0001}, '{REG_SPEC_BASE, 32'h4000_0000}, '{REG_SPEC_BASE, 32'h4000_0301},
        '{REG_ECC_INJECT, 32'(83) | (32'(38) << 8) | (32'(38) << 16)}, '{REG_ECC_INJECT, 32'h0100_0000},
        '{REG_ECC_INJECT, 32'h0}
    };
    foreach (legal_writes[i]) begin
      write_check(legal_writes[i].addr, legal_writes[i].data, 1'b0, legal_writes[i].data);
      last[legal_writes[i].addr] = legal_writes[i].data;
    end

    // Active copies change only at the apply
    wait_cycles(200);
    active_params(list);
    foreach (list[i]) begin
      apb_expect(list[i] + REG_ACTIVE_OFFSET, param_reset(list[i]),
                 $sformatf("active %s before the apply", reg_name(list[i])));
    end
    apb_write(REG_CTRL, CTRL_APPLY);
    wait_apply_done();
    foreach (list[i]) begin
      apb_expect(list[i] + REG_ACTIVE_OFFSET, last[list[i]],
                 $sformatf("active %s after the apply", reg_name(list[i])));
    end

    // Write-only register reads without error
    apb_read(REG_CTRL, value);
    if (value != 32'h0) tb_error($sformatf("CTRL reads 0x%08x, the register header gives 0", value));

    // Read-only registers refuse writes and keep their value
    cycles_offset(offset_before);
    for (int unsigned addr = 0; addr < 12'h100; addr += 4) begin
      if (reg_kind(12'(addr)) != KIND_RO && reg_kind(12'(addr)) != KIND_ACTIVE) continue;
      apb_read(12'(addr), value_before);
      apb_write(12'(addr), ~value_before, 1'b1);
      apb_write(12'(addr), 32'h0, 1'b1);
      if (12'(addr) == REG_STATUS || 12'(addr) == REG_CYCLES_LO) continue;
      apb_expect(12'(addr), value_before, $sformatf("%s after a refused write", reg_name(12'(addr))));
    end
    cycles_offset(offset_after);
    if (offset_after != offset_before) begin
      tb_error($sformatf("CYCLES moved by %0d against the testbench across refused writes",
                         offset_before - offset_after));
    end
    foreach (last[addr]) apb_expect(addr, last[addr], $sformatf("%s at the end", reg_name(addr)));
  endtask

  // ==========================================================================
  // Refused writes
  // ==========================================================================
  task test_regs_pslverr();
    logic [31:0] value;
    int unsigned unmapped;

    // Parameter ranges: each edge, then one past it
    write_check(REG_DELAY, 32'd1, 1'b0, 32'd1);
    write_check(REG_DELAY, 32'd0, 1'b1, 32'd1);
    write_check(REG_DELAY, 32'd32, 1'b0, 32'd32);
    write_check(REG_DELAY, 32'd33, 1'b1, 32'd32);
    write_check(REG_INTERVAL, 32'd16, 1'b0, 32'd16);
    write_check(REG_INTERVAL, 32'd15, 1'b1, 32'd16);
    write_check(REG_INTERVAL, 32'd65536, 1'b0, 32'd65536);
    write_check(REG_INTERVAL, 32'd65537, 1'b1, 32'd65536);
    write_check(REG_RETRY_BUDGET, 32'd0, 1'b0, 32'd0);
    write_check(REG_RETRY_BUDGET, 32'd15, 1'b0, 32'd15);
    write_check(REG_RETRY_BUDGET, 32'd16, 1'b1, 32'd15);
    write_check(REG_RETRY_WINDOW, 32'd1, 1'b0, 32'd1);
    write_check(REG_RETRY_WINDOW, 32'd0, 1'b1, 32'd1);
    write_check(REG_RETRY_WINDOW, 32'hFFFF_FFFF, 1'b0, 32'hFFFF_FFFF);
    write_check(REG_WATCHDOG, 32'd64, 1'b0, 32'd64);
    write_check(REG_WATCHDOG, 32'd63, 1'b1, 32'd64);
    write_check(REG_WATCHDOG, 32'h000F_FFFF, 1'b0, 32'h000F_FFFF);
    write_check(REG_WATCHDOG, 32'h0010_0000, 1'b1, 32'h000F_FFFF);
    write_check(REG_ECC_INJECT, 32'd83, 1'b0, 32'd83);
    write_check(REG_ECC_INJECT, 32'd84, 1'b1, 32'd83);
    write_check(REG_ECC_INJECT, 32'(38) << 8, 1'b0, 32'(38) << 8);
    write_check(REG_ECC_INJECT, 32'(39) << 8, 1'b1, 32'(38) << 8);
    write_check(REG_ECC_INJECT, 32'(38) << 16, 1'b0, 32'(38) << 16);
    write_check(REG_ECC_INJECT, 32'(39) << 16, 1'b1, 32'(38) << 16);
    write_check(REG_ECC_INJECT, 32'h0, 1'b0, 32'h0);

    // Region masks must be a run of ones from bit 31, bases inside their mask
    write_check(REG_DEV_MASK, 32'hF0F0_0000, 1'b1, DEV_MASK_RESET);
    write_check(REG_DEV_MASK, 32'h7000_0000, 1'b1, DEV_MASK_RESET);
    write_check(REG_DEV_MASK, 32'hFFFF_FFFD, 1'b1, DEV_MASK_RESET);
    write_check(REG_DEV_MASK, 32'h0000_0001, 1'b1, DEV_MASK_RESET);
    write_check(REG_DEV_BASE, 32'h4000_0001, 1'b1, DEV_BASE_RESET);
    write_check(REG_DEV_BASE, 32'h4800_0000, 1'b1, DEV_BASE_RESET);
    write_check(REG_DEV_BASE, 32'h6000_0000, 1'b0, 32'h6000_0000);
    write_check(REG_DEV_MASK, 32'hFF00_0000, 1'b0, 32'hFF00_0000);
    write_check(REG_DEV_BASE, 32'h6100_0000, 1'b0, 32'h6100_0000);
    write_check(REG_DEV_MASK, 32'hF000_0000, 1'b1, 32'hFF00_0000);
    write_check(REG_ACT_MASK, 32'h0000_FFFF, 1'b1, ACT_MASK_RESET);
    write_check(REG_ACT_MASK, 32'hFFFE_FFFF, 1'b1, ACT_MASK_RESET);
    write_check(REG_ACT_MASK, 32'h8000_0001, 1'b1, ACT_MASK_RESET);
    write_check(REG_ACT_BASE, 32'h5000_8000, 1'b1, ACT_BASE_RESET);
    write_check(REG_ACT_BASE, 32'h5000_0004, 1'b1, ACT_BASE_RESET);
    write_check(REG_ACT_MASK, 32'hFFFF_FFFF, 1'b0, 32'hFFFF_FFFF);
    write_check(REG_ACT_BASE, 32'h5000_0004, 1'b0, 32'h5000_0004);
    write_check(REG_ACT_MASK, 32'hFFFF_0000, 1'b1, 32'hFFFF_FFFF);

    // Speculative-read window: mask bits [1:0] clear, base inside, bit 1 clear
    write_check(REG_SPEC_MASK, 32'hFFFF_FFFF, 1'b1, 32'h0);
    write_check(REG_SPEC_MASK, 32'hFFFF_FFFE, 1'b1, 32'h0);
    write_check(REG_SPEC_MASK, 32'hFFFF_FFFD, 1'b1, 32'h0);
    write_check(REG_SPEC_MASK, 32'hFF0F_0000, 1'b1, 32'h0);
    write_check(REG_SPEC_MASK, 32'h7FFF_0000, 1'b1, 32'h0);
    write_check(REG_SPEC_BASE, 32'h0000_0004, 1'b1, 32'h0);
    write_check(REG_SPEC_BASE, 32'h0000_0002, 1'b1, 32'h0);
    write_check(REG_SPEC_BASE, 32'h0000_0001, 1'b0, 32'h1);
    write_check(REG_SPEC_MASK, 32'hFFFF_FFFC, 1'b0, 32'hFFFF_FFFC);
    write_check(REG_SPEC_BASE, 32'h4000_0104, 1'b0, 32'h4000_0104);
    write_check(REG_SPEC_BASE, 32'h4000_0107, 1'b1, 32'h4000_0104);
    write_check(REG_SPEC_BASE, 32'h4000_0105, 1'b0, 32'h4000_0105);
    write_check(REG_SPEC_MASK, 32'hFFFF_0000, 1'b1, 32'hFFFF_FFFC);
    write_check(REG_SPEC_BASE, 32'h4000_0001, 1'b0, 32'h4000_0001);
    write_check(REG_SPEC_MASK, 32'hFFFF_0000, 1'b0, 32'hFFFF_0000);
    write_check(REG_SPEC_BASE, 32'h4000_1001, 1'b1, 32'h4000_0001);
    write_check(REG_SPEC_BASE, 32'h4001_0003, 1'b1, 32'h4000_0001);

    // Partial strobes on every writable register, CTRL included
    for (int unsigned addr = REG_CTRL; addr <= REG_SPEC_MASK; addr += 4) begin
      if (12'(addr) == REG_STATUS) continue;
      for (int strobe = 0; strobe < 15; strobe++) begin
        value = (12'(addr) == REG_CTRL) ? CTRL_APPLY : param_reset(12'(addr));
        if (12'(addr) == REG_DELAY) value = 32'd3;
        apb_write_strobe(12'(addr), value, 4'(strobe), 1'b1);
      end
    end
    apb_expect(REG_DELAY, 32'd32, "DELAY after partial-strobe writes");
    apb_read(REG_STATUS, value);
    if (value[STATUS_APPLY_PENDING]) tb_error("partial-strobe write of CTRL.APPLY started an apply");
    apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, 32'(DELAY_RESET), "active DELAY after partial-strobe APPLY");

    // Unmapped words and bytes of the whole 4 KiB space
    unmapped = 0;
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (reg_kind(12'(addr)) != KIND_UNMAPPED) continue;
      apb_read(12'(addr), value, 1'b1);
      apb_write(12'(addr), 32'hFFFF_FFFF, 1'b1);
      unmapped++;
    end
    $display("tb: %0d unmapped words refused", unmapped);
    apb_expect(REG_DELAY, 32'd32, "DELAY after unmapped writes");
  endtask

  // ==========================================================================
  // Counters
  // ==========================================================================
  task test_regs_cycles();
    logic [31:0] value;
    longint offset;
    longint first_offset;
    longint clear_cycle;
    cycles_offset(first_offset);
    if (first_offset < 0 || first_offset > 1) tb_error($sformatf("CYCLES trails the testbench by %0d", first_offset));
    repeat (5) begin
      wait_cycles(100 + $urandom % 400);
      cycles_offset(offset);
      if (offset != first_offset) tb_error($sformatf("CYCLES drifts: offset %0d, first %0d", offset, first_offset));
    end

    // Clear restarts the count from the write
    apb_write(REG_CTRL, CTRL_CLR_COUNTERS);
    clear_cycle = longint'(apb_driver.last_cycle);
    wait_cycles(37);
    apb_read(REG_CYCLES_LO, value);
    if (longint'(value) < longint'(apb_last_cycle) - clear_cycle - 1 ||
        longint'(value) > longint'(apb_last_cycle) - clear_cycle + 1) begin
      tb_error($sformatf("CYCLES %0d read %0d cycles after CLR_COUNTERS", value,
                         longint'(apb_last_cycle) - clear_cycle));
    end
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI after the clear");
  endtask

`ifndef BYA_NETLIST
  // ==========================================================================
  // CYCLES across the carry into the upper half
  // ==========================================================================
  // The upper half first changes 2^32 cycles after reset, far beyond any
  // simulation, so the counter is deposited just below the carry and counts
  // on from there. The deposit is a non-blocking write between edges, because
  // a release of a variable that a flop also writes fails in Verilator.
  localparam logic [63:0] WRAP_DEPOSIT = 64'h0000_0000_FFFF_FF38;
  localparam logic [63:0] WRAP_PAST    = 64'h0000_0001_0000_0008;

  // Testbench cycle minus CYCLES since the last deposit
  logic [63:0] wrap_base;

  task wrap_deposit();
    @(negedge clk);
    u_dut.u_recovery.u_regs.cycles_q <= WRAP_DEPOSIT;
  endtask

  // First CYCLES_LO read after a deposit, which sets the base
  task wrap_measure();
    logic [31:0] low;
    apb_read(REG_CYCLES_LO, low);
    if (low < WRAP_DEPOSIT[31:0] || low > WRAP_DEPOSIT[31:0] + 32'd16) begin
      tb_error($sformatf("CYCLES_LO 0x%08x after a deposit of 0x%08x", low, WRAP_DEPOSIT[31:0]));
    end
    wrap_base = apb_last_cycle - {32'h0, low};
  endtask

  // CYCLES in the access phase of the last read
  function logic [63:0] wrap_count();
    return apb_last_cycle - wrap_base;
  endfunction

  task wrap_read_low(string what);
    logic [31:0] low;
    logic [63:0] count;
    apb_read(REG_CYCLES_LO, low);
    count = wrap_count();
    if (low != count[31:0]) begin
      tb_error($sformatf("CYCLES_LO 0x%08x %s, expected 0x%08x", low, what, count[31:0]));
    end
  endtask

  task wrap_read_pair(logic [31:0] want_high, string what);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] count;
    apb_read(REG_CYCLES_LO, low);
    count = wrap_count();
    apb_read(REG_CYCLES_HI, high);
    if ({high, low} != count || high != want_high) begin
      tb_error($sformatf("CYCLES 0x%08x_%08x %s, expected 0x%08x_%08x", high, low, what, want_high,
                         count[31:0]));
    end
  endtask

  task wrap_wait_past();
    while (cycle - wrap_base < WRAP_PAST) @(posedge clk);
  endtask

  task test_regs_cycles_wrap();
    logic [31:0] value;
    longint clear_cycle;

    // Pair before the carry
    wrap_deposit();
    wrap_measure();
    wrap_read_pair(32'h0, "before the carry");

    // CYCLES_LO before the carry, CYCLES_HI after it
    wrap_read_low("before the carry");
    wrap_wait_past();
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI after the carry, latched before it");
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI read again");

    // Pair after the carry
    wrap_read_pair(32'h1, "after the carry");
    apb_expect(REG_CYCLES_HI, 32'h1, "CYCLES_HI read again after the carry");

    // Refused writes leave the latch alone, first with it at 1 and the
    // counter's upper half at 0, then the other way round
    wrap_deposit();
    apb_write(REG_CYCLES_LO, 32'h0, 1'b1);
    apb_write(REG_CYCLES_LO, 32'hFFFF_FFFF, 1'b1);
    apb_expect(REG_CYCLES_HI, 32'h1, "CYCLES_HI after refused writes to CYCLES_LO, latched after the carry");
    wrap_measure();
    wrap_wait_past();
    apb_write(REG_CYCLES_LO, 32'h0, 1'b1);
    apb_write(REG_CYCLES_HI, 32'h0, 1'b1);
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI after refused writes, latched before the carry");
    wrap_read_pair(32'h1, "after the carry and refused writes");

    // CLR_COUNTERS clears the latch and the count
    apb_write(REG_CTRL, CTRL_CLR_COUNTERS);
    clear_cycle = longint'(apb_driver.last_cycle);
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI after CLR_COUNTERS, latched at 1");
    apb_read(REG_CYCLES_LO, value);
    if (longint'(value) < longint'(apb_last_cycle) - clear_cycle - 1 ||
        longint'(value) > longint'(apb_last_cycle) - clear_cycle + 1) begin
      tb_error($sformatf("CYCLES_LO %0d read %0d cycles after CLR_COUNTERS", value,
                         longint'(apb_last_cycle) - clear_cycle));
    end
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI after CLR_COUNTERS and a CYCLES_LO read");
  endtask
`endif

  // Confirmed epochs against an exact count: 639 ALU operations and the final
  // WFI make ten full epochs of 64 at one instruction per cycle.
  task test_regs_confirmed_epochs();
    seq_op_t ops[$];
    logic [31:0] value;
    configure(8, 64);
    alu_program(ops, 639);
    start_program(ops, 1'b0);
    wait_quiet(20_000);
    check_end();
    apb_expect(REG_CONFIRMED_EPOCHS, 32'd10, "CONFIRMED_EPOCHS after 640 instructions at INTERVAL 64");
    apb_expect(REG_ROLLBACKS, 32'd0, "ROLLBACKS");
    apb_expect(REG_ECC_CORRECTED, 32'd0, "ECC_CORRECTED");
    apb_expect(REG_REPLAY_DIFFS, 32'd0, "REPLAY_DIFFS");
    apb_read(REG_STALL_CYCLES, value);
    $display("tb: STALL_CYCLES %0d, testbench halt %0d held %0d", value, halt_cycles, held_cycles);
  endtask

  // Rollback, corrected image word and replay difference in one run, then
  // every counter and STATUS[7] cleared at once
  task test_regs_counters_clear();
    seq_op_t ops[$];
    logic [31:0] value;
    logic [31:0] status;
    bit done;
    configure(8, 64);
    alu_program(ops, 200);

    // A transient sets mstatus.MIE in the primary only, which then takes an
    // interrupt that the restored core does not take: a replay difference
    u_seq_pri.corrupt_register(70, IMG_MSTATUS, 32'h0000_0008);
    u_ref.strict_replay = 1'b0;
    apb_write(REG_ECC_INJECT, 32'h8000_0000 | (32'(3) << 8) | 32'd20);
    start_program(ops, 1'b0);
    while (pri_retired() < 75) @(posedge clk);
    raise_irq(3'b010);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    apb_expect(REG_ROLLBACKS, 32'd1, "ROLLBACKS");
    apb_expect(REG_ECC_CORRECTED, 32'd1, "ECC_CORRECTED");
    apb_expect(REG_REPLAY_DIFFS, 32'd1, "REPLAY_DIFFS after an untaken replayed interrupt");
    apb_read(REG_STATUS, status);
    if (!status[STATUS_REPLAY_DIFF]) tb_error("STATUS[7] low after a replay difference");
    apb_read(REG_CONFIRMED_EPOCHS, value);
    if (value == 0) tb_error("CONFIRMED_EPOCHS zero after a run");
    apb_read(REG_STALL_CYCLES, value);
    if (value == 0) tb_error("STALL_CYCLES zero after a rollback");

    apb_write(REG_CTRL, CTRL_CLR_COUNTERS);
    apb_read(REG_CYCLES_LO, value);
    if (value > 4) tb_error($sformatf("CYCLES_LO %0d just after CLR_COUNTERS", value));
    for (int unsigned offset = REG_STALL_CYCLES; offset <= REG_REPLAY_DIFFS; offset += 4) begin
      apb_expect(12'(offset), 32'h0, {reg_name(12'(offset)), " after CLR_COUNTERS"});
    end
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI after CLR_COUNTERS");
    apb_read(REG_STATUS, status);
    if (status[STATUS_REPLAY_DIFF]) tb_error("STATUS[7] high after CLR_COUNTERS");
    if (!status[STATUS_FAULT_VALID]) tb_error("CLR_COUNTERS cleared the fault record");
  endtask

  // Write errors: first address kept, cleared by CLR_WERR, then latched again
  task test_regs_clr_werr();
    seq_op_t ops[$];
    logic [31:0] status;
    logic [31:0] value;
    u_mem.write_error_at[DATA_BASE + 32'h44] = 1'b1;
    u_mem.write_error_at[DATA_BASE + 32'h48] = 1'b1;
    u_mem.write_error_at[DATA_BASE + 32'h4C] = 1'b1;
    for (int i = 0; i < 20; i++) ops.push_back(op_store(DATA_BASE + 32'h40 + 32'(4 * (i % 3)), 32'(i), 4'hF));
    ops.push_back(op_wfi());
    for (int i = 0; i < 10; i++) ops.push_back(op_alu(1, 32'(i)));
    ops.push_back(op_store(DATA_BASE + 32'h4C, 32'h4C4C, 4'hF));
    alu_program(ops, 20);
    wfi_wake_delay = 1500;
    start_program(ops, 1'b0);

    // Every store of the first group on AXI and answered before the clear
    while (!u_seq_pri.idle_after_wfi() || pri_retired() < 20 || !u_ref.drained()) @(posedge clk);
    wait_cycles(50);
    if (!u_seq_pri.idle_after_wfi()) tb_error("the WFI woke before the clear");
    apb_read(REG_STATUS, status);
    if (!status[STATUS_WRITE_ERROR]) tb_error("STATUS.write_error low after failed writes");
    apb_expect(REG_WERR_ADDR, DATA_BASE + 32'h44, "WERR_ADDR holds the first failed write");
    apb_write(REG_CTRL, CTRL_CLR_WERR);
    apb_read(REG_STATUS, status);
    if (status[STATUS_WRITE_ERROR]) tb_error("STATUS.write_error high after CLR_WERR");
    apb_read(REG_WERR_ADDR, value);
    $display("tb: WERR_ADDR 0x%08x after CLR_WERR", value);
    wait_quiet(20_000);
    check_end();
    apb_read(REG_STATUS, status);
    if (!status[STATUS_WRITE_ERROR]) tb_error("STATUS.write_error low after a failed write following CLR_WERR");
    apb_expect(REG_WERR_ADDR, DATA_BASE + 32'h4C, "WERR_ADDR holds the first failed write after CLR_WERR");
  endtask

  // ==========================================================================
  // Fault record
  // ==========================================================================
  bya_sig_word_t    record_pri_beats[$];
  int unsigned      record_pri_index[$];
  bya_sig_word_t    record_chk_beats[$];
  int unsigned      record_chk_index[$];
  logic [31:0]      record_restore_pc;
  int               record_restart_idx;
  bit               record_stop;

  // Request folds of one core's open span
  function automatic void span_accept(ref bya_sig_word_t span, input bya_fetch_req_t fetch,
                                      input bya_data_req_t data, input bya_core_in_t core_in);
    if (data.valid && core_in.data_ready) begin
      span.data_fold = sig_data_fold_next(span.data_fold, data);
    end
    if (fetch.valid && core_in.fetch_ready) begin
      span.fetch_fold = sig_fetch_fold_next(span.fetch_fold, fetch.addr);
    end
  endfunction

  // Signature words of both cores up to the first restore, and the restart point
  task record_first_run();
    bya_sig_word_t pri_span;
    bya_sig_word_t chk_span;
    int unsigned pri_count;
    int unsigned chk_count;
    bit restoring;
    record_pri_beats.delete();
    record_pri_index.delete();
    record_chk_beats.delete();
    record_chk_index.delete();
    record_restart_idx = -1;
    record_restore_pc  = 'x;
    pri_count = 0;
    chk_count = 0;
    restoring = 1'b0;
    pri_span  = '0;
    chk_span  = '0;
    while (!record_stop) begin
      @(negedge clk);
      if (pri_restore.active) begin
        restoring = 1'b1;
        if (pri_restore.write && pri_restore.index == IMG_PC && record_restart_idx < 0) begin
          record_restore_pc = pri_restore.value;
        end
      end else if (restoring && record_restart_idx < 0) begin
        @(negedge clk);
        record_restart_idx = int'(pri_retired());
      end
      if (restoring) continue;
      if (pri_commit.valid) begin
        pri_span.beat = pri_commit;
        record_pri_beats.push_back(pri_span);
        record_pri_index.push_back(pri_count);
        if (pri_commit.last) pri_count++;
        pri_span = '0;
      end
      if (chk_commit.valid) begin
        chk_span.beat = chk_commit;
        record_chk_beats.push_back(chk_span);
        record_chk_index.push_back(chk_count);
        if (chk_commit.last) chk_count++;
        chk_span = '0;
      end
      span_accept(pri_span, pri_fetch_req, pri_data_req, pri_core_in);
      span_accept(chk_span, chk_fetch_req, chk_data_req, chk_core_in);
    end
  endtask

  // Signatures of the first count instructions from start, per core
  function automatic void prefix_signatures(ref bya_sig_word_t beats[$], ref int unsigned index[$],
                                            input int unsigned start, ref logic [63:0] prefix[$]);
    logic [63:0] crc;
    crc = '1;
    prefix.delete();
    foreach (beats[i]) begin
      if (index[i] < start) continue;
      crc = sig_word_fold(crc, beats[i]);
      if (beats[i].beat.last) prefix.push_back(crc);
    end
  endfunction

  typedef struct {
    logic [31:0] cause;
    logic [31:0] instr_idx;
    logic [31:0] pc;
    logic [63:0] pri_sig;
    logic [63:0] chk_sig;
    logic [63:0] cycle;
  } fault_record_t;

  task read_record(output fault_record_t record);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(REG_FAULT_CAUSE, record.cause);
    apb_read(REG_FAULT_INSTR_IDX, record.instr_idx);
    apb_read(REG_FAULT_PC, record.pc);
    apb_read(REG_FAULT_PRI_SIG_LO, low);
    apb_read(REG_FAULT_PRI_SIG_HI, high);
    record.pri_sig = {high, low};
    apb_read(REG_FAULT_CHK_SIG_LO, low);
    apb_read(REG_FAULT_CHK_SIG_HI, high);
    record.chk_sig = {high, low};
    apb_read(REG_FAULT_CYCLE_LO, low);
    apb_read(REG_FAULT_CYCLE_HI, high);
    record.cycle = {high, low};
    $display("tb: record cause %0d epoch %0d valid %0b, instruction %0d pc 0x%08x, signatures 0x%016x 0x%016x, cycle %0d",
             record.cause[3:0], record.cause[9:8], record.cause[31], record.instr_idx, record.pc,
             record.pri_sig, record.chk_sig, record.cycle);
  endtask

  function automatic bit same_record(fault_record_t a, fault_record_t b);
    return a.cause == b.cause && a.instr_idx == b.instr_idx && a.pc == b.pc && a.pri_sig == b.pri_sig &&
           a.chk_sig == b.chk_sig && a.cycle == b.cycle;
  endfunction

  // Record fields against the restart seen at the cores and the testbench's
  // own signatures of the failed epoch
  task check_record(fault_record_t record, int unsigned cause, bit restarted, bit mismatch, bit escalated,
                    bit first_fault);
    longint offset;
    longint fault_cycle;
    logic [63:0] pri_prefix[$];
    logic [63:0] chk_prefix[$];
    int found;
    if (!record.cause[31] || record.cause[3:0] != 4'(cause)) begin
      tb_error($sformatf("FAULT_CAUSE 0x%08x, expected valid cause %0d", record.cause, cause));
    end
    if (record.cause[30:10] != 0 || record.cause[7:4] != 0) begin
      tb_error($sformatf("FAULT_CAUSE 0x%08x has bits outside its fields", record.cause));
    end
    if (restarted) begin
      if (record_restart_idx < 0) tb_error("no restart seen at the cores");
      else if (record.instr_idx != 32'(record_restart_idx)) begin
        tb_error($sformatf("FAULT_INSTR_IDX %0d, the cores restarted at instruction %0d", record.instr_idx,
                           record_restart_idx));
      end
      if (record.pc !== record_restore_pc) begin
        tb_error($sformatf("FAULT_PC 0x%08x, the restore port wrote PC 0x%08x", record.pc, record_restore_pc));
      end
      if (record.pc != op_pc(record.instr_idx)) begin
        tb_error($sformatf("FAULT_PC 0x%08x is not the PC of instruction %0d", record.pc, record.instr_idx));
      end
    end

    // Cycle stamp on the testbench's time line, before the restore or within
    // the safe-state bound before the request
    cycles_offset(offset);
    fault_cycle = longint'(record.cycle) + offset;
    if (escalated && (!first_fault || restore_start_cycle < 0)) begin
      if (safe_state_cycle < fault_cycle || safe_state_cycle - fault_cycle > SAFE_STATE_BOUND) begin
        tb_error($sformatf("fault stamped at cycle %0d, safe state raised at %0d", fault_cycle, safe_state_cycle));
      end
    end else if (restore_start_cycle >= 0) begin
      if (fault_cycle > restore_start_cycle) begin
        tb_error($sformatf("fault stamped at cycle %0d, after the restore started at %0d", fault_cycle,
                           restore_start_cycle));
      end else if (restore_start_cycle - fault_cycle > RESTORE_BOUND) begin
        tb_error($sformatf("fault stamped %0d cycles before the restore", restore_start_cycle - fault_cycle));
      end
    end

    if (!mismatch) return;
    prefix_signatures(record_pri_beats, record_pri_index, record.instr_idx, pri_prefix);
    prefix_signatures(record_chk_beats, record_chk_index, record.instr_idx, chk_prefix);
    found = -1;
    foreach (pri_prefix[i]) if (pri_prefix[i] == record.pri_sig && found < 0) found = i;
    if (found < 0) begin
      tb_error($sformatf("FAULT_PRI_SIG 0x%016x is no signature of the primary's epoch from %0d",
                         record.pri_sig, record.instr_idx));
      foreach (record_pri_beats[i]) $display("tb: primary beat %0d: %0h", record_pri_index[i], record_pri_beats[i]);
    end else begin
      $display("tb: the failed epoch held %0d instructions", found + 1);
      if (found + 1 > int'(cfg_interval)) tb_error("failed epoch longer than INTERVAL");
      if (found >= chk_prefix.size()) tb_error("the checker never reached the failed epoch's close");
      else if (chk_prefix[found] != record.chk_sig) begin
        tb_error($sformatf("FAULT_CHK_SIG 0x%016x, testbench CRC of the checker's epoch 0x%016x",
                           record.chk_sig, chk_prefix[found]));
      end
      if (record.pri_sig == record.chk_sig) tb_error("mismatch recorded with equal signatures");
    end
  endtask

  // One fault of each kind, recovered or escalated
  task test_fault_record(string kind);
    seq_op_t ops[$];
    fault_record_t first;
    fault_record_t last;
    logic [31:0] sensor;
    logic [31:0] status;
    int unsigned cause;
    int unsigned rollbacks;
    bit mismatch;
    bit restarted;
    bit escalates;
    bit clear_early;
    int corrupt_at;

    sensor      = SENSOR_BASE + 32'h440;
    corrupt_at  = -1;
    mismatch    = 1'b0;
    restarted   = 1'b1;
    escalates   = 1'b0;
    clear_early = 1'b0;
    rollbacks   = 1;
    u_mem.preload_sensor(sensor, 32'h0BAD_F00D);
    case (kind)
      "mismatch", "ecc", "ecc_first": configure(8, 64);
      "watchdog": configure(8, 64, 64);
      "budget": configure(8, 64, WATCHDOG_RESET, 0);
      "budget_second": configure(8, 64, WATCHDOG_RESET, 1);
      default: configure(8, 64);
    endcase
    alu_program(ops, 90);
    ops.push_back(op_load(31, sensor));
    alu_program(ops, 300);
    case (kind)
      "mismatch": begin
        u_seq_chk.corrupt_commit(100, 32'h0000_0001);
        corrupt_at = 100;
        cause    = CAUSE_MISMATCH;
        mismatch = 1'b1;
      end
      "timeout": begin
        u_seq_chk.hang_at(100);
        cause = CAUSE_TIMEOUT;
      end
      "watchdog": begin
        u_seq_pri.hang_at(100);
        u_seq_chk.hang_at(100);
        cause = CAUSE_WATCHDOG;
      end
      "checker_ahead": begin
        u_seq_pri.hang_at(80);
        u_ref.checker_may_lead = 1'b1;
        cause = CAUSE_CHECKER_AHEAD;
      end
      "devreq": begin
        u_seq_chk.corrupt_request(90, 32'h0000_0010);
        cause = CAUSE_DEVREQ;
      end
      "ecc", "ecc_first": begin
        u_seq_chk.corrupt_commit(200, 32'h0000_0001);
        corrupt_at = (kind == "ecc_first") ? 200 : -1;
        apb_write(REG_ECC_INJECT, 32'h8000_0000 | 32'h0100_0000 | (32'(9) << 16) | (32'(2) << 8) | 32'd83);
        cause       = (kind == "ecc") ? CAUSE_ECC : CAUSE_MISMATCH;
        mismatch    = (kind == "ecc_first");
        escalates   = 1'b1;
        restarted   = 1'b0;
        clear_early = (kind == "ecc");
      end
      "budget": begin
        u_seq_chk.corrupt_commit(100, 32'h0000_0001);
        corrupt_at = 100;
        cause     = CAUSE_BUDGET;
        escalates = 1'b1;
        restarted = 1'b0;
        rollbacks = 0;
      end
      "budget_second": begin
        u_seq_chk.corrupt_commit(100, 32'h0000_0001);
        u_seq_chk.corrupt_commit(250, 32'h0000_0001);
        corrupt_at = 250;
        cause       = CAUSE_BUDGET;
        escalates   = 1'b1;
        restarted   = 1'b0;
        clear_early = 1'b1;
      end
      default: tb_error("unknown fault kind");
    endcase
    record_stop = 1'b0;
    fork
      record_first_run();
      begin
        start_program(ops, 1'b0);
        if (clear_early) begin
          // The record must take the later event, so clear it once the first is in
          while (!pri_restore.active && !safe_state) @(posedge clk);
          if (kind == "budget_second") begin
            while (restore_count == 0) @(posedge clk);
            wait_cycles(200);
          end
          apb_write(REG_CTRL, CTRL_CLR_FAULT);
          apb_read(REG_STATUS, status);
          if (status[STATUS_FAULT_VALID] && !safe_state) tb_error("STATUS.fault_valid high after CLR_FAULT");
        end
        wait_quiet(40_000, escalates);
        if (escalates) begin
          if (!safe_state) tb_error("no safe state");
          wait_cycles(50);
        end
        record_stop = 1'b1;
      end
    join
    if (!escalates) check_end(rollbacks, 1'b1);
    apb_read(REG_STATUS, status);
    if (!status[STATUS_FAULT_VALID]) tb_error("STATUS.fault_valid low with a recorded fault");
    apb_expect(REG_ROLLBACKS, 32'(rollbacks), "ROLLBACKS");
    read_record(first);
    check_record(first, cause, restarted, mismatch, escalates, !clear_early);
    if (corrupt_at >= 0 && (int'(first.instr_idx) > corrupt_at || int'(first.instr_idx) + int'(cfg_interval) <= corrupt_at)) begin
      tb_error($sformatf("failed epoch from instruction %0d cannot hold the corrupted instruction %0d",
                         first.instr_idx, corrupt_at));
    end

    // Latched: later events leave it alone, CLR_FAULT frees it
    wait_cycles(100);
    read_record(last);
    if (!same_record(first, last)) tb_error("fault record changed after it latched");
    apb_write(REG_CTRL, CTRL_CLR_FAULT);
    apb_read(REG_FAULT_CAUSE, status);
    if (status[31]) tb_error($sformatf("FAULT_CAUSE 0x%08x valid after CLR_FAULT", status));
    apb_read(REG_STATUS, status);
    if (status[STATUS_FAULT_VALID]) tb_error("STATUS.fault_valid high after CLR_FAULT");
  endtask

  // ==========================================================================
  // Parameter apply under traffic
  // ==========================================================================
  typedef struct {
    int unsigned delay;
    int unsigned interval;
    logic [31:0] dev_base;
    logic [31:0] dev_mask;
    logic [31:0] act_base;
    logic [31:0] act_mask;
    logic [31:0] spec_base;
    logic [31:0] spec_mask;
  } apply_cfg_t;

  // Completed applies: the write, the last poll that saw it pending, the first
  // that saw it done, and the configuration from then on
  longint     apply_written[$];
  longint     apply_pending_seen[$];
  longint     apply_done_seen[$];
  apply_cfg_t apply_config[$];
  apply_cfg_t apply_base_cfg;
  apply_cfg_t model_cfg;
  bit         follow_stop;
  bit         follow_armed;

  function automatic apply_cfg_t reset_cfg();
    apply_cfg_t cfg;
    cfg = '{DELAY_RESET, INTERVAL_RESET, DEV_BASE_RESET, DEV_MASK_RESET, ACT_BASE_RESET, ACT_MASK_RESET,
            SPEC_BASE_RESET, SPEC_MASK_RESET};
    return cfg;
  endfunction

  function automatic bit spec_read(apply_cfg_t cfg, logic [31:0] addr);
    return in_spec_window(addr, cfg.spec_base[0], {cfg.spec_base[31:2], 2'b00}, cfg.spec_mask);
  endfunction

  function automatic bit cfg_device(apply_cfg_t cfg, logic [31:0] addr);
    return in_region(addr, cfg.dev_base, cfg.dev_mask) || in_region(addr, cfg.act_base, cfg.act_mask);
  endfunction

  // Configuration in force at a cycle, none between an apply's write and its load
  function automatic bit cfg_at(longint at, output apply_cfg_t cfg);
    cfg = apply_base_cfg;
    foreach (apply_written[i]) begin
      if (at > apply_written[i] && at <= apply_done_seen[i]) return 1'b0;
      if (at > apply_done_seen[i]) cfg = apply_config[i];
    end
    return 1'b1;
  endfunction

  // Parameters in with the cores in reset, and the testbench's starting point
  task apply_start(int unsigned delay, int unsigned interval);
    configure(delay, interval);
    model_cfg          = reset_cfg();
    model_cfg.delay    = delay;
    model_cfg.interval = interval;
    apply_base_cfg     = model_cfg;
    apply_written.delete();
    apply_pending_seen.delete();
    apply_done_seen.delete();
    apply_config.delete();
  endtask

  // Each mask opens fully first, so that every intermediate pair is legal
  task write_shadows(apply_cfg_t cfg);
    apb_write(REG_DELAY, cfg.delay);
    apb_write(REG_INTERVAL, cfg.interval);
    apb_write(REG_DEV_MASK, 32'hFFFF_FFFF);
    apb_write(REG_DEV_BASE, cfg.dev_base);
    apb_write(REG_DEV_MASK, cfg.dev_mask);
    apb_write(REG_ACT_MASK, 32'hFFFF_FFFF);
    apb_write(REG_ACT_BASE, cfg.act_base);
    apb_write(REG_ACT_MASK, cfg.act_mask);
    if (cfg.spec_base != model_cfg.spec_base || cfg.spec_mask != model_cfg.spec_mask) write_spec_shadows(cfg);
  endtask

  task write_spec_shadows(apply_cfg_t cfg);
    apb_write(REG_SPEC_MASK, 32'hFFFF_FFFC);
    apb_write(REG_SPEC_BASE, cfg.spec_base);
    apb_write(REG_SPEC_MASK, cfg.spec_mask);
  endtask

  // The models follow the block once the apply is seen done. Tests keep the
  // addresses whose class changes away from the apply itself.
  task models_take(apply_cfg_t cfg);
    model_cfg = cfg;
    set_regions(cfg.dev_base, cfg.dev_mask, cfg.act_base, cfg.act_mask);
    u_ref.interval = cfg.interval;
    cfg_interval   = cfg.interval;
  endtask

  // The checker's lag changes where the primary is halted and the checker has
  // caught up, which the apply passes through before it loads
  task follow_delay(int unsigned delay);
    while (!follow_stop) begin
      @(negedge clk);
      if (follow_armed && pri_core_in.halt && u_ref.pri_beat_cycles.size() == 0 && !pri_restore.active) begin
        u_ref.delay = delay;
        cfg_delay   = delay;
      end
    end
  endtask

  // CTRL.APPLY with the shadows already written, then STATUS polled until the load
  task apply_ctrl(apply_cfg_t cfg, bit check_active = 1'b1);
    logic [31:0] status;
    longint written;
    longint pending_seen;
    int unsigned polls;
    follow_stop  = 1'b0;
    follow_armed = 1'b0;
    fork
      follow_delay(cfg.delay);
      begin
        apb_write(REG_CTRL, CTRL_APPLY);
        written      = longint'(apb_driver.last_cycle);
        follow_armed = 1'b1;
        pending_seen = written;
        polls        = 0;
        do begin
          apb_read(REG_STATUS, status);
          if (status[STATUS_APPLY_PENDING]) pending_seen = longint'(apb_last_cycle);
          polls++;
        end while (status[STATUS_APPLY_PENDING] && polls < 4000);
        if (status[STATUS_APPLY_PENDING]) tb_error("parameter apply never completed");
        u_ref.apply_loaded(64'(pending_seen), apb_last_cycle, cfg.interval);
        models_take(cfg);
        apply_written.push_back(written);
        apply_pending_seen.push_back(pending_seen);
        apply_done_seen.push_back(longint'(apb_last_cycle));
        apply_config.push_back(cfg);
        $display("tb: apply written at %0d, pending at %0d, done by %0d (D %0d, INTERVAL %0d, window 0x%08x/0x%08x)",
                 written, pending_seen, apb_last_cycle, cfg.delay, cfg.interval, cfg.spec_base, cfg.spec_mask);
        follow_stop = 1'b1;
      end
    join
    u_ref.delay = cfg.delay;
    cfg_delay   = cfg.delay;
    if (check_active) expect_active_equal_shadow("after the apply");
  endtask

  task apply_now(apply_cfg_t cfg);
    write_shadows(cfg);
    apply_ctrl(cfg);
  endtask

  // Per device-class load: request accepted, AR issued, and the class seen
  typedef struct {
    logic [31:0] addr;
    longint      request;
    longint      issue;
  } devload_t;

  typedef struct {
    logic [31:0] addr;
    longint      cycle;
  } checker_load_t;

  devload_t      devloads[$];
  checker_load_t checker_loads[$];
  checker_load_t write_responses[$];
  logic [31:0]   write_addresses[$];
  int unsigned   address_uses[logic [31:0]];
  longint        address_last_use[logic [31:0]];
  longint        halt_start[$];
  longint        halt_stop[$];
  int unsigned   held_judged[3];
  bit            watch_stop;

  task watch_device_loads();
    devload_t open;
    bit is_open;
    bit halt_open;
    is_open   = 1'b0;
    halt_open = 1'b0;
    while (!watch_stop) begin
      @(negedge clk);
      if (pri_core_in.halt && !halt_open) begin
        halt_start.push_back(longint'(cycle));
        halt_stop.push_back(-1);
        halt_open = 1'b1;
      end
      if (!pri_core_in.halt && halt_open) begin
        halt_stop[$] = longint'(cycle);
        halt_open    = 1'b0;
      end
      if (chk_data_req.valid && chk_core_in.data_ready && !chk_core_in.halt && !chk_data_req.write) begin
        checker_loads.push_back('{chk_data_req.addr, longint'(cycle)});
      end
      if (axi_awvalid && axi_awready) write_addresses.push_back(axi_awaddr);
      if (axi_bvalid && axi_bready && write_addresses.size() != 0) begin
        write_responses.push_back('{write_addresses.pop_front(), longint'(cycle)});
      end
      if (is_open && axi_arvalid && axi_arready && !axi_arprot[2]) begin
        open.issue = longint'(cycle);
        devloads.push_back(open);
        is_open = 1'b0;
      end
      if (is_open && pri_core_in.data_rsp_valid) is_open = 1'b0;
      if (pri_data_req.valid && pri_core_in.data_ready && !pri_core_in.halt && !pri_data_req.write) begin
        open    = '{pri_data_req.addr, longint'(cycle), -1};
        is_open = 1'b1;
      end
      if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid) begin
        logic [31:0] word;
        word = {pri_commit.mem_addr[31:2], 2'b00};
        address_uses[word]     = address_uses.exists(word) ? address_uses[word] + 1 : 1;
        address_last_use[word] = longint'(cycle);
      end
    end
  endtask

  // First apply that a load's request and issue span: requested before the
  // load of the apply and issued after its CTRL write
  function automatic int apply_around(longint request, longint issue);
    foreach (apply_written[i]) begin
      if (request <= apply_done_seen[i] && issue > apply_written[i]) return i;
    end
    return -1;
  endfunction

  // The primary's halt that holds an apply's load: the longest that overlaps
  // the last poll that saw the apply pending and the first that saw it done.
  // Its end is the primary's release.
  function automatic bit apply_halt(int k, output longint start, output longint released_at);
    int best;
    best = -1;
    foreach (halt_start[i]) begin
      if (halt_start[i] <= apply_done_seen[k] && (halt_stop[i] < 0 || halt_stop[i] > apply_pending_seen[k])) begin
        if (best < 0 || (halt_stop[i] < 0) ||
            (halt_stop[best] >= 0 && halt_stop[i] - halt_start[i] > halt_stop[best] - halt_start[best])) begin
          best = i;
        end
      end
    end
    if (best < 0 || halt_stop[best] < 0) return 1'b0;
    start   = halt_start[best];
    released_at = halt_stop[best];
    return 1'b1;
  endfunction

  // Wait of a load issued under one configuration: a normal load and a
  // speculative read leave at once, a checked read waits at least D
  function automatic void judge_wait(apply_cfg_t cfg, devload_t load, longint from, string what,
                                     ref int unsigned counts[3]);
    longint waited;
    waited = load.issue - from;
    if (!cfg_device(cfg, load.addr)) begin
      counts[0]++;
      if (waited > 2) tb_error($sformatf("normal load of 0x%08x%s issued %0d cycles late (cycle %0d)", load.addr,
                                         what, waited, load.issue));
    end else if (spec_read(cfg, load.addr)) begin
      counts[1]++;
      if (waited > 2) tb_error($sformatf("speculative read of 0x%08x%s issued %0d cycles late (cycle %0d)",
                                         load.addr, what, waited, load.issue));
    end else begin
      counts[2]++;
      if (waited < cfg.delay) begin
        tb_error($sformatf("checked read of 0x%08x%s issued %0d cycles after its request, D is %0d (cycle %0d)",
                           load.addr, what, waited, cfg.delay, load.issue));
      end
    end
  endfunction

  // A device-class request not on AR when an apply is accepted is held until
  // the load, then classed under the new regions and window and goes on as a
  // new request of the released primary. The apply is accepted two cycles
  // after its write at the earliest and before the primary is halted for it,
  // and the load lies between the polls that saw it pending and done.
  function void check_load_classes(int unsigned min_judged);
    apply_cfg_t cfg;
    apply_cfg_t old_cfg;
    int unsigned counts[3];
    int unsigned early;
    int          k;
    longint      halted;
    longint      released_at;
    longint      ready_at;
    bit          seen;
    counts      = '{0, 0, 0};
    held_judged = '{0, 0, 0};
    early       = 0;
    foreach (devloads[i]) begin
      k = apply_around(devloads[i].request, devloads[i].issue);
      if (k < 0) begin
        if (!cfg_at(devloads[i].request, cfg)) begin
          tb_error($sformatf("no configuration for the load of 0x%08x requested at %0d", devloads[i].addr,
                             devloads[i].request));
          continue;
        end
        judge_wait(cfg, devloads[i], devloads[i].request, "", counts);
        continue;
      end
      old_cfg = apply_base_cfg;
      if (k != 0) old_cfg = apply_config[k - 1];

      // Not device-class before the load, or issued before the acceptance
      if (!cfg_device(old_cfg, devloads[i].addr) || devloads[i].issue <= apply_written[k] + 1) begin
        judge_wait(old_cfg, devloads[i], devloads[i].request, " before an apply", counts);
        continue;
      end
      if (!apply_halt(k, halted, released_at)) begin
        tb_error($sformatf("no halt of the primary around the load of apply %0d", k));
        continue;
      end

      // Issued before the load: legal only before the acceptance
      if (devloads[i].issue <= apply_pending_seen[k]) begin
        if (halted >= apply_written[k] + 2 && devloads[i].issue >= halted) begin
          tb_error($sformatf("device read of 0x%08x issued at %0d while held for apply %0d (halt from %0d, still pending at %0d)",
                             devloads[i].addr, devloads[i].issue, k, halted, apply_pending_seen[k]));
        end else begin
          early++;
          $display("tb: read of 0x%08x requested %0d, issued %0d before apply %0d was accepted (written %0d, halt from %0d)",
                   devloads[i].addr, devloads[i].request, devloads[i].issue, k, apply_written[k], halted);
          judge_wait(old_cfg, devloads[i], devloads[i].request, " before an apply's acceptance", counts);
        end
        continue;
      end

      // Requested once the primary was released: an ordinary new request
      cfg = apply_config[k];
      if (devloads[i].request >= released_at) begin
        judge_wait(cfg, devloads[i], devloads[i].request, " after an apply", counts);
        continue;
      end

      // Held, then a new request under the new configuration
      if (!cfg_device(cfg, devloads[i].addr)) held_judged[0]++;
      else if (spec_read(cfg, devloads[i].addr)) held_judged[1]++;
      else held_judged[2]++;
      $display("tb: read of 0x%08x requested %0d, held for apply %0d (halt %0d to %0d, load after %0d), issued %0d",
               devloads[i].addr, devloads[i].request, k, halted, released_at, apply_pending_seen[k],
               devloads[i].issue);
      // A new device-class request also waits for the B response of every
      // older device-class store, which the apply does not wait for
      ready_at = released_at;
      foreach (write_responses[j]) begin
        if (write_responses[j].cycle < devloads[i].issue && write_responses[j].cycle > ready_at &&
            cfg_device(cfg, write_responses[j].addr)) begin
          ready_at = write_responses[j].cycle;
        end
      end
      if (devloads[i].issue > ready_at + 2) begin
        tb_error($sformatf("held read of 0x%08x issued at %0d, the primary was released at %0d after apply %0d and the last device-class write answered at %0d",
                           devloads[i].addr, devloads[i].issue, released_at, k, ready_at));
      end
      if (cfg_device(cfg, devloads[i].addr) && !spec_read(cfg, devloads[i].addr)) begin
        seen = 1'b0;
        foreach (checker_loads[j]) begin
          if (checker_loads[j].addr == devloads[i].addr && checker_loads[j].cycle >= devloads[i].request &&
              checker_loads[j].cycle < devloads[i].issue) seen = 1'b1;
        end
        if (!seen) begin
          tb_error($sformatf("held read of 0x%08x became checked and was issued at %0d before the checker's request",
                             devloads[i].addr, devloads[i].issue));
        end
      end
    end
    $display("tb: loads judged: %0d normal, %0d speculative, %0d checked, %0d of them issued before an apply was accepted",
             counts[0], counts[1], counts[2], early);
    $display("tb: held across an apply and judged under the new configuration: %0d normal, %0d speculative, %0d checked",
             held_judged[0], held_judged[1], held_judged[2]);
    if (counts[1] + counts[2] < min_judged) tb_error("too few device-class loads judged");
  endfunction

  // Traffic that touches only addresses whose class never changes
  function void stable_traffic(ref seq_op_t ops[$], input int unsigned count, input bit device_reads);
    int unsigned roll;
    for (int i = 0; i < count; i++) begin
      roll = $urandom % 100;
      if (roll < 30) ops.push_back(op_alu(1 + $urandom % 30, $urandom, $urandom % 31));
      else if (roll < 55) ops.push_back(op_store(DATA_BASE + 4 * ($urandom % 16), $urandom, random_strobe()));
      else if (roll < 80) ops.push_back(op_load(1 + $urandom % 30, DATA_BASE + 4 * ($urandom % 16)));
      else if (roll < 90 && device_reads) ops.push_back(op_load(1 + $urandom % 30, SENSOR_BASE + 4 * ($urandom % 4)));
      else ops.push_back(op_csr_multi(33 + $urandom % 28, $urandom));
    end
  endfunction

  // D and INTERVAL changed under stores, loads and device reads
  task test_apply_traffic(string what);
    seq_op_t ops[$];
    apply_cfg_t cfg;
    apply_start(32, 256);
    random_data_init(16);
    random_program(ops, 1500, 1'b1, 1'b0);
    start_program(ops, 1'b0);
    watch_stop = 1'b0;
    fork
      watch_device_loads();
      begin
        cfg = model_cfg;
        if (what == "delay") begin
          while (pri_retired() < 300) @(posedge clk);
          cfg.delay = 1;
          apply_now(cfg);
          while (pri_retired() < 800) @(posedge clk);
          cfg.delay = 32;
          apply_now(cfg);
          while (pri_retired() < 1100) @(posedge clk);
          cfg.delay = 13;
          apply_now(cfg);
        end else begin
          while (pri_retired() < 300) @(posedge clk);
          cfg.interval = 16;
          apply_now(cfg);
          while (pri_retired() < 800) @(posedge clk);
          cfg.interval = 65536;
          apply_now(cfg);
          while (pri_retired() < 1100) @(posedge clk);
          cfg.interval = 16;
          cfg.delay    = 8;
          apply_now(cfg);
        end
        wait_quiet(150_000);
        watch_stop = 1'b1;
      end
    join
    check_end();
    expect_active_equal_shadow("at the end");
    if (apply_written.size() != 3) tb_error("an apply did not complete");
    check_load_classes(5);
  endtask

  // Device and actuator regions moved: 0x4010_0000 and 0x5000_0040 stop
  // being device-class and 0x6000_0040 becomes an actuator address
  task test_apply_regions();
    seq_op_t ops[$];
    apply_cfg_t cfg;
    logic [31:0] reclassed[3];
    int unsigned phase_end;
    reclassed = '{32'h4010_0000, 32'h5000_0040, 32'h6000_0040};
    apply_start(8, 64);
    random_data_init(16);
    init_memory(32'h6000_0040, 32'h6000_0040);

    // Phase 1 with the reset regions, a stretch that avoids the moved
    // addresses, then phase 2 with the new regions
    for (int phase = 0; phase < 2; phase++) begin
      for (int i = 0; i < 40; i++) begin
        stable_traffic(ops, 4, 1'b1);
        case (i % 5)
          0: ops.push_back(op_load(3, reclassed[0]));
          1: ops.push_back(op_load(4, reclassed[1]));
          2: ops.push_back(op_load(5, reclassed[2]));
          3: ops.push_back(op_store(reclassed[1], 32'hAC00_0000 + i, 4'hF));
          default: ops.push_back(op_store(reclassed[2], 32'h6A00_0000 + i, 4'hF));
        endcase
      end
      if (phase == 0) begin
        phase_end = ops.size();
        stable_traffic(ops, 150, 1'b1);
      end
    end
    start_program(ops, 1'b0);
    watch_stop = 1'b0;
    fork
      watch_device_loads();
      begin
        while (pri_retired() < phase_end + 5) @(posedge clk);
        cfg = model_cfg;
        cfg.dev_mask = 32'hFFFF_0000;
        cfg.act_base = 32'h6000_0000;
        apply_now(cfg);
        if (pri_retired() >= phase_end + 150) tb_error("the apply ended after the moved addresses came back");
        foreach (reclassed[i]) begin
          if (address_last_use.exists(reclassed[i]) && address_last_use[reclassed[i]] > apply_written[0] &&
              address_last_use[reclassed[i]] <= apply_done_seen[0]) begin
            tb_error($sformatf("0x%08x used while the apply was pending", reclassed[i]));
          end
        end
        wait_quiet(100_000);
        watch_stop = 1'b1;
      end
    join
    check_end();
    expect_active_equal_shadow("at the end");
    check_load_classes(20);
    foreach (reclassed[i]) begin
      if (address_uses[reclassed[i]] < 16) tb_error($sformatf("0x%08x used only %0d times", reclassed[i],
                                                              address_uses[reclassed[i]]));
    end
  endtask

  // Speculative-read window switched on, moved and switched off under traffic
  task test_apply_spec_window();
    seq_op_t ops[$];
    apply_cfg_t cfg;
    int unsigned marks[3];
    apply_start(8, 64);
    random_data_init(16);
    for (int phase = 0; phase < 4; phase++) begin
      for (int i = 0; i < 30; i++) begin
        stable_traffic(ops, 3, 1'b0);
        ops.push_back(op_load(6, SENSOR_BASE + 32'h100 + 32'(4 * (i % 8))));
        ops.push_back(op_load(7, SENSOR_BASE + 32'h800 + 32'(4 * (i % 8))));
      end
      if (phase < 3) begin
        marks[phase] = ops.size();
        stable_traffic(ops, 120, 1'b0);
      end
    end
    start_program(ops, 1'b0);
    watch_stop = 1'b0;
    fork
      watch_device_loads();
      begin
        cfg = model_cfg;
        for (int phase = 0; phase < 3; phase++) begin
          while (pri_retired() < marks[phase] + 5) @(posedge clk);
          case (phase)
            0: begin
              cfg.spec_mask = 32'hFFFF_FF00;
              cfg.spec_base = SENSOR_BASE + 32'h100 + 32'h1;
            end
            1: cfg.spec_base = SENSOR_BASE + 32'h800 + 32'h1;
            default: cfg.spec_base = SENSOR_BASE + 32'h800;
          endcase
          apply_now(cfg);
        end
        wait_quiet(100_000);
        watch_stop = 1'b1;
      end
    join
    check_end();
    expect_active_equal_shadow("at the end");
    check_load_classes(150);
  endtask

  // Apply with a device-region change pending while a mismatch is found. The
  // replayed load must still be answered from the log under the old region.
  task test_apply_mismatch_region();
    seq_op_t ops[$];
    apply_cfg_t cfg;
    logic [31:0] sensor;
    logic [31:0] status;
    longint done_cycle;
    apply_start(8, 64);
    sensor = SENSOR_BASE + 32'h300;
    u_mem.preload_sensor(sensor, 32'h0DE7_1CE5);
    alu_program(ops, 60);
    ops.push_back(op_load(31, sensor));
    alu_program(ops, 300);
    u_seq_chk.corrupt_commit(62, 32'h0000_0008);
    start_program(ops, 1'b0);
    while (pri_retired() < 64) @(posedge clk);
    cfg = model_cfg;
    cfg.dev_base = 32'h6000_0000;
    cfg.spec_mask = 32'hFFFF_FF00;
    cfg.spec_base = sensor & 32'hFFFF_FF00 | 32'h1;
    apply_now(cfg);
    done_cycle = apply_done_seen[0];
    if (restore_count == 0) tb_error("the mismatch was not found before the apply completed");
    else if (restore_end_cycle < 0 || done_cycle < restore_end_cycle) tb_error("the apply completed inside the restore");
    apb_read(REG_STATUS, status);
    if (status[STATUS_RECOVERY] || status[STATUS_REPLAY]) tb_error("recovery or replay after the apply completed");
    wait_quiet(40_000);
    check_end(1, 1'b1);
    if (u_mem.sensor_reads[sensor] != 1) tb_error($sformatf("sensor read %0d times", u_mem.sensor_reads[sensor]));
    if (u_seq_pri.image_word(31) != 32'h0DE7_1CE5 || u_seq_chk.image_word(31) != 32'h0DE7_1CE5) begin
      tb_error("replayed device data lost");
    end
  endtask

  // Apply written in every cycle of a device read's life, each changing the
  // window so that a held read is classified again. The last applies land
  // just before a request and cycle through the classes: a speculative read
  // becomes checked, a checked read speculative, and a speculative read
  // leaves the device region.
  task test_apply_device_read_life();
    seq_op_t ops[$];
    apply_cfg_t cfg;
    logic [31:0] sensor[$];
    int unsigned load_at[$];
    int unsigned reads[logic [31:0]];
    longint request_at[logic [31:0]];
    longint issue_at[logic [31:0]];
    longint return_at[logic [31:0]];
    longint commit_at[logic [31:0]];
    logic [31:0] open_reads[$];
    int unsigned phases[5];
    string phase_names[5];
    int unsigned count;
    int unsigned offset[$];
    int unsigned kind[$];
    apply_start(8, 64);
    u_mem.device_latency = 12;
    count = 52;
    for (int i = 0; i < count; i++) begin
      offset.push_back((i < 40) ? i : (i - 40) / 4);
      kind.push_back((i < 40) ? i % 2 : ((i % 4 == 3) ? 2 : i % 2));
      alu_program(ops, 60);
      ops.push_back(op_store(DATA_BASE + 32'(4 * (i % 16)), 32'(i), 4'hF));
      sensor.push_back(SENSOR_BASE + 32'h1000 + 32'(16 * i));
      load_at.push_back(ops.size());
      ops.push_back(op_load(31, sensor[i]));
      ops.push_back(op_alu(10, 32'h1, 31));
      u_mem.preload_sensor(sensor[i], 32'h5E00_0000 + i);
      init_memory(sensor[i], 32'h5E00_0000 + i);
    end
    alu_program(ops, 40);
    start_program(ops, 1'b0);
    watch_stop = 1'b0;
    fork
      watch_device_loads();

      // Life of each read: request accepted, AR, R and commit
      while (!watch_stop) begin
        @(negedge clk);
        if (pri_data_req.valid && pri_core_in.data_ready && !pri_core_in.halt && !pri_data_req.write &&
            !request_at.exists(pri_data_req.addr)) request_at[pri_data_req.addr] = longint'(cycle);
        if (axi_rvalid && axi_rready && open_reads.size() != 0) begin
          logic [31:0] done_addr;
          done_addr = open_reads.pop_front();
          if (!return_at.exists(done_addr)) return_at[done_addr] = longint'(cycle);
        end
        if (axi_arvalid && axi_arready) begin
          open_reads.push_back(axi_araddr);
          if (!axi_arprot[2]) begin
            reads[axi_araddr] = reads.exists(axi_araddr) ? reads[axi_araddr] + 1 : 1;
            if (!issue_at.exists(axi_araddr)) issue_at[axi_araddr] = longint'(cycle);
          end
        end
        if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid && !pri_commit.mem_write &&
            !commit_at.exists(pri_commit.mem_addr)) commit_at[pri_commit.mem_addr] = longint'(cycle);
      end
      begin
        cfg = model_cfg;
        for (int i = 0; i < count; i++) begin
          // Land the write some cycles after the commit four instructions ahead of the load
          cfg.spec_mask = 32'hFFFF_F000;
          cfg.spec_base = (kind[i] == 0) ? (SENSOR_BASE + 32'h1000 + 32'h1) : 32'h0;
          cfg.dev_base  = (kind[i] == 2) ? 32'h6000_0000 : DEV_BASE_RESET;
          write_shadows(cfg);
          if (pri_retired() >= load_at[i] - 4) tb_error($sformatf("shadows of apply %0d written too late", i));
          while (pri_retired() < load_at[i] - 4) @(posedge clk);
          wait_cycles(offset[i]);
          apply_ctrl(cfg, 1'b0);
        end
        wait_quiet(100_000);
        watch_stop = 1'b1;
      end
    join
    check_end();
    expect_active_equal_shadow("at the end");
    foreach (sensor[i]) begin
      if (!reads.exists(sensor[i]) || reads[sensor[i]] != 1) begin
        tb_error($sformatf("device read %0d (0x%08x) issued %0d times", i, sensor[i],
                           reads.exists(sensor[i]) ? reads[sensor[i]] : 0));
      end
    end

    // Where in the read's life each apply landed; every stage must be hit
    phase_names = '{"before the request", "request to AR", "AR to R", "R to commit", "after the commit"};
    phases      = '{0, 0, 0, 0, 0};
    foreach (sensor[i]) begin
      longint written;
      int phase;
      if (i >= apply_written.size() || !request_at.exists(sensor[i]) || !issue_at.exists(sensor[i]) ||
          !return_at.exists(sensor[i]) || !commit_at.exists(sensor[i])) begin
        tb_error($sformatf("life of device read %0d incomplete", i));
        continue;
      end
      written = apply_written[i];
      if (written < request_at[sensor[i]]) phase = 0;
      else if (written < issue_at[sensor[i]]) phase = 1;
      else if (written < return_at[sensor[i]]) phase = 2;
      else if (written < commit_at[sensor[i]]) phase = 3;
      else phase = 4;
      phases[phase]++;
      $display("tb: apply %0d written at %0d: read requested %0d, AR %0d, R %0d, commit %0d (%s)", i, written,
               request_at[sensor[i]], issue_at[sensor[i]], return_at[sensor[i]], commit_at[sensor[i]],
               phase_names[phase]);
    end
    foreach (phases[i]) begin
      $display("tb: %0d applies written %s", phases[i], phase_names[i]);
      if (phases[i] == 0) tb_error($sformatf("no apply written %s", phase_names[i]));
    end
    check_load_classes(10);
    if (held_judged[0] == 0) tb_error("no held read left the device region");
    if (held_judged[1] == 0) tb_error("no held read became speculative");
    if (held_judged[2] == 0) tb_error("no held read became checked");
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  int unsigned reset_quiet_errors;
  longint      reset_release_cycle;

  // Every ready and valid output of the block, in the cycle it is sampled
  function automatic void check_outputs_quiet(string when);
    string bad;
    bad = "";
    if (axi_awvalid) bad = {bad, " awvalid"};
    if (axi_wvalid) bad = {bad, " wvalid"};
    if (axi_arvalid) bad = {bad, " arvalid"};
    if (axi_bready) bad = {bad, " bready"};
    if (axi_rready) bad = {bad, " rready"};
    if (apb_pready) bad = {bad, " pready"};
    if (pri_core_in.fetch_ready || pri_core_in.fetch_rsp_valid || pri_core_in.data_ready ||
        pri_core_in.data_rsp_valid) bad = {bad, " primary bundle"};
    if (chk_core_in.fetch_ready || chk_core_in.fetch_rsp_valid || chk_core_in.data_ready ||
        chk_core_in.data_rsp_valid) bad = {bad, " checker bundle"};
    if (bad != "") begin
      reset_quiet_errors++;
      if (reset_quiet_errors < 10) tb_error($sformatf("in reset (%s):%s", when, bad));
    end
  endfunction

  // Called at a falling edge: reset asserted between clock edges with an APB
  // read left in its access phase
  task reset_block(int unsigned hold_cycles);
    apb_driver.bus.psel    = 1'b1;
    apb_driver.bus.penable = 1'b0;
    apb_driver.bus.pwrite  = 1'b0;
    apb_driver.bus.paddr   = REG_STATUS;
    apb_driver.bus.pstrb   = 4'h0;
    @(posedge clk);
    apb_driver.bus.penable <= 1'b1;
    #3;
    rst_n     = 1'b0;
    pri_rst_n = 1'b0;
    chk_rst_n = 1'b0;
    #1;
    check_outputs_quiet("just after the falling edge");
    apb_driver.idle();
    repeat (hold_cycles) begin
      @(negedge clk);
      check_outputs_quiet("at a falling clock edge");
      @(posedge clk);
      #1;
      check_outputs_quiet("just after a rising clock edge");
    end
    @(negedge clk);

    // Testbench state follows the block
    u_ref.reset_state();
    u_ref.rollbacks = 0;
    u_ref.memory    = u_mem.memory;
    u_ref.interval  = INTERVAL_RESET;
    u_ref.delay     = DELAY_RESET;
    set_regions(DEV_BASE_RESET, DEV_MASK_RESET, ACT_BASE_RESET, ACT_MASK_RESET);
    cfg_delay           = DELAY_RESET;
    cfg_interval        = INTERVAL_RESET;
    restore_count       = 0;
    first_commit_cycle  = -1;
    restore_start_cycle = -1;
    restore_end_cycle   = -1;
    safe_state_cycle    = -1;
    u_mem.ready_percent = 100;
    u_mem.write_latency_min = 1;
    u_mem.write_latency_max = 4;
    u_mem.read_latency_max  = 4;
    u_mem.device_latency    = 0;
  endtask

  // APB setup phase in the first cycle after reset, then the program with
  // both cores leaving reset with the block
  task restart_after_reset(seq_op_t ops[$]);
    logic [31:0] data;
    longint release_cycle;
    u_seq_pri.load_program(ops, 1'b1);
    u_seq_chk.load_program(ops, 1'b1);
    rst_n     = 1'b1;
    pri_rst_n = 1'b1;
    chk_rst_n = 1'b1;
    stall_enable = 1'b1;
    release_cycle = longint'(cycle);
    apb_driver.bus.psel    = 1'b1;
    apb_driver.bus.penable = 1'b0;
    apb_driver.bus.pwrite  = 1'b0;
    apb_driver.bus.paddr   = REG_ID;
    apb_driver.bus.pstrb   = 4'h0;
    fork
      begin
        // The checker's bundle holds halt for D cycles, the primary's does not
        string pattern;
        int unsigned held;
        pattern = "";
        held    = 0;
        for (int i = 0; i < DELAY_RESET + 4; i++) begin
          pattern = {pattern, chk_core_in.halt ? "1" : "0"};
          if (chk_core_in.halt && held == i) held++;
          if (i == 0 && pri_core_in.halt) tb_error("primary halted in the first cycle after reset");
          @(negedge clk);
        end
        $display("tb: checker halt after reset, cycle by cycle: %s", pattern);
        if (held != DELAY_RESET) tb_error($sformatf("checker halt held %0d cycles after reset, D is %0d", held,
                                                    DELAY_RESET));
      end
    join_none
    @(posedge clk);
    apb_driver.bus.penable <= 1'b1;
    @(negedge clk);
    if (!apb_pready) tb_error("APB not ready in the first access phase after reset");
    else if (apb_pslverr || apb_prdata != 32'h4259_4443) begin
      tb_error($sformatf("first read after reset: ID 0x%08x PSLVERR %b", apb_prdata, apb_pslverr));
    end
    @(posedge clk);
    apb_driver.idle();

    // Reset values seen again
    apb_expect(REG_ROLLBACKS, 32'h0, "ROLLBACKS after reset");
    apb_expect(REG_CONFIRMED_EPOCHS, 32'h0, "CONFIRMED_EPOCHS after reset");
    apb_expect(REG_FAULT_CAUSE, 32'h0, "FAULT_CAUSE after reset");
    apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, 32'(DELAY_RESET), "active DELAY after reset");
    apb_expect(REG_ECC_INJECT, 32'h0, "ECC_INJECT after reset");
    apb_read(REG_STATUS, data);
    if (data[STATUS_SAFE_STATE] || data[STATUS_RECOVERY] || data[STATUS_REPLAY] || data[STATUS_FAULT_VALID] ||
        data[STATUS_APPLY_PENDING]) begin
      tb_error($sformatf("STATUS 0x%08x after reset", data));
    end
    if (safe_state) tb_error("safe state held across reset");
    reset_release_cycle = release_cycle;
  endtask

  task test_reset_mid_traffic(string when);
    seq_op_t ops[$];
    int reads_open;
    int writes_open;
    int unsigned tries;
    bit ready;
    configure(5, 32);
    u_mem.ready_percent     = 60;
    u_mem.read_latency_max  = 12;
    u_mem.write_latency_min = 6;
    u_mem.write_latency_max = 20;
    random_data_init(16);
    random_program(ops, 600, 1'b1, 1'b0);
    if (when == "restore_early" || when == "restore_late") u_seq_chk.corrupt_commit(150, 32'h0000_0004);
    if (when == "safe_state") begin
      u_seq_chk.corrupt_commit(150, 32'h0000_0004);
      u_seq_chk.corrupt_commit(150, 32'h0000_0004);
    end
    watch_stop  = 1'b0;
    reads_open  = 0;
    writes_open = 0;
    ready       = 1'b0;
    fork
      while (!watch_stop) begin
        @(negedge clk);
        if (axi_arvalid && axi_arready) reads_open++;
        if (axi_rvalid && axi_rready) reads_open--;
        if (axi_awvalid && axi_awready) writes_open++;
        if (axi_bvalid && axi_bready) writes_open--;
      end
      begin
        start_program(ops, 1'b1);
        case (when)
          "traffic": begin
            tries = 0;
            while (!(reads_open != 0 && writes_open != 0 && pri_retired() > chk_retired() &&
                     pri_retired() > 200) && tries < 20000) begin
              @(negedge clk);
              tries++;
            end
          end
          "restore_early", "restore_late": begin
            while (!pri_restore.active) @(negedge clk);
            repeat (when == "restore_early" ? 2 : 60) @(negedge clk);
            if (!pri_restore.active) tb_error("the restore ended before the reset");
          end
          default: begin
            while (!safe_state) @(negedge clk);
            repeat (20) @(negedge clk);
          end
        endcase
        $display("tb: reset at cycle %0d, primary at %0d, checker at %0d, reads open %0d, writes open %0d, restore %0b",
                 cycle, pri_retired(), chk_retired(), reads_open, writes_open, pri_restore.active);
        if (when == "traffic" && (reads_open == 0 || writes_open == 0)) tb_error("no AXI transfer open at reset");
        watch_stop = 1'b1;
      end
    join
    reset_block(4);
    random_program(ops, 300, 1'b1, 1'b0);
    restart_after_reset(ops);
    wait_quiet(60_000);
    check_end();
    $display("tb: first primary commit %0d cycles after reset", first_commit_cycle - reset_release_cycle);
  endtask

  // ==========================================================================
  // Stall counter
  // ==========================================================================
  // Halt, a store waiting for its response, or a load accepted and not yet
  // on AR, answered or replayed, each cycle counted once
  task test_stall_own(string shape, int unsigned delay, int unsigned interval);
    seq_op_t ops[$];
    apply_cfg_t cfg;
    logic [31:0] counter;
    longint own;
    longint halted;
    longint store_held;
    longint load_held;
    bit store_open;
    bit load_open;
    bit load_issuing;
    bit done;
    apply_start(delay, interval);
    u_mem.ready_percent    = 100;
    u_mem.read_latency_max = 2;
    case (shape)
      "spec_window": begin
        cfg = model_cfg;
        cfg.spec_mask = 32'hFFFF_FF00;
        cfg.spec_base = SENSOR_BASE + 32'h1;
        apply_now(cfg);
        for (int i = 0; i < 200; i++) begin
          stable_traffic(ops, 4, 1'b0);
          ops.push_back(op_load(8, SENSOR_BASE + 32'(4 * (i % 16))));
          if (i % 5 == 0) ops.push_back(op_load(9, SENSOR_BASE + 32'h400 + 32'(4 * (i % 16))));
          if (i % 7 == 0) ops.push_back(op_store(ACTUATOR_BASE + 32'(4 * (i % 4)), 32'(i), 4'hF));
        end
      end
      "apply_hold": begin
        for (int i = 0; i < 60; i++) begin
          stable_traffic(ops, 10, 1'b0);
          ops.push_back(op_load(8, SENSOR_BASE + 32'(4 * (i % 16))));
        end
      end
      default: ;
    endcase
    apb_write(REG_CTRL, CTRL_CLR_COUNTERS);
    own          = 0;
    halted       = 0;
    store_held   = 0;
    load_held    = 0;
    store_open   = 1'b0;
    load_open    = 1'b0;
    load_issuing = 1'b0;
    done         = 1'b0;
    fork
      // The cycle after a speculative read's request is its issue at once,
      // not a wait, and counts only if the read is still there a cycle later
      while (!done) begin
        @(negedge clk);
        if (store_open && pri_core_in.data_rsp_valid) store_open = 1'b0;
        if (load_open && ((axi_arvalid && !axi_arprot[2]) || pri_core_in.data_rsp_valid)) load_open = 1'b0;
        if (pri_core_in.halt) halted++;
        else if (store_open) store_held++;
        else if (load_open && !load_issuing) load_held++;
        if (pri_core_in.halt || store_open || (load_open && !load_issuing)) own++;
        load_issuing = 1'b0;
        if (pri_data_req.valid && pri_core_in.data_ready && !pri_core_in.halt) begin
          if (pri_data_req.write) store_open = 1'b1;
          else if (u_ref.device_class(pri_data_req.addr)) begin
            load_open    = 1'b1;
            load_issuing = spec_read(model_cfg, pri_data_req.addr);
          end
        end
      end
      begin
        if (shape == "pitch_main") start_trace("pitch_main");
        else start_program(ops, 1'b0);
        if (shape == "apply_hold") begin
          // Applies that keep every value, each landing near a device read
          cfg = model_cfg;
          for (int i = 0; i < 12; i++) begin
            while (!(pri_data_req.valid && !pri_data_req.write && u_ref.device_class(pri_data_req.addr)) &&
                   !cores_finished()) @(posedge clk);
            if (cores_finished()) break;
            apply_ctrl(cfg, 1'b0);
            wait_cycles(100);
          end
        end
        wait_quiet(400_000);
        wait_cycles(20);
        apb_read(REG_STALL_CYCLES, counter);
        done = 1'b1;
      end
    join
    check_end();
    $display("tb: halt %0d, store held %0d, load held %0d", halted, store_held, load_held);
    $display("tb: STALL_CYCLES %0d, testbench count %0d", counter, own);
    if (longint'(counter) != own) tb_error($sformatf("STALL_CYCLES %0d, testbench counted %0d", counter, own));
    if (shape != "pitch_main" && load_held == 0) tb_error("no device-class load was held");
  endtask

  // ==========================================================================
  // Rollback over actuator writes at a long interval
  // ==========================================================================
  // Each actuator write closes its epoch, and the mismatch in the second
  // one rolls back over the writes behind it. The re-executed writes close
  // their epochs again, but each instruction of the confirmed run counts once
  // toward the epochs CONFIRMED_EPOCHS must reach.
  task test_rb_actuator_long(int unsigned interval);
    seq_op_t ops[$];
    longint fault_cycle;
    configure(8, interval);
    alu_program(ops, 40);
    for (int i = 0; i < 6; i++) begin
      ops.push_back(op_store(ACTUATOR_BASE + 32'(4 * i), 32'h5A00_0000 + 32'(i), 4'hF, 1 + i));
    end
    alu_program(ops, 60);
    u_seq_chk.corrupt_commit(41, 32'h0000_0100);
    u_seq_chk.corrupt_commit(42, 32'h0000_0100);
    start_program(ops, 1'b0);
    wait_quiet(40_000 + 4 * longint'(interval));
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    if (u_ref.actuator_stores <= 6) begin
      tb_error($sformatf("%0d actuator stores committed, so none was re-executed", u_ref.actuator_stores));
    end
    if (u_mem.device_writes.size() != 6) begin
      tb_error($sformatf("%0d actuator writes on AXI, expected 6", u_mem.device_writes.size()));
    end
  endtask

  // ==========================================================================
  // Whole-word rule
  // ==========================================================================
  typedef struct {
    logic [11:0] addr;
    int unsigned width;
    logic [31:0] current;
    logic [31:0] legal;
  } field_case_t;

  // Apply pending low, active DELAY at its old value and CYCLES unmoved
  task expect_ctrl_refused(logic [31:0] data, longint offset_before);
    logic [31:0] status;
    longint offset_after;
    apb_write(REG_CTRL, data, 1'b1);
    apb_read(REG_STATUS, status);
    if (status[STATUS_APPLY_PENDING]) tb_error($sformatf("apply pending after CTRL = 0x%08x", data));
    if (status[STATUS_FAULT_VALID] || status[STATUS_SAFE_STATE]) begin
      tb_error($sformatf("STATUS 0x%08x after CTRL = 0x%08x", status, data));
    end
    apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, 32'(DELAY_RESET), $sformatf("active DELAY after CTRL = 0x%08x", data));
    cycles_offset(offset_after);
    if (offset_after != offset_before) begin
      tb_error($sformatf("CYCLES restarted by CTRL = 0x%08x", data));
    end
  endtask

  task test_regs_whole_word();
    field_case_t cases[];
    logic [31:0] value;
    logic [31:0] ecc_fields;
    longint offset;

    // A shadow that differs from its active copy shows any apply
    apb_write(REG_DELAY, 32'd20);
    cycles_offset(offset);

    // CTRL holds bits [3:0]
    expect_ctrl_refused(32'h0000_0010, offset);
    expect_ctrl_refused(32'h8000_0000, offset);
    expect_ctrl_refused(32'hFFFF_FFF0, offset);
    expect_ctrl_refused(32'h8000_0001, offset);
    expect_ctrl_refused(32'h0000_0014, offset);
    for (int bit_index = 4; bit_index < 32; bit_index++) begin
      apb_write(REG_CTRL, CTRL_APPLY | (32'h1 << bit_index), 1'b1);
    end
    wait_cycles(20);
    expect_ctrl_refused(32'h4000_0001, offset);
    apb_expect(REG_DELAY, 32'd20, "DELAY shadow after refused CTRL writes");

    // Registers with a field narrower than the word
    cases = '{
        '{REG_DELAY,        6,  32'd20,   32'd12},
        '{REG_INTERVAL,     17, 32'd1000, 32'd300},
        '{REG_RETRY_BUDGET, 4,  32'd9,    32'd2},
        '{REG_WATCHDOG,     20, 32'd5000, 32'd700}
    };
    foreach (cases[i]) begin
      apb_write(cases[i].addr, cases[i].current);
      for (int bit_index = cases[i].width; bit_index < 32; bit_index++) begin
        apb_write(cases[i].addr, cases[i].legal | (32'h1 << bit_index), 1'b1);
        apb_read(cases[i].addr, value);
        if (value != cases[i].current) begin
          tb_error($sformatf("%s reads 0x%08x after a refused 0x%08x, expected 0x%08x", reg_name(cases[i].addr),
                             value, cases[i].legal | (32'h1 << bit_index), cases[i].current));
        end
      end
      write_check(cases[i].addr, cases[i].legal, 1'b0, cases[i].legal);
    end

    // SPEC_BASE bit 1 lies between its two fields
    apb_write(REG_SPEC_MASK, 32'hFFFF_0000);
    write_check(REG_SPEC_BASE, 32'h4000_0001, 1'b0, 32'h4000_0001);
    write_check(REG_SPEC_BASE, 32'h4000_0003, 1'b1, 32'h4000_0001);
    write_check(REG_SPEC_BASE, 32'h4000_0002, 1'b1, 32'h4000_0001);

    // ECC_INJECT ignores the bits outside its fields, so these are accepted
    ecc_fields = 32'h813F_3F7F;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (ecc_fields[bit_index]) continue;
      apb_write(REG_ECC_INJECT, 32'd5 | (32'd7 << 8) | (32'h1 << bit_index), 1'b0);
      apb_read(REG_ECC_INJECT, value);
      if ((value & ecc_fields) != (32'd5 | (32'd7 << 8))) begin
        tb_error($sformatf("ECC_INJECT fields 0x%08x after a write with bit %0d set", value & ecc_fields,
                           bit_index));
      end
    end
    apb_write(REG_ECC_INJECT, 32'h0);

    // Nothing reached the active copies
    apb_expect(REG_STATUS, 32'h0000_0040, "STATUS at the end");
    apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, 32'(DELAY_RESET), "active DELAY at the end");
    apb_expect(REG_INTERVAL + REG_ACTIVE_OFFSET, 32'(INTERVAL_RESET), "active INTERVAL at the end");
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run_test_regs(string name, output bit found);
    found = 1'b1;
    case (name)
      "regs_reset_values":        test_regs_reset_values();
      "regs_access":              test_regs_access();
      "regs_pslverr":             test_regs_pslverr();
      "regs_cycles":              test_regs_cycles();
`ifndef BYA_NETLIST
      "regs_cycles_wrap":         test_regs_cycles_wrap();
`endif
      "regs_confirmed_epochs":    test_regs_confirmed_epochs();
      "regs_counters_clear":      test_regs_counters_clear();
      "regs_clr_werr":            test_regs_clr_werr();
      "fault_record_mismatch":    test_fault_record("mismatch");
      "fault_record_timeout":     test_fault_record("timeout");
      "fault_record_watchdog":    test_fault_record("watchdog");
      "fault_record_checker_ahead": test_fault_record("checker_ahead");
      "fault_record_devreq":      test_fault_record("devreq");
      "fault_record_ecc":         test_fault_record("ecc");
      "fault_record_ecc_first":   test_fault_record("ecc_first");
      "fault_record_budget":      test_fault_record("budget");
      "fault_record_budget_second": test_fault_record("budget_second");
      "apply_delay_traffic":      test_apply_traffic("delay");
      "apply_interval_traffic":   test_apply_traffic("interval");
      "apply_regions":            test_apply_regions();
      "apply_spec_window":        test_apply_spec_window();
      "apply_mismatch_region":    test_apply_mismatch_region();
      "apply_device_read_life":   test_apply_device_read_life();
      "reset_open_transfers":     test_reset_mid_traffic("traffic");
      "reset_restore_early":      test_reset_mid_traffic("restore_early");
      "reset_restore_late":       test_reset_mid_traffic("restore_late");
      "reset_safe_state":         test_reset_mid_traffic("safe_state");
      "stall_own_main_d8_i256":   test_stall_own("pitch_main", 8, 256);
      "stall_own_main_d32_i16":   test_stall_own("pitch_main", 32, 16);
      "stall_own_spec_window":    test_stall_own("spec_window", 8, 64);
      "stall_own_apply_hold":     test_stall_own("apply_hold", 8, 64);
      "rb_actuator_long_i256":    test_rb_actuator_long(256);
      "rb_actuator_long_i4096":   test_rb_actuator_long(4096);
      "regs_whole_word":          test_regs_whole_word();
      default: found = 1'b0;
    endcase
  endtask

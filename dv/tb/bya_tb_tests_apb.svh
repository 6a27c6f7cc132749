// ============================================================================
// bya_tb_tests_apb.svh : top-level tests, APB transfers back to back
// ============================================================================

  // ==========================================================================
  // Register model of an idle block with both cores in reset
  // ==========================================================================
  localparam logic [31:0] ID_VALUE          = 32'h4259_4443;
  localparam logic [31:0] VERSION_VALUE     = 32'h0001_0000;
  localparam logic [31:0] STATUS_RESET      = 32'h0000_0040;
  localparam logic [31:0] ECC_INJECT_FIELDS = 32'h813F_3F7F;
  localparam int unsigned RETRY_BUDGET_MAX  = 15;
  localparam int unsigned ECC_BIT_MAX       = 38;
  localparam int unsigned CTRL_BITS         = 4;

  logic [31:0]       bus_shadow[logic [11:0]];
  logic [31:0]       bus_active[logic [11:0]];
  longint            bus_cycles_start;
  bya_apb_result_t   bus_results[$];

  function automatic void bus_model_reset();
    logic [11:0] list[$];
    active_params(list);
    bus_shadow.delete();
    bus_active.delete();
    foreach (list[i]) begin
      bus_shadow[list[i]] = param_reset(list[i]);
      bus_active[list[i]] = param_reset(list[i]);
    end
    bus_shadow[REG_ECC_INJECT] = param_reset(REG_ECC_INJECT);
    bus_cycles_start = 0;
  endfunction

  // Every mapped word, in address order
  function automatic void bus_mapped(ref logic [11:0] list[$]);
    list.delete();
    for (int unsigned addr = 0; addr < 12'h100; addr += 4) begin
      if (reg_kind(12'(addr)) != KIND_UNMAPPED) list.push_back(12'(addr));
    end
  endfunction

  // Ones from bit 31 down, nothing below them
  function automatic bit mask_run(logic [31:0] mask);
    logic [31:0] low;
    low = ~mask;
    return (low & (low + 32'd1)) == 32'd0;
  endfunction

  function automatic bit bus_write_legal(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
    if (strobe != 4'hF) return 1'b0;
    case (addr)
      REG_CTRL:         return data[31:CTRL_BITS] == 0;
      REG_DELAY:        return data >= DELAY_MIN && data <= DELAY_MAX;
      REG_INTERVAL:     return data >= INTERVAL_MIN && data <= INTERVAL_MAX;
      REG_DEV_BASE:     return (data & ~bus_shadow[REG_DEV_MASK]) == 0;
      REG_DEV_MASK:     return mask_run(data) && (bus_shadow[REG_DEV_BASE] & ~data) == 0;
      REG_ACT_BASE:     return (data & ~bus_shadow[REG_ACT_MASK]) == 0;
      REG_ACT_MASK:     return mask_run(data) && (bus_shadow[REG_ACT_BASE] & ~data) == 0;
      REG_RETRY_BUDGET: return data <= RETRY_BUDGET_MAX;
      REG_RETRY_WINDOW: return data >= 1;
      REG_WATCHDOG:     return data >= WATCHDOG_MIN && data < (32'h1 << WDOG_W);
      REG_ECC_INJECT:   return data[6:0] < IMAGE_WORDS && data[13:8] <= ECC_BIT_MAX && data[21:16] <= ECC_BIT_MAX;
      REG_SPEC_BASE:    return !data[1] && ({data[31:2], 2'b00} & ~bus_shadow[REG_SPEC_MASK]) == 0;
      REG_SPEC_MASK:    return mask_run(data) && data[1:0] == 2'b00 &&
                               ({bus_shadow[REG_SPEC_BASE][31:2], 2'b00} & ~data) == 0;
      default:          return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] bus_read_value(logic [11:0] addr, longint at);
    case (reg_kind(addr))
      KIND_RW:     return bus_shadow[addr];
      KIND_ACTIVE: return bus_active[addr - REG_ACTIVE_OFFSET];
      KIND_WO:     return 32'h0;
      default:     ;
    endcase
    case (addr)
      REG_ID:        return ID_VALUE;
      REG_VERSION:   return VERSION_VALUE;
      REG_STATUS:    return STATUS_RESET;
      REG_CYCLES_LO: return 32'(at - bus_cycles_start);
      default:       return 32'h0;
    endcase
  endfunction

  function automatic string bus_describe(bya_apb_transfer_t transfer);
    if (!transfer.write) return $sformatf("read %s", reg_name(transfer.addr));
    return $sformatf("write %s = 0x%08x strobes %b", reg_name(transfer.addr), transfer.wdata, transfer.strobe);
  endfunction

  // The model takes an accepted write. An apply is never modelled, so the
  // tests that use this model write APPLY only in refused words.
  function automatic void bus_take_write(logic [11:0] addr, logic [31:0] data, longint at);
    if (addr == REG_CTRL) begin
      if (data[0]) tb_error("the register model cannot follow an apply");
      if (data[2]) bus_cycles_start = at + 1;
      return;
    end
    bus_shadow[addr] = data;
  endfunction

  // Zero wait states and no idle cycle between the transfers of one burst
  function automatic void bus_check_timing(int index, string what);
    if (bus_results[index].waits != 0) begin
      tb_error($sformatf("%s: %0d wait cycles in the access phase", what, bus_results[index].waits));
    end
    if (index > 0 && bus_results[index].cycle != bus_results[index - 1].cycle + 2) begin
      tb_error($sformatf("%s: access phase in cycle %0d, previous one in %0d", what, bus_results[index].cycle,
                         bus_results[index - 1].cycle));
    end
  endfunction

  // Each transfer of the last burst against the model, which takes every
  // accepted write in order
  function automatic void bus_check(bya_apb_transfer_t transfers[$]);
    foreach (transfers[i]) begin
      string       what;
      bit          good;
      logic [31:0] want;
      logic [31:0] mask;
      what = bus_describe(transfers[i]);
      bus_check_timing(i, what);
      if (transfers[i].write) begin
        good = (reg_kind(transfers[i].addr) == KIND_RW || reg_kind(transfers[i].addr) == KIND_WO) &&
               bus_write_legal(transfers[i].addr, transfers[i].wdata, transfers[i].strobe);
      end else begin
        good = reg_kind(transfers[i].addr) != KIND_UNMAPPED;
      end
      if (bus_results[i].slverr !== !good) begin
        tb_error($sformatf("%s in cycle %0d: PSLVERR %b, expected %b", what, bus_results[i].cycle,
                           bus_results[i].slverr, !good));
      end
      if (!good) continue;
      if (transfers[i].write) begin
        bus_take_write(transfers[i].addr, transfers[i].wdata, longint'(bus_results[i].cycle));
        continue;
      end
      want = bus_read_value(transfers[i].addr, longint'(bus_results[i].cycle));
      mask = (transfers[i].addr == REG_ECC_INJECT) ? ECC_INJECT_FIELDS : 32'hFFFF_FFFF;
      if ((bus_results[i].rdata & mask) !== (want & mask)) begin
        tb_error($sformatf("%s in cycle %0d returns 0x%08x, expected 0x%08x", what, bus_results[i].cycle,
                           bus_results[i].rdata, want));
      end
    end
  endfunction

  task bus_play(bya_apb_transfer_t transfers[$], input bit at_once = 1'b0);
    apb_driver.burst(transfers, bus_results, at_once);
    bus_check(transfers);
  endtask

  // Burst whose first access phase is in testbench cycle at
  task bus_burst_at(longint at, bya_apb_transfer_t transfers[$]);
    @(negedge clk);
    if (longint'(cycle) > at - 2) begin
      tb_error($sformatf("burst for cycle %0d started late, in cycle %0d", at, cycle));
    end
    while (longint'(cycle) < at - 2) @(negedge clk);
    apb_driver.burst(transfers, bus_results);
    foreach (bus_results[i]) bus_check_timing(i, bus_describe(transfers[i]));
    if (bus_results.size() != 0 && longint'(bus_results[0].cycle) != at) begin
      tb_error($sformatf("first access phase in cycle %0d, planned for %0d", bus_results[0].cycle, at));
    end
  endtask

  function automatic bya_apb_transfer_t bus_read(logic [11:0] addr);
    return apb_driver.read_of(addr);
  endfunction

  function automatic bya_apb_transfer_t bus_write(logic [11:0] addr, logic [31:0] data,
                                                  logic [3:0] strobe = 4'hF);
    return apb_driver.write_of(addr, data, strobe);
  endfunction

  // Every mapped register read back to back
  task bus_read_all(bit at_once = 1'b0);
    logic [11:0]       list[$];
    bya_apb_transfer_t plan[$];
    bus_mapped(list);
    foreach (list[i]) plan.push_back(bus_read(list[i]));
    bus_play(plan, at_once);
  endtask

  // Legal values away from the reset values in every shadow, masks before bases
  function automatic void bus_fill(ref bya_apb_transfer_t plan[$]);
    plan.push_back(bus_write(REG_DELAY, 32'd21));
    plan.push_back(bus_write(REG_INTERVAL, 32'd777));
    plan.push_back(bus_write(REG_DEV_MASK, 32'hFFFF_FF00));
    plan.push_back(bus_write(REG_DEV_BASE, 32'h4000_1200));
    plan.push_back(bus_write(REG_ACT_MASK, 32'hFFFF_FFF0));
    plan.push_back(bus_write(REG_ACT_BASE, 32'h5000_0040));
    plan.push_back(bus_write(REG_RETRY_BUDGET, 32'd11));
    plan.push_back(bus_write(REG_RETRY_WINDOW, 32'd4321));
    plan.push_back(bus_write(REG_WATCHDOG, 32'd999));
    plan.push_back(bus_write(REG_ECC_INJECT, 32'h8103_0A2A));
    plan.push_back(bus_write(REG_SPEC_MASK, 32'hFFFF_FFF0));
    plan.push_back(bus_write(REG_SPEC_BASE, 32'h4000_0021));
  endfunction

  // ==========================================================================
  // Writes and read-backs back to back
  // ==========================================================================
  typedef struct {
    logic [11:0] addr;
    logic [31:0] first;
    logic [31:0] second;
  } bus_pair_t;

  task test_apb_b2b_registers();
    bya_apb_transfer_t plan[$];
    logic [11:0]       list[$];
    bus_pair_t         pairs[];
    bus_model_reset();

    // Every shadow written, then every register read, in one burst
    bus_fill(plan);
    bus_mapped(list);
    foreach (list[i]) plan.push_back(bus_read(list[i]));
    plan.push_back(bus_read(REG_CTRL));
    bus_play(plan);

    // Two legal values per shadow, in an order that keeps each base inside its mask
    pairs = '{
        '{REG_DELAY, 32'd1, 32'd32},
        '{REG_INTERVAL, 32'd16, 32'd65536},
        '{REG_DEV_MASK, 32'hFFFF_FFFF, 32'hFFFF_FFFC},
        '{REG_DEV_BASE, 32'h4000_1204, 32'h6000_0000},
        '{REG_ACT_MASK, 32'hFFFF_FFFF, 32'hFFFF_F000},
        '{REG_ACT_BASE, 32'h5000_0044, 32'h7000_3000},
        '{REG_RETRY_BUDGET, 32'd0, 32'd15},
        '{REG_RETRY_WINDOW, 32'd1, 32'hFFFF_FFFF},
        '{REG_WATCHDOG, 32'd64, 32'h000F_FFFF},
        '{REG_ECC_INJECT, 32'h0126_2653, 32'h0000_0000},
        '{REG_SPEC_MASK, 32'hFFFF_FFFC, 32'hFFFF_FFFC},
        '{REG_SPEC_BASE, 32'h4000_0025, 32'h0000_0000}
    };

    // Write then read of the same register, and a second write straight after
    plan.delete();
    foreach (pairs[i]) begin
      plan.push_back(bus_write(pairs[i].addr, pairs[i].first));
      plan.push_back(bus_read(pairs[i].addr));
      plan.push_back(bus_write(pairs[i].addr, pairs[i].second));
      plan.push_back(bus_write(pairs[i].addr, pairs[i].first));
      plan.push_back(bus_read(pairs[i].addr));
    end
    bus_play(plan);

    // Read, write and read again; the first read returns the old value
    plan.delete();
    foreach (pairs[i]) begin
      plan.push_back(bus_read(pairs[i].addr));
      plan.push_back(bus_write(pairs[i].addr, pairs[i].second));
      plan.push_back(bus_read(pairs[i].addr));
    end
    bus_play(plan);

    // A write followed by reads of other registers, then all read back
    plan.delete();
    foreach (pairs[i]) begin
      plan.push_back(bus_write(pairs[i].addr, pairs[i].first));
      plan.push_back(bus_read(pairs[(i + 5) % pairs.size()].addr));
      plan.push_back(bus_read(pairs[i].addr + REG_ACTIVE_OFFSET));
    end
    foreach (list[i]) plan.push_back(bus_read(list[i]));
    bus_play(plan);

    // A last pass in reverse order
    plan.delete();
    for (int i = pairs.size() - 1; i >= 0; i--) plan.push_back(bus_write(pairs[i].addr, pairs[i].second));
    foreach (list[i]) plan.push_back(bus_read(list[i]));
    bus_play(plan);
  endtask

  // ==========================================================================
  // Refused and good writes next to each other
  // ==========================================================================
  typedef struct {
    logic [11:0] addr;
    logic [31:0] good;
    logic [31:0] other;
    logic [31:0] refused;
  } bus_case_t;

  task test_apb_b2b_refused();
    bya_apb_transfer_t plan[$];
    bus_case_t         cases[];
    logic [11:0]       list[$];
    bus_model_reset();
    bus_mapped(list);

    // Per register, a good value, another good value and one out of range
    cases = '{
        '{REG_DELAY, 32'd5, 32'd6, 32'd33},
        '{REG_INTERVAL, 32'd300, 32'd301, 32'd15},
        '{REG_DEV_MASK, 32'hFF00_0000, 32'hFFF0_0000, 32'hF0F0_0000},
        '{REG_DEV_BASE, 32'h4100_0000, 32'h4200_0000, 32'h4000_0001},
        '{REG_ACT_MASK, 32'hFFFF_FF00, 32'hFFFF_FFF0, 32'hFFFE_FFFF},
        '{REG_ACT_BASE, 32'h5000_0100, 32'h5000_0200, 32'h5000_0004},
        '{REG_RETRY_BUDGET, 32'd4, 32'd5, 32'd16},
        '{REG_RETRY_WINDOW, 32'd77, 32'd78, 32'd0},
        '{REG_WATCHDOG, 32'd128, 32'd129, 32'd63},
        '{REG_ECC_INJECT, 32'h0001_0203, 32'h0002_0304, 32'h0000_0054},
        '{REG_SPEC_MASK, 32'hFFFF_F000, 32'hFFFF_FF00, 32'hFFFF_FFFE},
        '{REG_SPEC_BASE, 32'h4000_0001, 32'h4000_0100, 32'h4000_0003}
    };

    foreach (cases[i]) begin
      plan.delete();

      // Out of range, then good, and the reverse
      plan.push_back(bus_write(cases[i].addr, cases[i].refused));
      plan.push_back(bus_write(cases[i].addr, cases[i].good));
      plan.push_back(bus_read(cases[i].addr));
      plan.push_back(bus_write(cases[i].addr, cases[i].other));
      plan.push_back(bus_write(cases[i].addr, cases[i].refused));
      plan.push_back(bus_read(cases[i].addr));

      // Partial strobes next to full ones
      plan.push_back(bus_write(cases[i].addr, cases[i].good, 4'b0111));
      plan.push_back(bus_write(cases[i].addr, cases[i].good));
      plan.push_back(bus_write(cases[i].addr, cases[i].other, 4'b1000));
      plan.push_back(bus_read(cases[i].addr));
      plan.push_back(bus_write(cases[i].addr, cases[i].other, 4'b0000));
      plan.push_back(bus_write(cases[i].addr, cases[i].other));
      plan.push_back(bus_read(cases[i].addr));

      // Unmapped neighbours: a byte address inside the word, and free words
      plan.push_back(bus_write(cases[i].addr + 12'h1, cases[i].good));
      plan.push_back(bus_write(cases[i].addr, cases[i].good));
      plan.push_back(bus_write(cases[i].addr + 12'h3, cases[i].other));
      plan.push_back(bus_read(cases[i].addr));
      plan.push_back(bus_write(12'h040, cases[i].other));
      plan.push_back(bus_write(cases[i].addr, cases[i].other));
      plan.push_back(bus_write(12'h0DC, cases[i].good));
      plan.push_back(bus_read(cases[i].addr));

      // Read-only targets: the active copy, STATUS and a counter
      plan.push_back(bus_write(cases[i].addr + REG_ACTIVE_OFFSET, cases[i].good));
      plan.push_back(bus_write(cases[i].addr, cases[i].good));
      plan.push_back(bus_write(REG_STATUS, cases[i].other));
      plan.push_back(bus_read(cases[i].addr + REG_ACTIVE_OFFSET));
      plan.push_back(bus_write(cases[i].addr, cases[i].other));
      plan.push_back(bus_write(REG_CYCLES_LO, 32'h0));
      plan.push_back(bus_write(REG_ID, cases[i].good));
      plan.push_back(bus_read(cases[i].addr));

      // Refused reads next to good ones
      plan.push_back(bus_read(cases[i].addr + 12'h2));
      plan.push_back(bus_read(cases[i].addr));
      plan.push_back(bus_read(12'hFFC));
      plan.push_back(bus_read(REG_CYCLES_LO));
      bus_play(plan);
    end

    // A refused mask the next base write would be legal under, had it been taken
    plan.delete();
    plan.push_back(bus_write(REG_DEV_MASK, 32'hFF00_0000));
    plan.push_back(bus_write(REG_DEV_BASE, 32'h4100_0000));
    plan.push_back(bus_write(REG_DEV_MASK, 32'hFFFF_FFFD));
    plan.push_back(bus_write(REG_DEV_BASE, 32'h4100_0004));
    plan.push_back(bus_write(REG_DEV_MASK, 32'hF000_0000));
    plan.push_back(bus_write(REG_DEV_BASE, 32'h4000_0000));
    plan.push_back(bus_write(REG_DEV_MASK, 32'hF000_0000));
    plan.push_back(bus_read(REG_DEV_MASK));
    plan.push_back(bus_read(REG_DEV_BASE));
    plan.push_back(bus_write(REG_ACT_MASK, 32'hFFFF_0000));
    plan.push_back(bus_write(REG_ACT_BASE, 32'h5000_0000));
    plan.push_back(bus_write(REG_ACT_MASK, 32'h0000_0000));
    plan.push_back(bus_write(REG_ACT_BASE, 32'h1234_5678));
    plan.push_back(bus_write(REG_ACT_MASK, 32'hFFFF_0000));
    plan.push_back(bus_read(REG_ACT_MASK));
    plan.push_back(bus_read(REG_ACT_BASE));
    plan.push_back(bus_write(REG_SPEC_BASE, 32'h0000_0000));
    plan.push_back(bus_write(REG_SPEC_MASK, 32'hFFFF_FF00));
    plan.push_back(bus_write(REG_SPEC_BASE, 32'h4000_0301));
    plan.push_back(bus_write(REG_SPEC_MASK, 32'hFFFF_0000));
    plan.push_back(bus_write(REG_SPEC_BASE, 32'h4000_0005));
    plan.push_back(bus_write(REG_SPEC_MASK, 32'hFFFF_FFFF));
    plan.push_back(bus_write(REG_SPEC_BASE, 32'h4000_0303));
    plan.push_back(bus_read(REG_SPEC_MASK));
    plan.push_back(bus_read(REG_SPEC_BASE));

    // CTRL with a bit above [3] on each side of a good CTRL write
    plan.push_back(bus_write(REG_CTRL, 32'h0000_0014));
    plan.push_back(bus_write(REG_CTRL, 32'h0000_0000));
    plan.push_back(bus_write(REG_CTRL, 32'h8000_000E));
    plan.push_back(bus_read(REG_CYCLES_LO));
    plan.push_back(bus_read(REG_STATUS));
    foreach (list[i]) plan.push_back(bus_read(list[i]));
    bus_play(plan);
  endtask

  // ==========================================================================
  // Random transfers
  // ==========================================================================
  function automatic logic [31:0] bus_random_mask();
    int unsigned ones;
    ones = $urandom_range(32, 0);
    if (ones == 0) return 32'h0;
    return ~((32'h1 << (32 - ones)) - 32'h1);
  endfunction

  // Values near the legal edges, legal by construction or any word
  function automatic logic [31:0] bus_random_value(logic [11:0] addr);
    int unsigned roll;
    logic [31:0] value;
    roll = $urandom_range(9, 0);
    if (roll == 0) return $urandom;
    if (roll == 1) return 32'h1 << $urandom_range(31, 0);
    case (addr)
      REG_CTRL:         return ($urandom_range(3, 0) == 0) ? 32'h0 : (32'($urandom_range(15, 0)) |
                                                                       (32'h1 << $urandom_range(31, CTRL_BITS)));
      REG_DELAY:        return $urandom_range(34, 0);
      REG_INTERVAL: begin
        if (roll < 5) return $urandom_range(INTERVAL_MIN + 2, INTERVAL_MIN - 2);
        if (roll < 8) return $urandom_range(INTERVAL_MAX + 2, INTERVAL_MAX - 2);
        return $urandom_range(INTERVAL_MAX, INTERVAL_MIN);
      end
      REG_RETRY_BUDGET: return $urandom_range(RETRY_BUDGET_MAX + 2, 0);
      REG_RETRY_WINDOW: return (roll < 5) ? $urandom_range(2, 0) : $urandom;
      REG_WATCHDOG: begin
        if (roll < 5) return $urandom_range(WATCHDOG_MIN + 1, WATCHDOG_MIN - 2);
        if (roll < 8) return $urandom_range((1 << WDOG_W) + 1, (1 << WDOG_W) - 2);
        return $urandom_range(1 << WDOG_W, 0);
      end
      REG_ECC_INJECT: begin
        value = $urandom & ~ECC_INJECT_FIELDS;
        value[6:0]   = 7'($urandom_range(IMAGE_WORDS + 1, IMAGE_WORDS - 3));
        value[13:8]  = 6'($urandom_range(ECC_BIT_MAX + 1, 0));
        value[21:16] = 6'($urandom_range(ECC_BIT_MAX + 1, 0));
        value[24]    = 1'($urandom);
        value[31]    = 1'($urandom);
        return value;
      end
      REG_DEV_MASK, REG_ACT_MASK: begin
        value = bus_random_mask();
        if (roll == 2) value ^= 32'h1 << $urandom_range(31, 0);
        return value;
      end
      REG_DEV_BASE: return $urandom & bus_shadow[REG_DEV_MASK] | ((roll == 2) ? 32'h1 << $urandom_range(31, 0) : 0);
      REG_ACT_BASE: return $urandom & bus_shadow[REG_ACT_MASK] | ((roll == 2) ? 32'h1 << $urandom_range(31, 0) : 0);
      REG_SPEC_MASK: begin
        value = bus_random_mask();
        if (roll != 2) value[1:0] = 2'b00;
        return value;
      end
      REG_SPEC_BASE: begin
        value = $urandom & bus_shadow[REG_SPEC_MASK];
        value[1:0] = {(roll == 2), 1'($urandom)};
        return value;
      end
      default: return $urandom;
    endcase
  endfunction

  function automatic bya_apb_transfer_t bus_random_transfer();
    bya_apb_transfer_t transfer;
    logic [11:0] writable[$];
    logic [11:0] list[$];
    logic [11:0] addr;
    logic [3:0]  strobe;
    int unsigned roll;
    writable = '{REG_CTRL, REG_DELAY, REG_INTERVAL, REG_DEV_BASE, REG_DEV_MASK, REG_ACT_BASE, REG_ACT_MASK,
                 REG_RETRY_BUDGET, REG_RETRY_WINDOW, REG_WATCHDOG, REG_ECC_INJECT, REG_SPEC_BASE, REG_SPEC_MASK};
    bus_mapped(list);
    roll = $urandom_range(99, 0);
    if (roll < 50) begin
      addr     = writable[$urandom_range(writable.size() - 1, 0)];
      strobe   = ($urandom_range(7, 0) == 0) ? 4'($urandom_range(14, 0)) : 4'hF;
      transfer = bus_write(addr, bus_random_value(addr), strobe);
    end else if (roll < 62) begin
      addr     = (roll < 56) ? list[$urandom_range(list.size() - 1, 0)] : 12'($urandom);
      transfer = bus_write(addr, $urandom);
    end else begin
      addr     = (roll < 92) ? list[$urandom_range(list.size() - 1, 0)] : 12'($urandom);
      transfer = bus_read(addr);
    end

    // An accepted APPLY would leave the model, so only refused words carry it
    if (transfer.write && transfer.addr == REG_CTRL && transfer.wdata[31:CTRL_BITS] == 0) transfer.wdata[0] = 1'b0;
    return transfer;
  endfunction

  // Bursts of random length with idle gaps between them. Each burst is drawn
  // against the model as it will stand, so that bases follow their masks.
  task test_apb_random();
    bya_apb_transfer_t plan[$];
    bya_apb_transfer_t transfer;
    logic [31:0]       saved[logic [11:0]];
    int unsigned       bursts;
    int unsigned       refused;
    int unsigned       total;
    bus_model_reset();
    refused = 0;
    total   = 0;
    for (bursts = 0; total < 600; bursts++) begin
      plan.delete();
      saved = bus_shadow;
      repeat ($urandom_range(40, 1)) begin
        transfer = bus_random_transfer();
        plan.push_back(transfer);
        if (transfer.write && reg_kind(transfer.addr) == KIND_RW &&
            bus_write_legal(transfer.addr, transfer.wdata, transfer.strobe)) begin
          bus_shadow[transfer.addr] = transfer.wdata;
        end
      end
      bus_shadow = saved;
      bus_play(plan);
      foreach (bus_results[i]) if (bus_results[i].slverr) refused++;
      total += plan.size();
      wait_cycles($urandom_range(3, 0));
    end
    bus_read_all();
    $display("tb: %0d transfers in %0d bursts, %0d refused", total, bursts, refused);
  endtask

  // ==========================================================================
  // CYCLES_LO and CYCLES_HI
  // ==========================================================================
  // CYCLES_HI stays 0 within any simulated run, so these checks find a latch
  // that takes the wrong word or a read that disturbs the count, not a carry
  // between the two reads.
  task test_apb_cycles_latch();
    bya_apb_transfer_t plan[$];
    int unsigned       gaps[];
    bus_model_reset();

    // CYCLES_HI before any CYCLES_LO read since reset
    plan = '{bus_read(REG_CYCLES_HI), bus_read(REG_CYCLES_HI)};
    bus_play(plan);

    // Back to back, both orders, and repeated
    plan = '{bus_read(REG_CYCLES_LO), bus_read(REG_CYCLES_HI)};
    bus_play(plan);
    plan = '{bus_read(REG_CYCLES_HI), bus_read(REG_CYCLES_LO), bus_read(REG_CYCLES_LO), bus_read(REG_CYCLES_HI),
              bus_read(REG_CYCLES_HI), bus_read(REG_CYCLES_LO)};
    bus_play(plan);

    // Idle cycles between the two reads
    gaps = '{0, 1, 2, 3, 7, 30};
    foreach (gaps[i]) begin
      plan = '{bus_read(REG_CYCLES_LO)};
      bus_play(plan);
      wait_cycles(gaps[i]);
      plan = '{bus_read(REG_CYCLES_HI)};
      bus_play(plan);
    end

    // Refused transfers and other reads between the two
    plan = '{bus_read(REG_CYCLES_LO), bus_write(REG_CYCLES_LO, 32'hFFFF_FFFF), bus_write(REG_CYCLES_HI, 32'h1),
              bus_read(12'h0C2), bus_read(REG_STALL_CYCLES), bus_read(REG_CYCLES_HI)};
    bus_play(plan);

    // Clears right before and between the two reads
    plan = '{bus_write(REG_CTRL, CTRL_CLR_COUNTERS), bus_read(REG_CYCLES_HI), bus_read(REG_CYCLES_LO),
              bus_read(REG_CYCLES_HI)};
    bus_play(plan);
    plan = '{bus_read(REG_CYCLES_LO), bus_write(REG_CTRL, CTRL_CLR_COUNTERS), bus_read(REG_CYCLES_HI),
              bus_read(REG_CYCLES_LO), bus_write(REG_CTRL, CTRL_CLR_COUNTERS), bus_read(REG_CYCLES_LO),
              bus_read(REG_CYCLES_HI)};
    bus_play(plan);
    wait_cycles(50);
    plan = '{bus_read(REG_CYCLES_HI), bus_read(REG_CYCLES_LO)};
    bus_play(plan);
  endtask

  // ==========================================================================
  // Scenarios with the cores running
  // ==========================================================================
  localparam logic [31:0] MEET_ERROR_FIRST  = DATA_BASE + 32'h44;
  localparam logic [31:0] MEET_ERROR_SECOND = DATA_BASE + 32'h48;
  localparam int unsigned MEET_LATENCY      = 2;
  localparam int unsigned MEET_LIMIT        = 20_000;
  localparam int unsigned MEET_IRQ_AT       = 75;

  // Fresh block and cores with fixed bus latencies, so that every run of a
  // scenario repeats the same cycles from the end of reset
  task scenario_start(string kind);
    seq_op_t ops[$];
    reset_block(4);
    rst_n = 1'b1;
    u_seq_pri.injections.delete();
    u_seq_chk.injections.delete();
    u_seq_pri.rewind_count = 0;
    u_seq_chk.rewind_count = 0;
    u_mem.write_error_at.delete();
    u_mem.read_latency_min  = MEET_LATENCY;
    u_mem.read_latency_max  = MEET_LATENCY;
    u_mem.write_latency_min = MEET_LATENCY;
    u_mem.write_latency_max = MEET_LATENCY;
    u_ref.strict_replay     = 1'b1;

    // A request left from the previous run would raise a line at once
    irq_request       = '0;
    irq_request_count = 0;

    case (kind)
      "fault": begin
        configure(4, 32);
        alu_program(ops, 160);
        u_seq_chk.corrupt_commit(50, 32'h0000_0001);
        u_seq_chk.corrupt_commit(130, 32'h0000_0001);
      end
      "write_error": begin
        configure(4, 32);
        alu_program(ops, 20);
        ops.push_back(op_store(MEET_ERROR_FIRST, 32'h0000_1111, 4'hF));
        alu_program(ops, 150);
        ops.push_back(op_store(MEET_ERROR_SECOND, 32'h0000_2222, 4'hF));
        alu_program(ops, 20);
        u_mem.write_error_at[MEET_ERROR_FIRST]  = 1'b1;
        u_mem.write_error_at[MEET_ERROR_SECOND] = 1'b1;
      end
      "confirm": begin
        configure(1, 16);
        alu_program(ops, 300);
      end
      default: begin
        // A transient sets mstatus.MIE in the primary only, which then takes
        // an interrupt that the restored core does not take. With "all" the
        // run also leaves a write error and a corrected image word.
        configure(8, 64);
        if (kind == "all") begin
          alu_program(ops, 10);
          ops.push_back(op_store(MEET_ERROR_FIRST, 32'h0000_1111, 4'hF));
          u_mem.write_error_at[MEET_ERROR_FIRST] = 1'b1;
          apb_write(REG_ECC_INJECT, 32'h8000_0000 | (32'(3) << 8) | 32'd20);
        end
        alu_program(ops, 200);
        u_seq_pri.corrupt_register(70, IMG_MSTATUS, 32'h0000_0008);
        u_ref.strict_replay = 1'b0;
      end
    endcase
    start_program(ops, 1'b0);
    if (kind == "replay_diff" || kind == "all") begin
      while (pri_retired() < MEET_IRQ_AT) @(posedge clk);
      raise_irq(3'b010);
    end
  endtask

  task scenario_finish(int unsigned rollbacks);
    wait_quiet(MEET_LIMIT);
    u_ref.final_check();
    if (u_ref.rollbacks != rollbacks) begin
      tb_error($sformatf("%0d restores seen at the core ports, expected %0d", u_ref.rollbacks, rollbacks));
    end
    if (safe_state) tb_error("safe state raised");
  endtask

  // ==========================================================================
  // CTRL bit combinations
  // ==========================================================================
  typedef struct {
    logic [31:0]   status;
    fault_record_t record;
    logic [31:0]   werr_addr;
    logic [31:0]   stall;
    logic [31:0]   confirmed;
    logic [31:0]   rollbacks;
    logic [31:0]   corrected;
    logic [31:0]   diffs;
  } ctrl_state_t;

  localparam logic [31:0] CTRL_WINDOW = 32'd12345;

  // One CTRL value on a block holding a fault record, a write error, a replay
  // difference and nonzero counters. A refused CTRL word with all four bits
  // comes directly before it, and another one directly after it or after
  // the STATUS read that must still see an apply pending.
  task ctrl_combination(logic [3:0] value);
    ctrl_state_t       prior;
    bya_apb_transfer_t plan[$];
    logic [31:0]       refused_before;
    logic [31:0]       refused_after;
    logic [31:0]       data;
    logic [31:0]       status;
    longint            at;
    longint            since;
    int                base;

    scenario_start("all");
    wait_quiet(MEET_LIMIT);
    check_end(1, 1'b1);
    apb_read(REG_STATUS, prior.status);
    read_record(prior.record);
    apb_read(REG_WERR_ADDR, prior.werr_addr);
    apb_read(REG_STALL_CYCLES, prior.stall);
    apb_read(REG_CONFIRMED_EPOCHS, prior.confirmed);
    apb_read(REG_ROLLBACKS, prior.rollbacks);
    apb_read(REG_ECC_CORRECTED, prior.corrected);
    apb_read(REG_REPLAY_DIFFS, prior.diffs);
    if (!prior.status[STATUS_FAULT_VALID] || !prior.status[STATUS_WRITE_ERROR] ||
        !prior.status[STATUS_REPLAY_DIFF] || prior.werr_addr != MEET_ERROR_FIRST || prior.rollbacks != 1 ||
        prior.corrected != 1 || prior.diffs != 1 || prior.confirmed == 0) begin
      tb_error($sformatf("scenario: STATUS 0x%08x WERR_ADDR 0x%08x ROLLBACKS %0d ECC_CORRECTED %0d REPLAY_DIFFS %0d CONFIRMED_EPOCHS %0d",
                         prior.status, prior.werr_addr, prior.rollbacks, prior.corrected, prior.diffs,
                         prior.confirmed));
    end
    apb_write(REG_RETRY_WINDOW, CTRL_WINDOW);

    refused_before = 32'hF | (32'h1 << (CTRL_BITS + value));
    refused_after  = 32'hF | (32'h8000_0000 >> value);
    plan = '{bus_write(REG_CTRL, refused_before), bus_write(REG_CTRL, 32'(value))};
    if (value[0]) plan.push_back(bus_read(REG_STATUS));
    plan.push_back(bus_write(REG_CTRL, refused_after));
    if (!value[0]) plan.push_back(bus_read(REG_STATUS));
    base = plan.size();
    plan.push_back(bus_read(REG_FAULT_CAUSE));
    plan.push_back(bus_read(REG_FAULT_INSTR_IDX));
    plan.push_back(bus_read(REG_CYCLES_LO));
    plan.push_back(bus_read(REG_CYCLES_HI));
    plan.push_back(bus_read(REG_STALL_CYCLES));
    plan.push_back(bus_read(REG_CONFIRMED_EPOCHS));
    plan.push_back(bus_read(REG_ROLLBACKS));
    plan.push_back(bus_read(REG_ECC_CORRECTED));
    plan.push_back(bus_read(REG_REPLAY_DIFFS));
    plan.push_back(bus_read(REG_STATUS));
    plan.push_back(bus_read(REG_WERR_ADDR));
    plan.push_back(bus_read(REG_CTRL));
    apb_driver.burst(plan, bus_results);

    // Only the refused words answer PSLVERR
    foreach (plan[i]) begin
      bus_check_timing(i, bus_describe(plan[i]));
      if (bus_results[i].slverr !== (plan[i].write && plan[i].wdata[31:CTRL_BITS] != 0)) begin
        tb_error($sformatf("CTRL 0x%x: %s answers PSLVERR %b", value, bus_describe(plan[i]), bus_results[i].slverr));
      end
    end
    at = longint'(bus_results[1].cycle);

    // STATUS right after the write, and at the end of the burst
    for (int i = 2; i < base; i++) begin
      if (plan[i].write) continue;
      status = bus_results[i].rdata;
      if (status[STATUS_APPLY_PENDING] != value[0]) begin
        tb_error($sformatf("CTRL 0x%x: STATUS 0x%08x %0d cycles after the write", value, status,
                           bus_results[i].cycle - at));
      end
    end
    status = bus_results[base + 9].rdata;
    if (status[STATUS_FAULT_VALID] == value[1] || status[STATUS_WRITE_ERROR] == value[3] ||
        status[STATUS_REPLAY_DIFF] == value[2] || status[2:0] != 0) begin
      tb_error($sformatf("CTRL 0x%x: STATUS 0x%08x after the write, 0x%08x before", value, status, prior.status));
    end
    if (!value[0] && status != (prior.status & ~(32'(value[1]) << STATUS_FAULT_VALID) &
                                ~(32'(value[3]) << STATUS_WRITE_ERROR) & ~(32'(value[2]) << STATUS_REPLAY_DIFF))) begin
      tb_error($sformatf("CTRL 0x%x: STATUS 0x%08x after the write, 0x%08x before", value, status, prior.status));
    end

    // Fault record
    data = bus_results[base].rdata;
    if (value[1] ? data[31] : data != prior.record.cause) begin
      tb_error($sformatf("CTRL 0x%x: FAULT_CAUSE 0x%08x, 0x%08x before", value, data, prior.record.cause));
    end
    if (!value[1] && bus_results[base + 1].rdata != prior.record.instr_idx) begin
      tb_error($sformatf("CTRL 0x%x: FAULT_INSTR_IDX %0d, %0d before", value, bus_results[base + 1].rdata,
                         prior.record.instr_idx));
    end

    // Counters count from zero after the access phase of the clear
    since = longint'(bus_results[base + 2].cycle) - at - 1;
    data  = bus_results[base + 2].rdata;
    if (value[2] ? (longint'(data) != since) : (longint'(data) != longint'(bus_results[base + 2].cycle))) begin
      tb_error($sformatf("CTRL 0x%x: CYCLES_LO %0d in cycle %0d, the write was in cycle %0d", value, data,
                         bus_results[base + 2].cycle, at));
    end
    if (bus_results[base + 3].rdata != 0) begin
      tb_error($sformatf("CTRL 0x%x: CYCLES_HI 0x%08x", value, bus_results[base + 3].rdata));
    end
    // An idle block owes the finished primary nothing, so only an apply halts it
    data  = bus_results[base + 4].rdata;
    since = longint'(bus_results[base + 4].cycle) - at - 1;
    if (value[0] ? (value[2] ? longint'(data) > since : (data < prior.stall || longint'(data - prior.stall) > since + 1)) :
                   (data != (value[2] ? 0 : prior.stall))) begin
      tb_error($sformatf("CTRL 0x%x: STALL_CYCLES %0d in cycle %0d, %0d before, the write in cycle %0d", value,
                         data, bus_results[base + 4].cycle, prior.stall, at));
    end
    if (bus_results[base + 5].rdata != (value[2] ? 0 : prior.confirmed) ||
        bus_results[base + 6].rdata != (value[2] ? 0 : prior.rollbacks) ||
        bus_results[base + 7].rdata != (value[2] ? 0 : prior.corrected) ||
        bus_results[base + 8].rdata != (value[2] ? 0 : prior.diffs)) begin
      tb_error($sformatf("CTRL 0x%x: CONFIRMED_EPOCHS %0d ROLLBACKS %0d ECC_CORRECTED %0d REPLAY_DIFFS %0d, before %0d %0d %0d %0d",
                         value, bus_results[base + 5].rdata, bus_results[base + 6].rdata,
                         bus_results[base + 7].rdata, bus_results[base + 8].rdata, prior.confirmed,
                         prior.rollbacks, prior.corrected, prior.diffs));
    end
    if (!value[3] && bus_results[base + 10].rdata != prior.werr_addr) begin
      tb_error($sformatf("CTRL 0x%x: WERR_ADDR 0x%08x, 0x%08x before", value, bus_results[base + 10].rdata,
                         prior.werr_addr));
    end
    if (bus_results[base + 11].rdata != 0) begin
      tb_error($sformatf("CTRL 0x%x: CTRL reads 0x%08x", value, bus_results[base + 11].rdata));
    end

    // The apply loads the new RETRY_WINDOW, and nothing else starts one
    if (value[0]) wait_apply_done();
    else wait_cycles(40);
    apb_read(REG_STATUS, status);
    if (status[STATUS_APPLY_PENDING]) tb_error($sformatf("CTRL 0x%x: apply pending at the end", value));
    apb_expect(REG_RETRY_WINDOW + REG_ACTIVE_OFFSET, value[0] ? CTRL_WINDOW : RETRY_WINDOW_RESET,
               $sformatf("active RETRY_WINDOW after CTRL 0x%x", value));
    $display("tb: CTRL 0x%x in cycle %0d, STALL_CYCLES %0d then %0d", value, at, prior.stall,
             bus_results[base + 4].rdata);
  endtask

  task test_apb_ctrl_combinations(int first, int last);
    for (int value = first; value <= last; value++) ctrl_combination(4'(value));
  endtask

  // ==========================================================================
  // Clears that meet events
  // ==========================================================================
  // A first run polls for the event. Two runs per register then read it back
  // to back, one starting a cycle after the other, which gives its value in
  // every cycle around the event. Each step repeats the run with the clear's
  // access phase one cycle later, and every read after the clear is held
  // against those values.
  logic [31:0]   meet_values[longint];
  fault_record_t meet_record;

  function automatic longint meet_key(logic [11:0] addr, longint at);
    return (longint'(addr) << 40) | at;
  endfunction

  function automatic logic [31:0] meet_value(logic [11:0] addr, longint at);
    if (addr == REG_CYCLES_LO) return 32'(at);
    if (!meet_values.exists(meet_key(addr, at))) begin
      tb_error($sformatf("no reference value of %s in cycle %0d", reg_name(addr), at));
      return 'x;
    end
    return meet_values[meet_key(addr, at)];
  endfunction

  function automatic string kept_word(bit kept);
    if (kept) return "kept";
    return "removed";
  endfunction

  function automatic logic [11:0] meet_watched(string kind);
    case (kind)
      "fault":       return REG_FAULT_CAUSE;
      "write_error": return REG_STATUS;
      "replay_diff": return REG_REPLAY_DIFFS;
      default:       return REG_CONFIRMED_EPOCHS;
    endcase
  endfunction

  function automatic bit meet_shows(string kind, logic [31:0] value);
    case (kind)
      "fault":       return value[31];
      "write_error": return value[STATUS_WRITE_ERROR];
      "replay_diff": return value != 0;
      default:       return value >= 3;
    endcase
  endfunction

  function automatic void meet_registers(string kind, ref logic [11:0] list[$], output logic [31:0] clear);
    case (kind)
      "fault": begin
        list  = '{REG_FAULT_CAUSE, REG_STATUS, REG_ROLLBACKS, REG_FAULT_CAUSE};
        clear = CTRL_CLR_FAULT | CTRL_CLR_COUNTERS;
      end
      "write_error": begin
        list  = '{REG_STATUS, REG_WERR_ADDR, REG_STATUS};
        clear = CTRL_CLR_WERR;
      end
      "replay_diff": begin
        list  = '{REG_REPLAY_DIFFS, REG_STATUS, REG_CONFIRMED_EPOCHS, REG_REPLAY_DIFFS};
        clear = CTRL_CLR_COUNTERS;
      end
      default: begin
        list  = '{REG_CONFIRMED_EPOCHS, REG_CYCLES_LO, REG_CONFIRMED_EPOCHS, REG_CONFIRMED_EPOCHS};
        clear = CTRL_CLR_COUNTERS;
      end
    endcase
  endfunction

  // What a read in cycle at returns after a clear whose access phase was in
  // cycle clear_at. A record or difference that a read in clear_at did not
  // show is kept, and a counter restarts from zero after clear_at.
  function automatic void meet_expect(logic [11:0] addr, longint at, longint clear_at, logic [31:0] clear,
                                      output logic [31:0] want, output logic [31:0] mask);
    logic [31:0] shown;
    shown = meet_value(addr, clear_at);
    want  = meet_value(addr, at);
    mask  = 32'hFFFF_FFFF;
    case (addr)
      REG_STATUS: begin
        if (clear[1] && shown[STATUS_FAULT_VALID]) want[STATUS_FAULT_VALID] = 1'b0;
        if (clear[2] && shown[STATUS_REPLAY_DIFF]) want[STATUS_REPLAY_DIFF] = 1'b0;
        if (clear[3] && shown[STATUS_WRITE_ERROR]) want[STATUS_WRITE_ERROR] = 1'b0;
      end
      REG_FAULT_CAUSE: begin
        if (clear[1] && shown[31]) begin
          want = 32'h0;
          mask = 32'h8000_0000;
        end
      end
      REG_WERR_ADDR: if (clear[3] && meet_value(REG_STATUS, clear_at) & (32'h1 << STATUS_WRITE_ERROR)) mask = 32'h0;
      REG_REPLAY_DIFFS: if (clear[2]) want = want - shown;
      default: begin
        if (clear[2] && addr >= REG_CYCLES_LO && addr <= REG_ECC_CORRECTED) begin
          want = want - meet_value(addr, clear_at + 1);
        end
      end
    endcase
  endfunction

  // Values of one register in every cycle from first to last
  task meet_collect(string kind, logic [11:0] addr, longint first, longint last);
    bya_apb_transfer_t plan[$];
    for (int parity = 0; parity < 2; parity++) begin
      plan.delete();
      scenario_start(kind);
      for (longint at = first + parity; at <= last; at += 2) plan.push_back(bus_read(addr));
      bus_burst_at(first + parity, plan);
      foreach (bus_results[i]) begin
        if (bus_results[i].slverr) tb_error($sformatf("read %s answered PSLVERR", reg_name(addr)));
        meet_values[meet_key(addr, longint'(bus_results[i].cycle))] = bus_results[i].rdata;
      end
    end
  endtask

  // One step: the watched register, the clear, then the reads of the scenario
  task meet_step(string kind, longint clear_at, output bit kept);
    bya_apb_transfer_t plan[$];
    logic [11:0]       list[$];
    logic [11:0]       watched;
    logic [31:0]       clear;
    logic [31:0]       want;
    logic [31:0]       mask;
    logic [31:0]       value;
    fault_record_t     record;
    fault_record_t     expected;
    watched = meet_watched(kind);
    meet_registers(kind, list, clear);
    scenario_start(kind);
    plan.push_back(bus_read(watched));
    plan.push_back(bus_write(REG_CTRL, clear));
    foreach (list[i]) plan.push_back(bus_read(list[i]));
    bus_burst_at(clear_at - 2, plan);

    if (bus_results[0].rdata !== meet_value(watched, clear_at - 2)) begin
      tb_error($sformatf("%s reads 0x%08x in cycle %0d, 0x%08x in the reference runs", reg_name(watched),
                         bus_results[0].rdata, clear_at - 2, meet_value(watched, clear_at - 2)));
    end
    if (bus_results[1].slverr) tb_error("the clear answered PSLVERR");
    for (int i = 2; i < plan.size(); i++) begin
      meet_expect(plan[i].addr, longint'(bus_results[i].cycle), clear_at, clear, want, mask);
      if (bus_results[i].slverr || (bus_results[i].rdata & mask) !== (want & mask)) begin
        tb_error($sformatf("clear in cycle %0d: %s reads 0x%08x in cycle %0d, expected 0x%08x under mask 0x%08x",
                           clear_at, reg_name(plan[i].addr), bus_results[i].rdata, bus_results[i].cycle, want,
                           mask));
      end
    end
    kept = !meet_shows(kind, meet_value(watched, clear_at));

    // End of the run
    case (kind)
      "fault": begin
        // The stamp is CYCLES in the cycle of the event, which CLR_COUNTERS
        // restarts when the clear comes first
        expected = meet_record;
        if (clear[2] && clear_at < longint'(expected.cycle)) expected.cycle = expected.cycle - 64'(clear_at) - 64'd1;
        scenario_finish(2);
        read_record(record);
        if (kept ? !same_record(record, expected) :
                   (!record.cause[31] || record.cause[3:0] != CAUSE_MISMATCH ||
                    record.instr_idx <= meet_record.instr_idx)) begin
          tb_error($sformatf("clear in cycle %0d: record of instruction %0d at the end, the first fault was at %0d and %s",
                             clear_at, record.instr_idx, meet_record.instr_idx, kept_word(kept)));
        end
        apb_expect(REG_ROLLBACKS, 32'd2 - meet_value(REG_ROLLBACKS, clear_at + 1), "ROLLBACKS at the end");
      end
      "write_error": begin
        scenario_finish(0);
        apb_read(REG_STATUS, value);
        if (!value[STATUS_WRITE_ERROR]) tb_error("STATUS.write_error low at the end");
        apb_expect(REG_WERR_ADDR, kept ? MEET_ERROR_FIRST : MEET_ERROR_SECOND, "WERR_ADDR at the end");
      end
      "replay_diff": begin
        scenario_finish(1);
        apb_read(REG_STATUS, value);
        if (value[STATUS_REPLAY_DIFF] != kept) begin
          tb_error($sformatf("clear in cycle %0d: STATUS 0x%08x at the end, the difference was %s", clear_at, value,
                             kept_word(kept)));
        end
        apb_expect(REG_REPLAY_DIFFS, 32'(kept), "REPLAY_DIFFS at the end");
        apb_expect(REG_ROLLBACKS, 32'd0, "ROLLBACKS at the end");
      end
      default: begin
        scenario_finish(0);
        apb_expect(REG_ROLLBACKS, 32'd0, "ROLLBACKS at the end");
      end
    endcase
  endtask

  task test_apb_meet(string kind);
    logic [11:0] list[$];
    logic [11:0] watched;
    logic [31:0] clear;
    logic [31:0] value;
    longint      seen;
    longint      visible;
    bit          kept;
    string       outcome;
    watched = meet_watched(kind);
    meet_registers(kind, list, clear);
    meet_values.delete();

    // First run: where the event shows, and the record it leaves
    scenario_start(kind);
    seen = -1;
    while (seen < 0 && longint'(cycle) < MEET_LIMIT) begin
      apb_read(watched, value);
      if (meet_shows(kind, value)) seen = longint'(apb_last_cycle);
    end
    if (seen < 0) begin
      tb_error($sformatf("%s never showed the event", reg_name(watched)));
      return;
    end
    case (kind)
      "fault": begin
        scenario_finish(2);
        read_record(meet_record);
      end
      "replay_diff": scenario_finish(1);
      default: scenario_finish(0);
    endcase

    // Values around it, cycle by cycle
    foreach (list[i]) begin
      if (list[i] != REG_CYCLES_LO && !meet_values.exists(meet_key(list[i], seen))) begin
        meet_collect(kind, list[i], seen - 12, seen + 18);
      end
    end
    visible = -1;
    for (longint at = seen - 12; at <= seen; at++) begin
      if (visible < 0 && meet_shows(kind, meet_value(watched, at))) visible = at;
    end
    outcome = "";
    for (longint at = visible - 4; at <= visible + 4; at++) outcome = {outcome, $sformatf(" %0x", meet_value(watched, at))};
    $display("tb: %s first shows the event in cycle %0d, from cycle %0d on:%s", reg_name(watched), visible,
             visible - 4, outcome);

    // Clear from three cycles before to three cycles after
    outcome = "";
    for (longint at = visible - 3; at <= visible + 3; at++) begin
      meet_step(kind, at, kept);
      outcome = {outcome, $sformatf(" %0d:", at - visible), kept_word(kept)};
    end
    if (kind != "confirm") $display("tb: clear against the event, cycle offset and outcome:%s", outcome);
  endtask

  // ==========================================================================
  // Reset around transfers
  // ==========================================================================
  // Reset asserted between edges, held for hold rising edges, and released
  // at a falling edge
  task bus_reset(int unsigned hold);
    rst_n = 1'b0;
    apb_driver.idle();
    repeat (hold) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    bus_model_reset();
  endtask

  // The first setup phase is the rest of the cycle in which reset is
  // released, or the next cycle
  task test_apb_reset_first_cycle();
    bya_apb_transfer_t plan[$];
    bya_apb_transfer_t opening[];
    logic [11:0]       list[$];
    bus_mapped(list);
    bus_model_reset();
    opening = '{bus_write(REG_DELAY, 32'd20), bus_write(REG_DELAY, 32'd20, 4'b0011), bus_read(REG_DELAY),
                bus_write(REG_CTRL, CTRL_CLR_COUNTERS)};
    foreach (opening[i]) begin
      for (int at_once = 1; at_once >= 0; at_once--) begin
        plan.delete();
        bus_fill(plan);
        bus_play(plan);
        @(negedge clk);
        bus_reset(3);

        plan = '{opening[i], bus_read(REG_DELAY), bus_write(REG_SPEC_MASK, 32'hFFFF_0000), bus_read(REG_ID),
                  bus_read(REG_CYCLES_LO), bus_read(REG_STATUS), bus_write(REG_CTRL, 32'h0), bus_read(REG_CTRL),
                  bus_read(12'h044), bus_write(REG_INTERVAL, 32'd100), bus_read(REG_INTERVAL),
                  bus_read(REG_DELAY + REG_ACTIVE_OFFSET), bus_read(REG_CYCLES_HI)};
        foreach (list[j]) plan.push_back(bus_read(list[j]));
        bus_play(plan, at_once[0]);
        if (bus_results[0].cycle != (at_once ? 1 : 2)) begin
          tb_error($sformatf("first access phase in cycle %0d after reset", bus_results[0].cycle));
        end
      end
    end
  endtask

  // A transfer cut by reset in its setup phase or in its access phase. The
  // short reset covers only the edge that would have started the access
  // phase and ends just after it. The requester drops the transfer with the
  // block, and nothing of it may show after reset.
  task test_apb_reset_in_transfer();
    bya_apb_transfer_t plan[$];
    bya_apb_transfer_t cut[];
    string             phases[];
    cut = '{bus_write(REG_DELAY, 32'd20), bus_write(REG_INTERVAL, 32'd100), bus_write(REG_DEV_MASK, 32'hFFFF_FFFF),
            bus_write(REG_ECC_INJECT, 32'h8000_0105), bus_write(REG_SPEC_MASK, 32'hFFFF_F000),
            bus_write(REG_RETRY_BUDGET, 32'd0), bus_write(REG_CTRL, CTRL_CLR_COUNTERS),
            bus_write(REG_CTRL, CTRL_APPLY | CTRL_CLR_COUNTERS), bus_write(REG_CTRL, CTRL_APPLY),
            bus_write(REG_CTRL, 32'hF), bus_read(REG_CYCLES_LO), bus_write(REG_DELAY, 32'd20, 4'b0111)};
    phases = '{"setup", "access", "short"};
    foreach (cut[i]) begin
      foreach (phases[j]) begin
        bus_model_reset();
        plan.delete();
        bus_fill(plan);
        bus_play(plan);
        wait_cycles(2);

        apb_driver.start(cut[i]);
        if (phases[j] == "access") apb_driver.enter_access();
        #3;
        if (phases[j] == "short") begin
          rst_n = 1'b0;
          apb_driver.idle();
          @(posedge clk);
          #1;
          rst_n = 1'b1;
          bus_model_reset();
        end else begin
          bus_reset(2);
        end

        // Reset values at once, and again once a late write could have landed
        bus_read_all(1'b1);
        wait_cycles(8);
        bus_read_all();
        $display("tb: %s cut in its %s phase", bus_describe(cut[i]), phases[j]);
      end
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run_test_apb(string name, output bit found);
    found = 1'b1;
    case (name)
      "apb_b2b_registers":     test_apb_b2b_registers();
      "apb_b2b_refused":       test_apb_b2b_refused();
      "apb_random":            test_apb_random();
      "apb_cycles_latch":      test_apb_cycles_latch();
      "apb_ctrl_values_0_7":   test_apb_ctrl_combinations(0, 7);
      "apb_ctrl_values_8_15":  test_apb_ctrl_combinations(8, 15);
      "apb_meet_fault":        test_apb_meet("fault");
      "apb_meet_write_error":  test_apb_meet("write_error");
      "apb_meet_replay_diff":  test_apb_meet("replay_diff");
      "apb_meet_confirm":      test_apb_meet("confirm");
      "apb_reset_first_cycle": test_apb_reset_first_cycle();
      "apb_reset_in_transfer": test_apb_reset_in_transfer();
      default:                 found = 1'b0;
    endcase
  endtask

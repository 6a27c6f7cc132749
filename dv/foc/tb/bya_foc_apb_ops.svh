// ============================================================================
// bya_foc_apb_ops.svh : register accesses and checks of the testbench
// ============================================================================

// Kept in a class so that the simulator builds each access once rather than
// at every call site of the tests.
class bya_foc_apb_ops;
  bya_apb_driver driver;
  int            axes;
  int            errors;

  function new(bya_apb_driver driver, int axes);
    this.driver = driver;
    this.axes   = axes;
    errors      = 0;
  endfunction

  function void fail(string text);
    if (errors < 30) $display("ERROR: tb: %s (cycle %0d)", text, driver.bus.cycle);
    errors++;
  endfunction

  // ==========================================================================
  // Accesses
  // ==========================================================================
  // An expected PSLVERR of -1 leaves the check to the scoreboard alone.
  task write(logic [11:0] addr, logic [31:0] data, int expect_error = -1,
             logic [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    logic        slverr;
    driver.access(addr, 1'b1, data, strobe, unused_data, slverr);
    if (expect_error >= 0 && slverr !== expect_error[0]) begin
      fail($sformatf("write 0x%03x = 0x%08x strobe %h: PSLVERR %b, expected %0d", addr, data,
                     strobe, slverr, expect_error));
    end
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, input int expect_error = -1);
    logic slverr;
    driver.access(addr, 1'b0, '0, 4'h0, data, slverr);
    if (expect_error >= 0 && slverr !== expect_error[0]) begin
      fail($sformatf("read 0x%03x: PSLVERR %b, expected %0d", addr, slverr, expect_error));
    end
  endtask

  task expect_value(logic [11:0] addr, logic [31:0] want, string what = "",
                    logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(addr, data, 0);
    if ((data & mask) !== (want & mask)) begin
      fail($sformatf("%s read 0x%03x: 0x%08x, expected 0x%08x under mask 0x%08x", what, addr,
                     data, want, mask));
    end
  endtask

  // Access phase in cycle `at`, which must be at least two cycles ahead
  task write_at(longint at, logic [11:0] addr, logic [31:0] data, int expect_error = -1);
    if (at < longint'(driver.bus.cycle) + 2) fail($sformatf("write meant for cycle %0d is too late", at));
    while (longint'(driver.bus.cycle) < at - 2) @(negedge driver.bus.clk_i);
    write(addr, data, expect_error);
    if (longint'(driver.last_cycle) != at) begin
      fail($sformatf("write completed in cycle %0d, meant for cycle %0d", driver.last_cycle, at));
    end
  endtask

  task read_at(longint at, logic [11:0] addr, output logic [31:0] data);
    if (at < longint'(driver.bus.cycle) + 2) fail($sformatf("read meant for cycle %0d is too late", at));
    while (longint'(driver.bus.cycle) < at - 2) @(negedge driver.bus.clk_i);
    read(addr, data, 0);
    if (longint'(driver.last_cycle) != at) begin
      fail($sformatf("read completed in cycle %0d, meant for cycle %0d", driver.last_cycle, at));
    end
  endtask

  task write_list(logic [11:0] addr[$], logic [31:0] data[$], int expect_error = 0);
    foreach (addr[i]) write(addr[i], data[i], expect_error);
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // Every axis must be disabled with no step in flight.
  task set_timebase(int period, int dead_time, int trigger_count, int window);
    write_list('{TB_REG_TRIGGER_COUNT, TB_REG_SAMPLE_WINDOW, TB_REG_PERIOD, TB_REG_TRIGGER_COUNT,
                 TB_REG_SAMPLE_WINDOW, TB_REG_DEAD_TIME},
               '{32'd0, 32'd1, 32'(period), 32'(trigger_count), 32'(window), 32'(dead_time)});
  endtask

  task write_axis_cfg(int axis, axis_cfg_t cfg);
    write_list('{axis_reg(axis, TB_REG_REF), axis_reg(axis, TB_REG_FF),
                 axis_reg(axis, TB_REG_GAIN_D), axis_reg(axis, TB_REG_GAIN_Q),
                 axis_reg(axis, TB_REG_SHIFT), axis_reg(axis, TB_REG_LIMIT),
                 axis_reg(axis, TB_REG_OC_LIMIT), axis_reg(axis, TB_REG_ANGLE_CFG)},
               '{pair_word(cfg.id_ref, cfg.iq_ref), pair_word(cfg.ff_d, cfg.ff_q),
                 pair_word(cfg.kp_d, cfg.ki_d), pair_word(cfg.kp_q, cfg.ki_q), shift_word(cfg),
                 limit_word(cfg.ilimit, cfg.vmax), 32'(cfg.oc_limit),
                 angle_cfg_word(cfg.angle_offset, cfg.advance)});
  endtask

  // ==========================================================================
  // Reset values and refused writes
  // ==========================================================================
  // Reset value of a mapped register, TIMEBASE excepted
  function bit reset_value(logic [11:0] addr, output logic [31:0] value);
    value = '0;
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr < TB_REG_CAL_BASE) begin
      case (addr)
        TB_REG_ID:            value = TB_ID_BASE + 32'(axes);
        TB_REG_PERIOD:        value = 32'(TB_PERIOD_RESET);
        TB_REG_DEAD_TIME:     value = 32'(TB_DEAD_TIME_RESET);
        TB_REG_TRIGGER_COUNT: value = 32'(TB_TRIGGER_RESET);
        TB_REG_SAMPLE_WINDOW: value = 32'(TB_WINDOW_RESET);
        TB_REG_DUTY:          value = TB_DUTY_RESET;
        TB_REG_SUM_LIMIT:     value = 32'(TB_SUM_LIMIT_RESET);
        TB_REG_BAD_LIMIT:     value = 32'(TB_BAD_LIMIT_RESET);
        default:              value = '0;
      endcase
      return 1'b1;
    end
    if (addr < TB_REG_CAL_BASE + 12'(4 * TB_PHASES * axes)) begin
      value = TB_CAL_RESET;
      return 1'b1;
    end
    if (addr >= TB_AXIS_BASE && addr < TB_AXIS_BASE + 12'(axes) * TB_AXIS_STRIDE) begin
      logic [11:0] offset;
      offset = (addr - TB_AXIS_BASE) % TB_AXIS_STRIDE;
      if (offset > TB_REG_BAD_COUNT) return 1'b0;
      case (offset)
        TB_REG_LIMIT:    value = TB_LIMIT_RESET;
        TB_REG_OC_LIMIT: value = TB_OC_LIMIT_RESET;
        default:         value = '0;
      endcase
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every mapped register but TIMEBASE against its reset value
  task expect_reset_values();
    logic [31:0] want;
    for (int r = 0; r < 'h400; r += 4) begin
      if (12'(r) == TB_REG_TIMEBASE) continue;
      if (reset_value(12'(r), want)) expect_value(12'(r), want, "reset value");
    end
  endtask

  // A write that must answer PSLVERR and leave the register as it was
  task expect_refused(logic [11:0] addr, logic [31:0] data, string what,
                      logic [3:0] strobe = 4'hF);
    logic [31:0] earlier;
    logic [31:0] later;
    logic [31:0] unused;
    bit          mapped;
    bit          steady;
    mapped = reset_value(addr, unused);
    steady = addr != TB_REG_TIMEBASE && addr != TB_REG_TRIP_STATUS &&
        (addr < TB_AXIS_BASE || (addr - TB_AXIS_BASE) % TB_AXIS_STRIDE != TB_REG_STATUS);
    if (mapped) read(addr, earlier, 0);
    write(addr, data, 1, strobe);
    if (mapped) begin
      read(addr, later, 0);
      if (steady && later != earlier) begin
        fail($sformatf("%s: 0x%03x changed from 0x%08x to 0x%08x", what, addr, earlier, later));
      end
    end
  endtask
endclass

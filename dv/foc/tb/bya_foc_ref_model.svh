// ============================================================================
// bya_foc_ref_model.svh : cycle model class of the current-loop controller
// ============================================================================

// Included by bya_foc_ref_pkg.

// ============================================================================
// Internal records
// ============================================================================
typedef struct {
  longint due_cycle;
  int     axis;
  int     phase;
  bit     stray;
  bit     window;
  bit     error;
  bit     overcurrent;
  int     value;
  longint window_id;
} tb_capture_t;

typedef struct {
  bit     open;
  longint id;
  longint trigger_cycle;
  int     width;
  bit     angle_bad;
  bit     issued;
  longint issue_cycle;
  bit     timed_out;
  int     step_angle;
  int     delta;
} tb_window_t;

typedef struct {
  int              axis;
  longint          issue_cycle;
  bit              stale;
  tb_step_result_t result;
} tb_flight_t;

typedef struct {
  bit        access;
  bit        write;
  bit        legal;
  bit [11:0] addr;
  bit [31:0] data;
} tb_access_t;

class bya_foc_ref_model;
  int unsigned axes;
  tb_step_t    steps[$];
  longint      cycle;

  // ==========================================================================
  // Block registers
  // ==========================================================================
  int          period;
  int          dead_time;
  int          trigger_count;
  // The trigger flop compares with the register as it was a cycle earlier
  int          trigger_count_seen;
  // The shadow loads from the registers as they are in the trigger cycle,
  // before a write of that cycle takes effect
  tb_axis_config_t config_seen [AXES_MAX];
  bit              lock_seen   [AXES_MAX];
  int          sample_window;
  bit   [31:0] duty_word;
  int          sum_limit;
  int          bad_limit;
  bit   [31:0] cal_word           [TB_CHANNELS_MAX];
  bit   [ 4:0] irq_status;
  bit   [ 4:0] irq_enable;
  bit   [ 1:0] sample_status;
  bit          fault_valid;
  int          fault_axis;
  bit   [ 6:0] fault_cause;
  bit   [31:0] fault_step;
  bit          system_trip_q;
  bit          irq_q;

  // ==========================================================================
  // Per-axis registers and state
  // ==========================================================================
  bit              axis_enable       [AXES_MAX];
  bit              axis_update_lock  [AXES_MAX];
  bit              axis_running      [AXES_MAX];
  bit              axis_tripped      [AXES_MAX];
  bit              axis_started      [AXES_MAX];
  int              axis_bad_run      [AXES_MAX];
  bit        [6:0] axis_cause        [AXES_MAX];
  tb_axis_config_t axis_config       [AXES_MAX];
  tb_axis_config_t shadow            [AXES_MAX];
  bit       [31:0] id_iq_word        [AXES_MAX];
  bit       [31:0] ud_uq_word        [AXES_MAX];
  bit       [31:0] step_angle_word   [AXES_MAX];
  bit       [31:0] step_count        [AXES_MAX];
  bit       [31:0] bad_count         [AXES_MAX];
  longint          integ_d           [AXES_MAX];
  longint          integ_q           [AXES_MAX];
  bit              previous_valid    [AXES_MAX];
  int              previous_angle    [AXES_MAX];
  tb_window_t      window            [AXES_MAX];
  longint          window_count      [AXES_MAX];
  int              record_value      [AXES_MAX][TB_PHASES];
  bit              record_valid      [AXES_MAX][TB_PHASES];
  bit              overcurrent_q     [AXES_MAX];
  bit              fault_sync        [AXES_MAX][2];
  bit              step_done_q       [AXES_MAX];

  // ==========================================================================
  // PWM state
  // ==========================================================================
  int         count;
  bit         down;
  int         compare        [AXES_MAX][TB_PHASES];
  int         compare_shadow [AXES_MAX][TB_PHASES];
  bit         pending        [AXES_MAX];
  int         run_length     [AXES_MAX][TB_GATES];
  bit   [5:0] gate_q         [AXES_MAX];

  // ==========================================================================
  // Pipelines
  // ==========================================================================
  tb_capture_t capture[$];
  tb_flight_t  flight[$];

  function new(int unsigned axis_total);
    axes = axis_total;
    reset();
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================
  function void reset();
    cycle         = 0;
    period        = TB_PERIOD_RESET;
    dead_time     = TB_DEAD_TIME_RESET;
    trigger_count = TB_TRIGGER_RESET;
    trigger_count_seen = TB_TRIGGER_RESET;
    sample_window = TB_WINDOW_RESET;
    duty_word     = TB_DUTY_RESET;
    sum_limit     = TB_SUM_LIMIT_RESET;
    bad_limit     = TB_BAD_LIMIT_RESET;
    irq_status    = '0;
    irq_enable    = '0;
    sample_status = '0;
    fault_valid   = 1'b0;
    fault_axis    = 0;
    fault_cause   = '0;
    fault_step    = '0;
    system_trip_q = 1'b0;
    irq_q         = 1'b0;
    count         = 0;
    down          = 1'b0;
    for (int c = 0; c < TB_CHANNELS_MAX; c++) cal_word[c] = TB_CAL_RESET;
    for (int a = 0; a < AXES_MAX; a++) begin
      axis_enable[a]      = 1'b0;
      axis_update_lock[a] = 1'b0;
      axis_running[a]     = 1'b0;
      axis_tripped[a]     = 1'b0;
      axis_started[a]     = 1'b0;
      axis_bad_run[a]     = 0;
      axis_cause[a]       = '0;
      axis_config[a]      = reset_config();
      shadow[a]           = zero_config();
      id_iq_word[a]       = '0;
      ud_uq_word[a]       = '0;
      step_angle_word[a]  = '0;
      step_count[a]       = '0;
      bad_count[a]        = '0;
      integ_d[a]          = 0;
      integ_q[a]          = 0;
      previous_valid[a]   = 1'b0;
      previous_angle[a]   = 0;
      window[a]           = '{default: 0};
      window_count[a]     = 0;
      overcurrent_q[a]    = 1'b0;
      fault_sync[a][0]    = 1'b1;
      fault_sync[a][1]    = 1'b1;
      step_done_q[a]      = 1'b0;
      pending[a]          = 1'b0;
      gate_q[a]           = '0;
      for (int p = 0; p < TB_PHASES; p++) begin
        record_value[a][p]   = 0;
        record_valid[a][p]   = 1'b0;
        compare[a][p]        = 0;
        compare_shadow[a][p] = 0;
      end
      for (int g = 0; g < TB_GATES; g++) run_length[a][g] = 0;
    end
    capture.delete();
    flight.delete();
    steps.delete();
  endfunction

  function tb_axis_config_t zero_config();
    tb_axis_config_t settings;
    settings.ref_word       = '0;
    settings.ff_word        = '0;
    settings.gain_d_word    = '0;
    settings.gain_q_word    = '0;
    settings.shift_word     = '0;
    settings.limit_word     = '0;
    settings.oc_limit_word  = '0;
    settings.angle_cfg_word = '0;
    for (int p = 0; p < TB_PHASES; p++) settings.cal_word[p] = '0;
    settings.sample_window = 0;
    settings.duty_word     = '0;
    settings.sum_limit     = 0;
    settings.bad_limit     = 0;
    return settings;
  endfunction

  function tb_axis_config_t reset_config();
    tb_axis_config_t settings = zero_config();
    settings.limit_word    = TB_LIMIT_RESET;
    settings.oc_limit_word = TB_OC_LIMIT_RESET;
    return settings;
  endfunction

  // Per-axis registers in axis_config, block registers taken from the live
  // registers at the moment of the shadow load.
  function tb_axis_config_t live_config(int axis);
    tb_axis_config_t settings = axis_config[axis];
    for (int p = 0; p < TB_PHASES; p++) settings.cal_word[p] = cal_word[TB_PHASES * axis + p];
    settings.sample_window = sample_window;
    settings.duty_word     = duty_word;
    settings.sum_limit     = sum_limit;
    settings.bad_limit     = bad_limit;
    return settings;
  endfunction

  // ==========================================================================
  // Views
  // ==========================================================================
  function bit running(int axis);
    return axis_running[axis];
  endfunction

  function bit tripped(int axis);
    return axis_tripped[axis];
  endfunction

  function bit started(int axis);
    return axis_started[axis];
  endfunction

  function int bad_run(int axis);
    return axis_bad_run[axis];
  endfunction

  function bit [6:0] trip_cause(int axis);
    return axis_cause[axis];
  endfunction

  function int timebase();
    return count;
  endfunction

  function bit trigger_now();
    return !down && count == trigger_count_seen;
  endfunction

  // Issued and not yet decided, from the cycle after the issue cycle up to
  // and including the commit cycle.
  function bit in_flight(int axis);
    foreach (flight[i]) if (flight[i].axis == axis && flight[i].issue_cycle < cycle) return 1'b1;
    return 1'b0;
  endfunction

  function bit config_locked();
    for (int a = 0; a < axes; a++) begin
      if (axis_enable[a] || axis_running[a] || in_flight(a)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Register map
  // ==========================================================================
  function bit axis_decode(bit [11:0] addr, output int axis, output bit [11:0] offset);
    axis   = 0;
    offset = '0;
    if (addr < TB_AXIS_BASE) return 1'b0;
    axis   = (addr - TB_AXIS_BASE) / TB_AXIS_STRIDE;
    offset = (addr - TB_AXIS_BASE) % TB_AXIS_STRIDE;
    return axis < axes;
  endfunction

  function bit mapped(bit [11:0] addr);
    int        axis;
    bit [11:0] offset;
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr < TB_AXIS_BASE) return addr < TB_REG_CAL_BASE + 4 * TB_PHASES * axes;
    if (!axis_decode(addr, axis, offset)) return 1'b0;
    return offset <= TB_REG_BAD_COUNT;
  endfunction

  function bit [31:0] read_reg(bit [11:0] addr);
    int        axis;
    bit [11:0] offset;
    bit [31:0] value = '0;
    if (!mapped(addr)) return '0;
    if (addr >= TB_REG_CAL_BASE && addr < TB_AXIS_BASE) return cal_word[(addr - TB_REG_CAL_BASE) / 4];
    if (addr < TB_AXIS_BASE) begin
      case (addr)
        TB_REG_ID:            value = TB_ID_BASE + axes;
        TB_REG_PERIOD:        value = period;
        TB_REG_DEAD_TIME:     value = dead_time;
        TB_REG_TRIGGER_COUNT: value = trigger_count;
        TB_REG_SAMPLE_WINDOW: value = sample_window;
        TB_REG_DUTY:          value = duty_word;
        TB_REG_SUM_LIMIT:     value = sum_limit;
        TB_REG_BAD_LIMIT:     value = bad_limit;
        TB_REG_TRIP_STATUS: begin
          for (int a = 0; a < axes; a++) begin
            value[TB_TRIP_SOFT+a]    = axis_tripped[a];
            value[TB_TRIP_RUNNING+a] = axis_running[a];
          end
          value[TB_TRIP_SYSTEM] = system_trip_q;
        end
        TB_REG_FAULT_RECORD: begin
          value[TB_FAULT_VALID]                = fault_valid;
          value[TB_FAULT_AXIS+:2]              = fault_axis[1:0];
          value[TB_FAULT_CAUSE+:TB_CAUSE_W]    = fault_cause;
        end
        TB_REG_FAULT_STEP:    value = fault_step;
        TB_REG_IRQ_STATUS:    value = irq_status;
        TB_REG_IRQ_ENABLE:    value = irq_enable;
        TB_REG_SAMPLE_STATUS: value = sample_status;
        TB_REG_TIMEBASE: begin
          value[15:0]             = count[15:0];
          value[TB_TIMEBASE_DOWN] = down;
        end
        default:              value = '0;
      endcase
      return value;
    end
    void'(axis_decode(addr, axis, offset));
    case (offset)
      TB_REG_CTRL: begin
        value[TB_CTRL_ENABLE]      = axis_enable[axis];
        value[TB_CTRL_UPDATE_LOCK] = axis_update_lock[axis];
      end
      TB_REG_STATUS: begin
        value[TB_STATUS_RUNNING]          = axis_running[axis];
        value[TB_STATUS_TRIPPED]          = axis_tripped[axis];
        value[TB_STATUS_STARTED]          = axis_started[axis];
        value[TB_STATUS_IN_FLIGHT]        = in_flight(axis);
        value[TB_STATUS_BAD_RUN+:4]       = axis_bad_run[axis][3:0];
        value[TB_STATUS_CAUSE+:TB_CAUSE_W] = axis_cause[axis];
      end
      TB_REG_REF:        value = axis_config[axis].ref_word;
      TB_REG_FF:         value = axis_config[axis].ff_word;
      TB_REG_GAIN_D:     value = axis_config[axis].gain_d_word;
      TB_REG_GAIN_Q:     value = axis_config[axis].gain_q_word;
      TB_REG_SHIFT:      value = axis_config[axis].shift_word;
      TB_REG_LIMIT:      value = axis_config[axis].limit_word;
      TB_REG_OC_LIMIT:   value = axis_config[axis].oc_limit_word;
      TB_REG_ANGLE_CFG:  value = axis_config[axis].angle_cfg_word;
      TB_REG_ID_IQ:      value = id_iq_word[axis];
      TB_REG_UD_UQ:      value = ud_uq_word[axis];
      TB_REG_STEP_ANGLE: value = step_angle_word[axis];
      TB_REG_COMPARE_AB: value = {compare_shadow[axis][1][15:0], compare_shadow[axis][0][15:0]};
      TB_REG_COMPARE_C:  value = {16'h0, compare_shadow[axis][2][15:0]};
      TB_REG_STEP_COUNT: value = step_count[axis];
      TB_REG_BAD_COUNT:  value = bad_count[axis];
      default:           value = '0;
    endcase
    return value;
  endfunction

  // Every value is checked as the whole word, with bits outside the fields
  // out of range.
  function bit write_legal(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    int        axis;
    bit [11:0] offset;
    bit [31:0] axis_mask = (32'd1 << axes) - 1;
    longint    value     = longint'(data);
    if (!mapped(addr) || strb != 4'hF) return 1'b0;
    if (addr >= TB_REG_CAL_BASE && addr < TB_AXIS_BASE) return 1'b1;
    if (addr < TB_AXIS_BASE) begin
      case (addr)
        TB_REG_PERIOD:
        return data[31:16] == 0 && value >= TB_PERIOD_MIN && value >= trigger_count
               && sample_window + TB_WINDOW_MARGIN <= 2 * value && !config_locked();
        TB_REG_DEAD_TIME: return data[31:10] == 0 && !config_locked();
        TB_REG_TRIGGER_COUNT: return data[31:16] == 0 && value <= period && !config_locked();
        TB_REG_SAMPLE_WINDOW:
        return data[31:16] == 0 && value >= 1 && value + TB_WINDOW_MARGIN <= 2 * period;
        TB_REG_DUTY:
        return data[15:0] <= DUTY_FULL && data[31:16] <= DUTY_FULL && data[15:0] <= data[31:16];
        TB_REG_SUM_LIMIT: return data[31:17] == 0;
        TB_REG_BAD_LIMIT: return data[31:4] == 0 && data[3:0] != 0;
        TB_REG_TRIP_CTRL: return (data & ~(axis_mask | (axis_mask << TB_TRIP_CLEAR))) == 0;
        TB_REG_FAULT_RECORD: return data == TB_FAULT_CLEAR;
        TB_REG_IRQ_STATUS, TB_REG_IRQ_ENABLE: return data[31:TB_IRQ_W] == 0;
        TB_REG_SAMPLE_STATUS: return data[31:2] == 0;
        default: return 1'b0;
      endcase
    end
    void'(axis_decode(addr, axis, offset));
    case (offset)
      TB_REG_CTRL: return data[31:2] == 0 && !(data[TB_CTRL_ENABLE] && axis_tripped[axis]);
      TB_REG_REF, TB_REG_FF, TB_REG_GAIN_D, TB_REG_GAIN_Q: return 1'b1;
      TB_REG_SHIFT: return (data & ~32'h1F1F_1F1F) == 0;
      TB_REG_LIMIT: return (data & ~32'h7FFF_7FFF) == 0;
      TB_REG_OC_LIMIT: return data[31:15] == 0;
      TB_REG_ANGLE_CFG: return data[31:26] == 0 && data[25:16] <= TB_ADVANCE_MAX;
      default: return 1'b0;
    endcase
  endfunction

  function tb_access_t decode_access(tb_in_t in);
    tb_access_t access;
    access.access = in.psel && in.penable;
    access.write  = access.access && in.pwrite;
    access.addr   = in.paddr;
    access.data   = in.pwdata;
    if (!access.access) access.legal = 1'b0;
    else if (in.pwrite) access.legal = write_legal(in.paddr, in.pwdata, in.pstrb);
    else access.legal = mapped(in.paddr);
    return access;
  endfunction

  // ==========================================================================
  // Outputs
  // ==========================================================================
  function tb_out_t eval(tb_in_t in);
    tb_out_t    out;
    tb_access_t access = decode_access(in);
    out.adc_trigger = trigger_now();
    for (int a = 0; a < AXES_MAX; a++) begin
      out.gate[a]      = (a < axes) ? gate_q[a] : '0;
      out.tripped[a]   = (a < axes) && axis_tripped[a];
      out.step_done[a] = (a < axes) && step_done_q[a];
    end
    out.irq     = irq_q;
    out.pready  = 1'b1;
    out.pslverr = access.access && !access.legal;
    out.prdata  = (access.access && !access.write && access.legal) ? read_reg(access.addr) : '0;
    return out;
  endfunction

  // ==========================================================================
  // Clock edge
  // ==========================================================================
  // Every decision below reads the state of the cycle that ends, so the
  // snapshot arrays hold the values that later updates overwrite.
  function void clock(tb_in_t in);
    tb_access_t access = decode_access(in);
    bit         trigger = trigger_now();
    bit         valley = count == 0;
    int         trigger_count_before = trigger_count;
    bit         running_now[AXES_MAX];
    bit         tripped_now[AXES_MAX];
    bit         enable_now[AXES_MAX];
    bit         started_now[AXES_MAX];
    bit         pending_now[AXES_MAX];
    bit         ready_now[AXES_MAX];
    bit         commit_now[AXES_MAX];
    tb_flight_t commit_entry[AXES_MAX];
    bit         overcurrent_now[AXES_MAX];
    bit  [31:0] step_count_now[AXES_MAX];
    bit         stop[AXES_MAX];
    bit   [6:0] causes[AXES_MAX];
    bit   [6:0] bad_causes[AXES_MAX];
    int         bad_steps[AXES_MAX];
    bit         soft_trip[AXES_MAX];
    bit         trip_clear[AXES_MAX];
    bit   [4:0] irq_set = '0;
    bit   [1:0] sample_set = '0;
    bit         irq_next = |(irq_status & irq_enable);
    bit   [5:0] gate_next[AXES_MAX];
    int         issue_axis = -1;

    for (int a = 0; a < AXES_MAX; a++) begin
      config_seen[a] = live_config(a);
      lock_seen[a]   = axis_update_lock[a];
    end

    for (int a = 0; a < AXES_MAX; a++) begin
      running_now[a] = axis_running[a];
      tripped_now[a] = axis_tripped[a];
      enable_now[a]  = axis_enable[a];
      started_now[a] = axis_started[a];
      pending_now[a]     = pending[a];
      overcurrent_now[a] = overcurrent_q[a];
      step_count_now[a]  = step_count[a];
      commit_now[a]      = 1'b0;
      stop[a]            = 1'b0;
      causes[a]          = '0;
      bad_causes[a]      = '0;
      bad_steps[a]       = 0;
      soft_trip[a]       = 1'b0;
      trip_clear[a]      = 1'b0;
    end

    // gates from this cycle's compares and enables
    for (int a = 0; a < AXES_MAX; a++) begin
      gate_next[a] = next_gates(a, running_now[a] && started_now[a] && !tripped_now[a]);
    end

    // port sample
    classify_sample(in.sample, running_now);

    // ready and issue
    for (int a = 0; a < axes; a++) ready_now[a] = ready(a, running_now[a]);
    for (int a = 0; a < axes; a++) begin
      if (ready_now[a]) begin
        issue_axis = a;
        break;
      end
    end
    if (issue_axis >= 0) issue(issue_axis);

    // record writes and status of samples presented four cycles ago
    apply_captures(irq_set, sample_set);

    // commits and stale drops
    for (int i = 0; i < flight.size(); i++) begin
      tb_flight_t entry = flight[i];
      if (entry.issue_cycle + COMMIT_OFFSET != cycle) continue;
      entry.stale |= !running_now[entry.axis];
      if (!entry.stale) begin
        tb_step_t step = entry.result.step;
        step.committed  = !entry.result.sum_bad;
        step.done_cycle = step.committed ? cycle + 1 : cycle;
        steps.push_back(step);
        if (entry.result.sum_bad) begin
          bad_causes[entry.axis][TB_CAUSE_BAD_SUM] = 1'b1;
          bad_steps[entry.axis]++;
        end else begin
          commit_now[entry.axis]   = 1'b1;
          commit_entry[entry.axis] = entry;
        end
      end
      flight.delete(i);
      i--;
    end
    foreach (flight[i]) if (!running_now[flight[i].axis]) flight[i].stale = 1'b1;

    // angle and incomplete bad steps
    for (int a = 0; a < axes; a++) begin
      if (!running_now[a] || !window[a].open) continue;
      if (window[a].angle_bad && cycle == window[a].trigger_cycle + 1) begin
        bad_causes[a][TB_CAUSE_BAD_ANGLE] = 1'b1;
        bad_steps[a]++;
      end
      if (!window[a].angle_bad && !window[a].issued && !window[a].timed_out && !ready_now[a]
          && cycle == window[a].trigger_cycle + window[a].width + INCOMPLETE_EXTRA) begin
        window[a].timed_out = 1'b1;
        bad_causes[a][TB_CAUSE_BAD_INCOMPLETE] = 1'b1;
        bad_steps[a]++;
      end
      // Not reachable through the registers, because of the window bound.
      if (trigger && !window[a].angle_bad && !window[a].issued && !window[a].timed_out) begin
        window[a].timed_out = 1'b1;
        bad_causes[a][TB_CAUSE_BAD_INCOMPLETE] = 1'b1;
        bad_steps[a]++;
      end
    end

    // register writes
    if (access.write && access.legal) apply_write(access, soft_trip, trip_clear, stop, enable_now);

    // valley load, then commits into the shadow compares
    for (int a = 0; a < axes; a++) begin
      if (valley && pending_now[a]) begin
        for (int p = 0; p < TB_PHASES; p++) compare[a][p] = compare_shadow[a][p];
        pending[a] = 1'b0;
        if (running_now[a]) axis_started[a] = 1'b1;
      end
    end
    for (int a = 0; a < axes; a++) begin
      if (commit_now[a]) begin
        commit(a, commit_entry[a], irq_set);
      end
    end

    // bad steps and the bad-step trip
    for (int a = 0; a < axes; a++) begin
      for (int n = 0; n < bad_steps[a]; n++) begin
        bad_count[a]++;
        if (axis_bad_run[a] < 15) axis_bad_run[a]++;
        irq_set[TB_IRQ_BAD_STEP] = 1'b1;
      end
      if (bad_steps[a] > 0 && axis_bad_run[a] >= shadow[a].bad_limit) causes[a] |= bad_causes[a];
    end

    // other trip causes
    // The overcurrent flag trips the axis even when the axis stopped after
    // the sample was presented.
    for (int a = 0; a < axes; a++) begin
      if (in.system_trip) causes[a][TB_CAUSE_SYSTEM] = 1'b1;
      if (!fault_sync[a][1]) causes[a][TB_CAUSE_DRIVER_FAULT] = 1'b1;
      if (soft_trip[a]) causes[a][TB_CAUSE_SOFTWARE] = 1'b1;
      if (overcurrent_now[a]) causes[a][TB_CAUSE_OVERCURRENT] = 1'b1;
    end

    // triggers and starts
    // A trip set in the trigger cycle or a write clearing ENABLE in it
    // blocks the start, so BAD_RUN and the shadow keep their values.
    if (trigger) begin
      for (int a = 0; a < axes; a++) begin
        bit start = enable_now[a] && !tripped_now[a] && !running_now[a] && causes[a] == 0 &&
                    !stop[a];
        if (running_now[a] || start) trigger_axis(a, start, in);
      end
    end

    // trips, clears and the fault record
    apply_trips(causes, tripped_now, trip_clear, step_count_now, stop, irq_set);

    // stops, applied last so that they win over a valley load or a commit
    for (int a = 0; a < axes; a++) if (stop[a]) stop_axis(a);

    // interrupt status, set wins over a clear
    irq_status    |= irq_set;
    sample_status |= sample_set;
    irq_q = irq_next;

    // time base
    if (access.write && access.legal && access.addr == TB_REG_PERIOD) begin
      count = 0;
      down  = 1'b0;
    end else if (!down) begin
      if (count >= period) begin
        count = count - 1;
        down  = 1'b1;
      end else begin
        count = count + 1;
      end
    end else begin
      count = count - 1;
      if (count == 0) down = 1'b0;
    end

    // flops at the ports
    for (int a = 0; a < AXES_MAX; a++) begin
      gate_q[a]        = (a < axes) ? gate_next[a] : '0;
      step_done_q[a]   = commit_now[a];
      fault_sync[a][1] = fault_sync[a][0];
      fault_sync[a][0] = (a < axes) ? in.fault_n[a] : 1'b1;
    end
    system_trip_q = in.system_trip;
    trigger_count_seen = trigger_count_before;

    cycle++;
  endfunction

  // ==========================================================================
  // Dead time and gate flops
  // ==========================================================================
  function bit [5:0] next_gates(int axis, bit enable);
    bit [5:0] gates = '0;
    for (int p = 0; p < TB_PHASES; p++) begin
      bit high_command = count < compare[axis][p];
      for (int side = 0; side < 2; side++) begin
        int gate    = 2 * p + side;
        bit command = (side == 0) ? high_command : !high_command;
        if (!command || !enable) run_length[axis][gate] = 0;
        else if (run_length[axis][gate] <= TB_DEAD_TIME_MAX) run_length[axis][gate]++;
        gates[gate] = command && run_length[axis][gate] > dead_time && enable;
      end
    end
    return gates;
  endfunction

  // ==========================================================================
  // Sample capture
  // ==========================================================================
  // Calibration and the overcurrent compare use the shadow as it is in the
  // cycle the sample is presented.
  function void classify_sample(tb_sample_t sample, bit running_now[AXES_MAX]);
    tb_capture_t entry;
    if (!sample.valid) return;
    entry           = '{default: 0};
    entry.due_cycle = cycle + CAPTURE_LATENCY;
    entry.error     = sample.error;
    if (sample.channel >= TB_PHASES * axes) begin
      entry.stray = 1'b1;
      entry.axis  = -1;
      capture.push_back(entry);
      return;
    end
    entry.axis  = sample.channel / TB_PHASES;
    entry.phase = sample.channel % TB_PHASES;
    if (!running_now[entry.axis]) return;
    entry.value       = calibrate(int'(sample.value), shadow[entry.axis].cal_word[entry.phase]);
    entry.overcurrent = longint'(entry.value) > field_unsigned(shadow[entry.axis].oc_limit_word, 0, 15)
                        || longint'(entry.value) < -field_unsigned(shadow[entry.axis].oc_limit_word, 0, 15);
    entry.window      = in_window(entry.axis);
    entry.stray       = !entry.window;
    entry.window_id   = window[entry.axis].id;
    capture.push_back(entry);
  endfunction

  function bit in_window(int axis);
    tb_window_t win = window[axis];
    if (!win.open) return 1'b0;
    if (cycle < win.trigger_cycle + 1 || cycle > win.trigger_cycle + win.width) return 1'b0;
    return !(win.issued && win.issue_cycle < cycle);
  endfunction

  // The error status is set by every window sample with its flag, also
  // when its record write is dropped.
  function void apply_captures(inout bit [4:0] irq_set, inout bit [1:0] sample_set);
    for (int a = 0; a < AXES_MAX; a++) overcurrent_q[a] = 1'b0;
    while (capture.size() > 0 && capture[0].due_cycle == cycle) begin
      tb_capture_t entry = capture.pop_front();
      if (entry.stray) begin
        sample_set[TB_SAMPLE_STRAY] = 1'b1;
        irq_set[TB_IRQ_STRAY]       = 1'b1;
      end
      if (entry.axis >= 0 && entry.overcurrent) overcurrent_q[entry.axis] = 1'b1;
      if (!entry.window) continue;
      if (entry.error) sample_set[TB_SAMPLE_ERROR] = 1'b1;
      if (!window[entry.axis].open || window[entry.axis].id != entry.window_id || window[entry.axis].issued)
        continue;
      record_valid[entry.axis][entry.phase] = !entry.error;
      if (!entry.error) record_value[entry.axis][entry.phase] = entry.value;
    end
  endfunction

  // ==========================================================================
  // Ready and issue
  // ==========================================================================
  function bit ready(int axis, bit running_now);
    tb_window_t win = window[axis];
    if (!running_now || !win.open || win.issued || win.timed_out || win.angle_bad) return 1'b0;
    if (cycle <= win.trigger_cycle || in_flight(axis)) return 1'b0;
    for (int p = 0; p < TB_PHASES; p++) if (!record_valid[axis][p]) return 1'b0;
    return 1'b1;
  endfunction

  function void issue(int axis);
    tb_flight_t entry;
    entry.axis        = axis;
    entry.issue_cycle = cycle;
    entry.stale       = 1'b0;
    entry.result = compute_step(shadow[axis], record_value[axis][0], record_value[axis][1],
                                record_value[axis][2], window[axis].step_angle, window[axis].delta,
                                integ_d[axis], integ_q[axis], period);
    entry.result.step.axis        = axis;
    entry.result.step.issue_cycle = cycle;
    flight.push_back(entry);
    window[axis].issued      = 1'b1;
    window[axis].issue_cycle = cycle;
  endfunction

  // ==========================================================================
  // Commit
  // ==========================================================================
  function void commit(int axis, tb_flight_t entry, inout bit [4:0] irq_set);
    for (int p = 0; p < TB_PHASES; p++) compare_shadow[axis][p] = entry.result.step.compare[p];
    pending[axis]         = 1'b1;
    id_iq_word[axis]      = {entry.result.step.iq[15:0], entry.result.step.id[15:0]};
    ud_uq_word[axis]      = {entry.result.step.uq[15:0], entry.result.step.ud[15:0]};
    step_angle_word[axis] = {15'h0, entry.result.step.limited, entry.result.step.out_angle[15:0]};
    if (!entry.result.step.limited) begin
      integ_d[axis] = entry.result.integ_d;
      integ_q[axis] = entry.result.integ_q;
    end
    step_count[axis]++;
    axis_bad_run[axis]       = 0;
    irq_set[TB_IRQ_STEP_DONE] = 1'b1;
    if (entry.result.step.limited) irq_set[TB_IRQ_LIMITED] = 1'b1;
  endfunction

  // ==========================================================================
  // Trigger
  // ==========================================================================
  function void trigger_axis(int axis, bit start, tb_in_t in);
    int raw  = int'(in.angle_value[axis]);
    bit flag = in.angle_error[axis];

    if (start || !lock_seen[axis]) shadow[axis] = config_seen[axis];

    if (start) begin
      axis_running[axis]   = 1'b1;
      axis_started[axis]   = 1'b0;
      axis_bad_run[axis]   = 0;
      integ_d[axis]        = 0;
      integ_q[axis]        = 0;
      previous_valid[axis] = 1'b0;
    end

    // angle capture
    window_count[axis]++;
    window[axis]               = '{default: 0};
    window[axis].open          = 1'b1;
    window[axis].id            = window_count[axis];
    window[axis].trigger_cycle = cycle;
    window[axis].width         = shadow[axis].sample_window;
    window[axis].angle_bad     = flag;
    window[axis].step_angle    = angle_wrap(longint'(raw) + field_unsigned(shadow[axis].angle_cfg_word, 0, 16));
    window[axis].delta         = previous_valid[axis] ?
                                 int'(wrap_signed(longint'(raw) - previous_angle[axis], 16)) : 0;
    previous_valid[axis]       = !flag;
    previous_angle[axis]       = raw;

    for (int p = 0; p < TB_PHASES; p++) record_valid[axis][p] = 1'b0;
  endfunction

  // ==========================================================================
  // Register writes
  // ==========================================================================
  function void apply_write(tb_access_t access, inout bit soft_trip[AXES_MAX], inout bit trip_clear[AXES_MAX],
                            inout bit stop[AXES_MAX], input bit enable_now[AXES_MAX]);
    int        axis;
    bit [11:0] offset;
    bit [31:0] data = access.data;
    if (access.addr >= TB_REG_CAL_BASE && access.addr < TB_AXIS_BASE) begin
      cal_word[(access.addr - TB_REG_CAL_BASE) / 4] = data;
      return;
    end
    if (access.addr < TB_AXIS_BASE) begin
      case (access.addr)
        TB_REG_PERIOD:        period = data;
        TB_REG_DEAD_TIME:     dead_time = data;
        TB_REG_TRIGGER_COUNT: trigger_count = data;
        TB_REG_SAMPLE_WINDOW: sample_window = data;
        TB_REG_DUTY:          duty_word = data;
        TB_REG_SUM_LIMIT:     sum_limit = data;
        TB_REG_BAD_LIMIT:     bad_limit = data;
        TB_REG_TRIP_CTRL: begin
          for (int a = 0; a < axes; a++) begin
            soft_trip[a]  = data[TB_TRIP_SOFT+a];
            trip_clear[a] = data[TB_TRIP_CLEAR+a];
          end
        end
        TB_REG_FAULT_RECORD: begin
          fault_valid = 1'b0;
          fault_axis  = 0;
          fault_cause = '0;
          fault_step  = '0;
        end
        TB_REG_IRQ_STATUS:    irq_status &= ~data[TB_IRQ_W-1:0];
        TB_REG_IRQ_ENABLE:    irq_enable = data[TB_IRQ_W-1:0];
        TB_REG_SAMPLE_STATUS: sample_status &= ~data[1:0];
        default: ;
      endcase
      return;
    end
    void'(axis_decode(access.addr, axis, offset));
    case (offset)
      TB_REG_CTRL: begin
        if (enable_now[axis] && !data[TB_CTRL_ENABLE]) stop[axis] = 1'b1;
        axis_enable[axis]      = data[TB_CTRL_ENABLE];
        axis_update_lock[axis] = data[TB_CTRL_UPDATE_LOCK];
      end
      TB_REG_REF:       axis_config[axis].ref_word = data;
      TB_REG_FF:        axis_config[axis].ff_word = data;
      TB_REG_GAIN_D:    axis_config[axis].gain_d_word = data;
      TB_REG_GAIN_Q:    axis_config[axis].gain_q_word = data;
      TB_REG_SHIFT:     axis_config[axis].shift_word = data;
      TB_REG_LIMIT:     axis_config[axis].limit_word = data;
      TB_REG_OC_LIMIT:  axis_config[axis].oc_limit_word = data;
      TB_REG_ANGLE_CFG: axis_config[axis].angle_cfg_word = data;
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Trips and the fault record
  // ==========================================================================
  // A trip event is a rise of TRIPPED or a re-trip at a clear. Only events
  // set IRQ_STATUS.TRIP and fill an empty fault record, and further causes
  // of a tripped axis only add to TRIP_CAUSE. Every cause present at a clear
  // re-trips, the overcurrent flag included. A trip wins over a write that
  // sets ENABLE in the same cycle.
  function void apply_trips(bit [6:0] causes[AXES_MAX], bit tripped_now[AXES_MAX], bit trip_clear[AXES_MAX],
                            bit [31:0] step_count_now[AXES_MAX], inout bit stop[AXES_MAX],
                            inout bit [4:0] irq_set);
    int record_axis = -1;
    for (int a = 0; a < axes; a++) begin
      if (causes[a] != 0) begin
        bit event_now = !tripped_now[a] || trip_clear[a];
        axis_cause[a]   = trip_clear[a] ? causes[a] : (axis_cause[a] | causes[a]);
        axis_tripped[a] = 1'b1;
        axis_enable[a]  = 1'b0;
        stop[a]         = 1'b1;
        if (event_now) begin
          irq_set[TB_IRQ_TRIP] = 1'b1;
          if (record_axis < 0) record_axis = a;
        end
      end else if (trip_clear[a]) begin
        axis_tripped[a] = 1'b0;
        axis_cause[a]   = '0;
      end
    end

    // fault_valid was already cleared by a legal clear write in this cycle
    if (record_axis >= 0 && !fault_valid) begin
      fault_valid = 1'b1;
      fault_axis  = record_axis;
      fault_cause = causes[record_axis];
      fault_step  = step_count_now[record_axis];
    end
  endfunction

  // ==========================================================================
  // Stop
  // ==========================================================================
  function void stop_axis(int axis);
    axis_running[axis] = 1'b0;
    axis_started[axis] = 1'b0;
    pending[axis]      = 1'b0;
    window[axis].open  = 1'b0;
    for (int p = 0; p < TB_PHASES; p++) record_valid[axis][p] = 1'b0;
  endfunction

endclass

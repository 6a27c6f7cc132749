// ============================================================================
// bya_foc_port_checker.sv : gate, trip and trigger rules at the ports
// ============================================================================

module bya_foc_port_checker
  import bya_foc_ref_pkg::*;
#(
    parameter int unsigned AXES = 3
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       adc_trigger_i,
    input logic [AXES-1:0][5:0]       gate_i,
    input logic [AXES-1:0]            gate_fault_ni,
    input logic                       system_trip_i,
    input logic [AXES-1:0]            overcurrent_i,
    input logic                       apb_psel_i,
    input logic                       apb_penable_i,
    input logic                       apb_pwrite_i,
    input logic [11:0]                apb_paddr_i,
    input logic [31:0]                apb_pwdata_i,
    input logic                       apb_pslverr_i
);

  // Bounds of the gate-off time, counted from the cause's cycle
  localparam int BOUND_SYSTEM      = 3;
  localparam int BOUND_SOFTWARE    = 3;
  localparam int BOUND_DRIVER      = 4;
  localparam int BOUND_OVERCURRENT = 8;
  localparam int BOUND_DISABLE     = 2;

  // Cycles past the bound in which the gates must still be off
  localparam int OFF_HOLD          = 16;

  typedef struct {
    longint from;
    string  cause;
    longint cause_cycle;
  } deadline_t;

  longint    cycle;
  int        errors;
  int        dead_time;
  int        period;
  longint    last_trigger;
  int        both_off   [AXES][3];
  logic [5:0] gate_last [AXES];
  deadline_t deadlines  [AXES][$];
  longint    turn_ons;
  longint    deadlines_met;

  function automatic void fail(string text);
    if (errors < 20) $display("ERROR: port check: %s (cycle %0d)", text, cycle);
    errors++;
  endfunction

  function automatic void add_deadline(int axis, int bound, string cause);
    deadline_t entry;
    entry.from        = cycle + bound;
    entry.cause       = cause;
    entry.cause_cycle = cycle;
    deadlines[axis].push_back(entry);
  endfunction

  function automatic bit apb_write_ok(logic [11:0] addr);
    return apb_psel_i === 1'b1 && apb_penable_i === 1'b1 && apb_pwrite_i === 1'b1 &&
        apb_pslverr_i === 1'b0 && apb_paddr_i === addr;
  endfunction

  initial begin
    cycle         = 0;
    errors        = 0;
    dead_time     = TB_DEAD_TIME_RESET;
    period        = TB_PERIOD_RESET;
    last_trigger  = -1;
    turn_ons      = 0;
    deadlines_met = 0;
    for (int a = 0; a < AXES; a++) begin
      gate_last[a] = '0;
      for (int p = 0; p < 3; p++) both_off[a][p] = 1 << 20;
    end
  end

  // ==========================================================================
  // Driver fault at the rising edge
  // ==========================================================================
  // The tests move gate_fault_ni away from the edges, so the value seen here
  // is the one the synchronizer takes.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      for (int a = 0; a < AXES; a++) begin
        if (gate_fault_ni[a] === 1'b0) add_deadline(a, BOUND_DRIVER, "driver fault");
      end
    end
  end

  // ==========================================================================
  // Per-cycle rules, sampled in the middle of the cycle
  // ==========================================================================
  always @(negedge clk_i) begin
    cycle++;
    if (rst_ni !== 1'b1) begin
      if (gate_i !== '0) fail($sformatf("gates %h in reset", gate_i));
      dead_time    = TB_DEAD_TIME_RESET;
      period       = TB_PERIOD_RESET;
      last_trigger = -1;
      for (int a = 0; a < AXES; a++) begin
        deadlines[a].delete();
        gate_last[a] = '0;
        for (int p = 0; p < 3; p++) both_off[a][p]++;
      end
    end else begin

      // gates
      for (int a = 0; a < AXES; a++) begin
        for (int p = 0; p < 3; p++) begin
          logic high;
          logic low;
          high = gate_i[a][2*p];
          low  = gate_i[a][2*p+1];
          if ($isunknown({high, low})) fail($sformatf("axis %0d phase %0d gates unknown", a, p));
          if (high === 1'b1 && low === 1'b1) begin
            fail($sformatf("axis %0d phase %0d both gates on", a, p));
          end
          if ((high === 1'b1 && gate_last[a][2*p] !== 1'b1) ||
              (low === 1'b1 && gate_last[a][2*p+1] !== 1'b1)) begin
            turn_ons++;
            if (both_off[a][p] < dead_time) begin
              fail($sformatf("axis %0d phase %0d turns on after %0d cycles with both off, dead time %0d",
                             a, p, both_off[a][p], dead_time));
            end
          end
          if (high !== 1'b1 && low !== 1'b1) both_off[a][p]++;
          else both_off[a][p] = 0;
        end
        gate_last[a] = gate_i[a];
      end

      // trip and disable causes of this cycle
      for (int a = 0; a < AXES; a++) begin
        if (system_trip_i === 1'b1) add_deadline(a, BOUND_SYSTEM, "system trip");
        if (overcurrent_i[a] === 1'b1) add_deadline(a, BOUND_OVERCURRENT, "overcurrent");
        if (apb_write_ok(TB_REG_TRIP_CTRL) && apb_pwdata_i[TB_TRIP_SOFT+a] === 1'b1) begin
          add_deadline(a, BOUND_SOFTWARE, "software trip");
        end
        if (apb_write_ok(TB_AXIS_BASE + 12'(a) * TB_AXIS_STRIDE + TB_REG_CTRL) &&
            apb_pwdata_i[TB_CTRL_ENABLE] === 1'b0) begin
          add_deadline(a, BOUND_DISABLE, "disable");
        end
      end

      // gates off once a bound has passed
      for (int a = 0; a < AXES; a++) begin
        for (int i = deadlines[a].size() - 1; i >= 0; i--) begin
          if (cycle >= deadlines[a][i].from) begin
            if (gate_i[a] !== '0) begin
              fail($sformatf("axis %0d gates %h %0d cycles after a %s in cycle %0d", a, gate_i[a],
                             cycle - deadlines[a][i].cause_cycle, deadlines[a][i].cause,
                             deadlines[a][i].cause_cycle));
            end
            if (cycle >= deadlines[a][i].from + OFF_HOLD) begin
              deadlines_met++;
              deadlines[a].delete(i);
            end
          end
        end
      end

      // trigger spacing
      if (adc_trigger_i === 1'b1) begin
        if (last_trigger >= 0 && cycle - last_trigger < 2 * period) begin
          fail($sformatf("trigger %0d cycles after the last one, period %0d", cycle - last_trigger,
                         period));
        end
        last_trigger = cycle;
      end else if (adc_trigger_i !== 1'b0) begin
        fail("adc_trigger_o unknown");
      end

      // A restart or a new trigger count may bring the next trigger closer
      if (apb_write_ok(TB_REG_PERIOD)) begin
        period       = int'(apb_pwdata_i[15:0]);
        last_trigger = -1;
      end
      if (apb_write_ok(TB_REG_TRIGGER_COUNT)) last_trigger = -1;
      if (apb_write_ok(TB_REG_DEAD_TIME)) dead_time = int'(apb_pwdata_i[9:0]);
    end
  end

endmodule

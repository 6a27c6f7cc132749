// ============================================================================
// bya_foc_ref_pkg.sv : reference model of the current-loop controller
// ============================================================================

package bya_foc_ref_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int AXES_MAX         = 4;
  localparam int TB_AXES_DEFAULT  = 3;
  localparam int TB_PHASES        = 3;
  localparam int TB_GATES         = 6;
  localparam int TB_CHANNELS_MAX  = TB_PHASES * AXES_MAX;
  localparam int TB_CAUSE_W       = 7;

  // ==========================================================================
  // Latencies in cycles
  // ==========================================================================
  localparam int CAPTURE_LATENCY  = 4;
  localparam int STEP_LATENCY     = 79;
  localparam int CORDIC_LATENCY   = 19;
  localparam int COMMIT_OFFSET    = STEP_LATENCY - 1;
  localparam int INCOMPLETE_EXTRA = 5;

  // gate off, counted from the cause's cycle
  localparam int GATE_OFF_SYSTEM     = 2;
  localparam int GATE_OFF_SOFTWARE   = 2;
  localparam int GATE_OFF_DRIVER     = 4;
  localparam int GATE_OFF_OVERCURRENT = 7;
  localparam int GATE_OFF_DISABLE    = 2;

  // ==========================================================================
  // Arithmetic constants
  // ==========================================================================
  localparam longint CLARKE_ALPHA   = 21845;
  localparam longint CLARKE_BETA    = 37837;
  localparam longint MOD_SQRT3      = 56756;
  localparam longint CORDIC_GAIN    = 39797;
  localparam int     CORDIC_ITER    = 16;
  localparam longint DUTY_HALF      = 16384;
  localparam longint DUTY_FULL      = 32768;
  localparam longint TB_ATAN[16] = '{
      131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
      652,    326,   163,   81,    41,    20,    10,   5
  };

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam bit [11:0] TB_REG_ID            = 12'h000;
  localparam bit [11:0] TB_REG_PERIOD        = 12'h004;
  localparam bit [11:0] TB_REG_DEAD_TIME     = 12'h008;
  localparam bit [11:0] TB_REG_TRIGGER_COUNT = 12'h00C;
  localparam bit [11:0] TB_REG_SAMPLE_WINDOW = 12'h010;
  localparam bit [11:0] TB_REG_DUTY          = 12'h014;
  localparam bit [11:0] TB_REG_SUM_LIMIT     = 12'h018;
  localparam bit [11:0] TB_REG_BAD_LIMIT     = 12'h01C;
  localparam bit [11:0] TB_REG_TRIP_CTRL     = 12'h020;
  localparam bit [11:0] TB_REG_TRIP_STATUS   = 12'h024;
  localparam bit [11:0] TB_REG_FAULT_RECORD  = 12'h028;
  localparam bit [11:0] TB_REG_FAULT_STEP    = 12'h02C;
  localparam bit [11:0] TB_REG_IRQ_STATUS    = 12'h030;
  localparam bit [11:0] TB_REG_IRQ_ENABLE    = 12'h034;
  localparam bit [11:0] TB_REG_SAMPLE_STATUS = 12'h038;
  localparam bit [11:0] TB_REG_TIMEBASE      = 12'h03C;
  localparam bit [11:0] TB_REG_CAL_BASE      = 12'h040;

  localparam bit [11:0] TB_AXIS_BASE         = 12'h100;
  localparam bit [11:0] TB_AXIS_STRIDE       = 12'h080;

  // per-axis offsets
  localparam bit [11:0] TB_REG_CTRL          = 12'h00;
  localparam bit [11:0] TB_REG_STATUS        = 12'h04;
  localparam bit [11:0] TB_REG_REF           = 12'h08;
  localparam bit [11:0] TB_REG_FF            = 12'h0C;
  localparam bit [11:0] TB_REG_GAIN_D        = 12'h10;
  localparam bit [11:0] TB_REG_GAIN_Q        = 12'h14;
  localparam bit [11:0] TB_REG_SHIFT         = 12'h18;
  localparam bit [11:0] TB_REG_LIMIT         = 12'h1C;
  localparam bit [11:0] TB_REG_OC_LIMIT      = 12'h20;
  localparam bit [11:0] TB_REG_ANGLE_CFG     = 12'h24;
  localparam bit [11:0] TB_REG_ID_IQ         = 12'h28;
  localparam bit [11:0] TB_REG_UD_UQ         = 12'h2C;
  localparam bit [11:0] TB_REG_STEP_ANGLE    = 12'h30;
  localparam bit [11:0] TB_REG_COMPARE_AB    = 12'h34;
  localparam bit [11:0] TB_REG_COMPARE_C     = 12'h38;
  localparam bit [11:0] TB_REG_STEP_COUNT    = 12'h3C;
  localparam bit [11:0] TB_REG_BAD_COUNT     = 12'h40;

  // ==========================================================================
  // Reset values and ranges
  // ==========================================================================
  localparam bit [31:0] TB_ID_BASE           = 32'h464F_0100;
  localparam int        TB_PERIOD_RESET      = 14375;
  localparam int        TB_PERIOD_MIN        = 256;
  localparam int        TB_PERIOD_MAX        = 65535;
  localparam int        TB_DEAD_TIME_RESET   = 58;
  localparam int        TB_DEAD_TIME_MAX     = 1023;
  localparam int        TB_TRIGGER_RESET     = 14375;
  localparam int        TB_WINDOW_RESET      = 1024;
  localparam int        TB_WINDOW_MARGIN     = 128;
  localparam bit [31:0] TB_DUTY_RESET        = 32'h8000_0000;
  localparam int        TB_SUM_LIMIT_RESET   = 2048;
  localparam int        TB_BAD_LIMIT_RESET   = 3;
  localparam bit [31:0] TB_CAL_RESET         = 32'h4000_0000;
  localparam bit [31:0] TB_LIMIT_RESET       = 32'h49E6_7FFF;
  localparam bit [31:0] TB_OC_LIMIT_RESET    = 32'h0000_7FFF;
  localparam int        TB_ADVANCE_MAX       = 512;
  localparam bit [31:0] TB_FAULT_CLEAR       = 32'h8000_0000;

  // ==========================================================================
  // Field positions
  // ==========================================================================
  // CTRL
  localparam int TB_CTRL_ENABLE      = 0;
  localparam int TB_CTRL_UPDATE_LOCK = 1;

  // STATUS
  localparam int TB_STATUS_RUNNING   = 0;
  localparam int TB_STATUS_TRIPPED   = 1;
  localparam int TB_STATUS_STARTED   = 2;
  localparam int TB_STATUS_IN_FLIGHT = 3;
  localparam int TB_STATUS_BAD_RUN   = 8;
  localparam int TB_STATUS_CAUSE     = 16;

  // TRIP_CTRL and TRIP_STATUS
  localparam int TB_TRIP_SOFT        = 0;
  localparam int TB_TRIP_CLEAR       = 8;
  localparam int TB_TRIP_RUNNING     = 8;
  localparam int TB_TRIP_SYSTEM      = 16;

  // FAULT_RECORD
  localparam int TB_FAULT_VALID      = 31;
  localparam int TB_FAULT_AXIS       = 0;
  localparam int TB_FAULT_CAUSE      = 8;

  // IRQ_STATUS
  localparam int TB_IRQ_STEP_DONE    = 0;
  localparam int TB_IRQ_TRIP         = 1;
  localparam int TB_IRQ_BAD_STEP     = 2;
  localparam int TB_IRQ_LIMITED      = 3;
  localparam int TB_IRQ_STRAY        = 4;
  localparam int TB_IRQ_W            = 5;

  // SAMPLE_STATUS
  localparam int TB_SAMPLE_STRAY     = 0;
  localparam int TB_SAMPLE_ERROR     = 1;

  // TIMEBASE
  localparam int TB_TIMEBASE_DOWN    = 16;

  // STEP_ANGLE
  localparam int TB_STEP_LIMITED     = 16;

  // trip causes
  localparam int TB_CAUSE_OVERCURRENT    = 0;
  localparam int TB_CAUSE_DRIVER_FAULT   = 1;
  localparam int TB_CAUSE_SYSTEM         = 2;
  localparam int TB_CAUSE_SOFTWARE       = 3;
  localparam int TB_CAUSE_BAD_INCOMPLETE = 4;
  localparam int TB_CAUSE_BAD_ANGLE      = 5;
  localparam int TB_CAUSE_BAD_SUM        = 6;

  // ==========================================================================
  // Port and step records
  // ==========================================================================
  typedef struct packed {
    logic               valid;
    logic        [ 3:0] channel;
    logic signed [15:0] value;
    logic               error;
  } tb_sample_t;

  typedef struct {
    tb_sample_t  sample;
    logic [15:0] angle_value[4];
    logic        angle_error[4];
    logic        fault_n[4];
    logic        system_trip;
    logic        psel, penable, pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } tb_in_t;

  typedef struct {
    logic        adc_trigger;
    logic [5:0]  gate[4];
    logic        tripped[4];
    logic        step_done[4];
    logic        irq;
    logic        pready;
    logic        pslverr;
    logic [31:0] prdata;
  } tb_out_t;

  typedef struct {
    int     axis;
    longint issue_cycle;
    longint done_cycle;
    bit     committed;
    int     ia, ib, ic;
    int     step_angle, delta, out_angle, phi;
    int     id, iq, ud, uq, m_raw, m;
    bit     limited;
    int     v_alpha, v_beta;
    int     compare[3];
    int     period, duty_min, duty_max, vmax;
  } tb_step_t;

  // ==========================================================================
  // Model
  // ==========================================================================
  class bya_foc_ref_model;
    int unsigned axes;
    tb_step_t    steps[$];
    longint      cycle;

    function new(int unsigned axes);
      this.axes = axes;
      reset();
    endfunction

    function void reset();
      cycle = 0;
      steps.delete();
    endfunction

    function tb_out_t eval(tb_in_t in);
      tb_out_t out;
      out.adc_trigger = 1'b0;
      for (int a = 0; a < AXES_MAX; a++) begin
        out.gate[a]      = '0;
        out.tripped[a]   = 1'b0;
        out.step_done[a] = 1'b0;
      end
      out.irq     = 1'b0;
      out.pready  = 1'b1;
      out.pslverr = 1'b0;
      out.prdata  = '0;
      return out;
    endfunction

    function void clock(tb_in_t in);
      cycle++;
    endfunction

    function bit running(int axis);
      return 1'b0;
    endfunction

    function bit tripped(int axis);
      return 1'b0;
    endfunction

    function bit started(int axis);
      return 1'b0;
    endfunction

    function int bad_run(int axis);
      return 0;
    endfunction

    function bit [6:0] trip_cause(int axis);
      return '0;
    endfunction

    function bit [31:0] read_reg(bit [11:0] addr);
      return '0;
    endfunction

    function int timebase();
      return 0;
    endfunction
  endclass

endpackage

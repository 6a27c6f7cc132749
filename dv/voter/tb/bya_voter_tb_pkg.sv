// ============================================================================
// bya_voter_tb_pkg.sv : constants, random source and sensor models
// ============================================================================

package bya_voter_tb_pkg;
  import bya_voter_pkg::bya_voter_sample_t;

  // ==========================================================================
  // Sizes and formats
  // ==========================================================================
  // Kept apart from the design's package, so that a wrong map, field, reset
  // value or latency in the RTL fails a test instead of moving the expected
  // values with it.
  localparam int unsigned GROUPS_MAX     = 8;
  localparam int unsigned GROUP_CHANNELS = 3;
  localparam int unsigned CHANNELS_MAX   = GROUPS_MAX * GROUP_CHANNELS;
  localparam int unsigned CHANNEL_IDX_W  = 5;

  localparam int unsigned SAMPLE_W       = 24;
  localparam int unsigned DRIFT_FRAC_W   = 16;
  localparam int unsigned DRIFT_W        = 41;
  localparam int unsigned LIMIT_W        = 24;
  localparam int unsigned AGE_W          = 16;
  localparam int unsigned PRESCALE_W     = 16;
  localparam int unsigned PERIOD_W       = 24;
  localparam int unsigned PERSIST_W      = 4;
  localparam int unsigned SHIFT_W        = 4;
  localparam int unsigned IRQ_W          = 5;

  localparam int unsigned APB_ADDR_W     = 12;
  localparam int unsigned APB_DATA_W     = 32;
  localparam int unsigned APB_STRB_W     = 4;

  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  // ==========================================================================
  // Frame timing
  // ==========================================================================
  // After an accepted tick in cycle T, group g commits in cycle
  // T + g + COMMIT_DELAY and frame done is high in T + GROUPS + DONE_DELAY.
  localparam int unsigned COMMIT_DELAY          = 9;
  localparam int unsigned DONE_DELAY            = 8;
  localparam int unsigned LATENCY_TARGET        = 20;
  localparam int unsigned LATENCY_TARGET_GROUPS = 4;
  localparam int unsigned PERIOD_REG_MIN        = 31;
  localparam int unsigned PERIOD_REG_MAX        = 16_777_215;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG        = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL          = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_PERIOD  = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_PRESCALE      = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_ENABLE   = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_GROUP_ENABLE  = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_CLEAR    = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LATCHED       = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_COUNT   = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_OVERRUN_COUNT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_RECORD  = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_FRAME   = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS    = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE    = 12'h040;

  // Group g at REG_GROUP_BASE + g x REG_GROUP_STRIDE
  localparam logic [APB_ADDR_W-1:0] REG_GROUP_BASE    = 12'h100;
  localparam int unsigned           REG_GROUP_STRIDE  = 'h20;
  localparam logic [APB_ADDR_W-1:0] REG_GROUP_CFG     = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_LIMIT     = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_TIMEOUT       = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_MIN     = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_MAX     = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_WARN    = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_LIMIT   = 12'h018;

  localparam logic [APB_ADDR_W-1:0] REG_RESULT_BASE   = 12'h200;
  localparam int unsigned           REG_RESULT_STRIDE = 'h8;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_VALUE  = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_STATUS = 12'h004;

  // Channel c at REG_CHAN_BASE + c x REG_CHAN_STRIDE
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_BASE     = 12'h400;
  localparam int unsigned           REG_CHAN_STRIDE   = 'h10;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_STATUS   = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_LO      = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_HI      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_SAMPLE   = 12'h00C;

  // ==========================================================================
  // Fields
  // ==========================================================================
  localparam int unsigned CONFIG_GROUPS_LSB   = 0;
  localparam int unsigned CONFIG_CHANNELS_LSB = 8;

  localparam int unsigned CTRL_ENABLE         = 0;
  localparam int unsigned CTRL_TICK_SRC       = 1;

  localparam int unsigned STATUS_BUSY         = 0;
  localparam int unsigned STATUS_FAIL         = 1;

  localparam int unsigned GCFG_PERSIST_LSB    = 0;
  localparam int unsigned GCFG_SHIFT_LSB      = 4;
  localparam int unsigned GCFG_SINGLE_OK      = 8;

  localparam int unsigned RSTAT_VALID         = 0;
  localparam int unsigned RSTAT_DEGRADED      = 1;
  localparam int unsigned RSTAT_FAIL          = 2;
  localparam int unsigned RSTAT_USABLE_LSB    = 4;
  localparam int unsigned RSTAT_DISAGREE_LSB  = 8;

  // CHAN_STATUS, sticky bits [6:0] and read-only state above
  localparam int unsigned CSTAT_ERROR         = 0;
  localparam int unsigned CSTAT_STALE         = 1;
  localparam int unsigned CSTAT_RANGE         = 2;
  localparam int unsigned CSTAT_DISABLED      = 3;
  localparam int unsigned CSTAT_LATCHED_OUT   = 4;
  localparam int unsigned CSTAT_DISAGREE      = 5;
  localparam int unsigned CSTAT_DRIFT_WARN    = 6;
  localparam int unsigned CSTAT_STICKY_W      = 7;
  localparam int unsigned CSTAT_LATCHED       = 8;
  localparam int unsigned CSTAT_CAUSE_PERSIST = 9;
  localparam int unsigned CSTAT_CAUSE_DRIFT   = 10;
  localparam int unsigned CSTAT_PERSIST_LSB   = 12;

  localparam int unsigned FAULT_CHANNEL_LSB   = 0;
  localparam int unsigned FAULT_CAUSE_PERSIST = 8;
  localparam int unsigned FAULT_CAUSE_DRIFT   = 9;
  localparam int unsigned FAULT_VALID         = 31;

  localparam int unsigned IRQ_FRAME_DONE      = 0;
  localparam int unsigned IRQ_LATCH_OUT       = 1;
  localparam int unsigned IRQ_DRIFT_WARN      = 2;
  localparam int unsigned IRQ_GROUP_FAIL      = 3;
  localparam int unsigned IRQ_OVERRUN         = 4;

  // ==========================================================================
  // Fixed and reset values
  // ==========================================================================
  localparam logic [APB_DATA_W-1:0] VOTER_ID           = 32'h4259_564F;
  localparam logic [APB_DATA_W-1:0] VOTER_VERSION      = 32'h0001_0000;
  localparam logic [APB_DATA_W-1:0] FRAME_PERIOD_RESET = 32'd57_499;
  localparam logic [APB_DATA_W-1:0] PRESCALE_RESET     = 32'd574;
  localparam logic [APB_DATA_W-1:0] GROUP_CFG_RESET    = 32'h0000_0083;
  localparam logic [APB_DATA_W-1:0] DEV_LIMIT_RESET    = 32'd64;
  localparam logic [APB_DATA_W-1:0] TIMEOUT_RESET      = 32'd1000;
  localparam logic [APB_DATA_W-1:0] RANGE_MIN_RESET    = 32'hFF80_0000;
  localparam logic [APB_DATA_W-1:0] RANGE_MAX_RESET    = 32'h007F_FFFF;
  localparam logic [APB_DATA_W-1:0] DRIFT_WARN_RESET   = 32'd32;
  localparam logic [APB_DATA_W-1:0] DRIFT_LIMIT_RESET  = 32'd128;

  // ==========================================================================
  // Group configuration
  // ==========================================================================
  typedef logic signed [SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    logic [PERSIST_W-1:0] persist;
    logic [SHIFT_W-1:0]   drift_shift;
    logic                 single_ok;
    logic [LIMIT_W-1:0]   dev_limit;
    logic [AGE_W-1:0]     timeout;
    sample_t              range_min;
    sample_t              range_max;
    logic [LIMIT_W-1:0]   drift_warn;
    logic [LIMIT_W-1:0]   drift_limit;
  } group_cfg_t;

  localparam group_cfg_t GROUP_RESET = '{
      persist:     GROUP_CFG_RESET[GCFG_PERSIST_LSB+:PERSIST_W],
      drift_shift: GROUP_CFG_RESET[GCFG_SHIFT_LSB+:SHIFT_W],
      single_ok:   GROUP_CFG_RESET[GCFG_SINGLE_OK],
      dev_limit:   DEV_LIMIT_RESET[LIMIT_W-1:0],
      timeout:     TIMEOUT_RESET[AGE_W-1:0],
      range_min:   RANGE_MIN_RESET[SAMPLE_W-1:0],
      range_max:   RANGE_MAX_RESET[SAMPLE_W-1:0],
      drift_warn:  DRIFT_WARN_RESET[LIMIT_W-1:0],
      drift_limit: DRIFT_LIMIT_RESET[LIMIT_W-1:0]
  };

  // ==========================================================================
  // Random source
  // ==========================================================================
  // Own generator so that the draws do not depend on the process scheduling
  // of the simulator in use.
  class bya_voter_rng;
    logic [63:0] state;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'h2545_F491_4F6C_DD1D;
      if (state == '0) state = 64'd1;
      repeat (4) void'(next());
    endfunction

    function logic [31:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    // Uniform in [0, count)
    function int unsigned below(int unsigned count);
      if (count == 0) return 0;
      return next() % count;
    endfunction

    // Uniform in [low, high]
    function int range(int low, int high);
      longint span;
      span = longint'(high) - longint'(low) + 1;
      if (span <= 0) return low;
      return int'(longint'(low) + longint'({32'd0, next()} % span));
    endfunction

    function bit chance(int unsigned per_1024);
      return below(1024) < per_1024;
    endfunction
  endclass

  // ==========================================================================
  // Sensor behaviour
  // ==========================================================================
  // Slopes are in 2^-16 LSB per cycle and rates in 1/1024 per due sample.
  typedef struct {
    int period;
    int phase;
    int offset;
    int noise;
    int slope;
    int error_rate;
    int dropout_rate;
    bit stuck;
    int stuck_value;
  } bya_voter_sensor_t;

  function automatic bya_voter_sensor_t sensor_default();
    bya_voter_sensor_t sensor;
    sensor.period       = 1;
    sensor.phase        = 0;
    sensor.offset       = 0;
    sensor.noise        = 0;
    sensor.slope        = 0;
    sensor.error_rate   = 0;
    sensor.dropout_rate = 0;
    sensor.stuck        = 1'b0;
    sensor.stuck_value  = 0;
    return sensor;
  endfunction

  function automatic int clamp_sample(longint value);
    if (value > SAMPLE_MAX) return SAMPLE_MAX;
    if (value < SAMPLE_MIN) return SAMPLE_MIN;
    return int'(value);
  endfunction

  // ==========================================================================
  // Sensor field
  // ==========================================================================
  // Every group follows one measured quantity (truth and slope) and each of
  // its channels adds its own offset, ramp, noise and faults.
  class bya_voter_sensors;
    int unsigned       channels;
    bya_voter_rng      rng;
    bya_voter_sensor_t sensor     [CHANNELS_MAX];
    longint            ramp       [CHANNELS_MAX];
    longint            truth      [  GROUPS_MAX];
    int                truth_slope[  GROUPS_MAX];
    longint unsigned   step_count;
    bya_voter_sample_t sample     [CHANNELS_MAX];

    function new(int unsigned channels, int unsigned seed);
      this.channels = channels;
      rng           = new(seed ^ 32'h5A5A_0001);
      step_count    = 0;
      for (int c = 0; c < CHANNELS_MAX; c++) begin
        sensor[c] = sensor_default();
        ramp[c]   = 0;
      end
      for (int g = 0; g < GROUPS_MAX; g++) begin
        truth[g]       = 0;
        truth_slope[g] = 0;
      end
    endfunction

    function void set_truth(int unsigned group, int value, int slope);
      truth[group]       = longint'(value) <<< 16;
      truth_slope[group] = slope;
    endfunction

    function void set(int unsigned channel, bya_voter_sensor_t behaviour);
      sensor[channel] = behaviour;
    endfunction

    function void restart_ramp(int unsigned channel);
      ramp[channel] = 0;
    endfunction

    // One cycle of every channel, with the draws in channel order
    function void step();
      for (int g = 0; g < GROUPS_MAX; g++) truth[g] += truth_slope[g];
      for (int c = 0; c < CHANNELS_MAX; c++) begin
        bya_voter_sensor_t s;
        int                noise_draw;
        bit                error_draw;
        bit                dropout_draw;
        bit                due;
        longint            value;

        s            = sensor[c];
        noise_draw   = rng.range(-s.noise, s.noise);
        error_draw   = rng.chance(s.error_rate);
        dropout_draw = rng.chance(s.dropout_rate);
        ramp[c] += s.slope;
        due = (s.period > 0) && (((step_count + longint'(s.phase)) % longint'(s.period)) == 0);

        if (s.stuck) value = s.stuck_value;
        else value = (truth[c/3] >>> 16) + s.offset + (ramp[c] >>> 16) + noise_draw;

        sample[c].valid = (c < channels) && due && !dropout_draw;
        sample[c].error = error_draw;
        sample[c].value = SAMPLE_W'(clamp_sample(value));
      end
      step_count++;
    endfunction
  endclass

endpackage

// ============================================================================
// bya_voter_tb_pkg.sv : random source and sensor models of the voter testbench
// ============================================================================

package bya_voter_tb_pkg;
  import bya_voter_pkg::*;

  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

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

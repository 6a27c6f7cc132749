// ============================================================================
// bya_foc_encoder.svh : rotor angle sensor with error flag
// ============================================================================

class bya_foc_encoder;
  bya_foc_rng rng;
  int         offset;
  int         noise;
  int         error_rate;
  bit         error_now;
  int         value_now;

  function new(int unsigned seed);
    rng        = new(seed);
    offset     = 0;
    noise      = 0;
    error_rate = 0;
    error_now  = 1'b0;
    value_now  = 0;
  endfunction

  // error_rate is per 1024 cycles; a flagged angle reads garbage
  function void sample(int angle_counts);
    error_now = rng.chance(error_rate);
    if (error_now) value_now = rng.below(65536);
    else value_now = (angle_counts + offset + rng.range(-noise, noise)) & 16'hFFFF;
  endfunction
endclass

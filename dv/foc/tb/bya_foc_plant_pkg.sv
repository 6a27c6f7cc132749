// ============================================================================
// bya_foc_plant_pkg.sv : motor, inverter, ADC and encoder models
// ============================================================================

package bya_foc_plant_pkg;
  import bya_foc_ref_pkg::TB_CHANNELS_MAX;
  import bya_foc_ref_pkg::tb_sample_t;

  `include "bya_foc_rng.svh"
  `include "bya_foc_motor.svh"
  `include "bya_foc_inverter.svh"
  `include "bya_foc_adc.svh"
  `include "bya_foc_encoder.svh"
endpackage

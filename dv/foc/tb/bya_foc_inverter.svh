// ============================================================================
// bya_foc_inverter.svh : two-level inverter leg voltages of one axis
// ============================================================================

// Pole voltages in DC-link units, summed per cycle and averaged over a motor
// step.
class bya_foc_inverter;
  real dc_link;
  real pole_sum[3];
  int  cycles;
  int  shoot_through;

  function new();
    dc_link       = 1.0;
    shoot_through = 0;
    clear();
  endfunction

  function void clear();
    for (int p = 0; p < 3; p++) pole_sum[p] = 0.0;
    cycles = 0;
  endfunction

  // With both switches off the freewheeling diode sets the pole: the low
  // diode while current flows into the motor, the high one when it flows out.
  function real pole_voltage(bit high, bit low, real current);
    if (high && low) return dc_link / 2.0;
    if (high) return dc_link;
    if (low) return 0.0;
    if (current > 0.0) return 0.0;
    if (current < 0.0) return dc_link;
    return dc_link / 2.0;
  endfunction

  function void accumulate(logic [5:0] gate, real current[3]);
    for (int p = 0; p < 3; p++) begin
      if (gate[2*p] === 1'b1 && gate[2*p+1] === 1'b1) shoot_through++;
      pole_sum[p] += pole_voltage(gate[2*p] === 1'b1, gate[2*p+1] === 1'b1, current[p]);
    end
    cycles++;
  endfunction

  function real pole_average(int p);
    if (cycles == 0) return dc_link / 2.0;
    return pole_sum[p] / cycles;
  endfunction
endclass

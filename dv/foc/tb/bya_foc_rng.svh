// ============================================================================
// bya_foc_rng.svh : seeded random source of the testbench
// ============================================================================

// Own generator, so that a seed draws the same numbers on either simulator
// whatever the process order.
class bya_foc_rng;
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

  // uniform in [0, count)
  function int unsigned below(int unsigned count);
    if (count == 0) return 0;
    return next() % count;
  endfunction

  // uniform in [low, high]
  function int range(int low, int high);
    longint span;
    span = longint'(high) - longint'(low) + 1;
    if (span <= 0) return low;
    return int'(longint'(low) + longint'({32'd0, next()} % span));
  endfunction

  function bit chance(int unsigned per_1024);
    return below(1024) < per_1024;
  endfunction

  // uniform in [0, 1)
  function real uniform();
    return real'(next()) / 4294967296.0;
  endfunction

  function real between(real low, real high);
    return low + (high - low) * uniform();
  endfunction
endclass

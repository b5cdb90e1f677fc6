// Testbench random stream
// Stimulus comes from this generator rather than from $urandom, whose sequence
// differs between simulators. Seeded with the test's seed, it gives the same
// stimulus in the simulator and in the Verilator coverage build.
class tb_random;
  local longint unsigned state;

  function new(input longint unsigned seed);
    state = seed;
  endfunction

  // Mix one 64-bit word (the finalizer of SplitMix64)
  static function longint unsigned mix(input longint unsigned value);
    longint unsigned mixed;
    mixed = value;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  // Draw 32 bits (SplitMix64)
  function int unsigned next();
    longint unsigned mixed;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    mixed = mix(state);
    return mixed[63:32];
  endfunction

  // Draw from the closed range between two bounds, given in either order as
  // for $urandom_range
  function int unsigned range(input int unsigned bound_a, input int unsigned bound_b = 0);
    longint unsigned low;
    longint unsigned span;
    low  = (bound_a < bound_b) ? bound_a : bound_b;
    span = ((bound_a < bound_b) ? bound_b : bound_a) - low + 1;
    return int'(low + ((longint'(next()) * span) >> 32));
  endfunction
endclass

// Seed of the test: +seed=N where the run gives it, else the simulator's seed.
// The coverage run gives it because its simulator seed also draws the random
// start state of the random-init tests.
function automatic longint unsigned tb_seed();
  int unsigned seed;
  if ($value$plusargs("seed=%d", seed)) return longint'(seed);
  return longint'(unsigned'($get_initial_random_seed()));
endfunction

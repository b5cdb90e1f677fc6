// Named random streams of the top-level testbench

// Draw one test's stimulus from its own generator. The simulator seeds each
// process from the order of the processes in the module, so a process added to
// the testbench would otherwise move every test's stimulus. Each stream is
// seeded from the test's seed, the test name and the stream's own name, and
// draws with its own arithmetic, so it is the same in every simulator.
class tb_stream;
  local longint unsigned state;

  // Mix one 64-bit word (the finalizer of splitmix64)
  static function longint unsigned mix(input longint unsigned value);
    longint unsigned z = value;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Hash a name (FNV-1a) into a start value
  static function longint unsigned hash_name(input string name, input longint unsigned start);
    longint unsigned h = start ^ 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      h = h ^ longint'(name.getc(i));
      h = h * 64'h0000_0100_0000_01B3;
    end
    return h;
  endfunction

  function new(input int unsigned seed, input string test, input string stream);
    state = mix(hash_name(stream, hash_name(test, mix(64'(seed)))));
  endfunction

  // Step the generator and return 32 bits
  function int unsigned next();
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = mix(state);
    return z[63:32];
  endfunction

  // Draw from low to high inclusive
  function int unsigned range(input int unsigned low, input int unsigned high);
    longint unsigned span = 64'(high - low) + 64'd1;
    longint unsigned product = 64'(next()) * span;
    return low + int'(product >> 32);
  endfunction
endclass

// Named random streams of the top-level testbench
`include "../unit/shared/tb_random.svh"

// Draw one test's stimulus from its own generator. The simulator seeds each
// process from the order of the processes in the module, so a process added to
// the testbench would otherwise move every test's stimulus. Each stream is
// seeded from the test's seed, the test name and the stream's own name, and
// draws with the unit testbenches' generator, so it is the same in every
// simulator.
class tb_stream extends tb_random;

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
    super.new(mix(hash_name(stream, hash_name(test, mix(64'(seed))))));
  endfunction
endclass

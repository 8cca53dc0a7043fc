// Random numbers for one testbench object

// Each object draws from a generator of its own, seeded from +SEED and a stream number.
// $urandom draws from one generator shared by the processes that wake on the same edge, so
// what each gets depends on the order the simulator runs them in, which the build flags change.
class cmb_rng;
  bit [63:0] state;

  function new(int unsigned stream);
    state = {tb_seed, stream};
  endfunction

  // SplitMix64, upper half
  function bit [31:0] next();
    bit [63:0] z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[63:32];
  endfunction

  // 0 to hi inclusive, as $urandom_range(hi)
  function int unsigned range(int unsigned hi);
    if (hi == 32'hFFFF_FFFF) return next();
    return next() % (hi + 1);
  endfunction
endclass

// Per-process seeding of the unit testbenches from +seed
package wtb_seed_pkg;

  function automatic int unsigned plusarg_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  // Every process that draws calls this once before its first draw. A static process gets its
  // generator when the simulation starts, before any +seed is read, and $urandom(seed) does not
  // reach it in every simulator, so each one is reseeded here. The stream number keeps two
  // processes of one testbench from drawing the same values. The first draw is printed, so two
  // logs show whether the seed took effect.
  function automatic int unsigned reseed_process(string name, int unsigned stream = 0);
    process self;
    int unsigned seed;
    int unsigned first;
    self = process::self();
    seed = plusarg_seed();
    self.srandom(seed ^ (stream * 32'h9E37_79B9));
    first = $urandom();
    $display("seed %0d, first draw of %s: %0d", seed, name, first);
    return seed;
  endfunction

endpackage

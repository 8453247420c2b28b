// Detector testbench classes: random source, oscillator pair and reference model
package det_tb_pkg;
  import wtb_pkg::*;

  // xorshift64*, so runs repeat exactly for a seed on any simulator
  class det_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // Uniform in [0, 1)
    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % 64'(hi - lo + 1));
    endfunction

    function real normal();
      real u1;
      real u2;
      u1 = uniform();
      if (u1 < 1.0e-300) u1 = 1.0e-300;
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction
  endclass

  // Two oscillators seen from clk_ref: phase of clk_sys in sys cycles at each reference edge.
  // Offsets are relative to nominal (parts per million), the ramp is in ppm per slot, and the
  // jitter is the standard deviation of the sampled sys edge in sys cycles.
  class det_osc_pair;
    real nominal_ratio;
    real sys_ppm;
    real ref_ppm;
    real ramp_ppm_per_slot;
    real jitter;
    real phase;
    bit  stopped;
    bit  stop_pending;
    real stop_fraction;

    function new();
      nominal_ratio = 7.2;
      sys_ppm = 0.0;
      ref_ppm = 0.0;
      ramp_ppm_per_slot = 0.0;
      jitter = 0.0;
      phase = 0.0;
      stopped = 0;
      stop_pending = 0;
      stop_fraction = 0.0;
    endfunction

    function real relative_ppm();
      return ((1.0 + sys_ppm * 1.0e-6) / (1.0 + ref_ppm * 1.0e-6) - 1.0) * 1.0e6;
    endfunction

    // Advance by one reference tick
    function void tick();
      sys_ppm = sys_ppm + ramp_ppm_per_slot / 1024.0;
      if (stop_pending) begin
        phase = phase + stop_fraction * nominal_ratio * (1.0 + sys_ppm * 1.0e-6);
        stopped = 1;
        stop_pending = 0;
      end else if (!stopped) begin
        phase = phase + nominal_ratio * (1.0 + sys_ppm * 1.0e-6) / (1.0 + ref_ppm * 1.0e-6);
      end
    endfunction

    // Extra sys cycles while clk_ref stands still
    function void ref_stall(real ns);
      if (!stopped) phase = phase + ns / 20.0 * nominal_ratio * (1.0 + sys_ppm * 1.0e-6);
    endfunction

    // Sys cycle number at which clk_sys observes the current tick
    function longint observe(det_rng rng);
      real edge_phase;
      edge_phase = phase + jitter * rng.normal();
      return longint'($floor(edge_phase)) + 2 + ((rng.uniform() < 0.1) ? 1 : 0);
    endfunction

    function logic [ACT_CODE_W-1:0] act_raw();
      logic [ACT_CODE_W-1:0] bin;
      bin = ACT_CODE_W'(longint'($floor(phase)));
      return bin ^ (bin >> 1);
    endfunction
  endclass

  // Detector configuration as the model needs it
  typedef struct {
    longint expect_q16;
    int fast_win;
    int slow_win;
    int fast_on;
    int fast_off;
    int slow_on;
    int slow_off;
    int phase_on;
    int phase_off;
    int phase_leak;
    int fast_n;
    int fast_m;
    int slow_n;
    int slow_m;
    int phase_n;
    int phase_m;
  } det_set_t;

  function automatic det_set_t det_set_default();
    det_set_t s;
    // Figures of the specification's reset configuration
    s.expect_q16 = 64'h1CCC_CCCD;
    s.fast_win = 12;
    s.slow_win = 16;
    s.fast_on = 74;
    s.fast_off = 37;
    s.slow_on = 94;
    s.slow_off = 60;
    s.phase_on = 256;
    s.phase_off = 128;
    s.phase_leak = 384;
    s.fast_n = 2;
    s.fast_m = 3;
    s.slow_n = 2;
    s.slow_m = 3;
    s.phase_n = 1;
    s.phase_m = 1;
    return s;
  endfunction

  function automatic void det_set_to_cfg(det_set_t s, ref cfg_t c);
    c.det_expect = 32'(s.expect_q16);
    c.det_fast_win = $bits(c.det_fast_win)'(s.fast_win);
    c.det_slow_win = $bits(c.det_slow_win)'(s.slow_win);
    c.det_fast_on = THR_W'(s.fast_on);
    c.det_fast_off = THR_W'(s.fast_off);
    c.det_slow_on = THR_W'(s.slow_on);
    c.det_slow_off = THR_W'(s.slow_off);
    c.det_phase_on = THR_W'(s.phase_on);
    c.det_phase_off = THR_W'(s.phase_off);
    c.det_phase_leak = 16'(s.phase_leak);
    c.det_fast_n = NOFM_W'(s.fast_n);
    c.det_fast_m = NOFM_W'(s.fast_m);
    c.det_slow_n = NOFM_W'(s.slow_n);
    c.det_slow_m = NOFM_W'(s.slow_m);
    c.det_phase_n = NOFM_W'(s.phase_n);
    c.det_phase_m = NOFM_W'(s.phase_m);
  endfunction

  // One confirmation check of the model, N of M with hysteresis
  class det_check_model;
    bit over_hist  [$];
    bit under_hist [$];
    bit fault;
    int first_slot;

    function new();
      fault = 0;
      first_slot = 0;
    endfunction

    function void evaluate(longint value, int on, int off, int n, int m, int slot);
      longint magnitude;
      bit over;
      bit under;
      int over_count;
      int prior_over;
      bit all_under;
      magnitude = (value < 0) ? -value : value;
      over = magnitude > on;
      under = magnitude < off;
      prior_over = 0;
      for (int i = 0; i < m && i < over_hist.size(); i++) prior_over += over_hist[i];
      over_hist.push_front(over);
      under_hist.push_front(under);
      if (over_hist.size() > 8) void'(over_hist.pop_back());
      if (under_hist.size() > 8) void'(under_hist.pop_back());
      over_count = 0;
      all_under  = 1;
      for (int i = 0; i < m && i < 8; i++) begin
        over_count += (i < over_hist.size()) ? over_hist[i] : 0;
        if (!((i < under_hist.size()) ? under_hist[i] : 0)) all_under = 0;
      end
      if (!fault) begin
        if (over && prior_over == 0) first_slot = slot;
        fault = (n > 0) && (over_count >= n);
      end else begin
        fault = !all_under;
      end
    endfunction
  endclass

  // Transaction-level model of the clk_ref detector, written from the specification's rules:
  // windows are sums of the last slot deviations, kept in a plain list.
  class det_model;
    // slot bookkeeping
    bit boundary_seen;
    longint boundary_count;
    bit base_valid;
    longint base_count;
    bit episode;
    int settle;
    longint expect_frac;
    longint devs[$];
    longint phase_q8;
    det_check_model fast;
    det_check_model slow;
    det_check_model phase;

    // results of the last evaluation
    longint last_dev;
    longint fast_value;
    longint slow_value;
    longint phase_value;
    longint last_expected;
    bit last_counted;
    int evaluations;

    function new();
      reset();
    endfunction

    function void reset();
      boundary_seen = 0;
      boundary_count = 0;
      base_valid = 0;
      base_count = 0;
      episode = 1;
      settle = 0;
      expect_frac = 0;
      devs.delete();
      phase_q8 = 0;
      fast = new();
      slow = new();
      phase = new();
      last_dev = 0;
      fast_value = 0;
      slow_value = 0;
      phase_value = 0;
      last_expected = 0;
      last_counted = 0;
      evaluations = 0;
    endfunction

    // Snapshot arriving in a cycle whose tick is k (the counter value seen in that cycle)
    function void snapshot(longint k, int tick8, longint count, bit span);
      int in_slot;
      in_slot = int'(k % 1024);
      if (span) episode = 1;
      if (tick8 == 0 && in_slot >= 1 && in_slot < 12) begin
        boundary_seen  = 1;
        boundary_count = count;
      end
    endfunction

    function void mark_episode();
      episode = 1;
    endfunction

    function longint window_sum(int slots);
      longint sum;
      sum = 0;
      for (int i = 0; i < slots && i < devs.size(); i++) sum += devs[i];
      return sum;
    endfunction

    // Evaluation of the slot that ended at boundary k - 12, with the set of that slot
    function void evaluate(det_set_t s, int slot);
      bit event_seen;
      bit counted;
      longint measured;
      longint expected;
      longint dev;
      longint leak;
      longint limit;
      event_seen = episode || !boundary_seen;
      counted = boundary_seen && base_valid && !event_seen && settle == 0;
      expected = (expect_frac + s.expect_q16) >> 16;
      expect_frac = (expect_frac + s.expect_q16) % 65536;
      measured = (boundary_count - base_count) & 64'hFFFF_FFFF;
      limit = (64'd1 << 24) - 1;
      dev = measured - expected;
      if (dev > limit) dev = limit;
      if (dev < -limit) dev = -limit;
      if (!counted) dev = 0;
      if (event_seen) settle = 2;
      else if (settle > 0) settle--;
      base_valid = boundary_seen;
      base_count = boundary_count;
      boundary_seen = 0;
      episode = 0;

      devs.push_front(dev);
      if (devs.size() > 64) void'(devs.pop_back());
      fast_value = window_sum(1 << (s.fast_win - 10));
      slow_value = window_sum(1 << (s.slow_win - 10));

      leak = s.phase_leak;
      phase_q8 = phase_q8 + dev * 256;
      if (phase_q8 > leak) phase_q8 -= leak;
      else if (phase_q8 < -leak) phase_q8 += leak;
      else phase_q8 = 0;
      phase_value = phase_q8 >>> 8;

      fast.evaluate(fast_value, s.fast_on, s.fast_off, s.fast_n, s.fast_m, slot);
      slow.evaluate(slow_value, s.slow_on, s.slow_off, s.slow_n, s.slow_m, slot);
      phase.evaluate(phase_value, s.phase_on, s.phase_off, s.phase_n, s.phase_m, slot);

      last_dev = dev;
      last_expected = expected;
      last_counted = counted;
      evaluations++;
    endfunction
  endclass

endpackage

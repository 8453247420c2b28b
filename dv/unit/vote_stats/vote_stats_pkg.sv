// Vote statistics testbench classes: three free-running clock sources and the fault draw
package vote_stats_pkg;
  import wtb_pkg::*;
  import det_tb_pkg::det_rng;
  import det_tb_pkg::det_osc_pair;

  typedef enum int {
    SRC_SYS = 0,
    SRC_REF = 1,
    SRC_NET = 2
  } source_e;

  localparam int SOURCES = 3;
  localparam int FAULT_KINDS = 2;

  // clk_ref 50 MHz
  localparam real TICK_NS = 20.0;
  localparam longint NS_PER_SEC = 64'd1_000_000_000;

  function automatic string source_name(source_e source);
    case (source)
      SRC_SYS: return "clk_sys";
      SRC_REF: return "clk_ref";
      default: return "network";
    endcase
  endfunction

  // Detection figures of the requirements: 0.5% within two 4,096-tick windows and 300 ppm
  // within two 65,536-tick windows
  function automatic real fault_ppm_of(int kind);
    return (kind == 0) ? 5000.0 : 300.0;
  endfunction

  function automatic longint bound_ticks_of(int kind);
    return (kind == 0) ? 64'd8192 : 64'd131072;
  endfunction

  function automatic string fault_name_of(int kind);
    return (kind == 0) ? "0.5%" : "300 ppm";
  endfunction

  // The three sources seen from clk_ref. Every rate is an offset from nominal in ppm, and a
  // ramp moves an offset towards its target by a fixed amount per tick. The detector's
  // oscillator pair keeps the clk_sys phase.
  class vote_clocks;
    real ppm[SOURCES];
    real ramp[SOURCES];
    real target[SOURCES];
    det_osc_pair pair;
    real net_period_ns;
    longint net_epoch_ns;
    real net_elapsed_ns;

    function new();
      pair = new();
      pair.jitter = 0.05;
      net_period_ns = 8.0;
      for (int i = 0; i < SOURCES; i++) set_ppm(source_e'(i), 0.0);
      net_epoch_ns   = 0;
      net_elapsed_ns = 0.0;
    endfunction

    // Start a run with the network time a little before a whole second, so every run takes a
    // carry of the seconds
    function void restart(det_rng rng);
      pair.phase = rng.uniform() * 1000.0;
      net_epoch_ns = longint'(rng.next() >> 34) * NS_PER_SEC + NS_PER_SEC -
          longint'(rng.range(1_000_000, 60_000_000));
      net_elapsed_ns = 0.0;
      for (int i = 0; i < SOURCES; i++) ramp[i] = 0.0;
    endfunction

    function void set_ppm(source_e source, real value);
      ppm[source] = value;
      ramp[source] = 0.0;
      target[source] = value;
    endfunction

    function void ramp_to(source_e source, real value, longint ticks);
      target[source] = value;
      ramp[source]   = (value - ppm[source]) / real'(ticks);
    endfunction

    function real rate(source_e source);
      return 1.0 + ppm[source] * 1.0e-6;
    endfunction

    // Offset of one source against another in ppm
    function real relative_ppm(source_e a, source_e b);
      return (rate(a) / rate(b) - 1.0) * 1.0e6;
    endfunction

    function void tick();
      for (int i = 0; i < SOURCES; i++) begin
        if (ramp[i] != 0.0) begin
          ppm[i] += ramp[i];
          if ((ramp[i] > 0.0) == (ppm[i] >= target[i])) set_ppm(source_e'(i), target[i]);
        end
      end
      pair.sys_ppm = ppm[SRC_SYS];
      pair.ref_ppm = ppm[SRC_REF];
      pair.tick();
      net_elapsed_ns += TICK_NS * rate(SRC_NET) / rate(SRC_REF);
    endfunction

    // Network time captured for the current tick. The PTP clock moves in whole clk_net periods
    // and clk_net takes the tick two periods after the clk_ref edge. We draw the clk_net phase
    // afresh for every sample, because the two clocks are asynchronous, so every sample carries
    // up to one clk_net period of noise.
    function net_time_t net_capture(det_rng rng);
      real phase;
      longint whole;
      net_time_t sample;
      phase = rng.uniform() * net_period_ns;
      whole = longint'($floor(
          $ceil(
              (net_elapsed_ns + 2.0 * net_period_ns + phase) / net_period_ns
          ) * net_period_ns - phase
      ));
      whole += net_epoch_ns;
      sample.sec  = NET_SEC_W'(whole / NS_PER_SEC);
      sample.nsec = NET_NSEC_W'(whole % NS_PER_SEC);
      return sample;
    endfunction
  endclass

  // Healthy offsets: every source within +-50 ppm of nominal, so any two are within the 100 ppm
  // of the tolerance. Half the draws put a source at a corner.
  function automatic real draw_healthy_ppm(det_rng rng, real half_span);
    if (rng.uniform() < 0.5) return (rng.uniform() < 0.5) ? -half_span : half_span;
    return (rng.uniform() * 2.0 - 1.0) * half_span;
  endfunction

  // Cross-check band seen from clk_ref: the offset of the primary against the secondary, a pair
  // every 16 ticks with half a clk_sys period of noise, and the band fault at 2 of the last 3
  // pairs outside the band, cleared when the last 3 are inside. With the servo on, a PI step per
  // slot on the offset of the boundary pair trims the secondary increment as the servo does
  // (a quarter of the error through Kp, 1/64 through Ki, both clamped at 200 ppm of 20 ns).
  // With the servo off the trim holds the healthy offset of before the onset.
  class band_model;
    localparam real CLAMP_NS_PER_TICK = 200.0e-6 * TICK_NS;
    localparam real PAIR_NOISE_NS = 1.4;
    localparam int PAIRS_N = 2;
    localparam int PAIRS_M = 3;

    bit servo;
    real band_ns;
    real offset_ns;
    real trim;
    real integral;
    bit outside[PAIRS_M];
    bit level;

    function new();
      servo   = 0;
      band_ns = 50.0;
      start(0.0);
    endfunction

    static function real clamp(real value);
      if (value > CLAMP_NS_PER_TICK) return CLAMP_NS_PER_TICK;
      if (value < -CLAMP_NS_PER_TICK) return -CLAMP_NS_PER_TICK;
      return value;
    endfunction

    // Locked onto the healthy offset, drift in ns per tick of the primary against the secondary
    function void start(real drift);
      offset_ns = 0.0;
      integral = clamp(drift);
      trim = integral;
      level = 0;
      foreach (outside[i]) outside[i] = 0;
    endfunction

    function void tick(real drift);
      offset_ns += drift - trim;
    endfunction

    function void pair(det_rng rng);
      int  count;
      real seen;
      seen = offset_ns + (rng.uniform() * 2.0 - 1.0) * PAIR_NOISE_NS;
      for (int i = PAIRS_M - 1; i > 0; i--) outside[i] = outside[i-1];
      outside[0] = (seen > band_ns) || (seen < -band_ns);
      count = 0;
      foreach (outside[i]) count += outside[i];
      if (count >= PAIRS_N) level = 1;
      else if (count == 0) level = 0;
    endfunction

    function void slot();
      if (!servo) return;
      trim = clamp(offset_ns / 4.0 / 1024.0 + integral);
      integral = clamp(integral + offset_ns / 64.0 / 1024.0);
    endfunction
  endclass

endpackage

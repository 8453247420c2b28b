// Clock source: set_period(ns), set_ppm(ppm), set_ramp(ppm/us), set_jitter_rms(ps), set_jitter_bound(ps), stop(), start()
module wtb_osc #(
    parameter real PERIOD_NS = 10.0,
    parameter int unsigned SALT = 0,
    parameter bit START_RUNNING = 1'b1
) (
    output logic clk
);

  timeunit 1ns; timeprecision 1ps;

  // A positive ppm makes the clock faster. Edge times are kept as absolute ideal
  // times, so sub-picosecond offsets do not get lost to rounding, and jitter moves
  // single edges without accumulating. The random stream is our own xorshift, seeded
  // from +seed=N and SALT, so runs repeat on any simulator.
  real             period_ns;
  real             ppm_base;
  real             ramp_ppm_per_us;
  real             ramp_start_ns;
  real             jitter_rms_ps;
  real             jitter_bound_ps;
  bit              running;
  longint unsigned rng_state;
  longint unsigned edge_count;
  real             ideal_ns;

  function automatic real current_ppm();
    return ppm_base + ramp_ppm_per_us * ($realtime - ramp_start_ns) / 1000.0;
  endfunction

  function automatic real current_period_ns();
    return period_ns / (1.0 + current_ppm() * 1.0e-6);
  endfunction

  task automatic set_period(input real value_ns);
    period_ns = value_ns;
  endtask

  task automatic set_ppm(input real value_ppm);
    ppm_base        = value_ppm;
    ramp_ppm_per_us = 0.0;
    ramp_start_ns   = $realtime;
  endtask

  // The ramp starts from the present offset
  task automatic set_ramp(input real value_ppm_per_us);
    ppm_base        = current_ppm();
    ramp_ppm_per_us = value_ppm_per_us;
    ramp_start_ns   = $realtime;
  endtask

  task automatic set_jitter_rms(input real value_ps);
    jitter_rms_ps   = value_ps;
    jitter_bound_ps = 0.0;
  endtask

  task automatic set_jitter_bound(input real value_ps);
    jitter_bound_ps = value_ps;
    jitter_rms_ps   = 0.0;
  endtask

  // Stops after the next falling edge and holds the clock low
  task automatic stop();
    running = 1'b0;
  endtask

  task automatic start();
    running = 1'b1;
  endtask

  function automatic real next_uniform();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return real'(rng_state >> 11) / 9007199254740992.0;
  endfunction

  function automatic real jitter_ns();
    real u1;
    real u2;
    if (jitter_bound_ps > 0.0) begin
      return (2.0 * next_uniform() - 1.0) * jitter_bound_ps / 1000.0;
    end
    if (jitter_rms_ps > 0.0) begin
      u1 = next_uniform();
      u2 = next_uniform();
      if (u1 < 1.0e-12) u1 = 1.0e-12;
      return jitter_rms_ps / 1000.0 * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    end
    return 0.0;
  endfunction

  initial begin
    int unsigned seed;
    real half_ns;
    real target_ns;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state       = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 20) ^ longint'(SALT) ^ 64'd1;
    period_ns       = PERIOD_NS;
    ppm_base        = 0.0;
    ramp_ppm_per_us = 0.0;
    ramp_start_ns   = 0.0;
    jitter_rms_ps   = 0.0;
    jitter_bound_ps = 0.0;
    running         = START_RUNNING;
    edge_count      = 0;
    clk             = 1'b0;
    for (int i = 0; i < 8; i++) void'(next_uniform());

    // Random start phase within one period
    ideal_ns = next_uniform() * PERIOD_NS;
    forever begin
      if (!running) begin
        wait (running);
        ideal_ns = $realtime;
      end
      half_ns   = current_period_ns() / 2.0;
      ideal_ns  = ideal_ns + half_ns;
      target_ns = ideal_ns + jitter_ns();
      // Jitter never reorders edges
      if (target_ns < $realtime + half_ns / 4.0) target_ns = $realtime + half_ns / 4.0;
      #(target_ns - $realtime);
      clk = 1'b1;
      edge_count++;
      half_ns   = current_period_ns() / 2.0;
      ideal_ns  = ideal_ns + half_ns;
      target_ns = ideal_ns + jitter_ns();
      if (target_ns < $realtime + half_ns / 4.0) target_ns = $realtime + half_ns / 4.0;
      #(target_ns - $realtime);
      clk = 1'b0;
    end
  end

endmodule

// PTP hardware clock: set_ppm(ppm), set_ramp(ppm/us), set_time(ns), step(ns), step_guarded(ns, guard ns),
// set_valid(bit), now_ns(), current_ppm()
module wtb_ptp_clock (
    input  logic        clk_net,
    output logic [47:0] net_sec,
    output logic [29:0] net_nsec,
    output logic        net_valid
);

  timeunit 1ns; timeprecision 1ps;

  // We keep the time as whole ns plus a real fraction and advance it by the elapsed
  // real time scaled by our own rate, so the rate is independent of clk_net. While
  // clk_net is stopped the pins hold, and the first edge after it catches up.
  longint  time_ns = 64'd1_700_000_000_000_000;
  real     fraction_ns = 0.0;
  real     ppm_base = 0.0;
  real     ramp_ppm_per_us = 0.0;
  realtime ramp_start_ns = 0.0;
  realtime last_update_ns = 0.0;
  int      steps = 0;

  initial begin
    net_valid = 1'b1;
    publish();
  end

  function automatic real current_ppm();
    return ppm_base + ramp_ppm_per_us * ($realtime - ramp_start_ns) / 1000.0;
  endfunction

  // Time now, between edges as well
  function automatic real now_ns();
    real elapsed;
    elapsed = ($realtime - last_update_ns) * (1.0 + current_ppm() * 1.0e-6);
    return real'(time_ns) + fraction_ns + elapsed;
  endfunction

  function automatic void advance();
    real  elapsed;
    longint whole;
    // trapezoid over the ramp, so a ramp does not lag by half an interval
    elapsed = ($realtime - last_update_ns) *
        (1.0 + (current_ppm() + ppm_base + ramp_ppm_per_us * (last_update_ns - ramp_start_ns) / 1000.0) *
        0.5e-6);
    fraction_ns += elapsed;
    whole = longint'($floor(fraction_ns));
    time_ns += whole;
    fraction_ns -= real'(whole);
    last_update_ns = $realtime;
  endfunction

  function automatic void publish();
    net_sec  = 48'(time_ns / 1_000_000_000);
    net_nsec = 30'(time_ns % 1_000_000_000);
  endfunction

  always @(posedge clk_net) begin
    advance();
    publish();
  end

  task automatic set_ppm(input real value_ppm);
    advance();
    ppm_base        = value_ppm;
    ramp_ppm_per_us = 0.0;
    ramp_start_ns   = $realtime;
  endtask

  // The ramp starts from the present rate
  task automatic set_ramp(input real value_ppm_per_us);
    advance();
    ppm_base        = current_ppm();
    ramp_ppm_per_us = value_ppm_per_us;
    ramp_start_ns   = $realtime;
  endtask

  task automatic set_time(input longint value_ns);
    advance();
    time_ns = value_ns;
    fraction_ns = 0.0;
  endtask

  // Seen on the pins at the next clk_net edge
  task automatic step(input longint amount_ns);
    advance();
    time_ns += amount_ns;
    steps++;
  endtask

  task automatic set_valid(input bit value);
    net_valid = value;
  endtask

  // A PTP stack lowers net_valid around its steps
  task automatic step_guarded(input longint amount_ns, input real guard_ns);
    net_valid = 1'b0;
    #(guard_ns);
    step(amount_ns);
    #(guard_ns);
    net_valid = 1'b1;
  endtask

endmodule

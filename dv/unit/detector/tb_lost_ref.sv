// Lost clk_ref check in clk_sys: both clocks modelled, with stop, restart and ref reset
`timescale 1ns / 1ps

`define CHECK(cond, msg) \
  begin \
    checks++; \
    if (!(cond)) fail(msg); \
  end

module tb_lost_ref;
  import wtb_pkg::*;
  import wtb_seed_pkg::*;

  // Requirement figure: a lost clk_ref is flagged within 32 clk_sys cycles
  localparam int LOST_REF_BOUND_CYCLES = 32;
  localparam real SYS_PERIOD = 1000.0 / 360.0;
  localparam real REF_PERIOD = 20.0;

  // The clocks and their controls are set at their declaration, so that no process sees them
  // change at time 0. Later changes of the clk_ref controls are nonblocking, because they may
  // fall in the time step of a clk_ref edge.
  logic clk_sys = 1'b0;
  logic clk_ref = 1'b0;
  logic rst_n;
  real  sys_scale = 1.0;
  real  ref_scale = 1.0;
  bit   ref_run = 1'b1;
  bit   ref_reset = 1'b0;

  initial begin
    forever #(SYS_PERIOD * sys_scale / 2.0) clk_sys = ~clk_sys;
  end

  initial begin
    forever begin
      #(REF_PERIOD * ref_scale / 2.0);
      if (ref_run) clk_ref = ~clk_ref;
    end
  end

  // Tick bridge as clk_sys sees it: Gray count, two flops, change detect
  logic [TICK_CNT_W-1:0] ref_count;
  logic [TICK_CNT_W-1:0] gray_ref;
  logic [TICK_CNT_W-1:0] gray_meta;
  logic [TICK_CNT_W-1:0] gray_sync;
  logic [TICK_CNT_W-1:0] gray_prev;
  logic reset_meta;
  logic reset_sync;

  always @(posedge clk_ref) begin
    if (ref_reset) ref_count <= '0;
    else ref_count <= ref_count + 1'b1;
    last_ref_edge <= sys_cycles;
  end

  assign gray_ref = ref_count ^ (ref_count >> 1);

  always @(posedge clk_sys) begin
    gray_meta  <= gray_ref;
    gray_sync  <= gray_meta;
    gray_prev  <= gray_sync;
    reset_meta <= ref_reset;
    reset_sync <= reset_meta;
  end

  wtb_cfg_if cfg ();
  wtb_tick_if tick ();

  assign tick.tick = gray_sync != gray_prev;
  assign tick.tick_num = '0;
  assign tick.bundle = '0;
  assign tick.ref_in_reset = reset_sync;

  logic clear;
  logic lost_ref;
  logic ref_stalled;
  bit   awaiting_first_tick;

  wtb_lost_ref dut (
      .clk        (clk_sys),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .tick       (tick),
      .clear      (clear),
      .lost_ref   (lost_ref),
      .ref_stalled(ref_stalled)
  );

  // Observation in clk_sys cycles
  longint sys_cycles;
  longint last_ref_edge;
  longint last_tick;
  longint max_cycles;
  int limit;
  int checks;
  int errors;
  int worst_latency;
  int stops;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t cycle %0d: %s", $time, sys_cycles, what);
  endfunction

  always @(posedge clk_sys) begin
    sys_cycles <= sys_cycles + 1;
    if (sys_cycles > max_cycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog after %0d cycles", sys_cycles);
    end
    if (tick.tick || tick.ref_in_reset) last_tick <= sys_cycles;
    if (tick.ref_in_reset) awaiting_first_tick <= 1'b1;
    else if (tick.tick) awaiting_first_tick <= 1'b0;
    if (rst_n) begin
      // Never stalled before the limit, always stalled after it, except that the count
      // waits for the first tick after a ref reset
      if (ref_stalled) `CHECK(sys_cycles - last_tick > limit, "stalled before the limit");
      if (sys_cycles - last_tick > limit + 1 && !tick.ref_in_reset && !awaiting_first_tick) begin
        `CHECK(ref_stalled, "not stalled after the limit");
      end
      if (awaiting_first_tick) begin
        `CHECK(!ref_stalled, "stalled before the first tick after a ref reset");
      end
      if (ref_stalled) `CHECK(lost_ref, "lost flag follows a stall");
    end
  end

  task automatic set_limit(int value);
    cfg_t c;
    c = cfg_reset();
    c.lost_ref_limit = LOST_REF_LIMIT_W'(value);
    cfg.active = c;
    if (value < int'(LOST_REF_LIMIT_MIN)) limit = int'(LOST_REF_LIMIT_MIN);
    else if (value > int'(LOST_REF_LIMIT_MAX)) limit = int'(LOST_REF_LIMIT_MAX);
    else limit = value;
  endtask

  task automatic sys_wait(int n);
    repeat (n) @(negedge clk_sys);
  endtask

  task automatic clear_flag();
    @(negedge clk_sys);
    clear = 1'b1;
    @(negedge clk_sys);
    clear = 1'b0;
  endtask

  // Run with clk_ref for a while and expect no flag
  task automatic run_clean(int cycles, string what);
    clear_flag();
    sys_wait(cycles);
    `CHECK(!lost_ref, what);
  endtask

  // Stop clk_ref at a random point, measure the flag latency from its last edge
  task automatic stop_and_measure(int seed_step);
    longint edge_at;
    int latency;
    clear_flag();
    sys_wait(50 + seed_step % 37);
    #(real'($urandom_range(0, 2000)) / 100.0);
    ref_run <= 0;
    sys_wait(3);
    edge_at = last_ref_edge;
    while (!lost_ref && sys_cycles - edge_at < 100) @(negedge clk_sys);
    latency = int'(sys_cycles - edge_at);
    `CHECK(lost_ref, "clk_ref stop flagged");
    `CHECK(latency <= LOST_REF_BOUND_CYCLES, $sformatf(
           "lost clk_ref after %0d sys cycles", latency));
    `CHECK(latency >= limit, $sformatf(
           "lost clk_ref after %0d sys cycles, limit %0d", latency, limit));
    if (latency > worst_latency) worst_latency = latency;
    stops++;

    // Sticky while stopped, even against a clear
    sys_wait(40);
    clear_flag();
    `CHECK(lost_ref, "clear while still stalled keeps the flag");
    ref_run <= 1;
    sys_wait(30);
    `CHECK(!ref_stalled, "stall ends with the next tick");
    `CHECK(lost_ref, "flag stays set after clk_ref returns");
    clear_flag();
    `CHECK(!lost_ref, "software clear drops the flag");
  endtask

  initial begin
    int seed;
    int worst_per_limit[3];
    int limits[3] = '{10, 16, 24};
    int bad_limits[4] = '{0, 9, 25, 31};

    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 5_000_000;
    seed = reseed_process("test");
    ref_count = '0;
    sys_cycles = 0;
    last_tick = 0;
    last_ref_edge = 0;
    checks = 0;
    errors = 0;
    awaiting_first_tick = 0;
    clear = 1'b0;
    cfg.load = 1'b0;
    set_limit(16);
    rst_n = 1'b0;
    repeat (4) @(negedge clk_sys);
    rst_n = 1'b1;

    // Worst running case: clk_sys 3 % fast, clk_ref 3 % slow
    sys_scale = 0.97;
    ref_scale <= 1.03;
    foreach (limits[i]) begin
      set_limit(limits[i]);
      run_clean(20000, $sformatf("no lost flag at limit %0d with clk_ref running", limits[i]));
    end
    sys_scale = 1.0;
    ref_scale <= 1.0;

    foreach (limits[i]) begin
      set_limit(limits[i]);
      worst_latency = 0;
      for (int j = 0; j < 40; j++) begin
        sys_scale = 0.97 + 0.06 * real'($urandom_range(0, 100)) / 100.0;
        ref_scale <= 0.97 + 0.06 * real'($urandom_range(0, 100)) / 100.0;
        stop_and_measure(j);
      end
      worst_per_limit[i] = worst_latency;
      $display("RESULT lost_ref limit %0d: worst %0d sys cycles from the last clk_ref edge",
               limits[i], worst_latency);
    end

    // Limits that no commit accepts, read as the nearer end of the range
    foreach (bad_limits[i]) begin
      set_limit(bad_limits[i]);
      for (int j = 0; j < 8; j++) stop_and_measure(j);
    end

    // A ref-only reset is not a lost clock, with clk_ref running or stopped
    set_limit(16);
    sys_scale = 1.0;
    ref_scale <= 1.0;
    clear_flag();
    ref_reset <= 1;
    sys_wait(500);
    ref_run <= 0;
    sys_wait(500);
    `CHECK(!lost_ref, "no lost flag during a ref reset");
    ref_run <= 1;
    sys_wait(20);
    ref_reset <= 0;
    sys_wait(500);
    `CHECK(!lost_ref, "no lost flag after a ref reset");

    // clk_ref starts well after the ref reset ends: no count until its first tick
    clear_flag();
    ref_reset <= 1;
    sys_wait(20);
    ref_run <= 0;
    sys_wait(20);
    ref_reset <= 0;
    sys_wait(3 * limit);
    `CHECK(!lost_ref, "no lost flag while waiting for the first tick after a ref reset");
    ref_run <= 1;
    sys_wait(100);
    `CHECK(!lost_ref, "no lost flag after the late first tick");
    ref_run <= 0;
    sys_wait(limit + 8);
    `CHECK(lost_ref, "the limit applies again from the first tick");
    ref_run <= 1;
    sys_wait(30);
    clear_flag();
    `CHECK(!lost_ref, "software clear after the stop");

    $display(
        "TARGET lost_ref: worst %0d sys cycles from the last clk_ref edge to the flag at limit 24 (%0d at 16, %0d at 10) over %0d stops (requirement <= %0d) %s",
        worst_per_limit[2], worst_per_limit[1], worst_per_limit[0], stops, LOST_REF_BOUND_CYCLES,
        (worst_per_limit[2] <= LOST_REF_BOUND_CYCLES && errors == 0) ? "MET" : "MISSED");
    $display("checks %0d, errors %0d, sys cycles %0d", checks, errors, sys_cycles);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule

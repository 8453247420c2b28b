// Detector phase sum at its saturation limits, one boundary snapshot per slot
`timescale 1ns / 1ps

module tb_det_phase;
  import wtb_pkg::*;

  localparam int unsigned SLOT_IDX_W = 16;
  localparam int unsigned TICK_LOW_W = SLOT_TICKS_LOG2 + SLOT_IDX_W;
  localparam longint SLOT = 1024;
  localparam longint SNAP_TICK = 3;
  localparam longint PHASE_READ_TICK = 14;
  localparam longint FAULT_READ_TICK = 16;
  localparam longint UNCOUNTED_SLOTS = 3;

  // Specification figures
  localparam longint DEV_LIMIT = (longint'(1) << 24) - 1;
  localparam longint P_MAX = (longint'(1) << 39) - 1;
  localparam longint P_MIN = -(longint'(1) << 39);
  localparam int PHASE_ON = 65535;
  localparam int PHASE_OFF = 65534;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #10 clk = !clk;

  wtb_cfg_if cfg ();
  wtb_snap_if snap ();
  wtb_ref_stat_if stat ();

  logic [TICK_LOW_W-1:0] tick_count;
  logic set_reload = 1'b0;
  logic fault_fast;
  logic fault_slow;
  logic fault_phase;
  logic lost_sys;
  logic sys_reset;
  logic sys_reload;
  logic eval;
  logic [SLOT_IDX_W-1:0] first_fast_slot;
  logic [SLOT_IDX_W-1:0] first_slow_slot;
  logic [SLOT_IDX_W-1:0] first_phase_slot;
  logic inj_ready;
  logic inj_done;
  logic inj_over;
  logic inj_under;
  logic inj_off_zero;

  wtb_detector dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .snap            (snap),
      .tick_count      (tick_count),
      .set_reload      (set_reload),
      .stat            (stat),
      .fault_fast      (fault_fast),
      .fault_slow      (fault_slow),
      .fault_phase     (fault_phase),
      .lost_sys        (lost_sys),
      .sys_reset       (sys_reset),
      .sys_reload      (sys_reload),
      .eval            (eval),
      .first_fast_slot (first_fast_slot),
      .first_slow_slot (first_slow_slot),
      .first_phase_slot(first_phase_slot),
      .inj_valid       (1'b0),
      .inj_ready       (inj_ready),
      .inj_check       (2'd0),
      .inj_above       (1'b0),
      .inj_negative    (1'b0),
      .inj_done        (inj_done),
      .inj_over        (inj_over),
      .inj_under       (inj_under),
      .inj_off_zero    (inj_off_zero)
  );

  int checks = 0;
  int errors = 0;
  longint watchdog = 0;
  longint max_cycles;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // Tick counter and clk_sys side: the activity code moves every cycle, and the boundary
  // snapshot of each slot arrives at tick SNAP_TICK with the count that the test sets
  longint k = 0;
  longint boundary_count = 0;
  longint slot_count = 0;

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", watchdog);
      $fatal(1);
    end
    if (!rst_n) begin
      k <= 0;
      snap.act_code <= '0;
      snap.snap_valid <= 1'b0;
    end else begin
      k <= k + 1;
      snap.act_code <= snap.act_code + 1'b1;
      snap.snap_valid <= 1'b0;
      if ((k + 1) % SLOT == SNAP_TICK) begin
        boundary_count = (boundary_count + slot_count) & 64'hFFFF_FFFF;
        snap.snap_valid <= 1'b1;
        snap.snap.tick <= '0;
        snap.snap.span <= 1'b0;
        snap.snap.sys_count <= SYS_CNT_W'(boundary_count);
      end
    end
  end

  assign tick_count = TICK_LOW_W'(k);

  // Phase sum of the specification, with a leak of zero
  longint expect_q16;
  longint fraction;
  longint last_count;
  longint phase;
  longint evaluations;
  longint next_boundary;

  function automatic longint clamp(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic void model_reset();
    fraction = 0;
    last_count = 0;
    phase = 0;
    evaluations = 0;
  endfunction

  function automatic void model_slot(longint count);
    longint expected;
    longint dev;
    expected = (fraction + expect_q16) >>> 16;
    fraction = (fraction + expect_q16) & 64'hFFFF;
    dev = clamp(((count - last_count) & 64'hFFFF_FFFF) - expected, -DEV_LIMIT, DEV_LIMIT);
    if (evaluations < UNCOUNTED_SLOTS) dev = 0;
    last_count = count;
    evaluations++;
    phase = clamp(phase + dev * 256, P_MIN, P_MAX);
  endfunction

  function automatic cfg_t phase_cfg(longint expect_value);
    cfg_t c;
    c = cfg_reset();
    c.det_expect = 32'(expect_value);
    c.det_phase_leak = '0;
    c.det_phase_on = THR_W'(PHASE_ON);
    c.det_phase_off = THR_W'(PHASE_OFF);
    c.det_phase_n = NOFM_W'(1);
    c.det_phase_m = NOFM_W'(1);
    return c;
  endfunction

  task automatic wait_tick(longint target);
    if (target - k > 2) #(real'(target - k - 2) * 20.0);
    while (k < target) @(negedge clk);
  endtask

  task automatic start(longint expect_value, longint count_per_slot);
    @(negedge clk);
    rst_n = 1'b0;
    expect_q16 = expect_value;
    cfg.active = phase_cfg(expect_value);
    slot_count = count_per_slot;
    boundary_count = 0;
    model_reset();
    next_boundary = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The active set is reloaded on the first edge after the reset, as the ref copy does
    set_reload = 1'b1;
    @(negedge clk);
    set_reload = 1'b0;
  endtask

  // Runs the slots and compares the phase value and fault with the model after every
  // evaluation. Returns the slots that ended at a limit.
  task automatic run_slots(longint slots, output longint at_limit);
    longint boundary;
    longint value;
    at_limit = 0;
    for (longint s = 0; s < slots; s++) begin
      boundary = next_boundary;
      next_boundary += SLOT;
      wait_tick(boundary + PHASE_READ_TICK);
      model_slot(boundary_count);
      value = phase >>> 8;
      check(longint'($signed(stat.det_phase_val)) == value, $sformatf(
            "slot %0d: phase value %0d, model %0d", evaluations, $signed(stat.det_phase_val),
            value));
      if (phase == P_MAX || phase == P_MIN) at_limit++;
      wait_tick(boundary + FAULT_READ_TICK);
      if (value > PHASE_ON || value < -PHASE_ON) begin
        check(fault_phase, $sformatf("slot %0d: phase fault at value %0d", evaluations, value));
      end
    end
  endtask

  initial begin
    longint negative_slots;
    longint at_limit;
    longint slots;

    if (!$value$plusargs("negative_slots=%d", negative_slots)) negative_slots = 0;
    max_cycles = (negative_slots + 400) * SLOT;
    cfg.active = cfg_reset();
    cfg.load = 1'b0;
    snap.snap = '0;
    snap.sys_in_reset = 1'b0;
    snap.sys_faults = '0;
    snap.act_code = '0;
    snap.ref_gap = 1'b0;
    snap.snap_valid = 1'b0;
    expect_q16 = longint'(DET_EXPECT_RESET);

    // Every slot 2^24 counts above the reset expectation, so the slot deviation clamps and
    // the sum saturates at +2^39 after 128 counted slots
    start(longint'(DET_EXPECT_RESET), 7373 + (longint'(1) << 24));
    run_slots(UNCOUNTED_SLOTS + 140, at_limit);
    check(at_limit >= 10, $sformatf("%0d evaluations at the upper limit", at_limit));
    check($signed(stat.det_phase_val) == 32'sh7FFF_FFFF, "phase value 2^31 - 1 at the limit");
    $display("upper limit: %0d of %0d evaluations at +2^39", at_limit, evaluations);

    // From the limit a slot below the expectation moves the sum down by its own deviation
    slot_count = 7373 - 5000;
    run_slots(2, at_limit);
    check(at_limit == 0, "sum left the upper limit");

    // The lower limit needs 32,768 slots of the most negative deviation (a stopped count
    // and the largest expected count), so it runs only when asked for
    if (negative_slots > 0) begin
      start(64'hFFFF_FFFF, 0);
      slots = UNCOUNTED_SLOTS + negative_slots;
      run_slots(slots, at_limit);
      check(at_limit >= 1, $sformatf("%0d evaluations at the lower limit", at_limit));
      check($signed(stat.det_phase_val) == -32'sh8000_0000, "phase value -2^31 at the limit");
      $display("lower limit: %0d of %0d evaluations at -2^39", at_limit, evaluations);
    end

    $display("checks %0d, errors %0d, cycles %0d", checks, errors, watchdog);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule

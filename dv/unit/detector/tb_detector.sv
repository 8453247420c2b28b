// Detector unit testbench: snapshots computed from two modelled oscillators
`timescale 1ns / 1ps

// The message is formatted only when the check fails
`define CHECK(cond, msg) \
  begin \
    checks++; \
    if (!(cond)) fail(msg); \
  end

module tb_detector;
  import wtb_pkg::*;
  import det_tb_pkg::*;

  localparam int unsigned SLOT_IDX_W = 16;
  localparam int unsigned TICK_LOW_W = SLOT_TICKS_LOG2 + SLOT_IDX_W;
  localparam int SLOT = 1024;
  localparam int EVAL_TICK = 12;
  localparam int EVAL_PULSE_TICK = EVAL_TICK + 4;

  // Requirement figures (detection targets), in reference ticks of 20 ns
  localparam longint FAST_BOUND_TICKS = 2 * 4096;
  localparam longint SLOW_BOUND_TICKS = 2 * 65536;
  localparam real FAST_FAULT_PPM = 5000.0;
  localparam real SLOW_FAULT_PPM = 300.0;
  localparam real TOLERANCE_PPM = 100.0;
  localparam real FLAGGED_RATIO_MIN = 0.99;
  localparam real FALSE_ALARMS_PER_WINDOW = 1.0e-4;
  localparam int LOST_SYS_BOUND_CYCLES = 4;
  localparam longint TEN_SLOTS_EXPECTED = 73728;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #10 clk = ~clk;

  // DUT
  wtb_cfg_if cfg ();
  wtb_snap_if snap ();
  wtb_ref_stat_if stat ();

  logic [TICK_LOW_W-1:0] tick_count;
  logic set_reload;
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
  logic inj_valid;
  logic inj_ready;
  logic [1:0] inj_check;
  logic inj_above;
  logic inj_negative;
  logic inj_done;
  logic inj_over;
  logic inj_under;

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
      .inj_valid       (inj_valid),
      .inj_ready       (inj_ready),
      .inj_check       (inj_check),
      .inj_above       (inj_above),
      .inj_negative    (inj_negative),
      .inj_done        (inj_done),
      .inj_over        (inj_over),
      .inj_under       (inj_under)
  );

  // Testbench state
  det_rng rng;
  det_osc_pair osc;
  det_model model;
  det_set_t set_cur;
  det_set_t set_slot;
  det_set_t set_pending;
  bit load_pending;
  det_set_t set_reloaded;
  bit reload_pending;

  longint k;
  longint cycles;
  longint max_cycles;
  longint count_base;
  int checks;
  int errors;
  string test_name;

  // clk_sys side as the snapshot bridge would show it
  bit sys_in_reset_raw;
  logic [ACT_CODE_W-1:0] act_meta;
  logic reset_meta;
  bit span_next;
  bit pend_valid;
  longint pend_at;
  snap_t pend_snap;
  int episode_tail;
  bit compare_enable;

  // Primary time in the snapshots and the re-phases that move it
  localparam time_t TICK_TIME = time_t'(20) << FRAC_W;
  bit times_on;
  time_t pri_shift;
  longint rephase_ticks[$];
  time_t rephase_shifts[$];
  int rephases_done;
  bit prev_in_reset;
  longint last_disturb_k;
  bit inj_taken;

  // Lost clk_sys measurement
  bit stop_armed;
  longint stop_edge;
  int lost_worst;
  int lost_count;
  longint resume_edge;
  bit resume_armed;
  int reload_run;
  int reload_checks;

  // Injection bookkeeping
  bit inj_expect;
  bit inj_expect_over;
  bit inj_expect_under;
  int inj_count;
  int inj_over_count;

  // Fault edges for the target measurements
  bit any_fault_prev;
  longint fault_rise_count;
  longint eval_count;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t k=%0d: %s", $time, k, what);
  endfunction

  function automatic cfg_t cfg_of(det_set_t s);
    cfg_t c;
    c = cfg_reset();
    det_set_to_cfg(s, c);
    return c;
  endfunction

  logic fault_any;
  assign fault_any = fault_fast || fault_slow || fault_phase;

  function automatic bit any_fault();
    return fault_fast || fault_slow || fault_phase;
  endfunction

  // Expected self-test compare: the value lies one count above ON or below OFF of the set the
  // evaluation uses in this slot, and the answer follows from the specification's compare
  function automatic void inj_reference(logic [1:0] which, bit above, output bit over,
                                        output bit under);
    longint magnitude;
    int on;
    int off;
    case (which)
      2'd0: begin
        on  = set_slot.fast_on;
        off = set_slot.fast_off;
      end
      2'd1: begin
        on  = set_slot.slow_on;
        off = set_slot.slow_off;
      end
      2'd2: begin
        on  = set_slot.phase_on;
        off = set_slot.phase_off;
      end
      default: begin
        on  = -1;
        off = -1;
      end
    endcase
    if (above) magnitude = longint'(on) + 1;
    else magnitude = (off > 0) ? longint'(off) - 1 : 0;
    over  = (on >= 0) && (magnitude > on);
    under = (off >= 0) && (magnitude < off);
  endfunction

  // Compare one evaluation with the model
  function automatic void compare_eval();
    `CHECK(longint'($signed(stat.det_slot_dev)) == model.last_dev, $sformatf(
           "slot deviation %0d, model %0d", $signed(stat.det_slot_dev), model.last_dev));
    `CHECK(longint'($signed(stat.det_fast_val)) == model.fast_value, $sformatf(
           "fast value %0d, model %0d", $signed(stat.det_fast_val), model.fast_value));
    `CHECK(longint'($signed(stat.det_slow_val)) == model.slow_value, $sformatf(
           "slow value %0d, model %0d", $signed(stat.det_slow_val), model.slow_value));
    `CHECK(longint'($signed(stat.det_phase_val)) == model.phase_value, $sformatf(
           "phase value %0d, model %0d", $signed(stat.det_phase_val), model.phase_value));
    `CHECK(fault_fast == model.fast.fault, $sformatf(
           "fast fault %0b, model %0b", fault_fast, model.fast.fault));
    `CHECK(fault_slow == model.slow.fault, $sformatf(
           "slow fault %0b, model %0b", fault_slow, model.slow.fault));
    `CHECK(fault_phase == model.phase.fault, $sformatf(
           "phase fault %0b, model %0b", fault_phase, model.phase.fault));
    `CHECK(int'(first_fast_slot) == (model.fast.first_slot & 16'hFFFF), "first fast slot");
    `CHECK(int'(first_slow_slot) == (model.slow.first_slot & 16'hFFFF), "first slow slot");
    `CHECK(int'(first_phase_slot) == (model.phase.first_slot & 16'hFFFF), "first phase slot");
    `CHECK(stat.det_status[5] == model.last_counted, "status counted bit");
    `CHECK(stat.det_status[2:0] == {fault_phase, fault_slow, fault_fast}, "status fault bits");
  endfunction

  // Per-cycle driver: sample the DUT before the edge, then present the next cycle
  always @(posedge clk) begin
    longint k_next;
    int in_slot;
    logic [ACT_CODE_W-1:0] act_raw;
    bit sample_over;
    bit sample_under;

    cycles++;
    if (cycles > max_cycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end

    // Sample outputs of the cycle that ends here
    if (rst_n) begin
      in_slot = int'(k % SLOT);
      `CHECK(eval == (in_slot == EVAL_PULSE_TICK && cycles > 0 && k >= EVAL_PULSE_TICK),
             "evaluation pulse at its tick");
      if (eval) begin
        eval_count++;
        if (compare_enable) compare_eval();
      end
      if (any_fault() && !any_fault_prev) fault_rise_count++;
      any_fault_prev = any_fault();

      `CHECK(sys_reset == prev_in_reset, "sys reset level follows the synchronized input");
      if (snap.sys_in_reset) begin
        `CHECK(!lost_sys, "no lost clk_sys while clk_sys is in reset");
      end
      if (!stop_armed && (k - last_disturb_k) > 6) begin
        `CHECK(!lost_sys, "no lost clk_sys while clk_sys runs");
      end
      if (stop_armed && lost_sys) begin
        lost_count++;
        if (int'(k - stop_edge) > lost_worst) lost_worst = int'(k - stop_edge);
        `CHECK(int'(k - stop_edge) <= LOST_SYS_BOUND_CYCLES, $sformatf(
               "lost clk_sys after %0d ref cycles", k - stop_edge));
        stop_armed = 0;
      end
      if (stop_armed && (k - stop_edge) > 8) begin
        `CHECK(0, "lost clk_sys not flagged");
        stop_armed = 0;
      end
      if (resume_armed) begin
        if (sys_reload) reload_run++;
        if (!sys_reload && reload_run > 0) begin
          `CHECK(reload_run == 4, $sformatf("sys_reload for %0d ticks", reload_run));
          reload_checks++;
          resume_armed = 0;
        end else if ((k - resume_edge) > 12 && reload_run == 0) begin
          `CHECK(0, "no sys_reload after clk_sys returned");
          resume_armed = 0;
        end
      end

      // Self-test handshake and result
      if (inj_expect) begin
        `CHECK(inj_done, "injection result one cycle after acceptance");
        `CHECK(inj_over == inj_expect_over && inj_under == inj_expect_under, $sformatf(
               "injection result over %0b under %0b, expected %0b %0b",
               inj_over,
               inj_under,
               inj_expect_over,
               inj_expect_under
               ));
        inj_expect = 0;
      end else begin
        `CHECK(!inj_done, "no injection result without a request");
      end
      if (inj_valid && inj_ready) begin
        inj_reference(inj_check, inj_above, sample_over, sample_under);
        inj_expect = 1;
        inj_expect_over = sample_over;
        inj_expect_under = sample_under;
        inj_count++;
        inj_over_count += sample_over;
        inj_taken = 1;
      end
      prev_in_reset = snap.sys_in_reset;
      `CHECK(inj_ready == !(in_slot == EVAL_TICK + 3),
             "injection ready except in the compare cycle");
    end

    // Next cycle
    osc.tick();
    if (!rst_n) begin
      k_next = 0;
      model.reset();
      set_slot = det_set_default();
      pend_valid = 0;
      stop_armed = 0;
      inj_expect = 0;
      any_fault_prev = 0;
      last_disturb_k = 0;
    end else begin
      k_next = k + 1;
    end
    k = k_next;
    in_slot = int'(k % SLOT);
    tick_count <= TICK_LOW_W'(k);

    // Activity code and reset level through two flops
    act_raw = sys_in_reset_raw ? '0 : osc.act_raw();
    act_meta <= act_raw;
    snap.act_code <= act_meta;
    reset_meta <= sys_in_reset_raw;
    snap.sys_in_reset <= reset_meta;

    // Episode seen by the model: reset or stop, and a few cycles after
    if (sys_in_reset_raw || osc.stopped) episode_tail = 8;
    if (sys_in_reset_raw || osc.stopped || reset_meta || snap.sys_in_reset) last_disturb_k = k;
    if (episode_tail > 0) begin
      model.mark_episode();
      episode_tail--;
    end

    // Snapshot observed by clk_sys at every 16th tick, delivered a few cycles later
    if (rst_n && k % 16 == 0 && !osc.stopped && !sys_in_reset_raw) begin
      pend_snap = '0;
      pend_snap.tick = tick_num_t'(k);
      pend_snap.span = span_next;
      pend_snap.sys_count = SYS_CNT_W'(osc.observe(rng) + count_base);
      if (times_on) begin
        pend_snap.on_secondary = 1'b1;
        pend_snap.src_valid = 1'b1;
        pend_snap.src_time = time_t'(k) * TICK_TIME;
        pend_snap.pri_time = pend_snap.src_time + pri_shift;
      end
      pend_at = k + rng.range(3, 5);
      pend_valid = 1;
      span_next = 0;
    end
    // A re-phase loads the primary at its tick, so a snapshot of that tick still holds the
    // old primary time. The clk_sys count runs on and no span is sent.
    if (rst_n && rephase_ticks.size() != 0 && k == rephase_ticks[0]) begin
      void'(rephase_ticks.pop_front());
      pri_shift = rephase_shifts.pop_front();
      rephases_done++;
    end
    if (rst_n && pend_valid && k == pend_at) begin
      snap.snap_valid <= 1'b1;
      snap.snap <= pend_snap;
      model.snapshot(k, int'(pend_snap.tick), longint'(pend_snap.sys_count), pend_snap.span);
      pend_valid = 0;
    end else begin
      snap.snap_valid <= 1'b0;
    end

    // Reload of the active set: the copy changes at this edge and the pulse follows with it,
    // so the detector takes the set at the next edge
    set_reload <= 1'b0;
    if (rst_n && reload_pending) begin
      set_cur = set_reloaded;
      set_slot = set_reloaded;
      cfg.active <= cfg_of(set_reloaded);
      set_reload <= 1'b1;
      reload_pending = 0;
    end

    // Configuration loads at slot boundaries; the ending slot keeps its set
    cfg.load <= 1'b0;
    if (rst_n && in_slot == 0) begin
      set_slot = set_cur;
      if (load_pending) begin
        set_cur = set_pending;
        cfg.active <= cfg_of(set_pending);
        cfg.load   <= 1'b1;
        load_pending = 0;
      end
    end
    if (rst_n && in_slot == EVAL_TICK) begin
      model.evaluate(set_slot, int'(k / SLOT));
    end
  end

  // Control helpers, all acting between clock edges
  task automatic wait_cycles(longint n);
    repeat (n) @(negedge clk);
  endtask

  // One long delay, then edge by edge, so the control process does not wake every cycle
  task automatic wait_until_tick(longint target);
    if (target - k > 2) #(real'(target - k - 2) * 20.0);
    while (k < target) @(negedge clk);
  endtask

  // The copy holds the reset set while clk_ref is in reset and takes the active set s on the
  // first edge after it
  task automatic ref_reset(det_set_t s);
    @(negedge clk);
    rst_n = 1'b0;
    set_cur = det_set_default();
    cfg.active = cfg_of(set_cur);
    load_pending = 0;
    set_reloaded = s;
    reload_pending = 1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reload between slot boundaries, as after a clk_ref stall
  task automatic reload_now(det_set_t s);
    @(negedge clk);
    set_reloaded = s;
    reload_pending = 1;
    @(negedge clk);
  endtask

  task automatic schedule_load(det_set_t s);
    set_pending  = s;
    load_pending = 1;
  endtask

  // Random time within a slot away from the evaluation tick, so an episode edge is
  // attributed to one slot by both the DUT and the model
  function automatic longint quiet_tick(longint slot_start);
    return slot_start + 64 + longint'(rng.range(0, 900));
  endfunction

  // Episode length that also ends away from the evaluation tick
  function automatic longint quiet_length(longint start, int longest);
    longint length;
    length = longint'(rng.range(4, longest));
    while (((start + length) % SLOT) < 40 || ((start + length) % SLOT) > 1000) length += 50;
    return length;
  endfunction

  task automatic set_relative_ppm(real ppm);
    osc.ref_ppm = 0.0;
    osc.sys_ppm = ppm;
  endtask

  // Stop clk_sys for a number of ticks, at a random point within a reference cycle
  task automatic stop_sys(longint ticks);
    @(negedge clk);
    osc.stop_fraction = rng.uniform();
    osc.stop_pending = 1;
    stop_edge = k;
    stop_armed = 1;
    wait_cycles(ticks);
    osc.stopped = 0;
    resume_edge = k;
    resume_armed = 1;
    reload_run = 0;
    span_next = 1;
  endtask

  task automatic reset_sys(longint ticks);
    @(negedge clk);
    sys_in_reset_raw = 1;
    wait_cycles(ticks);
    sys_in_reset_raw = 0;
    count_base = -longint'($floor(osc.phase));
    span_next = 1;
  endtask

  // Onset of a frequency fault after a full window of in-tolerance traffic. Returns the
  // detection latency in ticks, or -1 when nothing was flagged within bound + 4 slots.
  task automatic onset_run(real fault_ppm, longint bound, output longint latency, output bit early);
    longint onset;
    longint rise_k;
    ref_reset(det_set_default());
    set_relative_ppm((rng.uniform() * 2.0 - 1.0) * TOLERANCE_PPM);
    osc.jitter = 0.05;
    onset = 67 * SLOT + longint'(rng.range(0, SLOT - 1));
    fault_after_onset(fault_ppm, onset, bound, early, rise_k);
    latency = (rise_k < 0) ? -1 : rise_k - onset;
  endtask

  // Waits for the onset, moves clk_sys to fault_ppm and waits up to bound + 4 slots for a
  // fault level to rise. Returns the tick of the rise (-1 if none) and whether a fault had
  // risen or was high before the onset.
  task automatic fault_after_onset(real fault_ppm, longint onset, longint bound,
                                   output bit early, output longint rise_k);
    longint rises;
    longint limit;
    rises = fault_rise_count;
    wait_until_tick(onset);
    early = (fault_rise_count != rises) || any_fault();
    set_relative_ppm(fault_ppm);
    limit  = onset + bound + 4 * SLOT;
    rise_k = -1;
    fork
      @(posedge fault_any);
      wait_until_tick(limit);
    join_any
    disable fork;
    @(negedge clk);
    if (any_fault()) rise_k = k - 1;
  endtask

  // Directed tests
  // Expected count the DUT used: count difference known to the testbench minus its deviation
  longint prev_boundary;

  task automatic next_counted_expected(output longint expected, output bit counted);
    @(posedge eval);
    @(negedge clk);
    counted = model.last_counted;
    expected = ((model.base_count - prev_boundary) & 64'hFFFF_FFFF) -
        longint'($signed(stat.det_slot_dev));
    prev_boundary = model.base_count;
  endtask

  task automatic test_fraction();
    longint sum_expected;
    longint sum_long;
    longint expected;
    bit slot_counted;
    int counted;
    det_set_t s;
    $display("-- expected count fraction");
    s = det_set_default();
    ref_reset(s);
    set_relative_ppm(0.0);
    osc.jitter = 0.0;
    sum_expected = 0;
    counted = 0;
    prev_boundary = 0;
    while (counted < 10) begin
      next_counted_expected(expected, slot_counted);
      if (slot_counted) begin
        sum_expected += expected;
        counted++;
      end
    end
    `CHECK(sum_expected == TEN_SLOTS_EXPECTED, $sformatf(
           "ten slots expect %0d, requirement %0d", sum_expected, TEN_SLOTS_EXPECTED));
    $display("RESULT fraction: expected count over 10 slots %0d (7,372.8 x 10 = %0d)",
             sum_expected, TEN_SLOTS_EXPECTED);
    sum_long = 0;
    for (int i = 0; i < 1000; i++) begin
      next_counted_expected(expected, slot_counted);
      `CHECK(slot_counted, "every slot counted at a steady rate");
      sum_long += expected;
    end
    `CHECK((sum_long == 7372800) || (sum_long == 7372801), $sformatf(
           "1000 slots expect %0d, exact 7372800", sum_long));
    $display("RESULT fraction: expected count over 1000 slots %0d (exact 7,372,800)", sum_long);
  endtask

  task automatic test_ref_stall();
    int faults_before;
    $display("-- clk_ref stall of 1 us (slot spans the stall)");
    ref_reset(det_set_default());
    set_relative_ppm(20.0);
    osc.jitter = 0.05;
    wait_until_tick(70 * SLOT);
    for (int i = 0; i < 6; i++) begin
      longint at;
      at = quiet_tick((k / SLOT + 1) * SLOT);
      wait_until_tick(at);
      // The sys side declares clk_ref lost, so the next snapshot carries span
      osc.ref_stall(1000.0);
      span_next = 1;
      last_disturb_k = k + 1;
      wait_until_tick((k / SLOT + 1) * SLOT + EVAL_PULSE_TICK + 1);
      @(negedge clk);
      `CHECK(stat.det_slot_dev == '0, "slot spanning a clk_ref stall has zero deviation");
      `CHECK(!model.last_counted, "model ignores the stalled slot");
      wait_until_tick(k + 8 * SLOT);
    end
    `CHECK(!any_fault(), "no frequency fault from clk_ref stalls");
  endtask

  task automatic test_lost_sys();
    $display("-- lost clk_sys and sys reset");
    ref_reset(det_set_default());
    set_relative_ppm(-30.0);
    osc.jitter = 0.05;
    wait_until_tick(70 * SLOT);
    for (int i = 0; i < 24; i++) begin
      longint at;
      at = quiet_tick((k / SLOT + 1) * SLOT);
      wait_until_tick(at);
      if (i % 3 == 2) begin
        reset_sys(quiet_length(k, 600));
      end else begin
        stop_sys(quiet_length(k, 700));
      end
      wait_until_tick(k + 4 * SLOT + longint'(rng.range(0, 300)));
    end
    `CHECK(!any_fault(), "no frequency fault from clk_sys stops and resets");
    `CHECK(lost_count == 16, $sformatf("lost clk_sys flagged %0d of 16 stops", lost_count));
    `CHECK(reload_checks == 16, $sformatf("sys_reload seen after %0d of 16 stops", reload_checks));
    $display(
        "TARGET lost_sys: worst %0d ref cycles from stop to flag over %0d stops (requirement <= %0d) %s",
        lost_worst, lost_count, LOST_SYS_BOUND_CYCLES,
        (lost_worst <= LOST_SYS_BOUND_CYCLES && lost_count == 16) ? "MET" : "MISSED");
  endtask

  task automatic test_span();
    $display("-- span snapshots");
    ref_reset(det_set_default());
    set_relative_ppm(50.0);
    osc.jitter = 0.05;
    wait_until_tick(70 * SLOT);
    for (int i = 0; i < 10; i++) begin
      wait_until_tick(quiet_tick((k / SLOT + 1) * SLOT));
      span_next = 1;
      wait_until_tick(k + longint'(rng.range(1, 5)) * SLOT);
    end
    `CHECK(!any_fault(), "no fault from span snapshots");
  endtask

  // One onset of a 0.5% clk_sys deviation, optionally with re-phases while it builds up: on a
  // plain tick, a snapshot tick, a slot-boundary tick and an evaluation tick. The runs of one
  // seed draw the same oscillator and delivery times, because the re-phases take their own
  // random source. Returns the tick of the first fault's rise (-1 if none) and the first
  // slot of the fast fault.
  task automatic rephase_run(longint run_seed, longint onset, bit with_rephase,
                             output longint rise_k, output int rise_slot);
    det_rng draw;
    bit early;
    @(negedge clk);
    rst_n = 1'b0;
    rng = new(run_seed);
    osc = new();
    span_next = 0;
    times_on = 1;
    pri_shift = '0;
    rephases_done = 0;
    rephase_ticks.delete();
    rephase_shifts.delete();
    if (with_rephase) begin
      draw = new(run_seed ^ 64'h5A5A);
      rephase_ticks.push_back(onset + longint'(draw.range(1, 600)));
      rephase_ticks.push_back(((onset / SLOT) + 1) * SLOT + 16 * longint'(draw.range(1, 62)));
      rephase_ticks.push_back(((onset / SLOT) + 2) * SLOT);
      rephase_ticks.push_back(((onset / SLOT) + 3) * SLOT + EVAL_TICK);
      foreach (rephase_ticks[i]) begin
        rephase_shifts.push_back(time_t'(draw.range(1, 4000)) << FRAC_W);
      end
    end
    ref_reset(det_set_default());
    set_relative_ppm(40.0);
    osc.jitter = 0.05;
    fault_after_onset(FAST_FAULT_PPM, onset, FAST_BOUND_TICKS, early, rise_k);
    `CHECK(!early && (rise_k < 0 || fault_fast), "the fast check rises first, after the onset");
    rise_slot = int'(first_fast_slot);
    if (with_rephase) begin
      `CHECK(rephases_done == 4 && rise_k > ((onset / SLOT) + 3) * SLOT + EVAL_TICK,
             $sformatf("%0d re-phases before the confirmation at tick %0d", rephases_done,
                       rise_k));
    end
    times_on = 0;
  endtask

  task automatic test_rephase();
    longint onset;
    longint plain_k;
    longint rephase_k;
    int plain_slot;
    int rephase_slot;
    longint run_seed;
    $display("-- re-phases during a 0.5%% deviation");
    for (int i = 0; i < 4; i++) begin
      run_seed = longint'(rng.next());
      onset = 67 * SLOT + longint'(rng.range(0, SLOT - 1));
      rephase_run(run_seed, onset, 1'b0, plain_k, plain_slot);
      rephase_run(run_seed, onset, 1'b1, rephase_k, rephase_slot);
      `CHECK(plain_k > 0 && plain_k - onset <= FAST_BOUND_TICKS, $sformatf(
             "fast check confirmed at tick %0d, onset %0d", plain_k, onset));
      `CHECK(rephase_k == plain_k && rephase_slot == plain_slot, $sformatf(
             "with re-phases confirmed at tick %0d slot %0d, without at tick %0d slot %0d",
             rephase_k, rephase_slot, plain_k, plain_slot));
      $display("RESULT rephase: onset %0d, confirmed at tick %0d (slot %0d) without and %0d (slot %0d) with 4 re-phases",
               onset, plain_k, plain_slot, rephase_k, rephase_slot);
    end
  endtask

  // Windows, thresholds, confirmation and leak drawn around an in-tolerance set
  function automatic det_set_t random_set(det_set_t base);
    det_set_t t;
    t = base;
    t.fast_win = rng.range(10, 13);
    t.slow_win = rng.range(14, 16);
    t.fast_on = rng.range(60, 120);
    t.fast_off = rng.range(20, t.fast_on);
    t.slow_on = rng.range(94, 160);
    t.slow_off = rng.range(60, t.slow_on);
    t.fast_m = rng.range(1, 8);
    t.fast_n = rng.range(1, t.fast_m);
    t.slow_m = rng.range(1, 8);
    t.slow_n = rng.range(1, t.slow_m);
    t.phase_m = rng.range(1, 4);
    t.phase_n = rng.range(1, t.phase_m);
    t.phase_leak = rng.range(256, 512);
    return t;
  endfunction

  task automatic test_reconfig();
    det_set_t s;
    det_set_t t;
    longint   load_at;
    $display("-- reconfiguration at slot boundaries");
    s = det_set_default();
    ref_reset(s);
    set_relative_ppm(95.0);
    osc.jitter = 0.05;
    wait_until_tick(70 * SLOT + 100);

    // Windows, thresholds and confirmation change under in-tolerance traffic
    for (int i = 0; i < 12; i++) begin
      t = random_set(s);
      schedule_load(t);
      wait_until_tick(k + longint'(rng.range(2, 20)) * SLOT);
    end
    `CHECK(!any_fault(), "no false fault from window and threshold changes");

    // Expected count change together with the clk_sys nominal rate (7,380.1 per slot)
    t = det_set_default();
    t.expect_q16 = 64'd483_662_234;
    load_at = (k / SLOT + 1) * SLOT;
    schedule_load(t);
    wait_until_tick(load_at);
    osc.nominal_ratio = 7.2 * 483_662_234.0 / 483_183_821.0;
    wait_until_tick(k + 80 * SLOT);
    `CHECK(!any_fault(), "no false fault from an expected-count change at a boundary");
    t = det_set_default();
    load_at = (k / SLOT + 1) * SLOT;
    schedule_load(t);
    wait_until_tick(load_at);
    osc.nominal_ratio = 7.2;
    wait_until_tick(k + 80 * SLOT);
    `CHECK(!any_fault(), "no false fault after returning the expected count");

    // The load slot is judged by the old threshold: a slow value of about 60 counts
    // (130 ppm) with slow_on lowered from 94 to 40 flags only from the next slot on
    set_relative_ppm(130.0);
    wait_until_tick(k + 70 * SLOT);
    `CHECK(!any_fault(), "130 ppm below the default slow threshold");
    t = det_set_default();
    t.slow_on = 40;
    t.slow_off = 30;
    t.slow_n = 1;
    t.slow_m = 1;
    load_at = (k / SLOT + 1) * SLOT;
    schedule_load(t);
    wait_until_tick(load_at + EVAL_PULSE_TICK + 1);
    @(negedge clk);
    `CHECK(!fault_slow, "evaluation of the load slot uses the old slow threshold");
    wait_until_tick(load_at + SLOT + EVAL_PULSE_TICK + 1);
    @(negedge clk);
    `CHECK(fault_slow, "evaluation after the load slot uses the new slow threshold");
    schedule_load(det_set_default());
    set_relative_ppm(0.0);
    wait_until_tick(k + 70 * SLOT);
    `CHECK(!any_fault(), "fault clears after the deviation is gone");
  endtask

  task automatic test_fault_and_clear();
    det_set_t s;
    $display("-- fault, hysteresis and phase check");
    s = det_set_default();
    ref_reset(s);
    set_relative_ppm(-40.0);
    osc.jitter = 0.05;
    wait_until_tick(70 * SLOT + 300);
    set_relative_ppm(-6000.0);
    wait_until_tick(k + 12 * SLOT);
    `CHECK(fault_fast, "fast fault at -0.6 %");
    set_relative_ppm(0.0);
    wait_until_tick(k + 300 * SLOT);
    `CHECK(!any_fault(), "faults clear after recovery");

    // Phase only: fast and slow thresholds out of reach
    s.fast_on  = 60000;
    s.fast_off = 50000;
    s.slow_on  = 60000;
    s.slow_off = 50000;
    schedule_load(s);
    wait_until_tick(k + 2 * SLOT);
    set_relative_ppm(600.0);
    wait_until_tick(k + 200 * SLOT);
    `CHECK(fault_phase, "phase fault at 600 ppm with the frequency checks out of reach");
    set_relative_ppm(-300.0);
    wait_until_tick(k + 300 * SLOT);
    set_relative_ppm(0.0);
    wait_until_tick(k + 300 * SLOT);
    `CHECK(!any_fault(), "phase fault clears");
    schedule_load(det_set_default());
    wait_until_tick(k + 70 * SLOT);
    `CHECK(!any_fault(), "no fault after the default set returns");
  endtask

  int inj_loads;

  // Valid thresholds near the defaults (OFF below ON, OFF may be zero); windows and N-of-M stay
  function automatic det_set_t random_thresholds();
    det_set_t s;
    s = det_set_default();
    s.fast_on   = rng.range(60, 90);
    s.fast_off  = rng.range(0, s.fast_on - 1);
    s.slow_on   = rng.range(80, 120);
    s.slow_off  = rng.range(0, s.slow_on - 1);
    s.phase_on  = rng.range(200, 65535);
    s.phase_off = rng.range(0, s.phase_on - 1);
    inj_loads++;
    return s;
  endfunction

  // Thresholds, windows and confirmation of the set the detector holds, against a set
  function automatic bit holds_set(det_set_t s);
    return dut.set_q.expect_count == 32'(s.expect_q16) &&
        int'(dut.set_q.fast_shift) == s.fast_win - 10 && int'(dut.set_q.slow_shift) == s.slow_win - 10 &&
        int'(dut.set_q.fast_on) == s.fast_on && int'(dut.set_q.fast_off) == s.fast_off &&
        int'(dut.set_q.slow_on) == s.slow_on && int'(dut.set_q.slow_off) == s.slow_off &&
        int'(dut.set_q.phase_on) == s.phase_on && int'(dut.set_q.phase_off) == s.phase_off &&
        int'(dut.set_q.phase_leak) == s.phase_leak && int'(dut.set_q.fast_n) == s.fast_n &&
        int'(dut.set_q.fast_m) == s.fast_m && int'(dut.set_q.slow_n) == s.slow_n &&
        int'(dut.set_q.slow_m) == s.slow_m && int'(dut.set_q.phase_n) == s.phase_n &&
        int'(dut.set_q.phase_m) == s.phase_m;
  endfunction

  // After a clk_ref reset the copy takes a committed set on its first edge, and the first
  // evaluation already judges with it. A reload between boundaries, as after a stall, is used
  // by the next evaluation, also when it comes between a boundary and the evaluation of the slot
  // that ended there. Every evaluation is compared with the model.
  task automatic test_reload();
    det_set_t committed;
    det_set_t later;
    longint at;
    $display("-- reload of the active set after a clk_ref reset and a stall");
    committed = random_set(det_set_default());
    committed.expect_q16 = 64'h1CCC_CCCD + 64'h6000;
    committed.fast_win = 11;
    committed.slow_win = 14;
    committed.phase_on = 60;
    committed.phase_off = 30;
    set_relative_ppm(-60.0);
    osc.jitter = 0.05;
    ref_reset(committed);
    wait_until_tick(EVAL_TICK);
    @(negedge clk);
    `CHECK(holds_set(committed), "first evaluation after the reset uses the committed set");
    wait_until_tick(8 * SLOT);

    for (int i = 0; i < 6; i++) begin
      later = random_set(committed);
      later.phase_on = rng.range(30, 300);
      later.phase_off = rng.range(1, later.phase_on);
      later.expect_q16 = 64'h1CCC_CCCD + longint'(rng.range(-32768, 32768));
      if (i % 2 == 0) at = (k / SLOT + 1) * SLOT + longint'(rng.range(1, 4));
      else at = (k / SLOT + 1) * SLOT + longint'(rng.range(20, 1000));
      wait_until_tick(at);
      reload_now(later);
      @(negedge clk);
      `CHECK(holds_set(later), $sformatf("reload %0d at slot position %0d taken at once", i,
                                          (k - 2) % SLOT));
      wait_until_tick(k + longint'(rng.range(2, 5)) * SLOT);
    end
  endtask

  task automatic test_injection();
    int rises_before;
    $display("-- self-test injection");
    ref_reset(det_set_default());
    set_relative_ppm(70.0);
    osc.jitter = 0.05;
    wait_until_tick(70 * SLOT);
    rises_before = int'(fault_rise_count);
    inj_count = 0;
    inj_over_count = 0;
    inj_loads = 0;
    for (int i = 0; i < 3000; i++) begin
      // Aim a share of the requests at the compare cycle to see the hold
      if (i % 5 == 0) wait_until_tick((k / SLOT + 1) * SLOT + EVAL_TICK + 3);
      // New thresholds now and then, loaded at the next slot boundary
      if (i % 250 == 125) schedule_load(random_thresholds());
      inj_check = 2'(rng.range(0, 3));
      inj_above = rng.range(0, 1) == 1;
      inj_negative = rng.range(0, 1) == 1;
      inj_valid = 1'b1;
      inj_taken = 0;
      do begin
        @(negedge clk);
      end while (!inj_taken);
      inj_valid = 1'b0;
      wait_cycles(longint'(rng.range(0, 60)));
    end
    wait_cycles(4);
    `CHECK(!any_fault(), "injections never reach a fault output");
    `CHECK(int'(fault_rise_count) == rises_before, "no fault edge during injections");
    `CHECK(inj_count == 3000, $sformatf("%0d injections accepted", inj_count));
    `CHECK(inj_over_count > 500, "injections above threshold were exercised");
    `CHECK(inj_loads > 5, $sformatf("%0d threshold loads during injections", inj_loads));
    $display("RESULT injection: %0d injections, %0d above threshold, fault outputs untouched",
             inj_count, inj_over_count);
  endtask

  // Requirement targets
  task automatic target_runs(int fast_runs, int slow_runs, int random_runs, longint windows);
    longint latency;
    longint worst;
    bit early;
    int missed;
    int flagged;
    int false_early;
    longint rises;
    longint evals;
    real ratio;

    // 1: 0.5 % within two 4,096-tick windows
    worst = 0;
    missed = 0;
    false_early = 0;
    for (int i = 0; i < fast_runs; i++) begin
      onset_run(((i % 2) != 0) ? -FAST_FAULT_PPM : FAST_FAULT_PPM, FAST_BOUND_TICKS, latency,
                early);
      false_early += early;
      if (latency < 0 || latency > FAST_BOUND_TICKS) missed++;
      if (latency > worst) worst = latency;
      if (latency < 0) worst = FAST_BOUND_TICKS + 4 * SLOT;
    end
    `CHECK(missed == 0 && false_early == 0, "0.5 % target");
    $display(
        "TARGET fast: 0.5%% flagged after at most %0d ticks (%.2f us) over %0d onsets, bound %0d ticks (163.84 us) %s",
        worst, real'(worst) * 0.02, fast_runs, FAST_BOUND_TICKS,
        (missed == 0 && false_early == 0) ? "MET" : "MISSED");

    // 2: 300 ppm within two 65,536-tick windows
    worst = 0;
    missed = 0;
    false_early = 0;
    for (int i = 0; i < slow_runs; i++) begin
      onset_run(((i % 2) != 0) ? -SLOW_FAULT_PPM : SLOW_FAULT_PPM, SLOW_BOUND_TICKS, latency,
                early);
      false_early += early;
      if (latency < 0 || latency > SLOW_BOUND_TICKS) missed++;
      if (latency > worst) worst = latency;
      if (latency < 0) worst = SLOW_BOUND_TICKS + 4 * SLOT;
    end
    `CHECK(missed == 0 && false_early == 0, "300 ppm target");
    $display(
        "TARGET slow: 300 ppm flagged after at most %0d ticks (%.2f us) over %0d onsets, bound %0d ticks (2621.44 us) %s",
        worst, real'(worst) * 0.02, slow_runs, SLOW_BOUND_TICKS,
        (missed == 0 && false_early == 0) ? "MET" : "MISSED");

    // 3: random magnitude (300 ppm to 1 %), sign and onset phase
    flagged = 0;
    false_early = 0;
    for (int i = 0; i < random_runs; i++) begin
      real magnitude;
      longint bound;
      magnitude = SLOW_FAULT_PPM * $exp(rng.uniform() * $ln(10000.0 / SLOW_FAULT_PPM));
      bound = (magnitude >= FAST_FAULT_PPM) ? FAST_BOUND_TICKS : SLOW_BOUND_TICKS;
      if (rng.uniform() < 0.5) magnitude = -magnitude;
      onset_run(magnitude, bound, latency, early);
      false_early += early;
      if (latency >= 0 && latency <= bound) flagged++;
      else
        $display(
            "INFO injection %0d: %.1f ppm latency %0d ticks, bound %0d",
            i,
            magnitude,
            latency,
            bound
        );
    end
    ratio = (random_runs > 0) ? real'(flagged) / real'(random_runs) : 0.0;
    `CHECK(random_runs > 0 && ratio >= FLAGGED_RATIO_MIN && false_early == 0,
           "random injection target");
    $display(
        "TARGET random: %0d of %0d injected faults flagged within their bound (%.2f%%, requirement >= 99%%) %s",
        flagged, random_runs, ratio * 100.0,
        (ratio >= FLAGGED_RATIO_MIN && false_early == 0) ? "MET" : "MISSED");

    // 4: false alarms at an in-tolerance offset with jitter, offset wandering within +-100 ppm
    ref_reset(det_set_default());
    osc.jitter = 0.05;
    set_relative_ppm(TOLERANCE_PPM);
    wait_until_tick(67 * SLOT);
    rises = fault_rise_count;
    evals = eval_count;
    while (eval_count - evals < windows) begin
      real target_ppm;
      case (rng.range(
          0, 3
      ))
        0: target_ppm = TOLERANCE_PPM;
        1: target_ppm = -TOLERANCE_PPM;
        default: target_ppm = (rng.uniform() * 2.0 - 1.0) * TOLERANCE_PPM;
      endcase
      // Ramp to the new offset over 32 slots, then hold for up to 200 slots
      osc.ramp_ppm_per_slot = (target_ppm - osc.sys_ppm) / 32.0;
      wait_until_tick(k + 32 * SLOT);
      osc.ramp_ppm_per_slot = 0.0;
      osc.sys_ppm = target_ppm;
      wait_until_tick(k + longint'(rng.range(20, 200)) * SLOT);
    end
    rises = fault_rise_count - rises;
    evals = eval_count - evals;
    `CHECK(real'(rises) <= FALSE_ALARMS_PER_WINDOW * real'(evals) || rises == 0,
           "false alarm target");
    $display(
        "TARGET false_alarm: %0d false alarms in %0d windows per check at +-100 ppm with jitter (requirement <= 1 per 10000) %s",
        rises, evals,
        (real'(rises) <= FALSE_ALARMS_PER_WINDOW * real'(evals) || rises == 0) ? "MET" : "MISSED");
  endtask

  // Main
  initial begin
    longint seed;
    int fast_runs;
    int slow_runs;
    int random_runs;
    longint windows;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200_000_000;
    if (!$value$plusargs("fast_runs=%d", fast_runs)) fast_runs = 16;
    if (!$value$plusargs("slow_runs=%d", slow_runs)) slow_runs = 8;
    if (!$value$plusargs("random_runs=%d", random_runs)) random_runs = 300;
    if (!$value$plusargs("windows=%d", windows)) windows = 10000;

    rng = new(seed);
    osc = new();
    model = new();
    set_cur = det_set_default();
    set_slot = det_set_default();
    cycles = 0;
    checks = 0;
    errors = 0;
    k = 0;
    count_base = longint'(rng.next() & 64'hFFFF_FFFF);
    sys_in_reset_raw = 0;
    span_next = 0;
    times_on = 0;
    pri_shift = '0;
    rephases_done = 0;
    episode_tail = 0;
    compare_enable = 1;
    prev_in_reset = 0;
    last_disturb_k = 0;
    inj_taken = 0;
    stop_armed = 0;
    resume_armed = 0;
    resume_edge = -100;
    lost_worst = 0;
    lost_count = 0;
    reload_checks = 0;
    inj_expect = 0;
    inj_valid = 1'b0;
    inj_check = '0;
    inj_above = 1'b0;
    inj_negative = 1'b0;
    fault_rise_count = 0;
    eval_count = 0;
    cfg.active = cfg_of(set_cur);
    cfg.load = 1'b0;
    set_reload = 1'b0;
    reload_pending = 0;
    snap.snap_valid = 1'b0;
    snap.snap = '0;
    snap.act_code = '0;
    snap.ref_gap = 1'b0;
    snap.sys_in_reset = 1'b0;
    snap.sys_faults = '0;
    rst_n = 1'b0;
    $display("detector test %s seed %0d", test_name, seed);

    // The default slow window needs the window field to hold 16
    if ($bits(cfg.active.det_slow_win) < 5) begin
      fail($sformatf(
           "cfg_t.det_slow_win has %0d bits and cannot hold the window exponent 16",
           $bits(
               cfg.active.det_slow_win
           )
           ));
    end

    case (test_name)
      "directed": begin
        test_fraction();
        test_ref_stall();
        test_lost_sys();
        test_span();
        test_reconfig();
        test_fault_and_clear();
        test_injection();
      end
      "targets": target_runs(fast_runs, slow_runs, random_runs, windows);
      "fraction": test_fraction();
      "ref_stall": test_ref_stall();
      "lost_sys": test_lost_sys();
      "span": test_span();
      "reconfig": test_reconfig();
      "fault": test_fault_and_clear();
      "injection": test_injection();
      "reload": test_reload();
      "rephase": test_rephase();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    $display("checks %0d, errors %0d, evaluations %0d, cycles %0d", checks, errors, eval_count,
             cycles);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule

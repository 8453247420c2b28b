// Top-level tests of the output time model

// PRI_INC 3% above the reset value (2.8611 ns)
localparam logic [39:0] CLAMP_PRI_INC = 40'h02_DC71_C71C;

// clk_sys 3% fast on the secondary with an increment that reaches the clamp before the next tick
task automatic test_interp_clamp();
  bit error;
  int latency;
  int clamp_loads_before;
  longint clamped_before;
  longint done_tick;
  logic [31:0] data;
  cfg_write_t writes[$];
  agent.unlock();
  failover_setup(4, 32'h0180);
  dut.u_chk.pri_inc = model.pri_inc();
  u_osc_sys.set_ppm(30000.0);
  measure_failover(4, latency);
  check(latency >= 0 && latency <= 32, $sformatf("failover %0d cycles after irq", latency));
  check(tb_status[0] === 1'b1, "output on the secondary after the failover");

  // Seven cycles of this increment pass 20 ns, so every tick that clk_sys observes eight cycles
  // after the one before is held at its clamp for a cycle.
  // The detector checks confirmed before the switch and stay high, so the design keeps this set.
  // The detector model places those confirmations up to two slots late at 3%, inside this
  // commit's grace period, and would roll it back. The set therefore drops cfg_sensitive from
  // faults 3 to 6, with the same enable, so no confirmation comes of the new words.
  wait_tick_phase(300);
  writes.push_back(cw(A_PRI_INC_LO, CLAMP_PRI_INC[31:0]));
  writes.push_back(cw(A_PRI_INC_HI, 32'(CLAMP_PRI_INC[39:32])));
  for (int fault = 3; fault <= 6; fault++) writes.push_back(cw(A_FAULT_CFG + 12'(4 * fault), 32'h02D));
  commit(writes, error);
  check(!error, "PRI_INC commit accepted");
  wait_commit_done(2, done_tick);
  dut.u_chk.pri_inc = model.pri_inc();
  clamp_loads_before = tsb.interp.clamp_loads;
  clamped_before = tsb.interp.clamped_cycles;
  for (int i = 0; i < 3; i++) begin
    wait_slots(1);
    check(!tb_status[2], "no guard hold while clamped");
  end
  $display("interp clamp: %0d clamped cycles, %0d loads at the held clamp value, %0d exact cycles on the secondary",
           tsb.interp.clamped_cycles - clamped_before, tsb.interp.clamp_loads - clamp_loads_before,
           tsb.interp.exact_cycles);
  check(tsb.interp.clamp_loads - clamp_loads_before >= 100,
        "the interpolator held at its clamp and loaded that value at the next tick");
  rd(A_FAULT_STATUS_LO, data);
  check(!data[12], "monotonic guard fault not raised");
  u_osc_sys.set_ppm(0.0);
endtask

// Wait for a controller state as tb_status shows it, for at most the given number of slots
task automatic wait_fo_state(input fo_state_e state, input int slots, input string what);
  longint limit;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  while (fo_state_of(tb_status) != state && model.tick < limit) @(posedge clk_sys);
  check(fo_state_of(tb_status) == state, what);
endtask

// An access violation, fault 11 with the failover reaction
task automatic access_violation();
  wr(A_LOCK, 32'h0);
  wr_expect(A_GRACE, 32'h5, 1'b1, "locked shadow write");
endtask

// Every move of the failover controller, with clk_sys fault 11 as the failover cause
task automatic test_failover_states();
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  agent.unlock();
  wait_slots(3);
  wait_tick_phase(200);
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 11), 32'h02B));
  writes.push_back(cw(A_FO_CTRL, 32'd2));
  writes.push_back(cw(A_GRACE, 32'd1));
  commit(writes, error);
  check(!error, "fault 11 failover configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
  clear_fault_status();
  dut.u_chk.pri_inc = model.pri_inc();

  // primary, holdover, lockout, then a new fault sends the lockout back to holdover
  access_violation();
  wait_fo_state(FO_HOLDOVER, 1, "holdover after the access violation");
  wait_fo_state(FO_LOCKOUT, 4, "lockout after the re-phase");
  access_violation();
  wait_fo_state(FO_HOLDOVER, 1, "holdover again after a fault in the lockout");
  wait_fo_state(FO_PRIMARY, 12, "failback after the second lockout");

  // a request for the secondary keeps the controller in ready, where a new fault sends it back
  agent.unlock();
  wr(A_CTRL, 32'h2);
  wait_fo_state(FO_READY, 8, "ready on the request for the secondary");
  access_violation();
  wait_fo_state(FO_HOLDOVER, 1, "holdover after a fault in the ready state");
  wait_fo_state(FO_READY, 8, "ready again");
  agent.unlock();
  wr(A_CTRL, 32'h4);
  wait_fo_state(FO_PRIMARY, 2, "failback on the request for the primary");
  wait_slots(1);

  foreach (tsb.transitions[i])
    $display("failover states: %0d moves %s", tsb.transitions[i], transition_name(i));
  foreach (tsb.transitions[i]) check(tsb.transitions[i] > 0, $sformatf("no move %s", transition_name(i)));
endtask

// Step that wraps the interpolator's distance to the clamp, on the secondary
localparam int WRAP_STEP_NS = 240;
localparam int WRAP_RECORD_CYCLES = 160;
localparam int WRAP_HOLD_CYCLES = 3;
localparam logic [95:0] WRAP_RANGE = 96'(1) << 40;

// A step of 240 ns makes sec_next about 260 ns ahead of sec_time at the apply tick. The byte
// distance d is then 4 or 5, below L = 12, so the quick check holds the value from n = 1 to 4.
// The exact distance is kept modulo 256 ns, so the clamp is about 4 ns above the load value, which
// n = 5 reaches, and the value holds there for the rest of the tick. The next load then advances
// by 256 ns plus PRI_INC.
task automatic test_interp_wrap();
  logic [95:0] times[$];
  logic [95:0] increment;
  logic [95:0] low_distance;
  logic [95:0] high_distance;
  logic [95:0] advance;
  logic [31:0] servo_clamp;
  logic [31:0] data;
  int jump_at;
  int hold_at;
  bit disturbed;
  agent.unlock();
  wait_slots(3);
  dut.u_chk.pri_inc = model.pri_inc();
  increment = 96'(model.pri_inc());
  servo_clamp = model.active[cfg_index(A_SERVO_CLAMP)];
  low_distance = 96'({model.active[cfg_index(A_SEC_INC_HI)][7:0], model.active[cfg_index(A_SEC_INC_LO)]}) +
      (96'(WRAP_STEP_NS) << 32) - WRAP_RANGE;
  high_distance = low_distance + 96'(servo_clamp);
  low_distance = low_distance - 96'(servo_clamp);
  wr(A_CTRL, 32'h2);
  wait_sys(40);
  check(tb_status[0], "manual switch to the secondary");

  // the offset of the switch must be gone, so that the output shows the interpolator alone
  fork
    wait (tb_status[3] === 1'b0);
    wait_slots(2);
  join_any
  disable fork;
  check(!tb_status[3], "switch offset decayed");
  wait_ticks(4);

  wr(A_OP_AMOUNT_LO, 32'(WRAP_STEP_NS));
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr(A_OP_CTRL, 32'd1);
  disturbed = 1'b0;
  repeat (WRAP_RECORD_CYCLES) begin
    @(posedge clk_sys);
    times.push_back(tb_time);
    if (tb_status[3] || !tb_valid || !tb_status[0]) disturbed = 1'b1;
  end
  rd(A_OP_STATUS, data);
  check(data[OP_APPLIED] && !data[OP_BUSY], $sformatf("OP_STATUS %h after the step", data));
  check(!disturbed, "output valid on the secondary with no offset around the step");

  // the load after the apply tick
  jump_at = -1;
  for (int i = 1; i < times.size(); i++)
    if (jump_at < 0 && times[i] - times[i-1] > 96'(WRAP_STEP_NS / 2) << 32) jump_at = i;
  check(jump_at > 0, "output stepped on the secondary");
  if (jump_at < 0) return;
  for (int i = (jump_at > 10 ? jump_at - 10 : 1); i <= jump_at; i++)
    $display("interp wrap: cycle %0d advance %.6f ns", i, time_to_ns(times[i] - times[i-1]));
  check(times[jump_at] - times[jump_at-1] == WRAP_RANGE + increment, "the next load advanced by 256 ns plus PRI_INC");

  // the apply tick: held for n = 2 to 4, the wrapped clamp at n = 5, held until the load
  hold_at = -1;
  for (int i = jump_at - 9; i < jump_at - WRAP_HOLD_CYCLES; i++) begin
    bit held;
    if (i < 1) continue;
    held = 1'b1;
    for (int n = 0; n < WRAP_HOLD_CYCLES; n++) if (times[i+n] != times[i+n-1]) held = 1'b0;
    if (held && times[i+WRAP_HOLD_CYCLES] != times[i+WRAP_HOLD_CYCLES-1]) hold_at = i;
  end
  check(hold_at > 0, "the apply tick held its load value for n = 1 to 4");
  if (hold_at < 0) return;
  advance = times[hold_at+WRAP_HOLD_CYCLES] - times[hold_at+WRAP_HOLD_CYCLES-1];
  check(advance >= low_distance && advance <= high_distance && advance < 5 * increment,
        $sformatf("n = 5 reached the clamp at the distance modulo 256 ns, advance %.6f ns", time_to_ns(advance)));
  for (int i = hold_at + WRAP_HOLD_CYCLES + 1; i < jump_at; i++)
    check(times[i] == times[i-1], $sformatf("held at the clamp in recorded cycle %0d", i));
  check(tsb.interp.mismatches == 0, "interpolator readings fit the output");
endtask

// clk_sys stalls of 100 ns to 10 us that end inside a clk_ref reset
localparam real STALL_SHORTEST_NS = 100.0;
localparam real STALL_LONGEST_NS = 10000.0;
localparam int STALL_DRAWS = 8;

// One stall, with the clk_ref reset starting lead_ns before the stall or, for a negative lead,
// inside it, and released tail_ns after clk_sys restarts
task automatic stall_in_ref_reset(input real stall_ns, input real lead_ns, input real tail_ns, input string what);
  bit returned;
  wait (tb_valid === 1'b1);
  wait_ticks(20);
  @(posedge clk_sys);
  tsb.episode_begin(tb_time, crystal_ns());
  @(negedge clk_sys);

  if (lead_ns >= 0.0) begin
    rst_ref_n = 1'b0;
    model.ref_reset_event();
    #(lead_ns * 1ns);
  end
  u_osc_sys.stop();
  model.sys_stop_event();
  slot_disturbed = 1'b1;
  if (lead_ns < 0.0) begin
    #(-lead_ns * 1ns);
    rst_ref_n = 1'b0;
    model.ref_reset_event();
    #((stall_ns + lead_ns) * 1ns);
  end else begin
    #(stall_ns * 1ns);
  end
  u_osc_sys.start();
  model.sys_start_event();
  #(tail_ns * 1ns);
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;

  // the secondary is seeded from the first snapshot after the reset, and any reload follows it
  wait_ticks(100);
  returned = 1'b0;
  fork
    begin
      wait (tb_valid === 1'b1);
      returned = 1'b1;
    end
    wait_ticks(200);
  join_any
  disable fork;
  check(returned, $sformatf("%s: tb_valid back after the clk_ref reset", what));
  wait_ticks(20);
  @(posedge clk_sys);
  void'(tsb.episode_end(tb_time, tb_status, crystal_ns(), what));
endtask

task automatic test_sys_stall_ref_reset();
  real stalls[$];
  reseed_from_plusarg();
  agent.unlock();
  wait_slots(3);
  clear_fault_status();

  // strata of a logarithmic scale, with both ends of the range
  stalls.push_back(STALL_SHORTEST_NS);
  for (int i = 0; i < STALL_DRAWS - 2; i++)
    stalls.push_back(STALL_SHORTEST_NS * (STALL_LONGEST_NS / STALL_SHORTEST_NS) **
                     ((real'(i) + real'($urandom_range(0, 999)) / 1000.0) / real'(STALL_DRAWS - 2)));
  stalls.push_back(STALL_LONGEST_NS);

  // on the primary, the reset starting before the stall or inside it in turn
  foreach (stalls[i]) begin
    real lead_ns;
    real tail_ns;
    string start;
    if (i % 2 == 0) lead_ns = real'($urandom_range(20, 300));
    else lead_ns = -real'($urandom_range(0, int'(stalls[i]) - 20));
    tail_ns = real'($urandom_range(40, 400));
    if (lead_ns >= 0.0) start = $sformatf("reset leading by %.0f ns", lead_ns);
    else start = $sformatf("reset from %.0f ns into it", -lead_ns);
    stall_in_ref_reset(stalls[i], lead_ns, tail_ns,
                       $sformatf("stall %0d of %.0f ns on the primary, %s, released %.0f ns after it", i, stalls[i],
                                 start, tail_ns));
    check(!tb_status[0], "still on the primary");
  end

  // on the secondary, where clk_sys has seen the reset before it stops, so tb_valid is low
  wr(A_CTRL, 32'h2);
  wait_sys(40);
  check(tb_status[0], "manual switch to the secondary");
  wait_slots(1);
  stall_in_ref_reset(2000.0, 200.0, 300.0, "stall of 2000 ns on the secondary, reset leading by 200 ns");
endtask

// Stalls that span a whole number of 1,024 clk_ref cycles, one cycle more or one less, and end
// inside a clk_ref reset. Across the first two the clk_ref cycle count of the tick bridge shows
// no missed edges, so clk_sys learns of such a stall from the silence that clk_ref flagged.
task automatic test_sys_stall_wrap();
  reseed_from_plusarg();
  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  for (int wraps = 1; wraps <= 2; wraps++) begin
    for (int extra = -1; extra <= 1; extra++) begin
      real stall_ns;
      stall_ns = real'(1024 * wraps + extra) * u_osc_ref.current_period_ns();
      stall_in_ref_reset(stall_ns, 200.0, 300.0,
                         $sformatf("stall of %0d clk_ref cycles on the primary, reset leading by 200 ns",
                                   1024 * wraps + extra));
      check(!tb_status[0], "still on the primary");
    end
  end
endtask

// A band of 20 us keeps the lag of the secondary after a clk_ref stall on it, so the failback
// leaves an offset of about the stall's length, which decays for over a millisecond at the reset
// slew rate. A slow window of one slot holds the request for three slot ticks after the stall.
localparam logic [31:0] DECAY_BAND = 32'h4E20_0000;
localparam logic [31:0] DECAY_DET_WIN = 32'h0000_0A0A;
localparam int DECAY_LAG_NS = 1000;
localparam longint DECAY_SLEW_NS = -20;
localparam int DECAY_SYS_STALL_NS = 1000;
localparam int XC_MISSING_PAIR = 1;
localparam int XC_IGNORING = 3;

// The pairs of ticks 16 and 32 after a clk_ref reset are not usable. A read answered before the
// pair of tick 32 can arrive shows pairs being ignored, and one begun after the pair of tick 48
// shows neither that nor a missing pair.
task automatic xc_ignored_after_ref_reset();
  logic [31:0] data;
  bit error;
  longint start_tick;
  int early;
  int late;
  early = 0;
  late = 0;
  ref_reset_pulse(200);
  while (!ref_logic_running || model.tick < 100) begin
    start_tick = ref_logic_running ? model.tick : 0;
    agent.access(A_XC_STATUS, 1'b0, 32'h0, data, error);
    if (error) continue;
    if (model.tick <= 2 * SNAP_TICKS) begin
      early++;
      check(data[XC_IGNORING], $sformatf("XC_STATUS %h by tick %0d after the clk_ref reset", data, model.tick));
    end else if (start_tick >= 4 * SNAP_TICKS) begin
      late++;
      check(!data[XC_IGNORING] && !data[XC_MISSING_PAIR],
            $sformatf("XC_STATUS %h from tick %0d after the clk_ref reset", data, start_tick));
    end
  end
  $display("decay events: %0d reads before the pair of tick 32, %0d after the pair of tick 48", early, late);
  check(early > 0 && late > 0, "XC_STATUS read both while pairs are ignored and after the first usable pair");
endtask

// Failover by a manual switch, a clk_ref stall in the lockout and the failback
task automatic decay_after_lag();
  cfg_write_t writes[$];
  bit error;
  bit reached;
  longint done_tick;
  wait_tick_phase(200);
  writes.push_back(cw(A_FO_CTRL, 32'd1));
  writes.push_back(cw(A_DET_WIN, DECAY_DET_WIN));
  writes.push_back(cw(A_XC_BAND, DECAY_BAND));
  writes.push_back(cw(A_GRACE, 32'd1));
  commit(writes, error);
  check(!error, "decay configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
  clear_fault_status();

  states_switch(1'b1);
  wait_source(SOURCE_LOCKOUT, 3, reached);
  check(reached, $sformatf("lockout after the switch to the secondary, tb_status %h", tb_status));
  states_ref_stop();
  #(DECAY_LAG_NS);
  check(!tb_valid && tb_status[BOTH_BAD], "tb_valid low and both_bad while clk_ref is stopped on the secondary");
  states_ref_start();
  wait_source(SOURCE_READY, 8, reached);
  check(reached, $sformatf("ready after the lockout and the hold, tb_status %h", tb_status));
  states_switch(1'b0);
  wait_source(SOURCE_PRIMARY, 4, reached);
  check(reached, "failback on the request for the primary");
  wait_sys(200);
  check(source_of_status(tb_status) == SOURCE_DECAYING, $sformatf("offset decaying after the failback, tb_status %h",
                                                                 tb_status));
endtask

// A slew that ends inside the decay, placed cycle by cycle by the time model. The decay of this
// negative offset adds the slew step in every cycle, so the default slew of -20 ns cancels it,
// and +slew_ns=20 (top_decay_slew) adds a second step, for which the rate bound allows 2r.
task automatic decay_slew();
  int slews_before;
  longint amount;
  if (!$value$plusargs("slew_ns=%d", amount)) amount = DECAY_SLEW_NS;
  $display("decay slew: %0d ns", amount);
  slews_before = tsb.slews_done;
  agent.unlock();
  wr(A_OP_AMOUNT_LO, amount[31:0]);
  wr(A_OP_AMOUNT_HI, amount[63:32]);
  wr_expect(A_OP_CTRL, 32'(OP_KIND_SLEW), 1'b0, "slew accepted while the offset decays");
  wait_op_idle(2);
  check(tsb.slews_done == slews_before + 1, "the time model absorbed the whole slew");
  check(source_of_status(tb_status) == SOURCE_DECAYING, "offset still decaying after the slew");
endtask

// On the primary a stopped clk_ref changes nothing at the output: tb_valid stays high and the
// offset decays on
task automatic decay_ref_stall();
  logic [31:0] data;
  bit watching;
  int cycles;
  int wrong;
  watching = 1'b1;
  cycles = 0;
  wrong = 0;
  fork
    begin
      states_ref_stop();
      rd(A_SYS_FAULT, data);
      watching = 1'b0;
    end
    while (watching) begin
      @(posedge clk_sys);
      cycles++;
      if (!(tb_valid === 1'b1 && source_of_status(tb_status) == SOURCE_DECAYING)) wrong++;
    end
  join
  check(wrong == 0, $sformatf("tb_valid low or the decay ended in %0d of %0d cycles of the clk_ref stall", wrong,
                              cycles));
  check(data[SF_REF_LOST], $sformatf("SYS_FAULT %h shows clk_ref lost", data));
  states_ref_start();
  check(source_of_status(tb_status) == SOURCE_DECAYING, "offset still decaying after the clk_ref stall");
endtask

// A clk_sys stall on the primary: the missing-pair fault stands until the next snapshot after the
// restart, and the reload of the primary clears the offset before tb_valid returns
task automatic decay_sys_stall();
  logic [31:0] data;
  logic [5:0] status_back;
  bit error;
  bit returned;
  longint next_snapshot;
  longint answer_tick;
  clear_fault_status();
  wait_ticks(40);
  check(source_of_status(tb_status) == SOURCE_DECAYING, "offset decaying before the clk_sys stall");
  u_osc_sys.stop();
  model.sys_stop_event();
  slot_disturbed = 1'b1;
  #(DECAY_SYS_STALL_NS);

  // restart just after tick 1 of 16, so that the next snapshot tick is 15 ticks away
  do begin
    @(posedge clk_ref);
    #2;
  end while (model.tick % SNAP_TICKS != 1);
  next_snapshot = model.tick + SNAP_TICKS - 1;
  u_osc_sys.start();
  model.sys_start_event();
  returned = 1'b0;
  fork
    begin
      agent.access(A_XC_STATUS, 1'b0, 32'h0, data, error, 4'hF, 3'b001, 1'b1);
      answer_tick = model.tick;
    end
    begin
      bit fell;
      int cycles;
      fell = 1'b0;
      cycles = 0;
      while (!returned && cycles < 40 * 8) begin
        @(negedge clk_sys);
        cycles++;
        if (tb_valid !== 1'b1) begin
          fell = 1'b1;
        end else if (fell) begin
          status_back = tb_status;
          returned = 1'b1;
        end
      end
    end
  join
  check(!error && answer_tick < next_snapshot, $sformatf(
        "XC_STATUS read answered by tick %0d after the restart, next snapshot at tick %0d", answer_tick,
        next_snapshot));
  check(data[XC_MISSING_PAIR], $sformatf("XC_STATUS %h after a clk_sys stall of %0d ns", data, DECAY_SYS_STALL_NS));
  check(returned, "tb_valid back after the clk_sys stall");
  check(returned && source_of_status(status_back) == SOURCE_PRIMARY,
        $sformatf("tb_status %h when tb_valid returned, offset cleared by the reload", status_back));

  wait_ticks(3 * SNAP_TICKS);
  rd(A_XC_STATUS, data);
  check(!data[XC_MISSING_PAIR], $sformatf("XC_STATUS %h three snapshots after the restart", data));
  rd(A_FAULT_STATUS_LO, data);
  check(data[0] && data[7], $sformatf("FAULT_STATUS_LO %h shows lost clk_sys and the missing pair", data));
  check(source_of_status(tb_status) == SOURCE_PRIMARY, $sformatf("on the primary without offset, tb_status %h",
                                                                 tb_status));
endtask

// Events while the output offset decays after a failback, and the cross-check status across a
// clk_sys stall and after a clk_ref reset
task automatic test_cov_decay();
  reseed_from_plusarg();
  decay_after_lag();
  decay_slew();
  decay_ref_stall();
  decay_sys_stall();
  wait_slots(1);
  xc_ignored_after_ref_reset();
  wait_slots(1);
  check(tsb.slew_in_decay_checks > 0, "a rate interval with the slew inside the decay was judged");
endtask

// Primary time after a clk_sys stall at a random phase and length, against its time before the
// stall plus the time elapsed. The gap runs from the last clk_sys edge before the stop to the
// first one after it. clk_ref sends sys_reload only after two still samples of the activity code,
// which take three clk_ref edges inside the gap, so it always does for a gap over 3 clk_ref cycles
// and never for one under 2. A declared stall reloads the primary from the secondary, which ran on, so the
// primary advances by the elapsed time less its lead over the secondary. A stall that is not
// declared only stops the primary, which then advances PRI_INC per clk_sys edge. The lead is
// taken by the bench from the secondary time of the last tick and the time since its edge.
localparam int SSL_ROUNDS = 48;
localparam real SSL_DECLARED_NS = 60.0;
localparam real SSL_UNDECLARED_NS = 40.0;

task automatic test_sys_stall_land();
  int sys_edges;
  realtime last_rise;
  realtime last_tick;
  int reloaded;
  int stopped;
  real worst_ns;
  reseed_from_plusarg();
  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  reloaded = 0;
  stopped = 0;
  worst_ns = 0.0;
  fork
    forever begin
      @(posedge clk_sys);
      sys_edges++;
      last_rise = $realtime;
    end
    forever begin
      @(posedge clk_ref);
      last_tick = $realtime;
    end
  join_none

  // strata from a few clk_sys cycles to many ticks
  for (int round = 0; round < SSL_ROUNDS; round++) begin
    string what;
    real stall_ns;
    real lead_ns;
    real inc_ns;
    real gap_ns;
    real seen_ns;
    real reload_ns;
    real run_ns;
    realtime stop_time;
    realtime stop_edge;
    logic [95:0] time_before;
    int edges_before;
    bit reload_fits;
    bit run_fits;
    case (round % 4)
      0: stall_ns = real'($urandom_range(5_000, 55_000)) / 1000.0;
      1: stall_ns = real'($urandom_range(55_000, 100_000)) / 1000.0;
      2: stall_ns = real'($urandom_range(100_000, 400_000)) / 1000.0;
      default: stall_ns = real'($urandom_range(400_000, 3_000_000)) / 1000.0;
    endcase
    wait_ticks($urandom_range(60, 120));
    inc_ns = ns_of(96'(model.pri_inc()));
    #(real'($urandom_range(0, 19_999)) / 1000.0);
    @(negedge clk_sys);
    time_before = dut.u_primary.time_out;
    lead_ns = (ns_of(time_before) - ns_of(dut.u_secondary.sec_time)) - ($realtime - last_tick);
    edges_before = sys_edges;
    stop_time = $realtime;
    stop_edge = last_rise;
    u_osc_sys.stop();
    model.sys_stop_event();
    #(stall_ns);
    u_osc_sys.start();
    model.sys_start_event();
    @(posedge clk_sys);
    gap_ns = last_rise - stop_edge;
    wait_ticks(20);
    wait (dut.u_primary.time_valid === 1'b1);
    @(negedge clk_sys);

    // A load lands within half a clk_sys period of the true time. The primary is sampled half a
    // period after its edge, which adds up to one period more.
    seen_ns = ns_of(dut.u_primary.time_out - time_before);
    reload_ns = ($realtime - stop_time) - lead_ns;
    run_ns = real'(sys_edges - edges_before) * inc_ns;
    reload_fits = seen_ns - reload_ns <= 1.5 * inc_ns && reload_ns - seen_ns <= 1.5 * inc_ns;
    run_fits = seen_ns - run_ns <= 0.001 && run_ns - seen_ns <= 0.001;
    what = $sformatf("round %0d, gap %.3f ns", round, gap_ns);
    $display("sys stall land: %s, advanced %.3f ns, %.3f ns from the reload, %.3f ns from the stop", what, seen_ns,
             seen_ns - reload_ns, seen_ns - run_ns);
    if (gap_ns > SSL_DECLARED_NS) begin
      check(reload_fits, $sformatf("%s: reloaded, %.3f ns from the true time", what, seen_ns - reload_ns));
    end else if (gap_ns < SSL_UNDECLARED_NS) begin
      check(run_fits, $sformatf("%s: not reloaded, %.3f ns from PRI_INC per edge", what, seen_ns - run_ns));
    end else begin
      check(reload_fits || run_fits, $sformatf("%s: neither reloaded nor stopped", what));
    end
    if (reload_fits && !run_fits) begin
      reloaded++;
      if ((seen_ns - reload_ns) > worst_ns || (reload_ns - seen_ns) > worst_ns)
        worst_ns = (seen_ns > reload_ns) ? seen_ns - reload_ns : reload_ns - seen_ns;
    end
    if (run_fits) stopped++;
  end
  $display("sys stall land: %0d reloads, worst %.3f ns from the true time, %0d stalls not declared", reloaded,
           worst_ns, stopped);
  check(reloaded >= SSL_ROUNDS / 2 && stopped >= SSL_ROUNDS / 8, "both kinds of stall seen");
endtask

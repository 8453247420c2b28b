// Top-level tests on constrained-random transactions, included in tb_top

// The simulator seeds its random streams from its own option, not from +seed, so the tests of
// this file reseed their process from +seed before they create any transaction.
task automatic reseed_from_plusarg();
  process::self().srandom(seed);
endtask

task automatic apply_clocks(wtb_osc_scenario clocks);
  u_osc_sys.set_ppm(clocks.sys_ppm());
  u_osc_ref.set_ppm(clocks.ref_ppm());
  if (clocks.kind == OSC_RAMP) u_osc_sys.set_ramp(clocks.ramp_ppm_per_us());
  u_osc_sys.set_jitter_rms(real'(clocks.sys_jitter_rms_ps));
  u_osc_ref.set_jitter_bound(real'(clocks.ref_jitter_bound_ps));
  $display("clocks: %s", clocks.describe());
endtask

task automatic write_set(wtb_cfg_set set);
  set_word_t words[$];
  set.pack(words);
  agent.unlock();
  foreach (words[i]) wr(words[i].address, words[i].value);
endtask

// Commit write away from a slot boundary, where the model cannot place the load
task automatic commit_mid_slot(output bit error);
  do wait_ticks(1); while (model.tick % SLOT_TICKS < 8 || model.tick % SLOT_TICKS > 1000);
  agent.write_err(A_CTRL, 32'h1, error);
endtask

function automatic int log_count_of(int fault);
  int count;
  count = 0;
  foreach (log_read[i]) if (log_read[i].vector[fault]) count++;
  return count;
endfunction

// Sets too tight for the clocks in force, mixed with good sets, under traffic. The model
// predicts every rollback from the confirmations it computes and from the reaction pins.
typedef enum {
  ROLL_BAND,
  ROLL_SLOW,
  ROLL_FAST,
  ROLL_PHASE,
  ROLL_SERVO
} roll_cause_e;

// Turn a nominal set into one that a sensitive fault rolls back. The detector causes move
// DET_EXPECT by a few counts a slot, little enough that the slot windows of the good set
// never reach their thresholds once it is back.
function automatic void make_too_tight(wtb_cfg_set set, roll_cause_e cause);
  case (cause)
    ROLL_FAST: begin
      set.det_expect = set.det_expect + (32'd8 << 16);
      set.fast_window = 5'd10;
      set.fast_on = 16'd4;
      set.fast_off = 16'd2;
      set.fast_n = 4'd1;
      set.fast_m = 4'd1;
      set.grace = 16'(2 + $urandom_range(0, 2));
    end
    ROLL_PHASE: begin
      set.det_expect = set.det_expect + (32'd8 << 16);
      set.phase_leak = 16'h0;
      set.phase_on = 16'd12;
      set.phase_off = 16'd4;
      set.fast_on = 16'd400;
      set.phase_n = 4'd1;
      set.phase_m = 4'd1;
      set.grace = 16'(3 + $urandom_range(0, 1));
    end
    ROLL_SERVO: begin
      set.clamp = 32'(1000 + $urandom_range(0, 9000));
      set.grace = 16'(1 + $urandom_range(0, 3));
    end
    default: ;
  endcase
endfunction

// Every word of the active and LKG sets through the scoreboard, and the words of a set the
// test recorded itself against the active set
task automatic read_sets(set_word_t expected_active[$], string what);
  logic [31:0] data;
  read_set_words(ACTIVE_OFFSET);
  read_set_words(LKG_OFFSET);
  foreach (expected_active[i]) begin
    rd(expected_active[i].address + ACTIVE_OFFSET, data);
    check(data == expected_active[i].value, $sformatf("%s: active 0x%03h = %h, expected %h", what,
                                                      expected_active[i].address, data,
                                                      expected_active[i].value));
  end
endtask

task automatic test_rollback();
  wtb_cfg_set set;
  wtb_osc_scenario clocks;
  logic [31:0] data;
  logic [11:0] reads[$];
  set_word_t good_words[$];
  int commits;
  int sensitive_count;
  int good_count;
  int rolled_back;
  int least_margin_ticks;
  int predicted_before[3];
  int cause_counts[roll_cause_e];
  int first_cause;
  bit error;
  longint done_tick;
  reseed_from_plusarg();
  if (!$value$plusargs("commits=%d", commits)) commits = 16;
  reads = '{A_ID, A_TIME_LO, A_OUT_STATUS, A_OP_STATUS, A_FAULT_STATUS_LO, A_SERVO_STATUS, A_XC_OFFSET_LO,
            A_DET_SLOW_VAL, A_XC_STATUS, A_REF_SCRATCH, A_GRACE + ACTIVE_OFFSET, A_XC_BAND + LKG_OFFSET};

  clocks = new();
  check(clocks.randomize() with {
    kind == OSC_WITHIN;
    sys_offset - ref_offset inside {[600 : 900], [-900 : -600]};
  }, "clock scenario randomized");
  apply_clocks(clocks);

  // detector and band faults raise irq and roll back, but do not fail the output over
  agent.unlock();
  wait_slots(2);
  wait_tick_phase(100);
  begin
    cfg_write_t writes[$];
    for (int f = 3; f <= 6; f++) writes.push_back(cw(A_FAULT_CFG + 12'(4 * f), 32'h10B));
    writes.push_back(cw(A_GRACE, 32'd1));
    commit(writes, error);
    check(!error, "setup commit accepted");
    wait_commit_done(2, done_tick);
  end
  wait_slots(2);
  clear_fault_status();
  drain_log();
  log_read.delete();
  for (int i = 0; i < 3; i++) predicted_before[i] = model.det.confirmations[i];
  // of the faults the model does not compute, only the band and servo saturation may confirm
  model.told_causes = (64'h1 << 6) | (64'h1 << 8);
  dut.u_chk.pri_inc = model.pri_inc();
  dut.u_chk.exact_rate = 1'b1;
  agent.driver.max_gap = 6;

  set = new();
  sensitive_count = 0;
  good_count = 0;
  rolled_back = 0;
  least_margin_ticks = 1 << 30;
  for (int n = 0; n < commits; n++) begin
    set_word_t words[$];
    longint boundary;
    longint grace_end;
    longint seen_tick;
    int slow_level;
    int requests_before;
    int rollbacks_before;
    bit sensitive;
    roll_cause_e cause;
    // A good set with M up to 8 would still count the overs of a too-tight set before it, so
    // those must have left the newest 8 evaluations first
    for (int slot = 0; slot < 10 && model.det.over_within(8); slot++) wait_slots(1);
    check(!model.det.over_within(8), $sformatf("commit %0d: no over evaluation left in the detector histories", n));
    slow_level = model.det.window_value(16);
    if (slow_level < 0) slow_level = -slow_level;
    set.slow_level = slow_level;
    // the kind and cause are drawn here, because the solver does not spread a dist evenly
    sensitive = ($urandom_range(0, 1) == 1);
    // the causes in turn, from a random first one
    if (n == 0) first_cause = $urandom_range(0, 4);
    cause = roll_cause_e'((first_cause + sensitive_count) % 5);
    // a slow fault still set from an earlier set would hide the confirmation
    if (cause == ROLL_SLOW && (slow_level < 12 || model.det.slow_fault)) cause = ROLL_BAND;
    if (!sensitive) begin
      check(set.randomize() with { kind == SET_NOMINAL; }, "set randomized");
    end else if (cause inside {ROLL_BAND, ROLL_SLOW}) begin
      cfg_cause_e set_cause;
      set_cause = (cause == ROLL_SLOW) ? CAUSE_SLOW : CAUSE_BAND;
      check(set.randomize() with { kind == SET_SENSITIVE; cause == set_cause; }, "set randomized");
    end else begin
      check(set.randomize() with { kind == SET_NOMINAL; }, "set randomized");
      make_too_tight(set, cause);
    end
    if (sensitive) cause_counts[cause]++;
    $display("rollback: commit %0d, slow window %0d counts, %s: %s", n, slow_level,
             sensitive ? cause.name() : "good", set.describe());
    // no reaction pin may be high, or the model cannot see the next rise
    check(irq === 1'b0, "irq low before the commit");
    write_set(set);
    set.pack(words);
    repeat ($urandom_range(0, 4)) rd(reads[$urandom_range(0, reads.size() - 1)], data);
    requests_before = model.rollback_requests;
    rollbacks_before = model.rollbacks;
    commit_mid_slot(error);
    check(!error, $sformatf("commit %0d accepted", n));
    boundary = model.commit_boundary;
    grace_end = boundary + longint'(SLOT_TICKS) * longint'(set.grace);
    wait_commit_done(3, done_tick);

    // traffic and STATUS polls until the rollback or past the end of the grace period
    seen_tick = -1;
    while (model.tick <= grace_end + 12) begin
      rd(A_STATUS, data);
      if (data[3:0] == 4'(CS_ROLLED_BACK) && seen_tick < 0) seen_tick = model.tick;
      if (seen_tick >= 0 && model.tick > seen_tick + 12) break;
      if ($urandom_range(0, 3) == 0) rd(reads[$urandom_range(0, reads.size() - 1)], data);
      wait_ticks(2);
    end
    check(model.rollbacks - rollbacks_before == ((seen_tick >= 0) ? 1 : 0),
          $sformatf("commit %0d: model rollbacks %0d, design %0d", n, model.rollbacks - rollbacks_before,
                    (seen_tick >= 0) ? 1 : 0));

    if (sensitive) begin
      longint position;
      sensitive_count++;
      check(seen_tick >= 0, $sformatf("commit %0d (%s) rolled back within its grace period of %0d slots", n,
                                      cause.name(), set.grace));
      if (seen_tick >= 0) begin
        rolled_back++;
        position = (seen_tick - boundary) % SLOT_TICKS;
        $display("rollback: commit %0d rolled back %0d ticks after its load, requested at %0d, grace period ends %0d ticks after it",
                 n, seen_tick - boundary, model.rollback_request_tick - boundary, grace_end - boundary);
        check(position <= 8, $sformatf("rollback seen %0d ticks after a slot boundary", position));
        check(seen_tick <= grace_end + 8, "rollback load at or before the end of the grace period");
        if (grace_end + 8 - seen_tick < least_margin_ticks) least_margin_ticks = int'(grace_end + 8 - seen_tick);
      end
      rd(A_SYS_FAULT, data);
      wr(A_SYS_FAULT, 32'h1 << SF_ROLLBACK);
      // the servo needs a few slots to take the phase back after its clamp
      if (cause == ROLL_SERVO) wait_slots(6);
    end else begin
      good_count++;
      check(seen_tick < 0, $sformatf("good commit %0d not rolled back", n));
      good_words = words;
      // past the LKG update
      while (model.tick <= grace_end + 16) wait_ticks(1);
    end

    // the active set is the last good one, and the LKG set holds it after the clean grace period
    read_sets(good_words, $sformatf("commit %0d", n));

    // a slot for the fault levels to settle, then every logged fault against the expectation
    wait_slots(2);
    agent.unlock();
    drain_log();
    for (int f = 0; f < 64; f++) begin
      int logged;
      int expected;
      logged = log_count_of(f);
      expected = 0;
      if (f >= 3 && f <= 5) expected = model.det.confirmations[f - 3] - predicted_before[f - 3];
      if (f == FAULT_ROLLBACK) expected = model.rollback_requests - requests_before;
      if ((f == 6 && sensitive && cause == ROLL_BAND) || (f == 8 && sensitive && cause == ROLL_SERVO)) begin
        check(logged >= 1, $sformatf("commit %0d: fault %0d logged", n, f));
      end else begin
        check(logged == expected, $sformatf("commit %0d: fault %0d logged %0d times, expected %0d", n, f, logged,
                                            expected));
      end
    end
    if (sensitive && cause == ROLL_SLOW)
      check(model.det.confirmations[1] - predicted_before[1] == 1,
            $sformatf("commit %0d: model confirms the slow check once", n));
    for (int i = 0; i < 3; i++) predicted_before[i] = model.det.confirmations[i];
    log_read.delete();
    agent.unlock();
    clear_fault_status();
    // a fault level still high keeps its status bit and irq
    while (irq !== 1'b0) begin
      wait_slots(1);
      agent.unlock();
      clear_fault_status();
    end
  end
  foreach (cause_counts[cause]) $display("rollback: %0d sets too tight by %s", cause_counts[cause], cause.name());
  $display("rollback: %0d commits, %0d too tight and %0d rolled back, %0d good and none rolled back",
           commits, sensitive_count, rolled_back, good_count);
  $display("rollback: least margin %0d ticks before the end of a grace period", least_margin_ticks);
  $display("rollback: %0d pin rises without a cause, %0d with causes of both kinds", model.unexplained_rises,
           model.ambiguous_rises);
  check(model.ambiguous_rises == 0, "every rise of a reaction pin attributed");
  check(sensitive_count > 0 && good_count > 0, "both kinds of set committed");
  check(dut.u_chk.switch_count == 0 && tb_status[0] === 1'b0, "output stays on the primary");
endtask

// Servo at the top level: constant offset between the oscillators, jitter on both
task automatic test_servo_phase();
  wtb_osc_scenario clocks;
  wtb_servo_model exact;
  real integrator;
  real kp;
  real ki;
  real worst_lsb;
  real phase_ns;
  int difference_ppm;
  int updates;
  int slots;
  logic [31:0] data;
  reseed_from_plusarg();
  if (!$value$plusargs("ppm=%d", difference_ppm)) difference_ppm = 50;
  if (!$value$plusargs("slots=%d", slots)) slots = 72;
  clocks = new();
  clocks.fixed_difference = 10 * difference_ppm;
  check(clocks.randomize() with {
    kind == OSC_WITHIN;
    sys_jitter_rms_ps >= 5;
    ref_jitter_bound_ps >= 20;
  }, "clock scenario randomized");
  apply_clocks(clocks);
  // reset gains, Kp 16,384 / 2^10 and Ki 16,384 / 2^14
  kp = 16.0;
  ki = 1.0;
  integrator = 0.0;
  worst_lsb = 0.0;
  updates = 0;
  check(model.tick < SLOT_TICKS - 4, "the loop is followed from its first update");
  exact = new();
  for (int slot = 1; slot <= slots; slot++) begin
    logic [31:0] low;
    longint offset;
    int arrival;
    longint servo_error;
    int trim;
    real model_trim;
    read_boundary_offset(slot, offset, arrival);
    servo_error = offset;
    if (servo_error > 64'sd2147483647) servo_error = 64'sd2147483647;
    if (servo_error < -64'sd2147483648) servo_error = -64'sd2147483648;
    phase_ns = real'(offset) / 65536.0;
    wait_tick_phase(48);
    rd(A_SERVO_STATUS, data);
    rd(A_SERVO_TRIM_ACT, low);
    trim = int'(low);
    if (data[6]) begin
      exact.update(servo_error, model.active[cfg_index(A_SERVO_KP)], model.active[cfg_index(A_SERVO_KI)],
                   model.active[cfg_index(A_SERVO_CLAMP)]);
      check(longint'(trim) == exact.trim, $sformatf("slot %0d: trim %0d, exact model %0d", slot, trim, exact.trim));
      updates++;
      model_trim = kp * real'(servo_error) + integrator;
      integrator = integrator + ki * real'(servo_error);
      if (model_trim - real'(trim) > worst_lsb) worst_lsb = model_trim - real'(trim);
      if (real'(trim) - model_trim > worst_lsb) worst_lsb = real'(trim) - model_trim;
      check(model_trim - real'(trim) <= 2.0 && real'(trim) - model_trim <= 2.0,
            $sformatf("slot %0d: trim %0d, real-valued model %.3f", slot, trim, model_trim));
    end
    if (slot <= 3 || slot % 8 == 0)
      $display("servo: slot %0d offset %.3f ns trim %0d (%.3f ppm) status %h", slot, phase_ns, trim,
               real'(trim) / (20.0 * 4294967296.0) * 1.0e6, data);
    if (slot == 65) begin
      $display("servo: phase %.3f ns after 64 windows at %0d ppm (requirement 20 ns)", phase_ns, difference_ppm);
      check(phase_ns <= 20.0 && phase_ns >= -20.0, $sformatf("phase %.3f ns after 64 windows", phase_ns));
    end
  end
  $display("servo: %0d updates in %0d slots, trim at most %.3f LSB from the real-valued model (requirement 2 LSB)",
           updates, slots, worst_lsb);
  check(updates >= slots - 2, "the loop updated in every slot but the first");
endtask

// Failover latency and discontinuity at a random onset after 64 disciplined slots. The onset
// falls at a random tick of the slot and a random phase within that tick. The deviation is
// either 0.5% to 3%, which the fast check confirms, or 300 to 1,000 ppm, which only the slow
// check confirms, and clk_sys runs fast or slow. Run over many seeds by make top-failover-seeds.
task automatic test_failover_onset();
  wtb_osc_scenario clocks;
  wtb_osc_scenario fault;
  logic [31:0] data;
  int latency;
  int onset_position;
  int timeout_slots;
  bit large_deviation;
  bit sys_fast;
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  reseed_from_plusarg();
  clocks = new();
  check(clocks.randomize() with { kind == OSC_WITHIN; sys_offset - ref_offset inside {[-800 : 800]}; },
        "clock scenario randomized");

  // The solver favours one sign, so the kind and the sign are drawn here
  large_deviation = 1'($urandom_range(0, 1));
  sys_fast = 1'($urandom_range(0, 1));
  fault = new();
  check(fault.randomize() with {
    kind == OSC_BEYOND;
    ref_offset == clocks.ref_offset;
    if (large_deviation && sys_fast) sys_offset - ref_offset inside {[50000 : 300000]};
    if (large_deviation && !sys_fast) sys_offset - ref_offset inside {[-300000 : -50000]};
    if (!large_deviation && sys_fast) sys_offset - ref_offset inside {[3000 : 10000]};
    if (!large_deviation && !sys_fast) sys_offset - ref_offset inside {[-10000 : -3000]};
  }, "fault scenario randomized");
  onset_position = $urandom_range(0, SLOT_TICKS - 1);
  // two fast windows, or two slow windows of 64 slots each, and a little margin
  timeout_slots = large_deviation ? 12 : 132;
  apply_clocks(clocks);
  agent.unlock();
  wait_slots(1);
  wait_tick_phase(200);
  // servo saturation keeps its log entry but drops its irq, so irq marks the failover confirmation
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
  writes.push_back(cw(A_GRACE, 32'd1));
  commit(writes, error);
  check(!error, "configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(64);
  rd(A_SERVO_STATUS, data);
  check(data[2] && !data[0], $sformatf("servo drives the trim and is not in holdover, SERVO_STATUS %h", data));
  clear_fault_status();
  wait_ticks(20);
  check(!irq, "irq low before the deviation");
  dut.u_chk.pri_inc = model.pri_inc();
  wait_tick_phase(onset_position);
  #(real'(fault.stop_phase_ps) / 1000.0);
  $display("onset: %s, clk_sys %s to %.1f ppm at slot position %0d plus %0d ps",
           large_deviation ? "0.5% or more" : "300 ppm or more", sys_fast ? "fast" : "slow", fault.sys_ppm(),
           onset_position, fault.stop_phase_ps);
  u_osc_sys.set_ppm(fault.sys_ppm());
  measure_failover(timeout_slots, latency);
  $display("TARGET failover_cycles %0d limit 32", latency);
  $display("TARGET discontinuity_ns %.3f limit 40", dut.u_chk.last_discontinuity_ns);
  check(latency >= 0 && latency <= 32, $sformatf("failover %0d cycles after irq", latency));
  check(dut.u_chk.switch_count == 1, $sformatf("%0d switches", dut.u_chk.switch_count));
  u_osc_sys.set_ppm(clocks.sys_ppm());
endtask

// Commit validation with random sets: invalid ones by each rule and valid ones near the ends of
// every range. The faults that an edge set raises are disabled first, because such a set may run
// the primary 3% off nominal or expect 6,000 counts a slot. For the same reason the bound of the
// output against crystal time is not checked in this test.
task automatic test_commit_rules();
  wtb_cfg_set set;
  logic [31:0] data;
  int sets;
  int refused[commit_status_e];
  commit_status_e rules[$];
  int edges;
  bit error;
  longint done_tick;
  reseed_from_plusarg();
  if (!$value$plusargs("sets=%d", sets)) sets = 40;
  agent.unlock();
  wait_slots(2);
  wait_tick_phase(100);
  begin
    cfg_write_t writes[$];
    for (int f = 3; f <= 8; f++) writes.push_back(cw(A_FAULT_CFG + 12'(4 * f), 32'h004));
    for (int f = 12; f <= 13; f++) writes.push_back(cw(A_FAULT_CFG + 12'(4 * f), 32'h004));
    commit(writes, error);
    check(!error, "setup commit accepted");
    wait_commit_done(2, done_tick);
  end
  set = new();
  set.fresh_checked = EN_FRESH;
  edges = 0;
  rules = '{CS_BAD_INC, CS_BAD_WINDOW, CS_BAD_THRESH, CS_BAD_NOFM, CS_BAD_SLEW, CS_BAD_LOST, CS_BAD_SERVO};
  if (EN_FRESH) rules.push_back(CS_BAD_FRESH);
  // every fourth set is an edge set, and the invalid ones take the rules in turn
  for (int n = 0; n < sets; n++) begin
    commit_status_e code;
    commit_status_e broken;
    cfg_kind_e set_kind;
    set_kind = (n % 4 == 3) ? SET_EDGE : SET_INVALID;
    broken = (set_kind == SET_EDGE) ? CS_OK : rules[(n - n / 4) % rules.size()];
    check(set.randomize() with { kind == set_kind; rule == broken; }, "set randomized");
    $display("commit rules: set %0d: %s", n, set.describe());
    write_set(set);
    code = model.validate(model.shadow);
    check(code == set.rule, $sformatf("model finds rule %s, the set was drawn to break %s", code.name(),
                                      set.rule.name()));
    commit_mid_slot(error);
    rd(A_STATUS, data);
    if (set.kind == SET_INVALID) begin
      refused[set.rule]++;
      check(error, $sformatf("set %0d refused", n));
      check(data[3:0] == 4'(set.rule), $sformatf("commit_status %0d, expected %0d", data[3:0], set.rule));
      rd(A_SYS_FAULT, data);
      check(data[SF_COMMIT_REFUSED], "SYS_FAULT commit refused");
      wr(A_SYS_FAULT, 32'h1 << SF_COMMIT_REFUSED);
      // the freshness words go back to their reset values
      if (set.rule == CS_BAD_FRESH) begin
        agent.unlock();
        wr(A_FRESH + 12'(12 * set.fresh_channel), 32'h0);
        wr(A_FRESH + 12'(12 * set.fresh_channel) + 12'd4, 32'hFFFF_FFFF);
        wr(A_FRESH + 12'(12 * set.fresh_channel) + 12'd8, 32'h0000_0400);
      end
    end else begin
      set_word_t words[$];
      edges++;
      check(!error, $sformatf("edge set %0d accepted", n));
      wait_commit_done(3, done_tick);
      // every word of the active set against the model, a few against the set itself
      set.pack(words);
      read_set_words(ACTIVE_OFFSET);
      read_set_words(LKG_OFFSET);
      rd(A_PRI_INC_LO + ACTIVE_OFFSET, data);
      check(data == set.pri_inc[31:0], $sformatf("active PRI_INC_LO %h", data));
      rd(A_XC_BAND + ACTIVE_OFFSET, data);
      check(data == set.xc_band, $sformatf("active XC_BAND %h", data));
      rd(A_DET_NOFM + ACTIVE_OFFSET, data);
      check(data[23:0] == {set.phase_m, set.phase_n, set.slow_m, set.slow_n, set.fast_m, set.fast_n},
            $sformatf("active DET_NOFM %h", data));
    end
  end
  foreach (refused[rule]) $display("commit rules: %0d sets refused with %s", refused[rule], rule.name());
  $display("commit rules: %0d edge sets accepted", edges);
  check(refused.size() == rules.size(), $sformatf("%0d of %0d rules broken", refused.size(), rules.size()));
endtask

// fault_in inputs of the mix, their configuration words and the reactions the checker expects
int          mix_inputs[$];
logic [31:0] mix_words[int];

task automatic mix_configure_faults();
  cfg_write_t writes[$];
  bit error;
  longint done_tick;
  dut.u_chk.reaction_enable = 1'b0;
  dut.u_chk.react_irq_mask = '0;
  dut.u_chk.react_nmi_mask = '0;
  dut.u_chk.react_reset_mask = '0;
  dut.u_chk.react_safe_mask = '0;
  foreach (mix_inputs[i]) writes.push_back(cw(A_FAULT_CFG + 12'(4 * (32 + mix_inputs[i])), mix_words[mix_inputs[i]]));
  wait_tick_phase(100);
  commit(writes, error);
  check(!error, "fault_in configuration accepted");
  wait_commit_done(2, done_tick);
  foreach (mix_inputs[i]) begin
    logic [31:0] word;
    word = mix_words[mix_inputs[i]];
    dut.u_chk.react_irq_mask[mix_inputs[i]] = word[0] & word[3];
    dut.u_chk.react_nmi_mask[mix_inputs[i]] = word[0] & word[4];
    dut.u_chk.react_reset_mask[mix_inputs[i]] = word[0] & word[6];
    dut.u_chk.react_safe_mask[mix_inputs[i]] = word[0] & word[7];
  end
  dut.u_chk.reaction_enable = 1'b1;
endtask

// One bus owner at a time: the traffic of a slot and the accesses of its event
bit mix_bus_taken = 1'b0;

task automatic mix_bus_get();
  forever begin
    wait (!mix_bus_taken);
    if (!mix_bus_taken) break;
  end
  mix_bus_taken = 1'b1;
endtask

task automatic mix_bus_put();
  mix_bus_taken = 1'b0;
endtask

task automatic mix_traffic(wtb_apb_burst burst);
  logic [31:0] data;
  bit error;
  foreach (burst.items[i]) begin
    wait_sys(burst.items[i].gap);
    mix_bus_get();
    if (burst.items[i].unlock) agent.unlock();
    agent.access(burst.items[i].address, burst.items[i].write, burst.items[i].wdata, data, error,
                 burst.items[i].strobe, burst.items[i].prot, 1'b1);
    mix_bus_put();
  end
endtask

// Reset of one domain while the traffic runs. Transfers caught in a clk_sys reset wait for its
// end, and ref-window accesses in a clk_ref reset end with an error.
task automatic mix_reset_in_traffic(wtb_reset_event event_item);
  #(event_item.delay_ns);
  dut.u_chk.reaction_enable = 1'b0;
  if (event_item.sys_domain) begin
    rst_sys_n = 1'b0;
    model.sys_reset_event();
    slot_disturbed = 1'b1;
    #(event_item.length_ns);
    @(negedge clk_sys);
    rst_sys_n = 1'b1;
  end else begin
    rst_ref_n = 1'b0;
    model.ref_reset_event();
    #(event_item.length_ns);
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    model.ref_release_event();
    slots_since_reset = 0;
    have_boundary = 1'b0;
  end
endtask

// The same reset again with the bus otherwise idle, and an access right after it
task automatic mix_reset_then_access(wtb_reset_event event_item, output int first_cycle_accesses);
  logic [31:0] data;
  bit error;
  bit ready_first;
  int waits;
  first_cycle_accesses = 0;
  if (event_item.sys_domain) begin
    wait_ticks(30);
    @(negedge clk_ref);
    rst_sys_n = 1'b0;
    model.sys_reset_event();
    slot_disturbed = 1'b1;
    #(event_item.length_ns);
    @(negedge clk_sys);
    rst_sys_n = 1'b1;
    first_cycle_access(A_SYS_IRQ_EN, data, error, ready_first, event_item.access_edge, waits);
    check(!error && data == SYS_IRQ_EN_RESET, $sformatf("SYS_IRQ_EN %h after the clk_sys reset", data));
    if (event_item.access_edge == 3) begin
      first_cycle_accesses++;
      check(ready_first, "no wait state for a setup phase in the first cycle after the clk_sys reset");
    end
    wait (tb_valid === 1'b1);
    // the configuration sets are back at reset, so the fault_in words are committed again
    agent.unlock();
    mix_configure_faults();
  end else begin
    wait_ticks(30);
    @(negedge clk_ref);
    rst_ref_n = 1'b0;
    model.ref_reset_event();
    #(event_item.length_ns);
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    model.ref_release_event();
    slots_since_reset = 0;
    have_boundary = 1'b0;
    // a ref-window access right after the release ends with an error or the reset value
    rd(A_REF_SCRATCH, data);
    first_cycle_accesses++;
    wait_ticks(30);
    rd(A_REF_SCRATCH, data);
    check(data == 32'h0, "REF_SCRATCH reset by the clk_ref reset");
    // clk_ref takes the active set, and so the fault_in words, at its first slot boundary
    wait_slots(2);
    dut.u_chk.reaction_enable = 1'b1;
  end
endtask

// A clock stopped at a random phase of both clocks and restarted while the traffic runs
task automatic mix_clock_stop(wtb_osc_scenario stop_item);
  wait_ticks(int'(stop_item.stop_phase_ps % 200));
  #(real'(stop_item.stop_phase_ps) / 1000.0);
  dut.u_chk.reaction_enable = 1'b0;
  slot_disturbed = 1'b1;
  if (stop_item.stop_sys) begin
    u_osc_sys.stop();
    #(stop_item.stop_ns);
    u_osc_sys.start();
  end else begin
    u_osc_ref.stop();
    model.ref_stop_event();
    model.ref_state_unknown($realtime + real'(stop_item.stop_ns) + 2000.0);
    // declared lost within LOST_REF + 4 clk_sys cycles of the last edge
    #100;
    model.ref_declared_event();
    #(stop_item.stop_ns - 100);
    u_osc_ref.start();
    model.ref_start_event();
  end
  wait_slots(1);
  slot_disturbed = 1'b1;
  wait_slots(2);
  dut.u_chk.reaction_enable = 1'b1;
endtask

// Traffic with random gaps and ref-window accesses, fault_in injections with random reactions,
// steps and slews, manual switches, resets of either domain and clock stops, one event per slot.
// Steps and slews move the output away from crystal time, so its bound is not checked here.
task automatic test_random_mix();
  wtb_osc_scenario clocks;
  wtb_apb_burst burst;
  wtb_fault_injection injection;
  wtb_time_op operation;
  wtb_manual_switch switch_request;
  wtb_reset_event reset_item;
  wtb_osc_scenario stop_item;
  int slots;
  int counts[string];
  int first_cycle_accesses;
  reseed_from_plusarg();
  if (!$value$plusargs("slots=%d", slots)) slots = 24;
  clocks = new();
  check(clocks.randomize() with { kind inside {OSC_WITHIN, OSC_RAMP}; }, "clock scenario randomized");
  apply_clocks(clocks);
  agent.unlock();
  wait_slots(1);

  // eight fault_in inputs with random words
  injection = new();
  injection.allow_failover = 1'b1;
  injection.allow_safe = 1'b1;
  while (mix_inputs.size() < 8) begin
    int index;
    index = $urandom_range(0, 31);
    if (!mix_words.exists(index)) begin
      check(injection.randomize(), "fault word randomized");
      mix_inputs.push_back(index);
      mix_words[index] = injection.cfg_word();
    end
  end
  mix_configure_faults();

  burst = new();
  burst.sys_addresses = '{A_ID, A_BUILD, A_LOCK, A_STATUS, A_SYS_FAULT, A_SYS_IRQ_EN, A_COMMIT_TIMEOUT,
                          A_OP_AMOUNT_LO, A_OP_STATUS, A_TIME_LO, A_TIME_MID, A_OUT_STATUS, A_REF_TIMEOUT,
                          A_XC_BAND, A_SERVO_KP, A_GRACE, A_FO_CTRL + ACTIVE_OFFSET, A_GRACE + LKG_OFFSET,
                          12'h170, 12'hC00};
  burst.ref_addresses = '{A_REF_SCRATCH, A_SERVO_TRIM, A_LOG_INDEX, A_FAULT_STATUS_HI, A_FAULT_LIVE_HI,
                          A_SERVO_STATUS, A_XC_STATUS, A_DET_STATUS, A_LOG_STATUS, 12'hAFC};
  operation = new();
  switch_request = new();
  reset_item = new();
  stop_item = new();
  first_cycle_accesses = 0;
  for (int slot = 0; slot < slots; slot++) begin
    int roll;
    bit reset_done;
    reset_done = 1'b0;
    check(burst.randomize(), "burst randomized");
    roll = $urandom_range(0, 99);
    fork
      mix_traffic(burst);
      begin
        if (roll < 35) begin
          check(injection.randomize() with { input_index inside {mix_inputs}; }, "injection randomized");
          counts[injection.level ? "fault_in level" : "fault_in pulse"]++;
          wait_ticks(int'(injection.gap_ticks));
          @(negedge clk_ref);
          fault_in[injection.input_index] = 1'b1;
          wait_ticks(int'(injection.high_ticks));
          @(negedge clk_ref);
          fault_in[injection.input_index] = 1'b0;
        end else if (roll < 55) begin
          logic [31:0] data;
          bit error;
          check(operation.randomize(), "operation randomized");
          counts[operation.kind.name()]++;
          mix_bus_get();
          agent.unlock();
          wr(A_OP_AMOUNT_LO, operation.amount[31:0]);
          wr(A_OP_AMOUNT_HI, operation.amount[63:32]);
          agent.access(A_OP_CTRL, 1'b1, 32'(operation.ctrl_kind()), data, error);
          if (operation.kind inside {OP_NEGATIVE_STEP, OP_BAD_SLEW})
            check(error, $sformatf("%s of %0d ns refused", operation.kind.name(), operation.amount));
          mix_bus_put();
        end else if (roll < 70) begin
          check(switch_request.randomize(), "switch randomized");
          counts[switch_request.to_secondary ? "switch to secondary" : "switch to primary"]++;
          mix_bus_get();
          agent.unlock();
          wr(A_CTRL, switch_request.to_secondary ? 32'h2 : 32'h4);
          mix_bus_put();
          wait_slots(switch_request.hold_slots);
        end else if (roll < 85) begin
          check(reset_item.randomize(), "reset randomized");
          counts[reset_item.sys_domain ? "clk_sys reset" : "clk_ref reset"]++;
          reset_done = 1'b1;
          mix_reset_in_traffic(reset_item);
        end else if (roll < 95) begin
          check(stop_item.randomize() with { kind == OSC_STOP; }, "clock stop randomized");
          counts[stop_item.stop_sys ? "clk_sys stop" : "clk_ref stop"]++;
          mix_clock_stop(stop_item);
        end
      end
    join
    if (reset_done) begin
      int accesses;
      mix_reset_then_access(reset_item, accesses);
      first_cycle_accesses += accesses;
    end
    wait_ticks(20);
  end
  dut.u_chk.reaction_enable <= 1'b0;
  foreach (counts[kind]) $display("mix: %0d x %s", counts[kind], kind);
  $display("mix: %0d transfers, %0d accesses right after a reset, %0d switches, max discontinuity %.3f ns",
           agent.transfers, first_cycle_accesses, dut.u_chk.switch_count, dut.u_chk.max_discontinuity_ns);
endtask

// Holdover rate against the crystal after 64 slots disciplined at a clk_sys offset of +base ppm,
// then a 300 ppm drift on top of it. The rate in holdover should stay at the disciplined offset.
task automatic test_holdover_rate();
  int trims[$];
  int trim;
  int restored;
  int base_ppm;
  real rate_ppm;
  logic [39:0] sec_inc;
  string label;
  reseed_from_plusarg();
  if (!$value$plusargs("base=%d", base_ppm)) base_ppm = 0;
  label = $sformatf("holdover rate at %0d ppm", base_ppm);
  u_osc_sys.set_ppm(real'(base_ppm));
  u_osc_sys.set_jitter_rms(10.0);
  u_osc_ref.set_jitter_bound(50.0);
  holdover_setup(1);
  read_sec_inc(sec_inc);
  for (int slot = 0; slot < 64; slot++) begin
    wait_tick_phase(100);
    read_trim(trim);
    trims.push_back(trim);
  end
  holdover_excursion(label, real'(base_ppm) + 300.0, trims, sec_inc, restored);
  holdover_rate(label, 16, sec_inc, restored, rate_ppm);
  $display("TARGET holdover_rate_error_ppm %.2f at clk_sys %0d ppm (rate %.2f ppm against the crystal)",
           rate_ppm - real'(base_ppm), base_ppm, rate_ppm);
  u_osc_sys.set_ppm(real'(base_ppm));
endtask

// Transfers whose setup phase falls in a clk_sys reset or at the given edge after its release.
// Setup edge 0 puts the whole setup phase in the reset, so the transfer waits the longest.
task automatic held_transfer(input logic [11:0] address, input bit write, input logic [31:0] wdata,
                             input logic [3:0] strobe, input logic [2:0] prot, input int setup_edge,
                             output bit error, output int waits);
  apb_txn t;
  t = new();
  t.address = address;
  t.write = write;
  t.wdata = wdata;
  t.strobe = write ? strobe : 4'h0;
  t.prot = prot;
  wait_ticks(30);
  @(negedge clk_sys);
  rst_sys_n = 1'b0;
  model.sys_reset_event();
  slot_disturbed = 1'b1;
  #200;
  if (setup_edge > 0) begin
    @(negedge clk_sys);
    rst_sys_n = 1'b1;
    repeat (setup_edge - 1) @(posedge clk_sys);
  end
  @(negedge clk_sys);
  apb.psel    <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite  <= t.write;
  apb.paddr   <= t.address;
  apb.pwdata  <= t.wdata;
  apb.pstrb   <= t.strobe;
  apb.pprot   <= t.prot;
  @(negedge clk_sys);
  apb.penable <= 1'b1;
  if (setup_edge == 0) begin
    repeat (2) @(negedge clk_sys);
    rst_sys_n = 1'b1;
  end
  #0.05;
  t.waits = (setup_edge == 0) ? 2 : 0;
  while (apb.pready !== 1'b1) begin
    @(negedge clk_sys);
    #0.05;
    t.waits++;
  end
  t.rdata = apb.prdata;
  t.error = apb.pslverr;
  @(posedge clk_sys);
  #0.05;
  agent.driver.idle();
  agent.transfers++;
  agent.board.check(t);
  error = t.error;
  waits = t.waits;
  if (rst_ref_n) wait (tb_valid === 1'b1);
endtask

// clk_ref reset with the release and the bench's slot counts
task automatic ref_reset_pulse(input int length_ns);
  rst_ref_n = 1'b0;
  model.ref_reset_event();
  #(length_ns);
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;
endtask

typedef struct {
  logic [11:0] address;
  bit          write;
  logic [2:0]  prot;
  bit          expect_error;
} held_case_t;

task automatic wait_op_idle(input int slots);
  logic [31:0] status;
  longint limit;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  rd(A_OP_STATUS, status);
  while (status[OP_BUSY] && model.tick < limit) begin
    wait_ticks(20);
    rd(A_OP_STATUS, status);
  end
  check(!status[OP_BUSY], $sformatf("operation done within %0d slots, OP_STATUS %h", slots, status));
endtask

// Every register class in both directions with each response, held over clk_sys resets
task automatic test_cov_held();
  held_case_t cases[$];
  logic [31:0] data;
  bit error;
  int waits;
  int held_waits[2];
  reseed_from_plusarg();

  // held in a clk_sys reset, one case of each class and response
  cases = '{
    '{A_COMMIT_TIMEOUT, 1'b0, 3'b001, 1'b0},
    '{A_LOCK, 1'b1, 3'b001, 1'b0},
    '{A_SYS_IRQ_EN, 1'b1, 3'b000, 1'b1},
    '{A_PRI_INC_LO, 1'b0, 3'b001, 1'b0},
    '{A_PRI_INC_LO, 1'b1, 3'b001, 1'b1},
    '{A_GRACE + ACTIVE_OFFSET, 1'b0, 3'b001, 1'b0},
    '{A_GRACE + LKG_OFFSET, 1'b1, 3'b001, 1'b1},
    '{A_FRESH_STATUS, 1'b0, 3'b001, 1'b0},
    '{A_FRESH_STATUS, 1'b1, 3'b001, 1'b1},
    '{12'hC00, 1'b0, 3'b001, 1'b1},
    '{12'hC00, 1'b1, 3'b001, 1'b1},
    '{A_REF_SCRATCH, 1'b0, 3'b001, 1'b0},
    '{A_REF_SCRATCH, 1'b1, 3'b000, 1'b1},
    '{A_REF_SCRATCH, 1'b1, 3'b001, 1'b1}
  };
  held_waits = '{0, 0};
  for (int n = 0; n < 2 * cases.size(); n++) begin
    held_case_t c;
    int setup_edge;
    c = cases[n % cases.size()];
    // setup phase before the release, or at the last edge of the reset
    setup_edge = (n < cases.size()) ? 0 : 2;
    held_transfer(c.address, c.write, UNLOCK_KEY1, 4'hF, c.prot, setup_edge, error, waits);
    check(error == c.expect_error, $sformatf("held %s of 0x%03h: PSLVERR %0d", c.write ? "write" : "read",
                                            c.address, error));
    check(waits >= 1, $sformatf("held transfer of 0x%03h completed after %0d wait states", c.address, waits));
    held_waits[(waits > 1) ? 1 : 0]++;
  end
  $display("cov held: %0d held transfers with one wait state, %0d with more", held_waits[0], held_waits[1]);

  // a ref-window read held in a clk_sys reset while clk_ref is in reset too
  rst_ref_n = 1'b0;
  model.ref_reset_event();
  held_transfer(A_REF_SCRATCH, 1'b0, 32'h0, 4'h0, 3'b001, 2, error, waits);
  check(error, "ref-window read ends with PSLVERR while clk_ref is in reset");
  #200;
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;
  wait (tb_valid === 1'b1);
  wait_ticks(40);
  rd(A_REF_SCRATCH, data);
endtask

// The other register classes and responses, every fault_in confirmed, and the operation outcomes
// that need a clk_ref reset, a clk_ref stop or a busy unit
task automatic test_cov_bus();
  logic [31:0] data;
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  reseed_from_plusarg();
  wait_slots(1);

  // refused operations of either kind while clk_ref is in reset, and a ref-window read without
  // a wait state
  rst_ref_n = 1'b0;
  model.ref_reset_event();
  wait_ticks(4);
  agent.unlock();
  rd(A_REF_SCRATCH, data);
  wr(A_OP_AMOUNT_LO, 32'd10);
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr_expect(A_OP_CTRL, 32'(OP_KIND_STEP), 1'b1, "step while clk_ref is in reset");
  wr_expect(A_OP_CTRL, 32'(OP_KIND_SLEW), 1'b1, "slew while clk_ref is in reset");
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;
  wait (tb_valid === 1'b1);
  wait_ticks(40);

  // no wait state: the clk_sys rules end a ref-window write at once
  agent.unlock();
  agent.write(A_REF_SCRATCH, 32'h1234, 4'hF, 3'b000);
  agent.write(A_REF_SCRATCH, 32'h1234, 4'h3, 3'b001);
  agent.write(A_GRACE + ACTIVE_OFFSET, 32'h1);
  agent.write(A_FRESH_STATUS, 32'h1);
  agent.write(12'hC04, 32'h1);
  // answered with an error by clk_ref: an unmapped window offset and a read-only window register
  agent.unlock();
  rd(12'hAFC, data);
  wr(12'hAFC, 32'h1);
  wr(A_SERVO_STATUS, 32'h1);

  // the commit right after a PRI_INC write takes a wait state, refused or accepted
  agent.unlock();
  wr(A_PRI_INC_LO, 32'h0);
  wr(A_PRI_INC_HI, 32'h0);
  wr_expect(A_CTRL, 32'h1, 1'b1, "commit of a zero PRI_INC refused");
  agent.unlock();
  wait_tick_phase(100);
  wr(A_PRI_INC_HI, 32'(PRI_INC_RESET[39:32]));
  wr(A_PRI_INC_LO, PRI_INC_RESET[31:0]);
  wr_expect(A_CTRL, 32'h1, 1'b0, "commit right after a PRI_INC write");
  wait_commit_done(2, done_tick);
  rd(A_SYS_FAULT, data);
  wr(A_SYS_FAULT, 32'hFFFF_FFFF);

  // every fault_in at once: one log entry with all of them, and every status bit
  for (int i = 0; i < 32; i++) writes.push_back(cw(A_FAULT_CFG + 12'(4 * (32 + i)), 32'h001));
  wait_tick_phase(100);
  commit(writes, error);
  check(!error, "fault_in configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(1);
  agent.unlock();
  clear_fault_status();
  drain_log();
  log_read.delete();
  @(negedge clk_ref);
  fault_in = '1;
  wait_ticks(4);
  @(negedge clk_ref);
  fault_in = '0;
  wait_ticks(10);
  rd(A_FAULT_STATUS_HI, data);
  check(data == 32'hFFFF_FFFF, $sformatf("FAULT_STATUS_HI %h after every fault_in", data));
  drain_log();
  begin
    int entries;
    entries = 0;
    foreach (log_read[i]) if (log_read[i].vector[63:32] == 32'hFFFF_FFFF) entries++;
    check(entries == 1, $sformatf("%0d log entries with every fault_in", entries));
  end
  log_read.delete();
  clear_fault_status();

  // operations meeting a busy unit: a step waits two ticks for its apply tick, and a short slew
  // runs for some microseconds
  for (int running = OP_KIND_STEP; running <= OP_KIND_SLEW; running++) begin
    for (int second = OP_KIND_STEP; second <= OP_KIND_SLEW; second++) begin
      agent.unlock();
      wait_op_idle(4);
      wr(A_OP_AMOUNT_LO, (running == OP_KIND_SLEW) ? 32'd40 : 32'd3);
      wr(A_OP_AMOUNT_HI, 32'h0);
      wr_expect(A_OP_CTRL, 32'(running), 1'b0, "operation accepted");
      wr_expect(A_OP_CTRL, 32'(second), 1'b1, "operation while busy");
    end
  end
  // a slew of zero and a slew backwards
  for (int i = 0; i < 2; i++) begin
    logic [31:0] amounts[2];
    amounts = '{32'h0, 32'hFFFF_FFEC};
    agent.unlock();
    wait_op_idle(4);
    wr(A_OP_AMOUNT_LO, amounts[i]);
    wr(A_OP_AMOUNT_HI, amounts[i][31] ? 32'hFFFF_FFFF : 32'h0);
    wr_expect(A_OP_CTRL, 32'(OP_KIND_SLEW), 1'b0, "slew accepted");
  end
  wr_expect(A_OP_CTRL, 32'h3, 1'b1, "operation kind 3 refused");
  wr_expect(A_OP_CTRL, 32'h0, 1'b0, "operation kind 0 completes and does nothing");
  wait_op_idle(4);

  // a step dropped by a clk_ref reset before its apply tick, and one that waits for clk_ref to
  // run again
  agent.unlock();
  wr(A_OP_AMOUNT_LO, 32'd7);
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr_expect(A_OP_CTRL, 32'(OP_KIND_STEP), 1'b0, "step accepted");
  states_resets(1'b0, 1'b0);
  wait_op_idle(1);
  states_ref_stop();
  agent.unlock();
  wr_expect(A_OP_CTRL, 32'(OP_KIND_STEP), 1'b0, "step accepted while clk_ref is stopped");
  states_ref_start();
  wait_op_idle(1);
  wait_slots(1);
endtask

// A step of zero, and slews ended early by a reset of either domain
task automatic test_cov_op_resets();
  reseed_from_plusarg();
  wait_slots(1);
  agent.unlock();
  wr(A_OP_AMOUNT_LO, 32'd0);
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr_expect(A_OP_CTRL, 32'(OP_KIND_STEP), 1'b0, "step of zero accepted");
  wait_op_idle(1);
  for (int sys_domain = 0; sys_domain < 2; sys_domain++) begin
    agent.unlock();
    wr(A_OP_AMOUNT_LO, 32'd300);
    wr(A_OP_AMOUNT_HI, 32'd0);
    wr_expect(A_OP_CTRL, 32'(OP_KIND_SLEW), 1'b0, "slew accepted");
    wait_ticks(40);
    states_resets(sys_domain, 1'b0);
    wait_op_idle(20);
  end
  wait_slots(1);
endtask

// Output source as the coverage reads it from tb_status
function automatic int source_of_status(logic [5:0] status);
  if (!status[0]) return status[3] ? SOURCE_DECAYING : SOURCE_PRIMARY;
  if (status[1]) return SOURCE_BOTH_BAD;
  if (status[4]) return SOURCE_LOCKOUT;
  if (status[5]) return SOURCE_HOLDOVER;
  return SOURCE_READY;
endfunction

// The limit counts clk_sys cycles, 8 a tick, because clk_ref may be stopped
task automatic wait_source(input int state, input int slots, output bit reached);
  longint limit;
  limit = longint'(slots) * SLOT_TICKS * 8;
  reached = 1'b0;
  while (!reached && limit > 0) begin
    @(posedge clk_sys);
    limit--;
    reached = (state == SOURCE_PRIMARY) ? !tb_status[0] : (source_of_status(tb_status) == state);
  end
endtask

// fault_in[0] (fault 32) with the failover reaction alone holds the controller in holdover, and a
// lockout of three slots and a slow offset decay let the other states last long enough for an
// event
localparam int STATES_FAULT_INPUT = 0;

bit states_manual = 1'b0;

task automatic states_setup();
  cfg_write_t writes[$];
  bit error;
  longint done_tick;
  wait (tb_valid === 1'b1);
  wait_slots(1);
  wait_tick_phase(200);
  writes.push_back(cw(A_FO_CTRL, 32'd3));
  writes.push_back(cw(A_SLEW_RATE, 32'd16));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * (32 + STATES_FAULT_INPUT)), 32'h021));
  commit(writes, error);
  check(!error, "state configuration accepted");
  wait_commit_done(2, done_tick);
endtask

task automatic states_switch(input bit to_secondary);
  agent.unlock();
  wr(A_CTRL, to_secondary ? 32'h2 : 32'h4);
  states_manual = to_secondary;
endtask

task automatic states_fault(input bit level);
  @(negedge clk_ref);
  fault_in[STATES_FAULT_INPUT] = level;
endtask

// Drive a state by a manual switch: holdover, lockout and ready in turn, a failback for the
// decay, and a clk_ref stop on the secondary for both distrusted
task automatic states_reach(input int state, output bit reached);
  reached = 1'b0;
  $display("cov states: to state %0d from tb_status %h at %0t", state, tb_status, $realtime);
  if (state == SOURCE_DECAYING || state == SOURCE_BOTH_BAD) begin
    states_reach(SOURCE_READY, reached);
    if (!reached) return;
    if (state == SOURCE_DECAYING) begin
      states_switch(1'b0);
      wait_source(SOURCE_PRIMARY, 4, reached);
      check(reached, "failback once the manual request is for the primary");
      wait_sys(12);
      reached = (source_of_status(tb_status) == SOURCE_DECAYING);
    end else begin
      states_ref_stop();
      wait_source(SOURCE_BOTH_BAD, 1, reached);
      check(reached, "both distrusted while clk_ref is stopped on the secondary");
    end
    return;
  end
  if (state == SOURCE_HOLDOVER) begin
    states_fault(1'b1);
    wait_source(state, 1, reached);
    check(reached, $sformatf("holdover while fault_in[%0d] requests the failover, tb_status %h",
                             STATES_FAULT_INPUT, tb_status));
    return;
  end
  if (!states_manual) begin
    states_switch(1'b1);
    wait_sys(40);
    check(tb_status[0], "manual switch to the secondary");
  end
  wait_source(state, 6, reached);
  check(reached, $sformatf("state %0d reached after a manual switch, tb_status %h", state, tb_status));
endtask

task automatic states_sys_stall();
  u_osc_sys.stop();
  slot_disturbed = 1'b1;
  #150;
  u_osc_sys.start();
  fork
    wait (tb_valid === 1'b1);
    wait_sys(1000);
  join_any
  disable fork;
  wait_sys(20);
  slot_disturbed = 1'b1;
endtask

bit states_ref_stopped = 1'b0;

task automatic states_ref_stop();
  states_ref_stopped = 1'b1;
  u_osc_ref.stop();
  model.ref_stop_event();
  model.ref_state_unknown($realtime + 2us);
  wait_sys(60);
  model.ref_declared_event();
  #300;
endtask

task automatic states_ref_start();
  if (states_ref_stopped) begin
    states_ref_stopped = 1'b0;
    u_osc_ref.start();
    model.ref_start_event();
    slot_disturbed = 1'b1;
  end
  wait_ticks(20);
  wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
endtask

// clk_sys reset, and with both set a clk_ref reset that begins inside it
task automatic states_resets(input bit sys_domain, input bit both);
  if (sys_domain) begin
    @(negedge clk_sys);
    rst_sys_n = 1'b0;
    model.sys_reset_event();
    slot_disturbed = 1'b1;
    #100;
  end
  if (both || !sys_domain) begin
    rst_ref_n = 1'b0;
    model.ref_reset_event();
    #200;
    if (states_ref_stopped) begin
      states_ref_stopped = 1'b0;
      u_osc_ref.start();
      model.ref_start_event();
    end
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    model.ref_release_event();
    slots_since_reset = 0;
    have_boundary = 1'b0;
  end
  if (sys_domain) begin
    @(negedge clk_sys);
    rst_sys_n = 1'b1;
    states_manual = 1'b0;
    wait_sys(4);
    check(!tb_status[0], "the clk_sys reset returns the select to the primary");
  end
  if (rst_ref_n) begin
    wait (tb_valid === 1'b1);
    wait_ticks(40);
  end
endtask

// Back on the primary with the decay done or cut short
task automatic states_home();
  bit reached;
  states_fault(1'b0);
  if (tb_status[0]) begin
    states_switch(1'b0);
    wait_source(SOURCE_PRIMARY, 10, reached);
    check(reached, $sformatf("failback after the manual switch, tb_status %h", tb_status));
  end
  // the decay at the reset rate again
  if (tb_status[3]) begin
    cfg_write_t writes[$];
    bit error;
    longint done_tick;
    writes.push_back(cw(A_SLEW_RATE, 32'h418));
    wait_tick_phase(200);
    commit(writes, error);
    wait_commit_done(2, done_tick);
  end
  wait_ticks(20);
endtask

// Every clock and reset event in every output source state it can meet
task automatic test_cov_states();
  int targets[5];
  int seen[string];
  bit reached;
  logic [31:0] data;
  reseed_from_plusarg();
  targets = '{SOURCE_HOLDOVER, SOURCE_LOCKOUT, SOURCE_READY, SOURCE_DECAYING, SOURCE_BOTH_BAD};
  states_setup();

  // clk_sys stalls on the secondary
  for (int i = 0; i < 3; i++) begin
    states_reach(targets[i], reached);
    if (reached) begin
      seen[$sformatf("sys stall in %0d", targets[i])]++;
      states_sys_stall();
    end
    states_fault(1'b0);
  end

  // clk_ref stall, clk_ref reset, operations and a clk_sys stall while the offset decays
  states_reach(SOURCE_DECAYING, reached);
  if (reached) begin
    seen["events while decaying"]++;
    states_ref_stop();
    states_ref_start();
    states_resets(1'b0, 1'b0);
    agent.unlock();
    wr(A_OP_AMOUNT_LO, 32'd5);
    wr(A_OP_AMOUNT_HI, 32'd0);
    wr_expect(A_OP_CTRL, 32'(OP_KIND_STEP), 1'b0, "step while the offset decays");
    wait_ticks(10);
    wr_expect(A_OP_CTRL, 32'(OP_KIND_SLEW), 1'b0, "slew while the offset decays");
    states_sys_stall();
  end
  states_home();

  // clk_ref resets on the secondary. In holdover the request is dropped first, so that no
  // request is held over the clk_ref outage, and the reset comes within the quiet slot.
  for (int i = 0; i < 3; i++) begin
    states_reach(targets[i], reached);
    if (targets[i] == SOURCE_HOLDOVER) begin
      states_fault(1'b0);
      wait_ticks(20);
      reached = reached && (source_of_status(tb_status) == SOURCE_HOLDOVER);
    end
    if (!reached) continue;
    seen[$sformatf("ref reset in %0d", targets[i])]++;
    states_resets(1'b0, 1'b0);
  end

  // both distrusted: a clk_sys stall and a clk_ref reset while clk_ref is stopped
  states_reach(SOURCE_BOTH_BAD, reached);
  if (reached) begin
    seen["sys stall and ref reset in both distrusted"]++;
    states_sys_stall();
    @(negedge clk_sys);
    rst_ref_n = 1'b0;
    model.ref_reset_event();
    states_ref_start();
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    model.ref_release_event();
    slots_since_reset = 0;
    have_boundary = 1'b0;
    wait_ticks(40);
    wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
  end
  states_resets(1'b1, 1'b0);
  states_setup();

  // a clk_sys reset in every state, with a clk_ref reset that begins inside it
  foreach (targets[i]) begin
    states_reach(targets[i], reached);
    if (reached) begin
      seen[$sformatf("sys and ref reset in %0d", targets[i])]++;
      states_resets(1'b1, 1'b1);
    end
    states_fault(1'b0);
    states_ref_start();
    states_home();
    states_setup();
  end

  // a clk_sys reset that meets both distrusted from a clk_ref reset
  states_reach(SOURCE_READY, reached);
  @(negedge clk_sys);
  rst_ref_n = 1'b0;
  model.ref_reset_event();
  wait_source(SOURCE_BOTH_BAD, 1, reached);
  check(reached, "both distrusted while clk_ref is in reset on the secondary");
  states_resets(1'b1, 1'b0);
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;
  wait (tb_valid === 1'b1);
  wait_ticks(40);

  foreach (seen[what]) $display("cov states: %0d x %s", seen[what], what);
  rd(A_OUT_STATUS, data);
endtask

// Detector values of the last evaluation, read after position 15, against the detector model.
// The model may count one clk_sys cycle more or less at either end of a slot, so a value may be
// two counts off.
task automatic compare_detector(input string what, output int phase_value, output int fast_value,
                                output logic [31:0] detector_status);
  logic [31:0] data;
  int model_phase;
  int model_fast;
  wait_tick_phase(40);
  rd(A_DET_STATUS, detector_status);
  rd(A_DET_PHASE_VAL, data);
  phase_value = int'($signed(data));
  rd(A_DET_FAST_VAL, data);
  fast_value = int'($signed(data));
  model_phase = int'(model.det.phase_sum >>> 8);
  model_fast = model.det.fast_value;
  $display("cov checks: %s: phase %0d (model %0d), fast %0d (model %0d), DET_STATUS %h", what, phase_value,
           model_phase, fast_value, model_fast, detector_status[7:0]);
  check(phase_value - model_phase <= 2 && model_phase - phase_value <= 2,
        $sformatf("%s: DET_PHASE_VAL %0d, model %0d", what, phase_value, model_phase));
  check(fast_value - model_fast <= 2 && model_fast - fast_value <= 2,
        $sformatf("%s: DET_FAST_VAL %0d, model %0d", what, fast_value, model_fast));
  check(detector_status[2:0] == {model.det.phase_fault, model.det.slow_fault, model.det.fast_fault},
        $sformatf("%s: DET_STATUS %h, model faults %b", what, detector_status[7:0],
                  {model.det.phase_fault, model.det.slow_fault, model.det.fast_fault}));
endtask

// clk_sys off by the given ppm from position 4 of the next slot to position 1020 of the last
task automatic sys_excursion(input int slots, input real ppm);
  wait_tick_phase(4);
  u_osc_sys.set_ppm(ppm);
  repeat (slots) wait_tick_phase(1020);
  u_osc_sys.set_ppm(0.0);
endtask

// Over evaluations of the phase check among the newest M of the model
function automatic int phase_overs();
  int overs;
  overs = 0;
  for (int i = 0; i < model.det.phase_m && i < model.det.phase_history.size(); i++)
    overs += model.det.phase_history[model.det.phase_history.size() - 1 - i];
  return overs;
endfunction

// The phase check with N = 2 of M = 3 one evaluation short of its fault and then confirmed, with a
// fast window of 2^14 ticks, each evaluation against the detector model. Then a monotonic guard
// hold: the primary runs ahead of the secondary's time plus the latency, and a clk_sys stall of
// 150 ns reloads it below the output.
task automatic test_cov_checks();
  cfg_write_t writes[$];
  logic [31:0] data;
  logic [31:0] detector_status;
  bit error;
  longint done_tick;
  int phase_value;
  int fast_value;
  int confirmed_before;
  reseed_from_plusarg();
  agent.unlock();
  wait_slots(2);

  // With both gains zero the trim is SERVO_TRIM, here just inside the widest clamp, so that the
  // secondary falls behind the primary by about 20 ns a slot. Faults 5 and 12 raise irq alone,
  // so that the output stays on the primary.
  writes.push_back(cw(A_DET_WIN, 32'h0000_100E));
  writes.push_back(cw(A_DET_NOFM, 32'h0032_3232));
  writes.push_back(cw(A_DET_PHASE_THR, 32'h0003_0005));
  writes.push_back(cw(A_DET_PHASE_LEAK, 32'h0000_0800));
  writes.push_back(cw(A_SERVO_KP, 32'h0));
  writes.push_back(cw(A_SERVO_KI, 32'h0));
  writes.push_back(cw(A_SERVO_CLAMP, 32'd85_899_345));
  writes.push_back(cw(A_XC_BAND, 32'h07D0_0000));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 5), 32'h00D));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 12), 32'h00F));
  writes.push_back(cw(A_GRACE, 32'd1));
  wait_tick_phase(100);
  commit(writes, error);
  check(!error, "detector set accepted");
  wait_commit_done(2, done_tick);
  wr(A_SERVO_TRIM, -32'sd85_000_000);
  wait_slots(3);
  check(model.det.fast_window == 14 && model.det.phase_n == 2 && model.det.phase_m == 3,
        "model uses the fast window of 14 and phase N = 2 of M = 3");
  clear_fault_status();
  drain_log();
  log_read.delete();
  compare_detector("nominal", phase_value, fast_value, detector_status);
  confirmed_before = model.det.confirmations[2];

  // about 16 counts in one slot: the leak of 8 leaves 8 over ON = 5 once, and the next slot is calm
  sys_excursion(1, 2200.0);
  compare_detector("one slot fast", phase_value, fast_value, detector_status);
  check(phase_value > 5 && !detector_status[2], "the phase check over once, without its fault");
  check(phase_overs() == 1 && !model.det.phase_fault, "model: one over of the phase check in its M, no fault");
  for (int slot = 1; slot <= 2; slot++) begin
    compare_detector($sformatf("slot %0d after it", slot), phase_value, fast_value, detector_status);
    check(phase_value <= 5 && !detector_status[2], "the phase check not over again, no fault");
  end

  // two slots fast: over twice within M, so the fault sets at the second
  sys_excursion(2, 2200.0);
  for (int slot = 0; slot < 7; slot++) begin
    compare_detector($sformatf("evaluation %0d after two slots fast", slot), phase_value, fast_value, detector_status);
    // the window of 16 slots still holds the first excursion, 10 slots later
    if (slot == 6) check(fast_value >= 40, $sformatf("fast window value %0d holds all three slots", fast_value));
  end
  check(model.det.confirmations[2] == confirmed_before + 1, "model confirms the phase check once");
  wait_ticks(20);
  drain_log();
  check(count_log(5) == 1, $sformatf("fault 5 logged %0d times, once expected", count_log(5)));
  log_read.delete();

  // The secondary has run about 990 ppm slow since the commit, so the primary now leads it by
  // several hundred nanoseconds. The stall confirms faults 0 and 7 besides fault 12.
  model.told_causes = 64'h1081;
  wait_tick_phase(300);
  begin
    logic [31:0] low;
    logic [31:0] high;
    real lead_ns;
    real stall_ns;
    real increment_ns;
    int held;
    int episodes;
    int invalid;
    int invalid_first;
    int invalid_last;
    int hold_first;
    int hold_last;
    int invalid_moves;
    logic [95:0] previous_time;
    bit previous_hold;
    stall_ns = 150.0;
    increment_ns = ns_of(96'(model.pri_inc()));
    clear_fault_status();
    wait_tick_phase(300);
    rd(A_XC_OFFSET_LO, low);
    rd(A_XC_OFFSET_HI, high);
    lead_ns = real'(longint'({{16{high[15]}}, high[15:0], low})) / 65536.0;
    slot_disturbed = 1'b1;
    u_osc_sys.stop();
    model.sys_stop_event();
    #(stall_ns);
    u_osc_sys.start();
    model.sys_start_event();
    held = 0;
    episodes = 0;
    invalid = 0;
    invalid_first = -1;
    invalid_last = -1;
    hold_first = -1;
    hold_last = -1;
    invalid_moves = 0;
    previous_time = tb_time;
    previous_hold = 1'b0;
    for (int edge_index = 1; edge_index <= 400; edge_index++) begin
      @(posedge clk_sys);
      #0.05;
      if (!tb_valid) begin
        invalid++;
        if (tb_time != previous_time) invalid_moves++;
        if (invalid_first < 0) invalid_first = edge_index;
        invalid_last = edge_index;
      end
      if (tb_status[2]) begin
        held++;
        if (hold_first < 0) hold_first = edge_index;
        hold_last = edge_index;
      end
      previous_time = tb_time;
      if (tb_status[2] && !previous_hold) episodes++;
      previous_hold = tb_status[2];
    end
    $display("cov checks: primary %.1f ns ahead, stall %.0f ns, tb_valid low for %0d cycles (edges %0d to %0d after the restart, output moved in %0d), guard hold of %0d cycles in %0d episodes (edges %0d to %0d)",
             lead_ns, stall_ns, invalid, invalid_first, invalid_last, invalid_moves, held, episodes, hold_first, hold_last);
    check(lead_ns > stall_ns + 100.0, $sformatf("primary %.1f ns ahead before the stall", lead_ns));
    check(episodes == 1 && held > 0 && real'(held) <= (lead_ns - stall_ns) / increment_ns + 4.0,
          $sformatf("one guard hold of %0d cycles, at most %.0f", held, (lead_ns - stall_ns) / increment_ns + 4.0));
    check(!tb_status[2] && tb_valid, "output valid and running after the hold");
  end
  wait_ticks(20);
  rd(A_FAULT_STATUS_LO, data);
  check(data[12], $sformatf("fault 12 confirmed, FAULT_STATUS_LO %h", data));
  drain_log();
  check(count_log(12) == 1, $sformatf("fault 12 logged %0d times, once expected", count_log(12)));
  check(!tb_status[0], "still on the primary");

  // a rate interval that starts in the hold ends a slot later
  wait_slots(2);
  check(tsb.held_checks > 0, "a rate interval with a guard hold judged");
  model.told_causes = UNMODELLED_FAULTS;
endtask

// A ref-window read that times out ends after exactly REF_TIMEOUT wait states, for timeouts of
// 1, 2, 4 and 8 cycles. Each read waits for the late answer of the one before, within its own
// timeout, so they are spaced by a few ticks.
task automatic test_ref_timeout();
  logic [31:0] data;
  int timeouts[4];
  timeouts = '{1, 2, 4, 8};
  agent.unlock();
  wait_slots(1);
  foreach (timeouts[i]) begin
    apb_txn t;
    wr(A_SYS_FAULT, 32'h1 << SF_REF_TIMEOUT);
    wr(A_REF_TIMEOUT, 32'(timeouts[i]));
    t = new();
    t.address = A_REF_SCRATCH;
    t.write = 1'b0;
    t.strobe = 4'h0;
    t.prot = 3'b001;
    agent.driver.run(t);
    agent.board.check(t);
    agent.transfers++;
    $display("ref timeout: REF_TIMEOUT %0d, read ended after %0d wait states, PSLVERR %0d", timeouts[i], t.waits,
             t.error);
    check(t.error && t.rdata == 32'h0 && t.waits == timeouts[i],
          $sformatf("REF_TIMEOUT %0d: PSLVERR %0d, data %h, %0d wait states", timeouts[i], t.error, t.rdata,
                    t.waits));
    rd(A_SYS_FAULT, data);
    check(data[SF_REF_TIMEOUT], $sformatf("SYS_FAULT %h after the timeout", data));
    model.sys_fault[SF_REF_TIMEOUT] = 1'b1;
    model.sys_fault_known[SF_REF_TIMEOUT] = 1'b1;
    wr(A_REF_TIMEOUT, 32'd64);
    wait_ticks(10);
    rd(A_REF_SCRATCH, data);
  end
endtask

// One ref-window access, with PREADY, PSLVERR and PRDATA taken in every cycle of its access
// phase: PREADY low for exactly the given number of wait states, then PSLVERR and zero data
task automatic ref_error_access(input logic [11:0] address, input bit write, input logic [31:0] wdata,
                                input bit no_gap, input int waits, input string what);
  apb_txn t;
  bit ready[$];
  bit slave_error[$];
  logic [31:0] read_data[$];
  bit watching;
  int last;
  string kind;
  kind = write ? "write" : "read";
  t = new();
  t.address = address;
  t.write = write;
  t.wdata = wdata;
  t.strobe = write ? 4'hF : 4'h0;
  t.prot = 3'b001;
  watching = 1'b1;
  fork
    begin
      agent.driver.run(t, no_gap);
      watching = 1'b0;
    end
    while (watching) begin
      @(negedge clk_sys);
      #0.1;
      if (apb.psel && apb.penable) begin
        ready.push_back(apb.pready);
        slave_error.push_back(apb.pslverr);
        read_data.push_back(apb.prdata);
      end
    end
  join
  agent.board.check(t);
  agent.transfers++;
  last = ready.size() - 1;
  $display("ref timeout zero: %s, %s of 0x%03h, %0d access cycles, PREADY %p, PSLVERR %p", what, kind, address,
           ready.size(), ready, slave_error);
  check(ready.size() == waits + 1 && t.waits == waits,
        $sformatf("%s, %s: %0d access cycles, %0d wait states, %0d expected", what, kind, ready.size(), t.waits,
                  waits));
  for (int c = 0; c < last; c++)
    check(!ready[c] && !slave_error[c], $sformatf("%s, %s: PREADY %0d PSLVERR %0d in wait state %0d", what, kind,
                                                  ready[c], slave_error[c], c));
  if (last >= 0)
    check(ready[last] && slave_error[last] && (write || read_data[last] == 32'h0),
          $sformatf("%s, %s: last access cycle PREADY %0d PSLVERR %0d PRDATA %h", what, kind, ready[last],
                    slave_error[last], read_data[last]));
endtask

// A REF_TIMEOUT of 0 acts as 1. Every ref-window access ends with PSLVERR and zero data after one
// wait state, with clk_ref running and with clk_ref stopped until it is declared lost, and the
// writes leave REF_SCRATCH alone. Once the lost flag is set an access ends without a wait state.
task automatic test_ref_timeout_zero();
  logic [31:0] data;
  logic [31:0] kept;
  logic [11:0] addresses[4];
  int timeouts[2];
  bit error;
  addresses = '{A_REF_SCRATCH, A_SERVO_TRIM, A_LOG_STATUS, 12'hAFC};
  timeouts = '{0, 1};
  agent.unlock();
  wait_slots(1);
  kept = $urandom();
  wr(A_REF_SCRATCH, kept);

  // clk_ref running
  foreach (timeouts[i]) begin
    wr(A_SYS_FAULT, 32'h1 << SF_REF_TIMEOUT);
    agent.access(A_REF_TIMEOUT, 1'b1, 32'(timeouts[i]), data, error);
    for (int n = 0; n < 24; n++) begin
      bit write;
      write = (n % 3 == 1);
      // the first access follows the REF_TIMEOUT write without an idle cycle
      ref_error_access(write ? A_REF_SCRATCH : addresses[n % 4], write, ~kept ^ 32'(n), n == 0, 1,
                       $sformatf("REF_TIMEOUT %0d, clk_ref running, access %0d", timeouts[i], n));
      wait_sys($urandom_range(0, 7));
    end
    rd(A_SYS_FAULT, data);
    check(data[SF_REF_TIMEOUT], $sformatf("SYS_FAULT %h after the accesses with REF_TIMEOUT %0d", data,
                                          timeouts[i]));
    wr(A_REF_TIMEOUT, 32'd64);
    rd(A_REF_SCRATCH, data);
    check(data == kept, $sformatf("REF_SCRATCH %h after the writes with REF_TIMEOUT %0d, %h expected", data,
                                  timeouts[i], kept));
  end

  // clk_ref stopped just after an edge, so that two accesses end long before LOST_REF
  wr(A_REF_TIMEOUT, 32'd0);
  for (int round = 0; round < 3; round++) begin
    wr(A_SYS_FAULT, 32'h1 << SF_REF_TIMEOUT);
    @(posedge clk_ref);
    #0.5;
    u_osc_ref.stop();
    model.ref_stop_event();
    model.ref_state_unknown($realtime + 200.0);
    wait_sys(round);
    ref_error_access(A_REF_SCRATCH, 1'b0, 32'h0, 1'b1, 1, $sformatf("clk_ref stopped, round %0d", round));
    ref_error_access(A_REF_SCRATCH, 1'b1, ~kept, 1'b1, 1, $sformatf("clk_ref stopped, round %0d", round));
    rd(A_SYS_FAULT, data);
    check(data[SF_REF_TIMEOUT], $sformatf("SYS_FAULT %h after the accesses with clk_ref stopped", data));
    wr(A_SYS_FAULT, 32'h1 << SF_REF_TIMEOUT);

    wait_sys(60);
    model.ref_declared_event();
    ref_error_access(A_REF_SCRATCH, 1'b0, 32'h0, 1'b0, 0, $sformatf("clk_ref lost, round %0d", round));
    ref_error_access(A_REF_SCRATCH, 1'b1, ~kept, 1'b0, 0, $sformatf("clk_ref lost, round %0d", round));
    rd(A_SYS_FAULT, data);
    check(!data[SF_REF_TIMEOUT] && data[SF_REF_LOST],
          $sformatf("SYS_FAULT %h after the accesses with clk_ref lost", data));

    u_osc_ref.start();
    model.ref_start_event();
    slot_disturbed = 1'b1;
    model.ref_state_unknown($realtime + 500.0);
    wait_ticks(40);
    wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
  end

  wr(A_REF_TIMEOUT, 32'd64);
  agent.access(A_REF_SCRATCH, 1'b0, 32'h0, data, error);
  check(!error && data == kept,
        $sformatf("REF_SCRATCH read with REF_TIMEOUT 64 at the end: PSLVERR %0d, %h, %h expected", error, data, kept));
endtask

// STATUS bit 7 and SYS_FAULT bit 0 show one sticky clk_ref lost flag, so a read right after the
// write of 1 to SYS_FAULT bit 0 finds it clear in both
task automatic test_lost_flag_clear();
  logic [31:0] data;
  bit error;
  agent.unlock();
  wait_slots(1);
  for (int round = 0; round < 2; round++) begin
    logic [11:0] address;
    address = (round == 0) ? A_STATUS : A_SYS_FAULT;
    u_osc_ref.stop();
    model.ref_stop_event();
    model.ref_state_unknown($realtime + 200.0);
    wait_sys(60);
    model.ref_declared_event();
    u_osc_ref.start();
    model.ref_start_event();
    slot_disturbed = 1'b1;
    model.ref_state_unknown($realtime + 500.0);
    wait_ticks(40);
    rd(A_SYS_FAULT, data);
    check(data[SF_REF_LOST], $sformatf("SYS_FAULT %h: clk_ref lost set", data));
    // the read follows the write without an idle cycle
    agent.access(A_SYS_FAULT, 1'b1, 32'h1 << SF_REF_LOST, data, error, 4'hF, 3'b001, 1'b1);
    agent.access(address, 1'b0, 32'h0, data, error, 4'h0, 3'b001, 1'b1);
    $display("lost flag: %s %h in the read right after the clear", (round == 0) ? "STATUS" : "SYS_FAULT", data);
    check((round == 0) ? !data[STATUS_REF_LOST] : !data[SF_REF_LOST],
          $sformatf("%s %h right after the clear of the clk_ref lost flag", (round == 0) ? "STATUS" : "SYS_FAULT",
                    data));
    rd(A_STATUS, data);
    wait_slots(1);
  end
endtask

task automatic check_sys_irq(string when);
  bit value;
  bit known;
  model.sys_irq_expected(value, known);
  check(known && sys_irq === value, $sformatf("sys_irq %b %s, model %b (known %0d)", sys_irq, when, value, known));
endtask

// A transfer without an idle cycle in front of it, compared with the model
task automatic lost_access(input logic [11:0] address, input bit write, output logic [31:0] data);
  bit error;
  agent.access(address, write, write ? 32'h1 << SF_REF_LOST : 32'h0, data, error, write ? 4'hF : 4'h0, 3'b001,
               1'b1);
endtask

// Writes of 1 to SYS_FAULT bit 0 while clk_ref is declared lost leave the flag set in both registers.
// Once clk_ref runs again a write clears it, and the next loss sets it again.
task automatic test_lost_clear_stall();
  logic [31:0] data;
  logic [31:0] other;
  agent.unlock();
  wait_slots(1);
  clear_fault_status();
  wait_ticks(10);
  rd(A_SYS_FAULT, data);
  check(data[7:0] == 8'h0, $sformatf("SYS_FAULT %h before the first loss", data));
  check_sys_irq("before the first loss");

  for (int loss = 0; loss < 2; loss++) begin
    int polls;
    int straddled;
    u_osc_ref.stop();
    model.ref_stop_event();
    if (loss == 0) begin
      // the rise of sys_irq marks the cycle of the declaration
      fork
        wait (sys_irq === 1'b1);
        begin
          #500;
          check(1'b0, "clk_ref not declared lost");
        end
      join_any
      disable fork;
      model.ref_declared_event();
      lost_access(A_SYS_FAULT, 1'b1, data);
      lost_access(A_SYS_FAULT, 1'b0, data);
      lost_access(A_STATUS, 1'b0, other);
      $display("lost clear: first cycle after the declaration, SYS_FAULT %h and STATUS %h after a clear", data,
               other);
      check(data[SF_REF_LOST] && other[STATUS_REF_LOST],
            $sformatf("clear in the first cycle of the loss: SYS_FAULT %h STATUS %h", data, other));
      check_sys_irq("after a clear in the first cycle of the loss");
    end else begin
      // Back-to-back reads of both registers until the flag rises. A read must show sys_irq
      // whenever the pin has the same level before and after the transfer.
      polls = 0;
      straddled = 0;
      while (polls < 400) begin
        bit irq_before;
        logic [11:0] address;
        address = polls[0] ? A_SYS_FAULT : A_STATUS;
        irq_before = sys_irq;
        lost_access(address, 1'b0, data);
        if (irq_before !== sys_irq) straddled++;
        else
          check(data[address == A_STATUS ? STATUS_REF_LOST : SF_REF_LOST] === irq_before,
                $sformatf("%s %h with sys_irq %b during the second loss", address == A_STATUS ? "STATUS" : "SYS_FAULT",
                          data, irq_before));
        polls++;
        if (sys_irq === 1'b1 && irq_before === 1'b1) break;
      end
      $display("lost clear: flag seen after %0d reads during the second loss, %0d reads straddled the rise", polls,
               straddled);
      check(sys_irq === 1'b1 && polls < 400 && straddled <= 1, "second loss declared");
      model.ref_declared_event();
    end

    // repeated clears during the stall, each read right behind
    for (int i = 0; i < 4; i++) begin
      lost_access(A_SYS_FAULT, 1'b1, data);
      lost_access((i % 2) ? A_STATUS : A_SYS_FAULT, 1'b0, data);
      check((i % 2) ? data[STATUS_REF_LOST] : data[SF_REF_LOST],
            $sformatf("%s %h after clear %0d during the stall", (i % 2) ? "STATUS" : "SYS_FAULT", data, i));
      check_sys_irq("after a clear during the stall");
      wait_sys(7 + 5 * i);
    end

    // sys_irq follows SYS_IRQ_EN while the flag is set. No cycle is given for an enable change,
    // and the pin was seen to lag the write, so it is checked two cycles after it.
    if (loss == 1) begin
      wr(A_SYS_IRQ_EN, 32'h0);
      wait_sys(2);
      check_sys_irq("with SYS_IRQ_EN 0 during the stall");
      lost_access(A_SYS_FAULT, 1'b1, data);
      lost_access(A_SYS_FAULT, 1'b0, data);
      check_sys_irq("after a clear with SYS_IRQ_EN 0");
      wr(A_SYS_IRQ_EN, 32'h1 << SF_REF_LOST);
      wait_sys(2);
      check_sys_irq("with SYS_IRQ_EN back to 1 during the stall");
    end
    #300;

    u_osc_ref.start();
    model.ref_start_event();
    slot_disturbed = 1'b1;
    wait_ticks(20);
    rd(A_SYS_FAULT, data);
    rd(A_STATUS, other);
    $display("lost clear: loss %0d, after the restart SYS_FAULT %h STATUS %h sys_irq %b", loss, data, other, sys_irq);
    check(data[SF_REF_LOST] && other[STATUS_REF_LOST], "flag still set after the restart");
    check_sys_irq("after the restart");
    lost_access(A_SYS_FAULT, 1'b1, data);
    lost_access(A_SYS_FAULT, 1'b0, data);
    lost_access(A_STATUS, 1'b0, other);
    check(!data[SF_REF_LOST] && !other[STATUS_REF_LOST],
          $sformatf("clear after the restart: SYS_FAULT %h STATUS %h", data, other));
    check_sys_irq("after the clear");
    rd(A_REF_SCRATCH, data);
    wait_slots(1);
  end
endtask

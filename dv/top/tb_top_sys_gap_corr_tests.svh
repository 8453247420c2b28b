// Top-level test of a holdover correction whose tick falls into a short clk_sys gap

// A clk_sys fault of 0.3% is confirmed by the fast check at position 17 of the fifth slot after
// its onset, and the servo enters holdover at position 32 of that slot. With the servo clamp at
// 1,000 ppm the trims stand at the clamp for the last three slots before, so the restore hands
// over a correction of about 70 ns. The slow and phase checks are kept out by their thresholds,
// because their restore depth would reach back into the fault of an earlier case.
localparam real SYS_GAP_CORR_PPM = 3000.0;
localparam int  SYS_GAP_CORR_ONSET = 512;
localparam int  SYS_GAP_CORR_TRIM_PHASE = 100;
localparam int  SYS_GAP_CORR_FAULT_SLOTS = 10;
localparam int  SYS_GAP_CORR_SWITCH_FIRST = 17;
localparam int  SYS_GAP_CORR_SWITCH_LAST = 28;
localparam logic [31:0] SYS_GAP_CORR_CLAMP = 32'd85_899_345;
// slot position of the tick whose bundle carries hold_corr_valid (c + 2)
localparam int  SYS_GAP_CORR_TICK = 43;
localparam int  SYS_GAP_CORR_BEFORE = 30;
localparam int  SYS_GAP_CORR_AFTER = 90;
localparam int  SYS_GAP_CORR_DECAY_FROM = 100;
localparam int  SYS_GAP_CORR_DECAY_TICKS = 1024;
// A tick is observed 7 or 8 clk_sys cycles after the one before, and the interpolator holds at
// its clamp for at most one of them, so the offset moves in at least 6 of every 7.2 cycles.
localparam real SYS_GAP_CORR_DECAY_SHARE = 0.8;
localparam real SYS_GAP_CORR_MIN_NS = 20.0;
localparam int  SYS_GAP_CORR_RETURN_SLOTS = 30;
localparam int  SYS_GAP_CORR_LEAVE_SLOTS = 6;

typedef struct {
  int  first;       // first missed clk_ref edge, relative to the tick with hold_corr_valid
  int  edges;       // clk_ref edges inside the gap
  real stop_ns;     // clk_sys stops at its last edge this far before the first missed edge
  real restart_ns;  // and restarts this far after the last one
  int  direction;   // clk_sys fault, +1 fast (negative correction) or -1 slow
} sys_gap_corr_case_t;

// The last clk_sys edge before a gap stays at least 3 ns after the clk_ref edge before it, and the
// restart 3 ns before the next one, so that the edges a gap spans do not depend on near edges.
sys_gap_corr_case_t sys_gap_corr_cases[$] = '{
    '{0, 2, 4.0, 6.0, 1},
    '{0, 2, 1.5, 16.0, -1},
    '{1, 2, 3.0, 3.0, 1},
    '{1, 2, 12.0, 5.0, -1},
    '{-1, 2, 5.0, 9.0, 1},
    '{-1, 2, 2.0, 3.0, -1},
    '{0, 1, 6.0, 7.0, -1},
    '{0, 1, 14.0, 17.0, 1},
    '{1, 1, 8.0, 12.0, 1},
    '{1, 1, 14.0, 17.0, -1},
    '{0, 4, 5.0, 8.0, 1},
    '{0, 4, 3.0, 12.0, -1}
};

bit  sys_gap_corr_watch_run = 1'b0;
real sys_gap_corr_base_ns;
real sys_gap_corr_high_ns;
real sys_gap_corr_low_ns;
int  sys_gap_corr_guard = 0;
int  sys_gap_corr_invalid = 0;
int  sys_gap_corr_off_secondary = 0;
int  sys_gap_corr_not_decaying = 0;
int  sys_gap_corr_decreases = 0;

// Output lead over crystal time, at the eighth clk_sys edge after the falling clk_ref edge of a tick
task automatic sys_gap_corr_sample(input longint tick, output real lead_ns, output longint edge_count);
  stall_step_wait_tick(tick);
  repeat (8) @(posedge clk_sys);
  #0.05;
  lead_ns = ns_of(tb_time) - crystal_ns();
  edge_count = sys_edges;
endtask

function automatic void sys_gap_corr_clear_watch(real base_ns);
  sys_gap_corr_base_ns = base_ns;
  sys_gap_corr_high_ns = 0.0;
  sys_gap_corr_low_ns = 0.0;
  sys_gap_corr_guard = 0;
  sys_gap_corr_invalid = 0;
  sys_gap_corr_off_secondary = 0;
  sys_gap_corr_not_decaying = 0;
  sys_gap_corr_decreases = 0;
endfunction

// Output against the lead of the last sample, every clk_sys cycle
task automatic sys_gap_corr_watch();
  logic [95:0] previous;
  bit          started;
  started = 1'b0;
  sys_gap_corr_watch_run = 1'b1;
  while (sys_gap_corr_watch_run) begin
    real relative_ns;
    @(posedge clk_sys);
    #0.05;
    if (started && tb_time < previous) sys_gap_corr_decreases++;
    previous = tb_time;
    started = 1'b1;
    if (tb_status[2] === 1'b1) sys_gap_corr_guard++;
    if (tb_status[0] !== 1'b1) sys_gap_corr_off_secondary++;
    if (tb_status[3] !== 1'b1) sys_gap_corr_not_decaying++;
    if (tb_valid !== 1'b1) begin
      sys_gap_corr_invalid++;
      continue;
    end
    relative_ns = ns_of(tb_time) - crystal_ns() - sys_gap_corr_base_ns;
    if (relative_ns > sys_gap_corr_high_ns) sys_gap_corr_high_ns = relative_ns;
    if (relative_ns < sys_gap_corr_low_ns) sys_gap_corr_low_ns = relative_ns;
  end
endtask

task automatic sys_gap_corr_setup();
  cfg_write_t writes[$];
  longint done_tick;
  bit error;
  agent.unlock();
  wait_slots(2);
  wait_tick_phase(200);
  writes.push_back(cw(A_SERVO_CLAMP, SYS_GAP_CORR_CLAMP));
  writes.push_back(cw(A_DET_SLOW_THR, 32'hFFFE_FFFF));
  writes.push_back(cw(A_DET_PHASE_THR, 32'hFFFE_FFFF));
  // the fast check fails over without a rollback, servo saturation only logs
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 3), 32'h02D));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
  writes.push_back(cw(A_GRACE, 32'd1));
  writes.push_back(cw(A_FO_CTRL, 32'd1));
  commit(writes, error);
  check(!error, "configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(3);
endtask

// Fault onset, the trims of every slot until the switch, and the switch tick. clk_sys returns to
// nominal as soon as the output is on the secondary.
task automatic sys_gap_corr_fault(input int direction, ref int trims[$], output longint switch_tick);
  int trim;
  longint limit;
  trims.delete();
  wait_tick_phase(SYS_GAP_CORR_TRIM_PHASE);
  read_trim(trim);
  trims.push_back(trim);
  wait_tick_phase(SYS_GAP_CORR_ONSET);
  u_osc_sys.set_ppm(real'(direction) * SYS_GAP_CORR_PPM);
  limit = model.tick + longint'(SYS_GAP_CORR_FAULT_SLOTS) * SLOT_TICKS;
  switch_tick = -1;
  while (switch_tick < 0 && model.tick < limit) begin
    @(negedge clk_ref);
    if (tb_status[0] === 1'b1) begin
      switch_tick = model.tick;
      u_osc_sys.set_ppm(0.0);
    end else if (ref_phase == SYS_GAP_CORR_TRIM_PHASE) begin
      read_trim(trim);
      trims.push_back(trim);
    end
  end
  u_osc_sys.set_ppm(0.0);
endtask

// The correction that the trims give when the restore reaches back to the slot of the onset
function automatic real sys_gap_corr_expected(int trims[$], int restored);
  real excess;
  excess = 0.0;
  foreach (trims[i]) excess += real'(longint'(trims[i]) - longint'(restored));
  return -real'(SLOT_TICKS) * excess / 4294967296.0;
endfunction

task automatic sys_gap_corr_episode(input int index, input sys_gap_corr_case_t run, output bit passed);
  int          trims[$];
  int          restored;
  logic [31:0] data;
  longint      switch_tick;
  longint      slot_start;
  longint      hold_tick;
  longint      reference_tick;
  longint      first_missed;
  longint      edges_before;
  longint      edges_after;
  longint      edges_from;
  longint      edges_to;
  realtime     reference_time;
  realtime     first_time;
  realtime     last_edge;
  realtime     first_edge;
  real         lead_before;
  real         lead_after;
  real         lead_from;
  real         lead_to;
  real         hold_corr_ns;
  real         pri_inc_ns;
  real         slew_ns;
  real         clamp_ns;
  real         bound_ns;
  real         lag_ns;
  real         moved_ns;
  real         decay_max_ns;
  real         decay_ns;
  real         low_ns;
  real         high_ns;
  int          invalid;
  int          position;
  int          edges_seen;
  int          errors_before;
  string       what;

  errors_before = stall_step_errors();
  pri_inc_ns = ns_of(96'(model.pri_inc()));
  slew_ns = ns_of(model.pri_slew_step());
  clamp_ns = real'(SYS_GAP_CORR_CLAMP) / 4294967296.0;
  what = $sformatf("case %0d (first missed edge c+2%s%0d, %0d edges, stop %.1f ns before, restart %.1f ns after, clk_sys %s)",
                   index, run.first < 0 ? "-" : "+", run.first < 0 ? -run.first : run.first, run.edges,
                   run.stop_ns, run.restart_ns, run.direction > 0 ? "fast" : "slow");
  clear_fault_status();

  // fault, switch and the slot of the holdover entry
  sys_gap_corr_fault(run.direction, trims, switch_tick);
  check(switch_tick >= 0, $sformatf("%s: no failover within %0d slots of the onset", what, SYS_GAP_CORR_FAULT_SLOTS));
  if (switch_tick < 0) begin
    passed = 1'b0;
    return;
  end
  position = int'(switch_tick % SLOT_TICKS);
  slot_start = switch_tick - longint'(position);
  hold_tick = slot_start + SYS_GAP_CORR_TICK;
  check(position >= SYS_GAP_CORR_SWITCH_FIRST && position <= SYS_GAP_CORR_SWITCH_LAST,
        $sformatf("%s: output on the secondary at slot position %0d, expected the fast check's confirmation at %0d",
                  what, position, SYS_GAP_CORR_SWITCH_FIRST));

  // the output against crystal time from before the gap to after the correction's load
  sys_gap_corr_sample(slot_start + SYS_GAP_CORR_BEFORE, lead_before, edges_before);
  sys_gap_corr_clear_watch(lead_before);
  fork
    sys_gap_corr_watch();
  join_none
  stall_step_wait_tick(hold_tick + run.first - 3);
  reference_tick = model.tick;
  reference_time = crystal_edge_time;
  first_time = reference_time + real'(hold_tick + run.first - reference_tick) * REF_PERIOD_NS;
  sys_gap_stall(first_time - run.stop_ns,
                run.stop_ns + real'(run.edges - 1) * REF_PERIOD_NS + run.restart_ns, first_time,
                REF_PERIOD_NS, run.restart_ns, run.edges >= 2, last_edge, first_edge);
  first_missed = reference_tick + longint'($floor((last_edge - reference_time) / REF_PERIOD_NS)) + 1;
  edges_seen = 0;
  while (reference_time + real'(first_missed + longint'(edges_seen) - reference_tick) * REF_PERIOD_NS < first_edge)
    edges_seen++;
  check(first_missed == hold_tick + longint'(run.first) && edges_seen == run.edges,
        $sformatf("%s: gap of %.3f ns missed %0d edges from tick %0d, correction tick %0d", what,
                  first_edge - last_edge, edges_seen, first_missed, hold_tick));
  sys_gap_corr_sample(slot_start + SYS_GAP_CORR_AFTER, lead_after, edges_after);
  sys_gap_corr_watch_run = 1'b0;
  low_ns = sys_gap_corr_low_ns;
  high_ns = sys_gap_corr_high_ns;
  invalid = sys_gap_corr_invalid;

  // The offset takes the correction up at the load that follows the gap, so the output keeps to
  // crystal time. Its secondary runs at the clamped trim until the restore, and the offset decays.
  lag_ns = first_edge - last_edge;
  moved_ns = lead_after - lead_before;
  bound_ns = 2.0 * pri_inc_ns + real'(edges_after - edges_before) * slew_ns +
      real'(SYS_GAP_CORR_AFTER - SYS_GAP_CORR_BEFORE) * clamp_ns + 0.5;
  check(moved_ns <= bound_ns && moved_ns >= -bound_ns,
        $sformatf("%s: output moved %.3f ns against crystal time over the gap and the correction, bound %.3f ns",
                  what, moved_ns, bound_ns));
  check(sys_gap_corr_high_ns <= bound_ns,
        $sformatf("%s: output ran %.3f ns ahead of its lead before the gap, bound %.3f ns", what,
                  sys_gap_corr_high_ns, bound_ns));
  check(sys_gap_corr_low_ns >= -(lag_ns + REF_PERIOD_NS + bound_ns),
        $sformatf("%s: output fell %.3f ns behind its lead before the gap, bound %.3f ns (gap %.3f ns and one tick)",
                  what, -sys_gap_corr_low_ns, lag_ns + REF_PERIOD_NS + bound_ns, lag_ns));
  check(sys_gap_corr_guard == 0, $sformatf("%s: monotonic guard held the output in %0d cycles", what,
                                           sys_gap_corr_guard));
  check(sys_gap_corr_decreases == 0, $sformatf("%s: tb_time decreased %0d times", what, sys_gap_corr_decreases));
  check(sys_gap_corr_off_secondary == 0, $sformatf("%s: output off the secondary in %0d cycles", what,
                                                   sys_gap_corr_off_secondary));
  if (run.edges >= 2)
    check(invalid >= SYS_GAP_SEEN_CYCLES, $sformatf("%s: tb_valid low in %0d cycles after a gap over %0d edges", what,
                                                    invalid, run.edges));
  else
    check(invalid == 0, $sformatf("%s: tb_valid low in %0d cycles after a gap over one edge", what, invalid));
  rd(A_FAULT_STATUS_LO, data);
  check(!data[12], $sformatf("%s: monotonic guard fault (12) confirmed, FAULT_STATUS_LO %h", what, data));
  check(data[3], $sformatf("%s: fast check fault (3) not confirmed, FAULT_STATUS_LO %h", what, data));

  // the restore and the size of the correction it handed over
  rd(A_SERVO_STATUS, data);
  check(data[0] && data[5:4] == 2'd1 && !data[3],
        $sformatf("%s: SERVO_STATUS %h, expected holdover restored by the fast check within the history", what,
                  data));
  read_trim(restored);
  hold_corr_ns = sys_gap_corr_expected(trims, restored);
  check(hold_corr_ns * real'(run.direction) <= -SYS_GAP_CORR_MIN_NS,
        $sformatf("%s: correction of %.3f ns from the trims, the stimulus needs at least %.1f ns against the fault",
                  what, hold_corr_ns, SYS_GAP_CORR_MIN_NS));

  // the offset decays on after the correction, toward the secondary
  sys_gap_corr_sample(slot_start + SYS_GAP_CORR_DECAY_FROM, lead_from, edges_from);
  sys_gap_corr_clear_watch(lead_from);
  fork
    sys_gap_corr_watch();
  join_none
  sys_gap_corr_sample(slot_start + SYS_GAP_CORR_DECAY_FROM + SYS_GAP_CORR_DECAY_TICKS, lead_to, edges_to);
  sys_gap_corr_watch_run = 1'b0;
  decay_max_ns = real'(edges_to - edges_from) * slew_ns;
  decay_ns = -real'(run.direction) * (lead_to - lead_from -
                                      real'(SYS_GAP_CORR_DECAY_TICKS) * real'(restored) / 4294967296.0);
  check(decay_ns <= decay_max_ns + 2.0 * pri_inc_ns && decay_ns >= SYS_GAP_CORR_DECAY_SHARE * decay_max_ns - 2.0 * pri_inc_ns,
        $sformatf("%s: offset decayed by %.3f ns over %0d ticks, expected %.3f to %.3f ns", what, decay_ns,
                  SYS_GAP_CORR_DECAY_TICKS, SYS_GAP_CORR_DECAY_SHARE * decay_max_ns, decay_max_ns));
  check(sys_gap_corr_not_decaying == 0 && sys_gap_corr_off_secondary == 0 && sys_gap_corr_guard == 0,
        $sformatf("%s: in %0d cycles of the decay the output was off the secondary, in %0d not decaying, in %0d held",
                  what, sys_gap_corr_off_secondary, sys_gap_corr_not_decaying, sys_gap_corr_guard));

  passed = stall_step_errors() == errors_before;
  $display("sys gap corr %s: output on the secondary at position %0d of slot %0d, correction %.3f ns from %0d trims, gap %.3f ns from %.3f ns before the edge of tick %0d",
           what, position, slot_start / SLOT_TICKS, hold_corr_ns, trims.size(), lag_ns,
           first_time - last_edge, first_missed);
  $display("sys gap corr %s: output moved %.3f ns against crystal time (bound %.3f), from %.3f to %.3f ns around it, tb_valid low %0d cycles, offset decayed %.3f of %.3f ns, %s",
           what, moved_ns, bound_ns, low_ns, high_ns, invalid, decay_ns,
           decay_max_ns, passed ? "testbench checks pass" : "testbench checks FAIL");
endtask

// Failback once the fast check has cleared, then the servo leaves holdover and updates again
task automatic sys_gap_corr_recover(input string what, output bit ready);
  logic [31:0] data;
  fork
    wait (tb_status[0] === 1'b0);
    wait_slots(SYS_GAP_CORR_RETURN_SLOTS);
  join_any
  disable fork;
  check(tb_status[0] === 1'b0, $sformatf("%s: no failback within %0d slots", what, SYS_GAP_CORR_RETURN_SLOTS));
  data = 32'h1;
  for (int slot = 0; slot < SYS_GAP_CORR_LEAVE_SLOTS && data[0]; slot++) begin
    wait_tick_phase(SYS_GAP_CORR_TRIM_PHASE);
    rd(A_SERVO_STATUS, data);
  end
  check(!data[0], $sformatf("%s: servo still in holdover %0d slots after the failback", what,
                            SYS_GAP_CORR_LEAVE_SLOTS));
  wait_slots(2);
  ready = tb_status[0] === 1'b0 && !data[0];
endtask

// +case=N runs planned case N alone
task automatic test_sys_gap_corr();
  int order[$];
  int only;
  int count;
  int failed;
  bit passed;
  bit ready;
  reseed_from_plusarg();
  if ($value$plusargs("case=%d", only)) begin
    check(only >= 0 && only < sys_gap_corr_cases.size(), $sformatf("no planned case %0d", only));
    if (only >= 0 && only < sys_gap_corr_cases.size()) order.push_back(only);
  end else begin
    foreach (sys_gap_corr_cases[i]) order.push_back(i);
  end
  sys_gap_corr_setup();
  count = 0;
  failed = 0;
  foreach (order[i]) begin
    sys_gap_corr_episode(order[i], sys_gap_corr_cases[order[i]], passed);
    count++;
    if (!passed) failed++;
    sys_gap_corr_recover($sformatf("case %0d", order[i]), ready);
    if (!ready) begin
      check(1'b0, $sformatf("sweep ended after case %0d, %0d cases not run", order[i], order.size() - i - 1));
      break;
    end
  end
  $display("sys gap corr: %0d cases run, %0d failed", count, failed);
  check(count == order.size(), $sformatf("%0d of %0d cases run", count, order.size()));
endtask

task automatic run_sys_gap_corr_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "sys_gap_corr": test_sys_gap_corr();
    default: known = 1'b0;
  endcase
endtask

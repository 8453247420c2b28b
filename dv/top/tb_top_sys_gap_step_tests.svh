// Top-level test of a step whose apply tick falls into a short clk_sys gap

// At nominal clocks 36 clk_sys periods are exactly 5 clk_ref periods, so a write started at the
// same tick phase of that period meets the same edges and gets the same apply tick. The clk_sys
// edges then fall on a grid of a fifth of the clk_sys period against the clk_ref edges, and a
// restart is placed half a grid step away from it, so that no two edges ever coincide.
localparam int  SYS_GAP_ALIGN_TICKS = 5;
localparam int  SYS_GAP_PHASES = 5;
localparam real SYS_GAP_GRID_NS = SYS_PERIOD_NS / 5.0;
localparam int  SYS_GAP_STATUS_TICKS = 20;
// the first pair judged comes after the reload of a declared gap, and it is read before a second
// pair could confirm a band fault
localparam int  SYS_GAP_PAIR_TICKS = 8;
localparam int  SYS_GAP_PAIR_READ_TICKS = 6;
localparam int  SYS_GAP_SETTLE_TICKS = 200;
localparam int  SYS_GAP_VALID_TICKS = 10;
localparam int  SYS_GAP_SEEN_CYCLES = 17;
localparam int  SYS_GAP_CALIBRATE_TICKS = 14;
localparam real SYS_GAP_RECOVERY_NS = 150.0;
localparam int  SYS_GAP_RECOVERY_TICKS = 40;

typedef struct {
  int  first;     // first missed clk_ref edge, relative to the apply tick
  int  edges;     // clk_ref edges inside the gap
  real gap_ns;
} sys_gap_case_t;

// Planned cases. The gap runs from the last clk_sys edge before the first missed clk_ref edge to
// the first clk_sys edge after the restart, and the placement is checked against the edges seen.
sys_gap_case_t sys_gap_cases[$] = '{
    '{0, 1, 14.0},
    '{-1, 1, 14.0},
    '{-2, 2, 30.0},
    '{-1, 2, 24.0},
    '{-1, 2, 34.0},
    '{1, 2, 26.0},
    '{1, 2, 37.0},
    '{-2, 3, 58.0},
    '{1, 3, 50.0},
    '{0, 2, 24.0},
    '{0, 2, 28.0},
    '{0, 2, 32.0},
    '{0, 2, 36.0},
    '{0, 2, 39.0},
    '{-1, 4, 65.0},
    '{0, 3, 45.0},
    '{0, 3, 55.0},
    '{0, 4, 70.0},
    '{0, 5, 85.0},
    '{0, 5, 96.0}
};

bit          sys_gap_watch_run = 1'b0;
logic [95:0] sys_gap_jump = '0;
longint      sys_gap_jump_tick = -1;
longint      sys_gap_jump_edge = -1;
longint      sys_gap_tick_history[16];
int          sys_gap_off_primary = 0;
logic [5:0]  sys_gap_first_status = '0;
int          sys_gap_invalid = 0;
int          sys_gap_invalid_run = 0;
int          sys_gap_longest_invalid = 0;
realtime     sys_gap_last_invalid = 0.0;

// What clk_sys makes of the tick at the given distance from the apply tick
function automatic string sys_gap_fate(sys_gap_case_t run, int distance);
  if (distance < run.first || distance > run.first + run.edges - 1) return "observed";
  if (distance == run.first + run.edges - 1) return "observed at the restart";
  return "skipped";
endfunction

function automatic bit sys_gap_skips_apply(sys_gap_case_t run);
  return sys_gap_fate(run, 0) == "skipped";
endfunction

// Output status and validity every clk_sys cycle, and the tick of an expected jump
task automatic sys_gap_watch();
  logic [95:0] previous;
  bit          previous_valid;
  previous_valid = 1'b0;
  sys_gap_watch_run = 1'b1;
  while (sys_gap_watch_run) begin
    @(posedge clk_sys);
    #0.05;
    sys_gap_tick_history[sys_edges % 16] = model.tick;
    if (tb_status !== 6'h0) begin
      if (sys_gap_off_primary == 0) sys_gap_first_status = tb_status;
      sys_gap_off_primary++;
    end
    if (tb_valid !== 1'b1) begin
      sys_gap_invalid++;
      sys_gap_invalid_run++;
      if (sys_gap_invalid_run > sys_gap_longest_invalid) sys_gap_longest_invalid = sys_gap_invalid_run;
      sys_gap_last_invalid = $realtime;
    end else begin
      sys_gap_invalid_run = 0;
    end

    // tb_time is the source of 9 cycles earlier, and the jump gets the tick of that cycle
    if (sys_gap_jump != '0 && previous_valid && tb_valid === 1'b1 &&
        tb_time - previous == 96'(model.pri_inc()) + sys_gap_jump) begin
      sys_gap_jump_tick = sys_gap_tick_history[(sys_edges - 9) % 16];
      sys_gap_jump_edge = sys_edges;
    end
    previous = tb_time;
    previous_valid = tb_valid === 1'b1;
  end
endtask

function automatic void sys_gap_clear_watch();
  sys_gap_off_primary = 0;
  sys_gap_first_status = '0;
  sys_gap_invalid = 0;
  sys_gap_invalid_run = 0;
  sys_gap_longest_invalid = 0;
  sys_gap_last_invalid = 0.0;
endfunction

// Between two edges of a tick that starts the 5-tick period, with that tick and its edge time
task automatic sys_gap_align(output longint tick, output realtime edge_time);
  do @(negedge clk_ref); while (model.tick % SYS_GAP_ALIGN_TICKS != 0);
  tick = model.tick;
  edge_time = crystal_edge_time;
  #1;
endtask

task automatic sys_gap_write_amount(input longint amount_ns);
  wr(A_OP_AMOUNT_LO, amount_ns[31:0]);
  wr(A_OP_AMOUNT_HI, amount_ns[63:32]);
endtask

// The OP_CTRL write starts at the first clk_sys falling edge, without the agent's random gap
task automatic sys_gap_write_step(input string what, output realtime done_time);
  logic [31:0] data;
  bit error;
  agent.access(A_OP_CTRL, 1'b1, 32'(OP_KIND_STEP), data, error, 4'hF, 3'b001, 1'b1);
  done_time = $realtime;
  check(!error, $sformatf("%s: step refused", what));
endtask

// Apply tick of a step written at the start of the 5-tick period, in ticks after that start. Reads
// back to back show OP_STATUS.applied within 6 clk_sys cycles of the edge of the apply tick, so
// before the next tick. Two steps must agree, and each must reach the output exactly once, by the
// observation of the tick after the apply tick.
task automatic sys_gap_calibrate(input string what, output int lag, output int jump_cycles);
  int          lags[2];
  logic [31:0] data;
  longint      tick;
  longint      applied_tick;
  longint      applied_edge;
  realtime     edge_time;
  realtime     done_time;
  longint      amount_ns;
  int          steps_before;
  bit          error;

  for (int i = 0; i < 2; i++) begin
    amount_ns = stall_step_amount();
    steps_before = tsb.steps_seen;
    sys_gap_write_amount(amount_ns);
    sys_gap_jump = 96'(amount_ns) << 32;
    sys_gap_jump_tick = -1;
    sys_gap_align(tick, edge_time);
    sys_gap_write_step(what, done_time);
    applied_tick = -1;
    while (applied_tick < 0 && model.tick < tick + SYS_GAP_CALIBRATE_TICKS) begin
      agent.access(A_OP_STATUS, 1'b0, 32'h0, data, error, 4'h0, 3'b001, 1'b1);
      if (data[OP_APPLIED]) begin
        applied_tick = model.tick;
        applied_edge = sys_edges;
      end
    end
    stall_step_wait_tick(tick + SYS_GAP_CALIBRATE_TICKS);
    sys_gap_jump = '0;
    rd(A_OP_STATUS, data);
    check(data[5:0] == 6'h14, $sformatf("%s: OP_STATUS %h after the calibration step, expected 14", what,
                                        data[5:0]));
    check(applied_tick >= 0, $sformatf("%s: OP_STATUS.applied not seen within %0d ticks of the calibration step",
                                       what, SYS_GAP_CALIBRATE_TICKS));
    check(sys_gap_jump_tick >= applied_tick && sys_gap_jump_tick <= applied_tick + 1,
          $sformatf("%s: calibration step of %0d ns applied at tick %0d, at the output from tick %0d", what,
                    amount_ns, applied_tick, sys_gap_jump_tick));
    check(tsb.steps_seen - steps_before == 1,
          $sformatf("%s: time model saw %0d calibration steps", what, tsb.steps_seen - steps_before));
    lags[i] = int'(applied_tick - tick);
    jump_cycles = int'(sys_gap_jump_edge - applied_edge);
  end
  check(lags[0] == lags[1], $sformatf("%s: calibration steps applied %0d and %0d ticks after the write", what,
                                      lags[0], lags[1]));
  lag = lags[1];
endtask

// The time nearest to time_ns whose distance from origin is offset_ns modulo step_ns
function automatic realtime sys_gap_snap(realtime time_ns, realtime origin, real step_ns, real offset_ns);
  real phase_ns;
  phase_ns = time_ns - origin - offset_ns;
  phase_ns = phase_ns - step_ns * $floor(phase_ns / step_ns);
  if (phase_ns > step_ns / 2.0) phase_ns = phase_ns - step_ns;
  return time_ns - phase_ns;
endfunction

// clk_sys stops after its last edge before edge_time and restarts about gap_ns later, at the
// restart time that snap_origin, snap_step_ns and snap_offset_ns select. Returns the last edge
// before and the first edge after the gap.
task automatic sys_gap_stall(input realtime edge_time, input real gap_ns, input realtime snap_origin,
                             input real snap_step_ns, input real snap_offset_ns, input bit disturbs,
                             output realtime last_edge, output realtime first_edge);
  realtime restart;

  if ($realtime < edge_time - 2.0 * SYS_PERIOD_NS) #(edge_time - 2.0 * SYS_PERIOD_NS - $realtime);
  do @(posedge clk_sys); while ($realtime + SYS_PERIOD_NS <= edge_time);
  last_edge = $realtime;
  #0.01;
  u_osc_sys.stop();
  model.sys_stop_event();
  if (disturbs) slot_disturbed = 1'b1;

  restart = sys_gap_snap(last_edge + gap_ns, snap_origin, snap_step_ns, snap_offset_ns);
  #(restart - SYS_PERIOD_NS / 2.0 - $realtime);
  u_osc_sys.start();
  model.sys_start_event();
  @(posedge clk_sys);
  first_edge = $realtime;
  if (disturbs) slot_disturbed = 1'b1;
endtask

// A stall long enough for a reload, which brings the primary back to the secondary, so a case
// starts without the time that an earlier short gap lost. Its restart sets the clk_sys phase to
// one of the five that the grid allows against a tick at the start of the 5-tick period.
task automatic sys_gap_recover(input int phase);
  realtime last_edge;
  realtime first_edge;
  realtime origin;
  wait_ticks($urandom_range(20, 60));
  #(seed_uniform_ns(0.0, REF_PERIOD_NS));
  origin = crystal_edge_time - real'(model.tick % SYS_GAP_ALIGN_TICKS) * REF_PERIOD_NS;
  sys_gap_stall($realtime + 2.0 * SYS_PERIOD_NS, SYS_GAP_RECOVERY_NS, origin, SYS_PERIOD_NS,
                (real'(phase) + 0.5) * SYS_GAP_GRID_NS, 1'b1, last_edge, first_edge);
  wait_ticks(SYS_GAP_RECOVERY_TICKS);
endtask

task automatic sys_gap_episode(input int index, input int phase, input sys_gap_case_t run, output bit passed);
  logic [31:0] status_early;
  logic [31:0] status_late;
  logic [31:0] faults;
  logic [95:0] time_before;
  logic [95:0] time_after;
  logic [95:0] expected_advance;
  longint      edges_before;
  longint      edges_after;
  longint      exact_before;
  longint      exact_after;
  longint      amount_ns;
  longint      align_tick;
  longint      apply_tick;
  longint      first_missed;
  longint      offset_tick;
  longint      restart_tick;
  longint      pair_tick;
  realtime     align_time;
  realtime     edge_time;
  realtime     done_time;
  realtime     last_edge;
  realtime     first_edge;
  realtime     before_time;
  real         offset_before_ns;
  real         offset_ns;
  real         late_offset_ns;
  real         expected_ns;
  real         bound_ns;
  real         late_bound_ns;
  real         lost_ns;
  real         phase_moved_ns;
  real         pri_inc_ns;
  int          lag;
  int          jump_cycles;
  int          edges_seen;
  int          errors_before;
  int          steps_before;
  bit          reload;
  string       what;

  errors_before = stall_step_errors();
  pri_inc_ns = ns_of(96'(model.pri_inc()));
  amount_ns = stall_step_amount();
  reload = run.edges >= 3;
  what = $sformatf("case %0d phase %0d (first missed edge A%s%0d, %0d edges, gap %.1f ns, step %0d ns)", index,
                   phase, run.first < 0 ? "-" : "+", run.first < 0 ? -run.first : run.first, run.edges,
                   run.gap_ns, amount_ns);
  sys_gap_calibrate(what, lag, jump_cycles);

  // state before the step
  wait_ticks(SNAP_TICKS);
  seed_read_offset(offset_before_ns);
  offset_tick = model.tick;
  check(offset_before_ns <= 2.0 * pri_inc_ns && offset_before_ns >= -2.0 * pri_inc_ns,
        $sformatf("%s: XC_OFFSET %.3f ns before the step, expected the primary on the secondary", what,
                  offset_before_ns));
  stall_step_sample(time_before, edges_before, exact_before);
  before_time = $realtime;
  steps_before = tsb.steps_seen;
  sys_gap_clear_watch();

  // the step and the gap around its apply tick
  sys_gap_write_amount(amount_ns);
  sys_gap_align(align_tick, align_time);
  apply_tick = align_tick + longint'(lag);
  edge_time = align_time + real'(apply_tick + longint'(run.first) - align_tick) * REF_PERIOD_NS;
  fork
    sys_gap_write_step(what, done_time);
    sys_gap_stall(edge_time, run.gap_ns, align_time, SYS_GAP_GRID_NS, SYS_GAP_GRID_NS / 2.0, run.edges >= 2,
                  last_edge, first_edge);
  join
  restart_tick = model.tick;

  // placement against the clk_ref edges of the run
  first_missed = align_tick + longint'($floor((last_edge - align_time) / REF_PERIOD_NS)) + 1;
  edges_seen = 0;
  while (align_time + real'(first_missed + longint'(edges_seen) - align_tick) * REF_PERIOD_NS < first_edge)
    edges_seen++;
  lost_ns = (first_edge - last_edge) - pri_inc_ns;
  check(done_time < last_edge, $sformatf("%s: OP_CTRL write ended %.3f ns after clk_sys stopped", what,
                                         done_time - last_edge));
  check(first_missed == apply_tick + longint'(run.first) && edges_seen == run.edges,
        $sformatf("%s: gap of %.3f ns missed %0d edges from tick %0d, apply tick %0d", what, first_edge - last_edge,
                  edges_seen, first_missed, apply_tick));

  // the offset of the first pair after the gap, then OP_STATUS
  pair_tick = (restart_tick + SYS_GAP_PAIR_TICKS + SNAP_TICKS - 1) / SNAP_TICKS * SNAP_TICKS;
  stall_step_wait_tick(pair_tick + SYS_GAP_PAIR_READ_TICKS);
  seed_read_offset(offset_ns);

  // A reload puts the primary on the secondary. Without one, the primary keeps its offset less
  // the time it lost, which is the gap less one PRI_INC.
  expected_ns = reload ? 0.0 : offset_before_ns - lost_ns;
  bound_ns = reload ? stall_step_offset_bound(model.tick - restart_tick)
                    : stall_step_offset_bound(model.tick - offset_tick + SNAP_TICKS);
  check(offset_ns - expected_ns <= bound_ns && expected_ns - offset_ns <= bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns at the pair of tick %0d, expected %.3f +- %.3f ns", what, offset_ns,
                  pair_tick, expected_ns, bound_ns));
  stall_step_wait_tick(restart_tick + SYS_GAP_STATUS_TICKS);
  rd(A_OP_STATUS, status_early);
  check(status_early[5:0] == 6'h14, $sformatf("%s: OP_STATUS %h %0d ticks after the restart, expected 14", what,
                                              status_early[5:0], model.tick - restart_tick));

  // faults, OP_STATUS and the output once a band fault would have confirmed
  stall_step_wait_tick(restart_tick + SYS_GAP_SETTLE_TICKS);
  seed_read_offset(late_offset_ns);
  late_bound_ns = reload ? stall_step_offset_bound(model.tick - restart_tick)
                         : stall_step_offset_bound(model.tick - offset_tick + SNAP_TICKS);
  check(late_offset_ns - expected_ns <= late_bound_ns && expected_ns - late_offset_ns <= late_bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns %0d ticks after the gap, expected %.3f +- %.3f ns", what, late_offset_ns,
                  SYS_GAP_SETTLE_TICKS, expected_ns, late_bound_ns));
  rd(A_OP_STATUS, status_late);
  check(status_late[5:0] == 6'h14, $sformatf("%s: OP_STATUS %h %0d ticks after the restart, expected 14", what,
                                             status_late[5:0], SYS_GAP_SETTLE_TICKS));
  rd(A_FAULT_STATUS_LO, faults);
  seed_check_faults(what);
  stall_step_sample(time_after, edges_after, exact_after);

  // Without a reload the output advances by exactly PRI_INC a cycle and the step once. A reload
  // moves the primary by its lead over the secondary, which XC_OFFSET showed before the step.
  phase_moved_ns = (ns_of(time_after) - $realtime) - (ns_of(time_before) - before_time) - real'(amount_ns);
  if (reload) begin
    bound_ns = stall_step_offset_bound(model.tick - offset_tick + SNAP_TICKS) + pri_inc_ns;
    check(phase_moved_ns + offset_before_ns <= bound_ns && -phase_moved_ns - offset_before_ns <= bound_ns,
          $sformatf("%s: output moved by %.3f ns against true time beside the step, expected %.3f +- %.3f ns",
                    what, phase_moved_ns, -offset_before_ns, bound_ns));
  end else begin
    expected_advance = 96'(edges_after - edges_before) * 96'(model.pri_inc()) + (96'(amount_ns) << 32);
    check(time_after - time_before == expected_advance,
          $sformatf("%s: tb_time advanced by %.6f ns over %0d cycles, expected %.6f ns", what,
                    ns_of(time_after - time_before), edges_after - edges_before, ns_of(expected_advance)));
  end
  check(tsb.steps_seen - steps_before <= 1,
        $sformatf("%s: time model saw %0d steps at the output", what, tsb.steps_seen - steps_before));

  // output status over the case
  check(sys_gap_off_primary == 0, $sformatf("%s: output off the primary in %0d cycles, first tb_status %h", what,
                                            sys_gap_off_primary, sys_gap_first_status));
  if (run.edges >= 2)
    check(sys_gap_longest_invalid >= SYS_GAP_SEEN_CYCLES,
          $sformatf("%s: tb_valid low for at most %0d cycles in a row after the gap", what,
                    sys_gap_longest_invalid));
  else
    check(sys_gap_invalid == 0, $sformatf("%s: tb_valid low in %0d cycles after a gap over one edge", what,
                                          sys_gap_invalid));
  check(sys_gap_last_invalid < first_edge + real'(SYS_GAP_VALID_TICKS) * REF_PERIOD_NS,
        $sformatf("%s: tb_valid low %.1f ns after the restart", what, sys_gap_last_invalid - first_edge));

  passed = stall_step_errors() == errors_before;
  $display("sys gap %s: apply tick %0d (%0d after the write, the output stepped %0d cycles after OP_STATUS.applied was read), gap %.3f ns from %.3f ns before the edge, apply tick %s, the tick before it %s",
           what, apply_tick, lag, jump_cycles, first_edge - last_edge, edge_time - last_edge,
           sys_gap_fate(run, 0), sys_gap_fate(run, -1));
  $display("sys gap %s: OP_STATUS %h then %h, XC_OFFSET %.3f, %.3f, %.3f ns (expected %.3f), %s, output moved %.3f ns beside the step, tb_valid low %0d cycles, FAULT_STATUS_LO %h, %s",
           what, status_early[5:0], status_late[5:0], offset_before_ns, offset_ns, late_offset_ns, expected_ns,
           reload ? "reload expected" : "no reload expected", phase_moved_ns, sys_gap_invalid, faults,
           passed ? "testbench checks pass" : "testbench checks FAIL");
endtask

task automatic test_sys_gap_step();
  int  order[$];
  int  only;
  int  count;
  int  failed;
  int  skipped_apply;
  int  phase;
  bit  passed;
  reseed_from_plusarg();

  // Gaps that skip the apply tick come last, because a step lost there fails the output over or
  // leaves the operation busy, which ends the sweep. Planned case N runs at clk_sys phase
  // N mod 5. +case=N runs case N alone, and +phase=J sets the phase of every case.
  if (!$value$plusargs("phase=%d", phase)) phase = -1;
  check(phase >= -1 && phase < SYS_GAP_PHASES, $sformatf("no clk_sys phase %0d", phase));
  if ($value$plusargs("case=%d", only)) begin
    check(only >= 0 && only < sys_gap_cases.size(), $sformatf("no planned case %0d", only));
    if (only >= 0 && only < sys_gap_cases.size()) order.push_back(only);
  end else begin
    int skipping[$];
    foreach (sys_gap_cases[i])
      if (sys_gap_skips_apply(sys_gap_cases[i])) skipping.push_back(i);
      else order.push_back(i);
    order.shuffle();
    skipping.shuffle();
    order = {order, skipping};
  end

  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  fork
    sys_gap_watch();
  join_none

  count = 0;
  failed = 0;
  skipped_apply = 0;
  foreach (order[i]) begin
    logic [31:0] data;
    sys_gap_recover(phase >= 0 ? phase : order[i] % SYS_GAP_PHASES);
    sys_gap_episode(order[i], phase >= 0 ? phase : order[i] % SYS_GAP_PHASES, sys_gap_cases[order[i]], passed);
    count++;
    if (!passed) failed++;
    if (sys_gap_skips_apply(sys_gap_cases[order[i]])) skipped_apply++;

    // a case that left the output off the primary or an operation pending spoils the ones after it
    rd(A_OP_STATUS, data);
    if (tb_status !== 6'h0 || data[OP_BUSY]) begin
      check(1'b0, $sformatf("sweep ended after case %0d with tb_status %h and OP_STATUS %h, %0d cases not run",
                            order[i], tb_status, data[5:0], order.size() - i - 1));
      break;
    end
  end
  sys_gap_watch_run = 1'b0;

  $display("sys gap step: %0d cases run, %0d of them skip the apply tick, %0d failed", count, skipped_apply,
           failed);
  check(count == order.size(), $sformatf("%0d of %0d cases run", count, order.size()));
endtask

task automatic run_sys_gap_step_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "sys_gap_step": test_sys_gap_step();
    default: known = 1'b0;
  endcase
endtask

// Top-level tests of a step or a slew whose apply tick falls into a short clk_sys gap

// At nominal clocks 36 clk_sys periods are exactly 5 clk_ref periods, so a write started at the
// same tick phase of that period meets the same edges and gets the same apply tick. The clk_sys
// edges then fall on a grid of a fifth of the clk_sys period against the clk_ref edges, and a
// restart is placed half a grid step away from it, so that no two edges ever coincide.
localparam int  SYS_GAP_ALIGN_TICKS = 5;
localparam int  SYS_GAP_PHASES = 5;
localparam real SYS_GAP_GRID_NS = SYS_PERIOD_NS / 5.0;
localparam int  SYS_GAP_STATUS_TICKS = 20;
// The first pair judged comes after the reload of a declared gap. Its snapshot arrives up to 6
// ticks after its tick and the read crosses into clk_ref, so it is read 12 ticks after it, before
// the next pair arrives or could confirm a band fault.
localparam int  SYS_GAP_PAIR_TICKS = 8;
localparam int  SYS_GAP_PAIR_READ_TICKS = 12;
// After a reload the pair tick is compared with the pair shown half a snapshot period before it,
// which has arrived by then. The sweeps wait up to four snapshot periods for a new pair, and
// top_sys_gap_pair asks for one within 16 plus 4 ticks of the pair tick.
localparam int  SYS_GAP_PAIR_BEFORE_TICKS = 8;
localparam int  SYS_GAP_PAIR_WAIT_TICKS = 64;
localparam int  SYS_GAP_PAIR_DUE_TICKS = 20;
localparam int  SYS_GAP_SETTLE_TICKS = 200;
localparam int  SYS_GAP_VALID_TICKS = 10;
localparam int  SYS_GAP_SEEN_CYCLES = 17;
localparam int  SYS_GAP_CALIBRATE_TICKS = 14;
localparam real SYS_GAP_RECOVERY_NS = 150.0;
localparam int  SYS_GAP_RECOVERY_TICKS = 40;
// slew amounts, the large one negative
localparam longint SYS_GAP_SLEW_SMALL_NS = 395;
localparam int  SYS_GAP_SLEW_LARGE_MIN_NS = 800;
localparam int  SYS_GAP_SLEW_LARGE_MAX_NS = 1200;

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

// A planned case and the slew amount, zero for a step
typedef struct {
  int     index;
  longint amount_ns;
} sys_gap_plan_t;

// One episode: the calibrated apply tick, the gap and the state before the operation
typedef struct {
  int          lag;
  int          jump_cycles;
  int          step_delay;
  bit          reload;
  longint      align_tick;
  longint      apply_tick;
  longint      restart_tick;
  longint      offset_tick;
  realtime     align_time;
  realtime     edge_time;
  realtime     last_edge;
  realtime     first_edge;
  realtime     before_time;
  real         offset_before_ns;
  real         lost_ns;
  real         pri_inc_ns;
  logic [95:0] time_before;
  longint      edges_before;
  longint      exact_before;
  int          steps_before;
} sys_gap_run_t;

bit          sys_gap_watch_run = 1'b0;
bit          sys_gap_strict_pair = 1'b0;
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
int          sys_gap_decreases = 0;
// last cycle in which the output advanced by other than PRI_INC, and the first clk_sys edge after
// the clk_ref edge of the apply tick
longint      sys_gap_moved_edge = -1;
realtime     sys_gap_apply_edge_time = -1.0;
longint      sys_gap_apply_sys_edge = -1;

// What clk_sys makes of the tick at the given distance from the apply tick
function automatic string sys_gap_fate(sys_gap_case_t run, int distance);
  if (distance < run.first || distance > run.first + run.edges - 1) return "observed";
  if (distance == run.first + run.edges - 1) return "observed at the restart";
  return "skipped";
endfunction

function automatic bit sys_gap_skips_apply(sys_gap_case_t run);
  return sys_gap_fate(run, 0) == "skipped";
endfunction

function automatic bit sys_gap_reloads(sys_gap_case_t run);
  return run.edges >= 3;
endfunction

// Output status and validity every clk_sys cycle, and the tick of an expected jump
task automatic sys_gap_watch();
  logic [95:0] previous;
  bit          previous_valid;
  bit          started;
  previous_valid = 1'b0;
  started = 1'b0;
  sys_gap_watch_run = 1'b1;
  while (sys_gap_watch_run) begin
    @(posedge clk_sys);
    #0.05;
    sys_gap_tick_history[sys_edges % 16] = model.tick;
    if (started && tb_time < previous) sys_gap_decreases++;
    if (sys_gap_apply_edge_time >= 0.0 && sys_gap_apply_sys_edge < 0 && $realtime > sys_gap_apply_edge_time)
      sys_gap_apply_sys_edge = sys_edges;
    if (previous_valid && tb_valid === 1'b1 && tb_time - previous != 96'(model.pri_inc()))
      sys_gap_moved_edge = sys_edges;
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
    started = 1'b1;
  end
endtask

function automatic void sys_gap_clear_watch();
  sys_gap_off_primary = 0;
  sys_gap_first_status = '0;
  sys_gap_invalid = 0;
  sys_gap_invalid_run = 0;
  sys_gap_longest_invalid = 0;
  sys_gap_last_invalid = 0.0;
  sys_gap_decreases = 0;
  sys_gap_apply_edge_time = -1.0;
  sys_gap_apply_sys_edge = -1;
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
task automatic sys_gap_write_op(input string what, input int kind, output realtime done_time);
  logic [31:0] data;
  bit error;
  agent.access(A_OP_CTRL, 1'b1, 32'(kind), data, error, 4'hF, 3'b001, 1'b1);
  done_time = $realtime;
  check(!error, $sformatf("%s: %s refused", what, kind == OP_KIND_STEP ? "step" : "slew"));
endtask

// Apply tick of a step written at the start of the 5-tick period, in ticks after that start. Reads
// back to back show OP_STATUS.applied within 6 clk_sys cycles of the edge of the apply tick, so
// before the next tick. Two steps must agree, and each must reach the output exactly once, by the
// observation of the tick after the apply tick. The second gives the cycles from the first clk_sys
// edge past the edge of the apply tick to the step at the output.
task automatic sys_gap_calibrate(input string what, output int lag, output int jump_cycles, output int step_delay);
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
    if (i > 0) begin
      sys_gap_apply_edge_time = edge_time + real'(lags[0]) * REF_PERIOD_NS;
      sys_gap_apply_sys_edge = -1;
    end
    sys_gap_write_op(what, OP_KIND_STEP, done_time);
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
  step_delay = int'(sys_gap_jump_edge - sys_gap_apply_sys_edge);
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

function automatic string sys_gap_name(input int index, input int phase, input sys_gap_case_t run, input string kind,
                                       input longint amount_ns);
  return $sformatf("case %0d phase %0d (first missed edge A%s%0d, %0d edges, gap %.1f ns, %s %0d ns)", index, phase,
                   run.first < 0 ? "-" : "+", run.first < 0 ? -run.first : run.first, run.edges, run.gap_ns, kind,
                   amount_ns);
endfunction

// Calibration, then the offset and the output before the operation
task automatic sys_gap_prepare(input string what, input sys_gap_case_t run, output sys_gap_run_t st);
  st.pri_inc_ns = ns_of(96'(model.pri_inc()));
  st.reload = sys_gap_reloads(run);
  sys_gap_calibrate(what, st.lag, st.jump_cycles, st.step_delay);

  wait_ticks(SNAP_TICKS);
  seed_read_offset(st.offset_before_ns);
  st.offset_tick = model.tick;
  check(st.offset_before_ns <= 2.0 * st.pri_inc_ns && st.offset_before_ns >= -2.0 * st.pri_inc_ns,
        $sformatf("%s: XC_OFFSET %.3f ns before the operation, expected the primary on the secondary", what,
                  st.offset_before_ns));
  stall_step_sample(st.time_before, st.edges_before, st.exact_before);
  st.before_time = $realtime;
  st.steps_before = tsb.steps_seen;
  sys_gap_clear_watch();
endtask

// The operation and the gap around its apply tick, checked against the clk_ref edges of the run
task automatic sys_gap_launch(input string what, input sys_gap_case_t run, input int kind, input longint amount_ns,
                              inout sys_gap_run_t st);
  longint  first_missed;
  realtime done_time;
  int      edges_seen;

  sys_gap_write_amount(amount_ns);
  sys_gap_align(st.align_tick, st.align_time);
  st.apply_tick = st.align_tick + longint'(st.lag);
  sys_gap_apply_edge_time = st.align_time + real'(st.apply_tick - st.align_tick) * REF_PERIOD_NS;
  st.edge_time = sys_gap_apply_edge_time + real'(run.first) * REF_PERIOD_NS;
  fork
    sys_gap_write_op(what, kind, done_time);
    sys_gap_stall(st.edge_time, run.gap_ns, st.align_time, SYS_GAP_GRID_NS, SYS_GAP_GRID_NS / 2.0, run.edges >= 2,
                  st.last_edge, st.first_edge);
  join
  st.restart_tick = model.tick;

  first_missed = st.align_tick + longint'($floor((st.last_edge - st.align_time) / REF_PERIOD_NS)) + 1;
  edges_seen = 0;
  while (st.align_time + real'(first_missed + longint'(edges_seen) - st.align_tick) * REF_PERIOD_NS < st.first_edge)
    edges_seen++;
  st.lost_ns = (st.first_edge - st.last_edge) - st.pri_inc_ns;
  check(done_time < st.last_edge, $sformatf("%s: OP_CTRL write ended %.3f ns after clk_sys stopped", what,
                                            done_time - st.last_edge));
  check(first_missed == st.apply_tick + longint'(run.first) && edges_seen == run.edges,
        $sformatf("%s: gap of %.3f ns missed %0d edges from tick %0d, apply tick %0d", what,
                  st.first_edge - st.last_edge, edges_seen, first_missed, st.apply_tick));
endtask

// A reload puts the primary on the secondary. Without one, the primary keeps its offset less the
// time it lost, which is the gap less one PRI_INC.
function automatic real sys_gap_expected_offset(sys_gap_run_t st);
  return st.reload ? 0.0 : st.offset_before_ns - st.lost_ns;
endfunction

// An XC_OFFSET reading against the offset the gap leaves, within the bound since the last reseed
// or reload and the given slack
function automatic void sys_gap_judge_offset(input string what, input string label, input sys_gap_run_t st,
                                             input real slack_ns, input real offset_ns);
  real expected_ns;
  real bound_ns;
  expected_ns = sys_gap_expected_offset(st);
  bound_ns = slack_ns + (st.reload ? stall_step_offset_bound(model.tick - st.restart_tick)
                                   : stall_step_offset_bound(model.tick - st.offset_tick + SNAP_TICKS));
  check(offset_ns - expected_ns <= bound_ns && expected_ns - offset_ns <= bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns %s, expected %.3f +- %.3f ns", what, offset_ns, label, expected_ns,
                  bound_ns));
endfunction

task automatic sys_gap_check_offset(input string what, input string label, input sys_gap_run_t st,
                                    input real slack_ns, output real offset_ns);
  seed_read_offset(offset_ns);
  sys_gap_judge_offset(what, label, st, slack_ns, offset_ns);
endtask

// First pair after the gap. Without a reload it is read at a fixed tick after the pair tick. After
// a reload the first new pair at or after the pair tick must show the reloaded primary, and it is
// read as soon as XC_OFFSET changes.
task automatic sys_gap_check_first_pair(input string what, input sys_gap_run_t st, input real slack_ns,
                                        output real offset_ns);
  longint pair_tick;
  longint due_tick;
  real    previous_ns;
  string  label;

  pair_tick = (st.restart_tick + SYS_GAP_PAIR_TICKS + SNAP_TICKS - 1) / SNAP_TICKS * SNAP_TICKS;
  label = $sformatf("at the pair of tick %0d", pair_tick);
  if (!st.reload) begin
    stall_step_wait_tick(pair_tick + SYS_GAP_PAIR_READ_TICKS);
    sys_gap_check_offset(what, label, st, slack_ns, offset_ns);
    return;
  end

  stall_step_wait_tick(pair_tick - SYS_GAP_PAIR_BEFORE_TICKS);
  seed_read_offset(previous_ns);
  if (sys_gap_strict_pair) begin
    due_tick = pair_tick + SYS_GAP_PAIR_DUE_TICKS;
    stall_step_wait_tick(pair_tick + SYS_GAP_PAIR_READ_TICKS);
    sys_gap_check_offset(what, label, st, slack_ns, offset_ns);
  end else begin
    due_tick = pair_tick + SYS_GAP_PAIR_WAIT_TICKS;
    offset_ns = previous_ns;
  end

  // poll until a new pair shows
  while (offset_ns == previous_ns && model.tick < due_tick) seed_read_offset(offset_ns);
  check(offset_ns != previous_ns,
        $sformatf("%s: no new pair by tick %0d, %0d ticks after the restart, XC_OFFSET still %.3f ns", what,
                  model.tick, model.tick - st.restart_tick, offset_ns));
  if (offset_ns != previous_ns && !sys_gap_strict_pair)
    sys_gap_judge_offset(what, $sformatf("at the first new pair from tick %0d", pair_tick), st, slack_ns,
                         offset_ns);
  $display("sys gap %s: XC_OFFSET %.3f ns before the pair tick %0d, %.3f ns read at tick %0d, %0d ticks after the restart at tick %0d",
           what, previous_ns, pair_tick, offset_ns, model.tick, model.tick - st.restart_tick, st.restart_tick);
endtask

// The output advance over the episode beside the operation's amount. Without a reload it is
// exactly PRI_INC a cycle. A reload moves the primary by its lead over the secondary, which
// XC_OFFSET showed before the operation.
task automatic sys_gap_check_advance(input string what, input sys_gap_run_t st, input longint amount_ns,
                                     input real slack_ns, output real phase_moved_ns);
  logic [95:0] time_after;
  logic [95:0] expected_advance;
  longint      edges_after;
  longint      exact_after;
  real         bound_ns;

  stall_step_sample(time_after, edges_after, exact_after);
  phase_moved_ns = (ns_of(time_after) - $realtime) - (ns_of(st.time_before) - st.before_time) - real'(amount_ns);
  if (st.reload) begin
    bound_ns = stall_step_offset_bound(model.tick - st.offset_tick + SNAP_TICKS) + st.pri_inc_ns + slack_ns;
    check(phase_moved_ns + st.offset_before_ns <= bound_ns && -phase_moved_ns - st.offset_before_ns <= bound_ns,
          $sformatf("%s: output moved by %.3f ns against true time beside the operation, expected %.3f +- %.3f ns",
                    what, phase_moved_ns, -st.offset_before_ns, bound_ns));
  end else begin
    expected_advance = 96'(edges_after - st.edges_before) * 96'(model.pri_inc()) + (96'(amount_ns) << 32);
    check(time_after - st.time_before == expected_advance,
          $sformatf("%s: tb_time advanced by %.6f ns over %0d cycles, expected %.6f ns", what,
                    ns_of(time_after - st.time_before), edges_after - st.edges_before, ns_of(expected_advance)));
  end
endtask

// Output status and validity over the episode
task automatic sys_gap_check_output(input string what, input sys_gap_case_t run, input sys_gap_run_t st);
  check(sys_gap_off_primary == 0, $sformatf("%s: output off the primary in %0d cycles, first tb_status %h", what,
                                            sys_gap_off_primary, sys_gap_first_status));
  check(sys_gap_decreases == 0, $sformatf("%s: tb_time decreased in %0d cycles", what, sys_gap_decreases));
  if (run.edges >= 2)
    check(sys_gap_longest_invalid >= SYS_GAP_SEEN_CYCLES,
          $sformatf("%s: tb_valid low for at most %0d cycles in a row after the gap", what,
                    sys_gap_longest_invalid));
  else
    check(sys_gap_invalid == 0, $sformatf("%s: tb_valid low in %0d cycles after a gap over one edge", what,
                                          sys_gap_invalid));
  check(sys_gap_last_invalid < st.first_edge + real'(SYS_GAP_VALID_TICKS) * REF_PERIOD_NS,
        $sformatf("%s: tb_valid low %.1f ns after the restart", what, sys_gap_last_invalid - st.first_edge));
endtask

// A later operation must be accepted, applied and seen once at the output
task automatic sys_gap_follow_up(input string what);
  logic [31:0] data;
  realtime     done_time;
  longint      amount_ns;
  longint      tick;
  int          steps_before;

  amount_ns = longint'($urandom_range(100, 900));
  steps_before = tsb.steps_seen;
  sys_gap_write_amount(amount_ns);
  sys_gap_write_op($sformatf("%s: follow-up", what), OP_KIND_STEP, done_time);
  tick = model.tick;
  stall_step_wait_tick(tick + SYS_GAP_CALIBRATE_TICKS);
  rd(A_OP_STATUS, data);
  check(data[5:0] == 6'h14, $sformatf("%s: OP_STATUS %h after the follow-up step, expected 14", what, data[5:0]));
  check(tsb.steps_seen - steps_before == 1,
        $sformatf("%s: time model saw %0d follow-up steps of %0d ns", what, tsb.steps_seen - steps_before, amount_ns));
endtask

task automatic sys_gap_episode(input int index, input int phase, input sys_gap_case_t run, output bit passed);
  sys_gap_run_t st;
  logic [31:0]  status_early;
  logic [31:0]  status_late;
  logic [31:0]  faults;
  longint       amount_ns;
  real          offset_ns;
  real          late_offset_ns;
  real          phase_moved_ns;
  int           errors_before;
  string        what;

  errors_before = stall_step_errors();
  amount_ns = stall_step_amount();
  what = sys_gap_name(index, phase, run, "step", amount_ns);
  sys_gap_prepare(what, run, st);
  sys_gap_launch(what, run, OP_KIND_STEP, amount_ns, st);

  // the offset of the first pair after the gap, then OP_STATUS
  sys_gap_check_first_pair(what, st, 0.0, offset_ns);
  stall_step_wait_tick(st.restart_tick + SYS_GAP_STATUS_TICKS);
  rd(A_OP_STATUS, status_early);
  check(status_early[5:0] == 6'h14, $sformatf("%s: OP_STATUS %h %0d ticks after the restart, expected 14", what,
                                              status_early[5:0], model.tick - st.restart_tick));

  // faults, OP_STATUS and the output once a band fault would have confirmed
  stall_step_wait_tick(st.restart_tick + SYS_GAP_SETTLE_TICKS);
  sys_gap_check_offset(what, $sformatf("%0d ticks after the gap", SYS_GAP_SETTLE_TICKS), st, 0.0, late_offset_ns);
  rd(A_OP_STATUS, status_late);
  check(status_late[5:0] == 6'h14, $sformatf("%s: OP_STATUS %h %0d ticks after the restart, expected 14", what,
                                             status_late[5:0], SYS_GAP_SETTLE_TICKS));
  rd(A_FAULT_STATUS_LO, faults);
  seed_check_faults(what);
  sys_gap_check_advance(what, st, amount_ns, 0.0, phase_moved_ns);
  check(tsb.steps_seen - st.steps_before <= 1,
        $sformatf("%s: time model saw %0d steps at the output", what, tsb.steps_seen - st.steps_before));
  sys_gap_check_output(what, run, st);
  sys_gap_follow_up(what);

  passed = stall_step_errors() == errors_before;
  $display("sys gap %s: apply tick %0d (%0d after the write, the output stepped %0d cycles after OP_STATUS.applied was read), gap %.3f ns from %.3f ns before the edge, apply tick %s, the tick before it %s",
           what, st.apply_tick, st.lag, st.jump_cycles, st.first_edge - st.last_edge, st.edge_time - st.last_edge,
           sys_gap_fate(run, 0), sys_gap_fate(run, -1));
  $display("sys gap %s: OP_STATUS %h then %h, XC_OFFSET %.3f, %.3f, %.3f ns (expected %.3f), %s, output moved %.3f ns beside the step, tb_valid low %0d cycles, FAULT_STATUS_LO %h, %s",
           what, status_early[5:0], status_late[5:0], st.offset_before_ns, offset_ns, late_offset_ns,
           sys_gap_expected_offset(st), st.reload ? "reload expected" : "no reload expected", phase_moved_ns,
           sys_gap_invalid, faults, passed ? "testbench checks pass" : "testbench checks FAIL");
endtask

// Gaps that skip the apply tick come last, because an operation lost there fails the output over or
// leaves it busy, which ends the sweep. Planned case N runs at clk_sys phase N mod 5. +case=N runs
// case N alone, and +phase=J sets the phase of every case. A slew runs every case with the small
// amount and the cases that skip the apply tick once more with the large one. The pair form runs
// the step cases with a reload alone and holds their first pair to the strict timing.
task automatic sys_gap_sweep(input bit slew, input bit pair);
  sys_gap_plan_t order[$];
  sys_gap_plan_t skipping[$];
  sys_gap_plan_t plan;
  int            only;
  int            count;
  int            failed;
  int            skipped_apply;
  int            phase;
  bit            passed;
  longint        large_ns;
  reseed_from_plusarg();

  large_ns = -longint'($urandom_range(SYS_GAP_SLEW_LARGE_MIN_NS, SYS_GAP_SLEW_LARGE_MAX_NS));
  if (!$value$plusargs("phase=%d", phase)) phase = -1;
  check(phase >= -1 && phase < SYS_GAP_PHASES, $sformatf("no clk_sys phase %0d", phase));
  if (!$value$plusargs("case=%d", only)) only = -1;
  check(only >= -1 && only < sys_gap_cases.size(), $sformatf("no planned case %0d", only));
  sys_gap_strict_pair = pair;
  foreach (sys_gap_cases[i]) begin
    if (only >= 0 && i != only) continue;
    if (pair && !sys_gap_reloads(sys_gap_cases[i])) continue;
    plan.index = i;
    plan.amount_ns = slew ? SYS_GAP_SLEW_SMALL_NS : 0;
    if (sys_gap_skips_apply(sys_gap_cases[i])) skipping.push_back(plan);
    else order.push_back(plan);
    if (slew && sys_gap_skips_apply(sys_gap_cases[i])) begin
      plan.amount_ns = large_ns;
      skipping.push_back(plan);
    end
  end
  order.shuffle();
  skipping.shuffle();
  order = {order, skipping};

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
    logic [31:0]   data;
    sys_gap_case_t run;
    int            run_phase;
    run = sys_gap_cases[order[i].index];
    run_phase = phase >= 0 ? phase : order[i].index % SYS_GAP_PHASES;
    sys_gap_recover(run_phase);
    if (slew) sys_gap_slew_episode(order[i].index, run_phase, run, order[i].amount_ns, passed);
    else sys_gap_episode(order[i].index, run_phase, run, passed);
    count++;
    if (!passed) failed++;
    if (sys_gap_skips_apply(run)) skipped_apply++;

    // a case that left the output off the primary or an operation pending spoils the ones after it
    rd(A_OP_STATUS, data);
    if (tb_status !== 6'h0 || data[OP_BUSY]) begin
      check(1'b0, $sformatf("sweep ended after case %0d with tb_status %h and OP_STATUS %h, %0d runs not made",
                            order[i].index, tb_status, data[5:0], order.size() - i - 1));
      break;
    end
  end
  sys_gap_watch_run = 1'b0;

  $display("sys gap %s: %0d runs made, %0d of them skip the apply tick, %0d failed", slew ? "slew" : "step", count,
           skipped_apply, failed);
  check(count == order.size(), $sformatf("%0d of %0d runs made", count, order.size()));
endtask

task automatic run_sys_gap_step_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "sys_gap_step": sys_gap_sweep(1'b0, 1'b0);
    "sys_gap_slew": sys_gap_sweep(1'b1, 1'b0);
    "sys_gap_pair": sys_gap_sweep(1'b0, 1'b1);
    default: known = 1'b0;
  endcase
endtask

// Top-level tests of timebase operations next to clk_sys resets, clk_sys gaps and clk_ref resets

localparam real OP_EDGE_SWEEP_NS = 300.0;
localparam real OP_EDGE_SWEEP_STEP_NS = 3.1;
localparam real OP_EDGE_RESET_MIN_NS = 70.0;
localparam real OP_EDGE_RESET_MAX_NS = 130.0;
localparam int  OP_EDGE_STEP_TICKS = 30;
localparam int  OP_EDGE_SLEW_MIN_NS = 8;
localparam int  OP_EDGE_SLEW_MAX_NS = 16;
// the cross-check leaves out the first two pairs after clk_ref saw the clk_sys reset
localparam int  OP_EDGE_PAIR_WAIT_TICKS = 4 * SNAP_TICKS;
localparam int  OP_EDGE_VALID_TICKS = 20;

bit          op_edge_watch_run = 1'b0;
bit          op_edge_slew_loose = 1'b0;
int          op_edge_backward = 0;

// tb_time never runs backward outside a clk_sys reset
task automatic op_edge_watch();
  logic [95:0] previous;
  bit          have_previous;
  have_previous = 1'b0;
  op_edge_watch_run = 1'b1;
  while (op_edge_watch_run) begin
    @(posedge clk_sys);
    #0.05;
    // A slew that starts while the output is not valid after a clk_sys reset is not placed by
    // the time model, so it follows it loosely, and XC_OFFSET and the output phase check its total.
    if (op_edge_slew_loose && tsb.slew_state == SLEW_RUNNING) tsb.slew_state = SLEW_ENDING;
    if (rst_sys_n !== 1'b1) begin
      have_previous = 1'b0;
      continue;
    end
    if (have_previous && tb_valid === 1'b1 && $signed(tb_time - previous) < 0) begin
      if (op_edge_backward == 0)
        $display("op edge: tb_time ran back by %.3f ns at %0t", ns_of(previous - tb_time), $realtime);
      op_edge_backward++;
    end
    if (tb_valid === 1'b1) begin
      previous = tb_time;
      have_previous = 1'b1;
    end
  end
endtask

task automatic op_edge_start_watches();
  fork
    op_edge_watch();
    sys_gap_watch();
  join_none
endtask

task automatic op_edge_stop_watches();
  op_edge_watch_run = 1'b0;
  sys_gap_watch_run = 1'b0;
endtask

// OP_AMOUNT_HI is left alone when it is known to hold zero, as after a clk_sys reset
task automatic op_edge_write_amount(input longint amount_ns, input bit high_zero = 1'b0);
  logic [31:0] data;
  bit error;
  agent.access(A_OP_AMOUNT_LO, 1'b1, amount_ns[31:0], data, error, 4'hF, 3'b001, 1'b1);
  if (!high_zero || amount_ns[63:32] != 32'h0)
    agent.access(A_OP_AMOUNT_HI, 1'b1, amount_ns[63:32], data, error, 4'hF, 3'b001, 1'b1);
endtask

task automatic op_edge_write_op(input int kind, output bit error, output realtime done_time);
  logic [31:0] data;
  agent.access(A_OP_CTRL, 1'b1, 32'(kind), data, error, 4'hF, 3'b001, 1'b1);
  done_time = $realtime;
endtask

// Clock cycles the primary needs for a slew at the active rate, with one for the remainder
function automatic longint op_edge_slew_cycles(longint amount_ns);
  longint unsigned magnitude;
  magnitude = amount_ns < 0 ? longint'(-amount_ns) : longint'(amount_ns);
  return longint'(((magnitude << 32) + longint'(model.pri_slew_step()) - 1) / longint'(model.pri_slew_step())) + 1;
endfunction

// Polls OP_STATUS until busy clears or the tick limit passes
task automatic op_edge_wait_done(input longint limit_tick, output logic [31:0] status, output longint done_tick);
  bit error;
  done_tick = -1;
  forever begin
    agent.access(A_OP_STATUS, 1'b0, 32'h0, status, error, 4'h0, 3'b001, 1'b1);
    if (!status[OP_BUSY]) begin
      done_tick = model.tick;
      break;
    end
    if (model.tick > limit_tick) break;
    wait_ticks(1);
  end
endtask

function automatic longint op_edge_done_limit(int kind, longint amount_ns, longint write_tick);
  if (kind == OP_KIND_STEP) return write_tick + OP_EDGE_STEP_TICKS;
  return write_tick + OP_EDGE_STEP_TICKS +
         longint'($ceil(real'(op_edge_slew_cycles(amount_ns)) * SYS_PERIOD_NS / REF_PERIOD_NS));
endfunction

// XC_OFFSET once the pairs after the completion are judged, against a bound from the last load
task automatic op_edge_offset(input string what, input longint from_tick, input longint load_tick,
                              output real offset_ns);
  real bound_ns;
  stall_step_wait_tick(from_tick + OP_EDGE_PAIR_WAIT_TICKS);
  seed_read_offset(offset_ns);
  bound_ns = stall_step_offset_bound(model.tick - load_tick);
  check(offset_ns <= bound_ns && offset_ns >= -bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns %0d ticks after the operation, bound %.3f ns", what, offset_ns,
                  model.tick - from_tick, bound_ns));
endtask

// The amount of a slew, either sign
function automatic longint op_edge_slew_amount();
  longint amount_ns;
  amount_ns = longint'($urandom_range(OP_EDGE_SLEW_MIN_NS, OP_EDGE_SLEW_MAX_NS));
  return $urandom_range(0, 1) ? amount_ns : -amount_ns;
endfunction

// The time model expects a step to show at the output, but one that lands before the output is
// valid again is folded into the first primary load, so it is left to the phase check here.
task automatic op_edge_excuse_hidden_step();
  repeat (2) @(posedge clk_sys);
  if (!tsb.anchored && tsb.step_pending) tsb.step_optional = 1'b1;
endtask

// Output phase and XC_OFFSET, which together give the phase of the secondary
task automatic op_edge_phase(output real phase_ns, output real offset_ns);
  seed_read_offset(offset_ns);
  seed_phase(phase_ns);
endtask

// The output moves by the operations and by the change of XC_OFFSET, because the secondary runs
// on the crystal. The trim bound covers the servo between the two readings.
function automatic void op_edge_check_move(string what, real phase_before_ns, real offset_before_ns,
                                           real phase_after_ns, real offset_after_ns, real operations_ns,
                                           longint ticks);
  real moved_ns;
  real expected_ns;
  real bound_ns;
  moved_ns = phase_after_ns - phase_before_ns;
  expected_ns = operations_ns + offset_after_ns - offset_before_ns;
  bound_ns = stall_step_offset_bound(ticks) + ns_of(96'(model.pri_inc()));
  check(moved_ns - expected_ns <= bound_ns && expected_ns - moved_ns <= bound_ns,
        $sformatf("%s: output moved by %.3f ns against true time, expected %.3f +- %.3f ns", what, moved_ns,
                  expected_ns, bound_ns));
endfunction

// clk_sys reset alone, then the unlock, the amount and OP_CTRL back to back, delay_ns after the
// first cycle in which a transfer can start. A second step follows once the first operation is
// done.
task automatic sys_reset_op_case(input int index, input real delay_ns, input int kind, output bit passed);
  logic [31:0] status;
  logic [31:0] data;
  longint      amount_ns;
  longint      second_ns;
  longint      before_tick;
  longint      release_tick;
  longint      write_tick;
  longint      second_tick;
  longint      done_tick;
  realtime     release_time;
  realtime     write_time;
  realtime     second_time;
  real         reset_ns;
  real         phase_before_ns;
  real         phase_after_ns;
  real         offset_before_ns;
  real         offset_ns;
  real         second_offset_ns;
  int          errors_before;
  bit          valid_at_write;
  bit          error;
  string       what;

  errors_before = stall_step_errors();
  amount_ns = kind == OP_KIND_STEP ? stall_step_amount() : op_edge_slew_amount();
  reset_ns = seed_uniform_ns(OP_EDGE_RESET_MIN_NS, OP_EDGE_RESET_MAX_NS);
  op_edge_backward = 0;
  sys_gap_clear_watch();
  wait_ticks($urandom_range(20, 60));
  op_edge_phase(phase_before_ns, offset_before_ns);
  before_tick = model.tick;

  // clk_sys reset at a random clk_ref phase
  #(seed_uniform_ns(0.0, REF_PERIOD_NS));
  rst_sys_n = 1'b0;
  model.sys_reset_event();
  slot_disturbed = 1'b1;
  #(reset_ns);
  @(negedge clk_sys);
  rst_sys_n = 1'b1;
  release_time = $realtime;
  release_tick = model.tick;
  what = $sformatf("case %0d (%s of %0d ns, reset %.1f ns, sequence from %.1f ns after the release)", index,
                   kind == OP_KIND_STEP ? "step" : "slew", amount_ns, reset_ns, delay_ns);

  // the first setup phase falls in the first cycle after the reset
  @(negedge clk_sys);
  if (delay_ns > 0.0) #(delay_ns);
  agent.access(A_LOCK, 1'b1, UNLOCK_KEY1, data, error, 4'hF, 3'b001, 1'b1);
  agent.access(A_LOCK, 1'b1, UNLOCK_KEY2, data, error, 4'hF, 3'b001, 1'b1);
  op_edge_slew_loose = kind == OP_KIND_SLEW;
  op_edge_write_amount(amount_ns, 1'b1);
  write_tick = model.tick;
  valid_at_write = tb_valid === 1'b1;
  op_edge_write_op(kind, error, write_time);
  check(!error, $sformatf("%s: operation refused %.1f ns after the release", what, write_time - release_time));
  if (kind == OP_KIND_STEP && !valid_at_write) op_edge_excuse_hidden_step();

  // completion, then both timers hold it
  op_edge_wait_done(op_edge_done_limit(kind, amount_ns, write_tick), status, done_tick);
  check(done_tick >= 0 && status[5:0] == 6'((kind << 4) | (1 << OP_APPLIED)),
        $sformatf("%s: OP_STATUS %h %0d ticks after OP_CTRL ended %.1f ns after the release, expected %h", what,
                  status[5:0], model.tick - write_tick, write_time - release_time,
                  6'((kind << 4) | (1 << OP_APPLIED))));
  if (done_tick < 0) done_tick = model.tick;
  wait_ticks(2);
  op_edge_slew_loose = 1'b0;
  op_edge_offset(what, done_tick, release_tick, offset_ns);

  // a following step is accepted and held by both timers
  second_ns = stall_step_amount();
  op_edge_write_amount(second_ns);
  second_tick = model.tick;
  op_edge_write_op(OP_KIND_STEP, error, second_time);
  check(!error, $sformatf("%s: the following step refused", what));
  op_edge_wait_done(second_tick + OP_EDGE_STEP_TICKS, status, done_tick);
  check(done_tick >= 0 && status[5:0] == 6'h14,
        $sformatf("%s: OP_STATUS %h after the following step, expected 14", what, status[5:0]));
  if (done_tick < 0) done_tick = model.tick;
  op_edge_offset(what, done_tick, release_tick, second_offset_ns);
  seed_phase(phase_after_ns);
  op_edge_check_move(what, phase_before_ns, offset_before_ns, phase_after_ns, second_offset_ns,
                     real'(amount_ns + second_ns), model.tick - before_tick);

  seed_check_faults(what);
  check(sys_gap_off_primary == 0, $sformatf("%s: output off the primary in %0d cycles, first tb_status %h", what,
                                            sys_gap_off_primary, sys_gap_first_status));
  check(op_edge_backward == 0, $sformatf("%s: tb_time ran back in %0d cycles", what, op_edge_backward));

  passed = stall_step_errors() == errors_before;
  $display("sys reset op %s: OP_CTRL ended %.1f ns after the release (tick %0d, release at tick %0d, output %s), XC_OFFSET %.3f then %.3f ns, output moved %.3f ns, %s",
           what, write_time - release_time, write_tick, release_tick, valid_at_write ? "valid" : "not valid",
           offset_ns, second_offset_ns, phase_after_ns - phase_before_ns,
           passed ? "testbench checks pass" : "testbench checks FAIL");
endtask

task automatic test_sys_reset_op();
  int  kind;
  int  count;
  int  failed;
  int  only;
  real delay_ns;
  bit  passed;
  reseed_from_plusarg();
  kind = $test$plusargs("slew") ? OP_KIND_SLEW : OP_KIND_STEP;
  if (!$value$plusargs("case=%d", only)) only = -1;

  agent.unlock();
  wait_slots(2);
  clear_fault_status();
  op_edge_start_watches();

  count = 0;
  failed = 0;
  for (int i = 0; real'(i) * OP_EDGE_SWEEP_STEP_NS <= OP_EDGE_SWEEP_NS; i++) begin
    if (only >= 0 && i != only) continue;
    delay_ns = real'(i) * OP_EDGE_SWEEP_STEP_NS;
    sys_reset_op_case(i, delay_ns, kind, passed);
    count++;
    if (!passed) failed++;
  end
  op_edge_stop_watches();
  $display("sys reset op: %0d cases, %0d failed", count, failed);
  check(count > 0, "no case run");
endtask

// Gaps of clk_sys over two clk_ref edges at a snapshot tick or a slot boundary T

typedef enum int {GAP_OP_NONE, GAP_OP_STEP_RESTART, GAP_OP_STEP_AFTER, GAP_OP_SLEW} gap_op_e;

typedef struct {
  bit      slot;     // T is a slot boundary, else a snapshot tick inside a slot
  int      first;    // first missed edge relative to T
  gap_op_e op;
} gap_snap_case_t;

localparam int  GAP_SNAP_LEAD_TICKS = 40;
localparam int  GAP_SNAP_SLEW_LEAD_TICKS = 100;
localparam int  GAP_SNAP_SETTLE_TICKS = 200;

// The apply tick of a step case, relative to T: the tick observed at the restart or the one after it
function automatic int gap_snap_apply(gap_snap_case_t run);
  return run.op == GAP_OP_STEP_RESTART ? run.first + 1 : run.first + 2;
endfunction

// The first T ahead of the current tick, a multiple of 16 that is not a slot boundary or a
// multiple of 1,024. A step case needs the write tick T + apply - lag at the start of a 5-tick
// period, where the calibration measured its lag.
function automatic longint gap_snap_target(gap_snap_case_t run, int lag);
  longint unit_ticks;
  longint target;
  unit_ticks = run.slot ? SLOT_TICKS : SNAP_TICKS;
  target = (model.tick + GAP_SNAP_LEAD_TICKS + unit_ticks - 1) / unit_ticks * unit_ticks;
  if (run.op == GAP_OP_SLEW) target = (model.tick + GAP_SNAP_SLEW_LEAD_TICKS + unit_ticks - 1) / unit_ticks * unit_ticks;
  forever begin
    bit fits;
    fits = run.slot || target % SLOT_TICKS != 0;
    if (run.op == GAP_OP_STEP_RESTART || run.op == GAP_OP_STEP_AFTER)
      fits = fits && (target + longint'(gap_snap_apply(run)) - longint'(lag)) % SYS_GAP_ALIGN_TICKS == 0;
    if (fits) break;
    target += unit_ticks;
  end
  return target;
endfunction

task automatic gap_snap_wait_tick(input longint tick, output realtime edge_time);
  do @(negedge clk_ref); while (model.tick < tick);
  edge_time = crystal_edge_time;
  #1;
endtask

task automatic gap_snap_case(input int index, input gap_snap_case_t run, output bit passed);
  logic [31:0] status;
  logic [31:0] faults;
  logic [31:0] sys_faults;
  longint      amount_ns;
  longint      target;
  longint      write_tick;
  longint      first_missed;
  longint      restart_tick;
  longint      pair_tick;
  longint      offset_tick;
  longint      done_tick;
  realtime     edge_time;
  realtime     write_edge;
  realtime     done_time;
  realtime     last_edge;
  realtime     first_edge;
  real         offset_before_ns;
  real         offset_ns;
  real         late_offset_ns;
  real         expected_ns;
  real         bound_ns;
  real         lost_ns;
  real         restart_ns;
  int          lag;
  int          jump_cycles;
  int          step_delay;
  int          edges_seen;
  int          errors_before;
  bit          error;
  string       what;

  errors_before = stall_step_errors();
  sys_gap_recover($urandom_range(0, SYS_GAP_PHASES - 1));
  lag = 0;
  what = $sformatf("case %0d (%s, first missed edge T%s%0d, %s)", index, run.slot ? "slot boundary" : "snapshot tick",
                   run.first < 0 ? "-" : "+", run.first < 0 ? -run.first : run.first, run.op.name());
  if (run.op == GAP_OP_STEP_RESTART || run.op == GAP_OP_STEP_AFTER) sys_gap_calibrate(what, lag, jump_cycles, step_delay);
  wait_ticks(SNAP_TICKS);
  seed_read_offset(offset_before_ns);
  offset_tick = model.tick;
  clear_fault_status();
  sys_gap_clear_watch();
  op_edge_backward = 0;

  // the operation, then the gap from the last clk_sys edge before the edge of T + first to a
  // restart 3 to 17 ns after the next clk_ref edge
  target = gap_snap_target(run, lag);
  amount_ns = run.op == GAP_OP_SLEW ? op_edge_slew_amount() : stall_step_amount();
  restart_ns = seed_uniform_ns(3.0, 17.0);
  if (run.op == GAP_OP_SLEW) begin
    gap_snap_wait_tick(target - GAP_SNAP_SLEW_LEAD_TICKS + 10, write_edge);
    op_edge_write_amount(amount_ns);
    write_tick = model.tick;
    op_edge_write_op(OP_KIND_SLEW, error, done_time);
    check(!error, $sformatf("%s: slew refused", what));
  end
  if (run.op == GAP_OP_STEP_RESTART || run.op == GAP_OP_STEP_AFTER) begin
    sys_gap_write_amount(amount_ns);
    write_tick = target + longint'(gap_snap_apply(run)) - longint'(lag);
    gap_snap_wait_tick(write_tick, write_edge);
    check(model.tick == write_tick, $sformatf("%s: write at tick %0d, planned %0d", what, model.tick, write_tick));
    edge_time = write_edge + real'(target + longint'(run.first) - write_tick) * REF_PERIOD_NS;
    fork
      sys_gap_write_op(what, OP_KIND_STEP, done_time);
      sys_gap_stall(edge_time, edge_time + REF_PERIOD_NS + restart_ns - (edge_time - SYS_PERIOD_NS), edge_time,
                    REF_PERIOD_NS, restart_ns, 1'b1, last_edge, first_edge);
    join
  end else begin
    gap_snap_wait_tick(target - 3, write_edge);
    edge_time = write_edge + real'(target + longint'(run.first) - (target - 3)) * REF_PERIOD_NS;
    sys_gap_stall(edge_time, edge_time + REF_PERIOD_NS + restart_ns - (edge_time - SYS_PERIOD_NS), edge_time,
                  REF_PERIOD_NS, restart_ns, 1'b1, last_edge, first_edge);
  end
  restart_tick = model.tick;

  // placement against the clk_ref edges
  first_missed = target + longint'(run.first);
  edges_seen = 0;
  while (edge_time + real'(edges_seen) * REF_PERIOD_NS < first_edge) edges_seen++;
  check(last_edge < edge_time && last_edge > edge_time - SYS_PERIOD_NS - 0.01 && edges_seen == 2,
        $sformatf("%s: gap from %.3f ns before the edge of tick %0d missed %0d edges", what, edge_time - last_edge,
                  first_missed, edges_seen));
  lost_ns = (first_edge - last_edge) - ns_of(96'(model.pri_inc()));

  // The primary keeps its offset less the time it lost, and a step reaches both timers
  pair_tick = (restart_tick + SYS_GAP_PAIR_TICKS + SNAP_TICKS - 1) / SNAP_TICKS * SNAP_TICKS;
  stall_step_wait_tick(pair_tick + SYS_GAP_PAIR_READ_TICKS);
  seed_read_offset(offset_ns);
  expected_ns = offset_before_ns - lost_ns;
  bound_ns = stall_step_offset_bound(model.tick - offset_tick + SNAP_TICKS);
  check(offset_ns - expected_ns <= bound_ns && expected_ns - offset_ns <= bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns at the pair of tick %0d, expected %.3f +- %.3f ns", what, offset_ns,
                  pair_tick, expected_ns, bound_ns));
  if (run.op == GAP_OP_SLEW) begin
    op_edge_wait_done(op_edge_done_limit(OP_KIND_SLEW, amount_ns, write_tick) + 2, status, done_tick);
  end else begin
    rd(A_OP_STATUS, status);
  end
  if (run.op == GAP_OP_STEP_RESTART || run.op == GAP_OP_STEP_AFTER)
    check(status[5:0] == 6'h14, $sformatf("%s: OP_STATUS %h after the gap, expected 14", what, status[5:0]));
  if (run.op == GAP_OP_SLEW)
    check(status[5:0] == 6'h24, $sformatf("%s: OP_STATUS %h after the slew, expected 24", what, status[5:0]));

  // faults once a band fault would have confirmed
  stall_step_wait_tick(restart_tick + GAP_SNAP_SETTLE_TICKS);
  if (run.op == GAP_OP_SLEW && done_tick >= 0 && model.tick < done_tick + OP_EDGE_PAIR_WAIT_TICKS)
    stall_step_wait_tick(done_tick + OP_EDGE_PAIR_WAIT_TICKS);
  seed_read_offset(late_offset_ns);
  bound_ns = stall_step_offset_bound(model.tick - offset_tick + SNAP_TICKS);
  check(late_offset_ns - expected_ns <= bound_ns && expected_ns - late_offset_ns <= bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns %0d ticks after the gap, expected %.3f +- %.3f ns", what, late_offset_ns,
                  model.tick - restart_tick, expected_ns, bound_ns));
  rd(A_FAULT_STATUS_LO, faults);
  rd(A_SYS_FAULT, sys_faults);
  check(faults[1] == 1'b0 && !sys_faults[SF_REF_LOST],
        $sformatf("%s: clk_ref lost (fault 1) after a clk_sys gap, FAULT_STATUS_LO %h SYS_FAULT %h", what, faults,
                  sys_faults));
  check(faults[5:3] == 3'b0, $sformatf("%s: frequency fault after the gap, FAULT_STATUS_LO %h", what, faults));
  seed_check_faults(what);

  // output over the case
  check(sys_gap_off_primary == 0, $sformatf("%s: output off the primary in %0d cycles, first tb_status %h", what,
                                            sys_gap_off_primary, sys_gap_first_status));
  check(sys_gap_longest_invalid >= SYS_GAP_SEEN_CYCLES,
        $sformatf("%s: tb_valid low for at most %0d cycles in a row after the gap", what, sys_gap_longest_invalid));
  check(sys_gap_last_invalid < first_edge + real'(SYS_GAP_VALID_TICKS) * REF_PERIOD_NS,
        $sformatf("%s: tb_valid low %.1f ns after the restart", what, sys_gap_last_invalid - first_edge));
  check(op_edge_backward == 0, $sformatf("%s: tb_time ran back in %0d cycles", what, op_edge_backward));

  passed = stall_step_errors() == errors_before;
  $display("gap snap %s: T %0d, gap %.3f ns from %.3f ns before the edge, amount %0d ns, OP_STATUS %h, XC_OFFSET %.3f then %.3f then %.3f ns (expected %.3f), tb_valid low %0d cycles, FAULT_STATUS_LO %h, %s",
           what, target, first_edge - last_edge, edge_time - last_edge, run.op == GAP_OP_NONE ? 0 : amount_ns,
           status[5:0], offset_before_ns, offset_ns, late_offset_ns, expected_ns, sys_gap_invalid, faults,
           passed ? "testbench checks pass" : "testbench checks FAIL");
endtask

task automatic test_sys_gap_snap();
  gap_snap_case_t runs[$];
  gap_snap_case_t run;
  int  rounds;
  int  count;
  int  failed;
  bit  passed;
  reseed_from_plusarg();
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;

  for (int round = 0; round < rounds; round++)
    for (int slot = 0; slot < 2; slot++)
      for (int first = -1; first <= 0; first++)
        for (int op = 0; op < 4; op++) begin
          run.slot = slot;
          run.first = first;
          run.op = gap_op_e'(op);
          runs.push_back(run);
        end
  runs.shuffle();

  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  op_edge_start_watches();
  count = 0;
  failed = 0;
  foreach (runs[i]) begin
    logic [31:0] data;
    gap_snap_case(i, runs[i], passed);
    count++;
    if (!passed) failed++;
    rd(A_OP_STATUS, data);
    if (tb_status !== 6'h0 || data[OP_BUSY]) begin
      check(1'b0, $sformatf("sweep ended after case %0d with tb_status %h and OP_STATUS %h, %0d cases not run", i,
                            tb_status, data[5:0], runs.size() - i - 1));
      break;
    end
  end
  op_edge_stop_watches();
  $display("sys gap snap: %0d cases run, %0d failed", count, failed);
  check(count == runs.size(), $sformatf("%0d of %0d cases run", count, runs.size()));
endtask

// A step in flight when clk_ref is reset, with a gap of clk_sys over two clk_ref edges from the
// edge of its apply tick A or without one. The reset starts from just after the write to a few
// ticks after A.

localparam real REF_RESET_OP_FIRST_NS = 3.0;
localparam real REF_RESET_OP_STEP_NS = 7.3;
localparam int  REF_RESET_OP_SETTLE_TICKS = 300;
// a step lost by one timer is at least this far from the phase that both timers give
localparam real REF_RESET_OP_PHASE_NS = 200.0;

task automatic ref_reset_op_case(input int index, input real reset_delay_ns, input bit gap, output bit passed);
  logic [31:0] status;
  longint      amount_ns;
  longint      align_tick;
  longint      apply_tick;
  longint      before_tick;
  realtime     align_time;
  realtime     done_time;
  realtime     edge_time;
  realtime     reset_time;
  realtime     last_edge;
  realtime     first_edge;
  real         reset_ns;
  real         restart_ns;
  real         phase_before_ns;
  real         phase_after_ns;
  real         offset_before_ns;
  real         offset_after_ns;
  real         moved_ns;
  real         lost_ns;
  int          lag;
  int          jump_cycles;
  int          step_delay;
  int          errors_before;
  bit          applied;
  string       what;

  errors_before = stall_step_errors();
  sys_gap_recover($urandom_range(0, SYS_GAP_PHASES - 1));
  amount_ns = stall_step_amount();
  reset_ns = seed_uniform_ns(OP_EDGE_RESET_MIN_NS, OP_EDGE_RESET_MAX_NS);
  restart_ns = seed_uniform_ns(3.0, 17.0);
  what = $sformatf("case %0d (step of %0d ns, clk_ref reset of %.1f ns from %.1f ns after the write, %s)", index,
                   amount_ns, reset_ns, reset_delay_ns, gap ? "clk_sys gap from the edge of A" : "no gap");
  sys_gap_calibrate(what, lag, jump_cycles, step_delay);
  wait_ticks(SNAP_TICKS);
  op_edge_phase(phase_before_ns, offset_before_ns);
  before_tick = model.tick;
  sys_gap_clear_watch();
  op_edge_backward = 0;
  lost_ns = 0.0;

  sys_gap_write_amount(amount_ns);
  sys_gap_align(align_tick, align_time);
  apply_tick = align_tick + longint'(lag);
  edge_time = align_time + real'(lag) * REF_PERIOD_NS;
  fork
    begin
      sys_gap_write_op(what, OP_KIND_STEP, done_time);
      #(reset_delay_ns);
      reset_time = $realtime;
      rst_ref_n = 1'b0;
      model.ref_reset_event();
      slot_disturbed = 1'b1;
      #(reset_ns);
      @(negedge clk_ref);
      rst_ref_n = 1'b1;
      model.ref_release_event();
      slots_since_reset = 0;
      have_boundary = 1'b0;
    end
    if (gap) begin
      sys_gap_stall(edge_time, edge_time + REF_PERIOD_NS + restart_ns - (edge_time - SYS_PERIOD_NS), edge_time,
                    REF_PERIOD_NS, restart_ns, 1'b1, last_edge, first_edge);
      lost_ns = (first_edge - last_edge) - ns_of(96'(model.pri_inc()));
    end
  join

  // done or aborted, and both timers agree with OP_STATUS
  stall_step_wait_tick(REF_RESET_OP_SETTLE_TICKS);
  rd(A_OP_STATUS, status);
  check(status[5:0] == 6'h14 || status[5:0] == 6'h18,
        $sformatf("%s: OP_STATUS %h, expected 14 (applied) or 18 (aborted)", what, status[5:0]));
  applied = status[OP_APPLIED];
  op_edge_phase(phase_after_ns, offset_after_ns);
  moved_ns = phase_after_ns - phase_before_ns + lost_ns;
  if (applied)
    check(moved_ns > real'(amount_ns) - REF_RESET_OP_PHASE_NS && moved_ns < real'(amount_ns) + REF_RESET_OP_PHASE_NS,
          $sformatf("%s: output moved by %.3f ns beside the lost %.3f ns, but OP_STATUS %h says the step of %0d ns applied",
                    what, moved_ns - lost_ns, lost_ns, status[5:0], amount_ns));
  else
    check(moved_ns > -REF_RESET_OP_PHASE_NS && moved_ns < REF_RESET_OP_PHASE_NS,
          $sformatf("%s: output moved by %.3f ns beside the lost %.3f ns, but OP_STATUS %h says the step was aborted",
                    what, moved_ns - lost_ns, lost_ns, status[5:0]));
  check(offset_after_ns > -REF_RESET_OP_PHASE_NS && offset_after_ns < REF_RESET_OP_PHASE_NS,
        $sformatf("%s: XC_OFFSET %.3f ns after the reseed, the timers disagree on the step", what, offset_after_ns));
  seed_check_faults(what);
  check(tb_status[0] !== 1'b1, $sformatf("%s: output failed over, tb_status %h", what, tb_status));
  check(op_edge_backward == 0, $sformatf("%s: tb_time ran back in %0d cycles", what, op_edge_backward));

  passed = stall_step_errors() == errors_before;
  $display("ref reset op %s: apply tick %0d, reset at %.1f ns after the edge of A, OP_STATUS %h, output moved %.3f ns beside %.3f ns lost, XC_OFFSET %.3f then %.3f ns, %s",
           what, apply_tick, reset_time - edge_time, status[5:0], moved_ns - lost_ns, lost_ns, offset_before_ns,
           offset_after_ns, passed ? "testbench checks pass" : "testbench checks FAIL");
endtask

task automatic test_ref_reset_op();
  int  count;
  int  failed;
  int  only;
  bit  passed;
  reseed_from_plusarg();
  if (!$value$plusargs("case=%d", only)) only = -1;
  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  op_edge_start_watches();
  count = 0;
  failed = 0;
  // without the gap first, because a lost operation ends the sweep
  for (int gap = 0; gap < 2; gap++)
    for (int i = 0; REF_RESET_OP_FIRST_NS + real'(i) * REF_RESET_OP_STEP_NS <= real'(8) * REF_PERIOD_NS; i++) begin
      logic [31:0] data;
      int index;
      index = gap * 100 + i;
      if (only >= 0 && index != only) continue;
      ref_reset_op_case(index, REF_RESET_OP_FIRST_NS + real'(i) * REF_RESET_OP_STEP_NS, gap, passed);
      count++;
      if (!passed) failed++;
      rd(A_OP_STATUS, data);
      if (tb_status[0] !== 1'b0 || data[OP_BUSY]) begin
        check(1'b0, $sformatf("sweep ended after case %0d with tb_status %h and OP_STATUS %h", index, tb_status,
                              data[5:0]));
        gap = 2;
        break;
      end
    end
  op_edge_stop_watches();
  $display("ref reset op: %0d cases run, %0d failed", count, failed);
  check(count > 0, "no case run");
endtask

// A slew running while clk_sys stalls for long enough to be reloaded. The secondary slews on
// through the stall and the primary does not, so the primary absorbs more than the amount.

localparam int SLEW_STALL_RUN_TICKS = 100;
localparam real slew_stall_lengths_ns[5] = '{300.0, 1000.0, 5000.0, 15000.0, 40000.0};

task automatic slew_stall_case(input int index, input real stall_ns, output real offset_ns, output real expected_ns);
  logic [31:0] status;
  longint      amount_ns;
  longint      write_tick;
  longint      done_tick;
  longint      stop_tick;
  longint      restart_tick;
  logic [95:0] secondary_step;
  realtime     done_time;
  real         offset_before_ns;
  real         bound_ns;
  real         slew_ns;
  bit          error;
  string       what;

  // the slew outlasts the stall and the run after it at either rate
  slew_ns = ns_of(model.pri_slew_step()) / SYS_PERIOD_NS;
  amount_ns = longint'($ceil(slew_ns * (stall_ns + 60.0 * real'(SLEW_STALL_RUN_TICKS) * REF_PERIOD_NS))) + 5;
  if ($urandom_range(0, 1)) amount_ns = -amount_ns;
  secondary_step = slew_step_of({model.active[cfg_index(A_SEC_INC_HI)][7:0], model.active[cfg_index(A_SEC_INC_LO)]},
                                model.active[cfg_index(A_SLEW_RATE)][10:0]);
  what = $sformatf("case %0d (slew of %0d ns at SLEW_RATE %0d, stall %.1f ns)", index, amount_ns,
                   model.active[cfg_index(A_SLEW_RATE)][10:0], stall_ns);

  wait_ticks(SNAP_TICKS);
  seed_read_offset(offset_before_ns);
  op_edge_write_amount(amount_ns);
  write_tick = model.tick;
  op_edge_write_op(OP_KIND_SLEW, error, done_time);
  check(!error, $sformatf("%s: slew refused", what));
  wait_ticks(SLEW_STALL_RUN_TICKS);

  // the stall at a random phase
  #(seed_uniform_ns(0.0, REF_PERIOD_NS));
  stop_tick = model.tick;
  u_osc_sys.stop();
  model.sys_stop_event();
  slot_disturbed = 1'b1;
  #(stall_ns);
  u_osc_sys.start();
  model.sys_start_event();
  @(posedge clk_sys);
  slot_disturbed = 1'b1;
  restart_tick = model.tick;
  // the primary slews on only once clk_sys runs, so busy clears later by the stall
  model.op_done_time += stall_ns;

  op_edge_wait_done(op_edge_done_limit(OP_KIND_SLEW, amount_ns, write_tick) + longint'(stall_ns / REF_PERIOD_NS),
                    status, done_tick);
  check(done_tick >= 0 && status[5:0] == 6'h24,
        $sformatf("%s: OP_STATUS %h %0d ticks after the write, expected 24", what, status[5:0],
                  model.tick - write_tick));
  if (done_tick < 0) done_tick = model.tick;
  stall_step_wait_tick(done_tick + OP_EDGE_PAIR_WAIT_TICKS);
  seed_read_offset(offset_ns);

  // The reload puts the primary on the secondary, which slewed at the ticks of the stall, from the
  // last one the primary observed to the reload within four ticks of the restart.
  expected_ns = (amount_ns < 0 ? -1.0 : 1.0) * ns_of(secondary_step) * real'(restart_tick - stop_tick + 2);
  bound_ns = stall_step_offset_bound(model.tick - write_tick) + 4.0 * ns_of(secondary_step);
  $display("slew stall %s: XC_OFFSET %.3f ns before, %.3f ns after both timers ended the slew, %.3f ns from the slew steps of the %0d ticks of the stall and the reload",
           what, offset_before_ns, offset_ns, expected_ns, restart_tick - stop_tick + 2);
  check(offset_ns - expected_ns <= bound_ns && expected_ns - offset_ns <= bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns, expected %.3f +- %.3f ns", what, offset_ns, expected_ns, bound_ns));
  seed_check_faults(what);
endtask

task automatic test_slew_stall();
  cfg_write_t writes[$];
  real offset_ns;
  real expected_ns;
  int  rates[2];
  int  index;
  bit  error;
  longint done_tick;
  reseed_from_plusarg();
  rates = '{1048, 262};
  agent.unlock();
  wait_slots(3);

  // The servo would pull the secondary onto the primary and hide the difference, so its gains are
  // set to zero.
  writes.push_back(cw(A_SERVO_KP, 32'h0));
  writes.push_back(cw(A_SERVO_KI, 32'h0));
  commit(writes, error);
  check(!error, "commit of zero servo gains refused");
  wait_commit_done(4, done_tick);
  wait_slots(1);
  clear_fault_status();
  op_edge_start_watches();
  index = 0;
  foreach (rates[r]) begin
    if (rates[r] != model.active[cfg_index(A_SLEW_RATE)][10:0]) begin
      writes.delete();
      writes.push_back(cw(A_SLEW_RATE, 32'(rates[r])));
      commit(writes, error);
      check(!error, $sformatf("commit of SLEW_RATE %0d refused", rates[r]));
      wait_commit_done(4, done_tick);
      wait_slots(1);
    end
    foreach (slew_stall_lengths_ns[i]) begin
      slew_stall_case(index, slew_stall_lengths_ns[i], offset_ns, expected_ns);
      index++;
      // the next case starts from a primary on the secondary
      wait_ticks(60);
    end
  end
  op_edge_stop_watches();
  check(op_edge_backward == 0, $sformatf("tb_time ran back in %0d cycles", op_edge_backward));
endtask

task automatic run_op_edge_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "sys_reset_op": test_sys_reset_op();
    "sys_gap_snap": test_sys_gap_snap();
    "ref_reset_op": test_ref_reset_op();
    "slew_stall": test_slew_stall();
    default: known = 1'b0;
  endcase
endtask

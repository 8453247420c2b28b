// Top-level tests of a step written while clk_ref is stalled, at every phase of the snapshot period

// A stall after a tick at this phase puts the apply tick of the step on the next snapshot tick
localparam int STALL_STEP_APPLY_PHASE = 12;
localparam int STALL_STEP_EXTRA_RUNS = 3;
localparam real STALL_STEP_MIN_NS = 150.0;
localparam real STALL_STEP_MAX_NS = 400.0;
// the step is written this far into the stall, and clk_sys has declared the loss by the second
localparam real STALL_STEP_WRITE_NS = 20.0;
localparam real STALL_STEP_DECLARED_NS = 100.0;
localparam int STALL_STEP_STATUS_TICKS = 10;
localparam int STALL_STEP_READ_TICKS = 60;
localparam int STALL_STEP_SETTLE_TICKS = 200;

int          stall_step_bad_cycles = 0;
logic [5:0]  stall_step_bad_status = '0;
logic        stall_step_bad_valid = 1'b1;
bit          stall_step_watch_run = 1'b0;

// Output on the primary with no offset and tb_valid high, every clk_sys cycle
task automatic stall_step_watch();
  stall_step_watch_run = 1'b1;
  while (stall_step_watch_run) begin
    @(posedge clk_sys);
    #0.05;
    if (tb_status !== 6'h0 || tb_valid !== 1'b1) begin
      if (stall_step_bad_cycles == 0) begin
        stall_step_bad_status = tb_status;
        stall_step_bad_valid = tb_valid;
      end
      stall_step_bad_cycles++;
    end
  end
endtask

function automatic int stall_step_errors();
  return errors + agent.board.errors + dut.u_chk.failures + tsb.errors + net.errors;
endfunction

// Output, clk_sys edge count and exact cycles of the time model, all of one clk_sys edge
task automatic stall_step_sample(output logic [95:0] time_value, output longint edge_count,
                                 output longint exact_count);
  @(posedge clk_sys);
  #0.05;
  time_value = tb_time;
  edge_count = sys_edges;
  exact_count = tsb.exact_cycles;
endtask

// Bound of XC_OFFSET once the secondary is reseeded from the primary. The reseed tick and the
// pair tick are each observed 2 to 3 clk_sys cycles after their edge, which gives one PRI_INC.
// The secondary then runs on with a trim of at most SERVO_CLAMP per tick, and the offset is
// truncated to 2^-16 ns.
function automatic real stall_step_offset_bound(longint ticks);
  real clamp_ns;
  clamp_ns = real'(model.active[cfg_index(A_SERVO_CLAMP)]) / 4294967296.0;
  return ns_of(96'(model.pri_inc())) + clamp_ns * real'(ticks) + 1.0 / 65536.0;
endfunction

task automatic stall_step_offset(input string what, input longint restart_tick, output real offset_ns);
  real bound_ns;
  seed_read_offset(offset_ns);
  bound_ns = stall_step_offset_bound(model.tick - restart_tick);
  check(offset_ns <= bound_ns && offset_ns >= -bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns %0d ticks after the restart, bound %.3f ns", what, offset_ns,
                  model.tick - restart_tick, bound_ns));
endtask

task automatic stall_step_wait_tick(longint tick);
  do @(negedge clk_ref); while (model.tick < tick);
endtask

// One stall with a step written into it. An aimed stall starts at slot position 1,004 for the
// phase of the apply tick, so that the reseed falls on the slot boundary.
task automatic stall_step_episode(input int index, input int phase, input bit aim, input real stall_ns,
                                  input longint amount_ns, output real offset_ns, output bit passed);
  logic [31:0] data;
  logic [95:0] time_before;
  logic [95:0] time_after;
  logic [95:0] expected_advance;
  longint      edges_before;
  longint      edges_after;
  longint      exact_before;
  longint      exact_after;
  longint      stop_tick;
  longint      restart_tick;
  realtime     stop_time;
  real         late_offset_ns;
  int          errors_before;
  int          steps_before;
  bit          declared;
  string       what;

  errors_before = stall_step_errors();
  steps_before = tsb.steps_seen;
  stall_step_sample(time_before, edges_before, exact_before);
  stall_step_bad_cycles = 0;

  // clk_ref stop right after the edge of a tick at the phase
  if (aim) do @(negedge clk_ref); while (ref_phase != SLOT_TICKS - 2 * SNAP_TICKS + phase - 1);
  else do @(negedge clk_ref); while ((ref_phase + 1) % SNAP_TICKS != phase);
  @(posedge clk_ref);
  #0.01;
  stop_time = $realtime;
  stop_tick = model.tick;
  u_osc_ref.stop();
  model.ref_stop_event();
  model.ref_state_unknown(stop_time + stall_ns + 2000.0);
  what = $sformatf("episode %0d, phase %0d (stop after tick %0d, stall %.1f ns, step %0d ns)", index, phase,
                   stop_tick, stall_ns, amount_ns);
  check(stop_tick % SNAP_TICKS == phase, $sformatf("%s: stall after a tick at phase %0d", what,
                                                   stop_tick % SNAP_TICKS));

  // the step, accepted while clk_ref is stopped
  #(STALL_STEP_WRITE_NS);
  wr(A_OP_AMOUNT_LO, amount_ns[31:0]);
  wr(A_OP_AMOUNT_HI, amount_ns[63:32]);
  wr_expect(A_OP_CTRL, 32'(OP_KIND_STEP), 1'b0, $sformatf("%s: step written during the stall", what));
  rd(A_OP_STATUS, data);
  check($realtime < stop_time + STALL_STEP_DECLARED_NS,
        $sformatf("%s: step written %.1f ns into the stall", what, $realtime - stop_time));
  check(data[5:0] == 6'h11, $sformatf("%s: OP_STATUS %h during the stall, expected 11 (busy, step)", what,
                                      data[5:0]));

  // clk_ref restart
  if ($realtime < stop_time + STALL_STEP_DECLARED_NS) #(stop_time + STALL_STEP_DECLARED_NS - $realtime);
  model.ref_declared_event();
  #(stop_time + stall_ns - $realtime);
  u_osc_ref.start();
  model.ref_start_event();
  slot_disturbed = 1'b1;
  @(posedge clk_ref);
  #0.01;
  restart_tick = model.tick;

  // step applied a few ticks after the restart
  stall_step_wait_tick(restart_tick + STALL_STEP_STATUS_TICKS);
  rd(A_OP_STATUS, data);
  check(data[5:0] == 6'h14, $sformatf("%s: OP_STATUS %h after the restart, expected 14 (applied, step)", what,
                                      data[5:0]));

  // lost flag and XC_OFFSET once the secondary is reseeded
  stall_step_wait_tick(restart_tick + STALL_STEP_READ_TICKS);
  seed_lost_flag(declared);
  check(declared, $sformatf("%s: clk_ref not declared lost", what));
  stall_step_offset(what, restart_tick, offset_ns);

  // faults, offset and output once a band fault would have confirmed
  stall_step_wait_tick(restart_tick + STALL_STEP_SETTLE_TICKS);
  stall_step_offset(what, restart_tick, late_offset_ns);
  seed_check_faults(what);
  stall_step_sample(time_after, edges_after, exact_after);

  // The output stays on the primary with a zero offset, so it advances by exactly PRI_INC a
  // cycle and the step once. The time model must have followed it in every cycle.
  expected_advance = 96'(edges_after - edges_before) * 96'(model.pri_inc()) + (96'(amount_ns) << 32);
  check(time_after - time_before == expected_advance,
        $sformatf("%s: tb_time advanced by %.6f ns over %0d cycles, expected %.6f ns", what,
                  ns_of(time_after - time_before), edges_after - edges_before, ns_of(expected_advance)));
  check(tsb.steps_seen - steps_before == 1,
        $sformatf("%s: time model saw %0d steps at the output", what, tsb.steps_seen - steps_before));
  check(exact_after - exact_before == edges_after - edges_before,
        $sformatf("%s: time model followed the output exactly in %0d of %0d cycles", what,
                  exact_after - exact_before, edges_after - edges_before));
  check(stall_step_bad_cycles == 0,
        $sformatf("%s: output off the primary or not valid in %0d cycles, first tb_status %h tb_valid %0d", what,
                  stall_step_bad_cycles, stall_step_bad_status, stall_step_bad_valid));

  passed = stall_step_errors() == errors_before;
  $display("stall step %s: restart at tick %0d, XC_OFFSET %.3f then %.3f ns, %s", what, restart_tick, offset_ns,
           late_offset_ns, passed ? "testbench checks pass" : "testbench checks FAIL");
  clear_fault_status();
endtask

typedef struct {
  int     phase;
  bit     aim;
  real    stall_ns;
  longint amount_ns;
} stall_step_run_t;

// A step from 1 us to 100 us, log-uniform
function automatic longint stall_step_amount();
  return longint'($exp($ln(1000.0) + ($ln(100000.0) - $ln(1000.0)) * real'($urandom_range(0, 1_000_000)) / 1.0e6));
endfunction

function automatic void stall_step_shuffle(ref stall_step_run_t runs[$]);
  stall_step_run_t run;
  for (int i = runs.size() - 1; i > 0; i--) begin
    int j;
    j = $urandom_range(0, i);
    run = runs[i];
    runs[i] = runs[j];
    runs[j] = run;
  end
endfunction

task automatic test_stall_step();
  stall_step_run_t runs[$];
  stall_step_run_t applies[$];
  stall_step_run_t run;
  int  episodes[SNAP_TICKS];
  int  failures[SNAP_TICKS];
  real largest[SNAP_TICKS];
  real width_ns;
  int  count;
  int  covered;
  real offset_ns;
  bit  passed;
  reseed_from_plusarg();

  // Every other phase once in random order, then the apply phase at spread stall lengths. The
  // apply phase comes last, because a failover there ends the sweep. Its aimed run stops after
  // tick 1,004 of a slot and steps by 1,000 ns.
  for (int phase = 0; phase < SNAP_TICKS; phase++) begin
    if (phase == STALL_STEP_APPLY_PHASE) continue;
    run.phase = phase;
    run.aim = 1'b0;
    run.stall_ns = seed_uniform_ns(STALL_STEP_MIN_NS, STALL_STEP_MAX_NS);
    run.amount_ns = stall_step_amount();
    runs.push_back(run);
  end
  stall_step_shuffle(runs);
  width_ns = (STALL_STEP_MAX_NS - STALL_STEP_MIN_NS) / real'(STALL_STEP_EXTRA_RUNS + 1);
  for (int extra = 0; extra <= STALL_STEP_EXTRA_RUNS; extra++) begin
    run.phase = STALL_STEP_APPLY_PHASE;
    run.aim = extra == 0;
    run.stall_ns = seed_uniform_ns(STALL_STEP_MIN_NS + width_ns * real'(extra),
                                   STALL_STEP_MIN_NS + width_ns * real'(extra + 1));
    run.amount_ns = run.aim ? 1000 : stall_step_amount();
    applies.push_back(run);
  end
  stall_step_shuffle(applies);
  runs = {runs, applies};

  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  fork
    stall_step_watch();
  join_none
  episodes = '{default: 0};
  failures = '{default: 0};
  largest = '{default: 0.0};

  count = 0;
  foreach (runs[i]) begin
    wait_ticks($urandom_range(20, 300));
    stall_step_episode(i, runs[i].phase, runs[i].aim, runs[i].stall_ns, runs[i].amount_ns, offset_ns, passed);
    count++;
    episodes[runs[i].phase]++;
    if (!passed) failures[runs[i].phase]++;
    if (offset_ns < 0.0) offset_ns = -offset_ns;
    if (offset_ns > largest[runs[i].phase]) largest[runs[i].phase] = offset_ns;
    // a run that left the output off the primary spoils the ones after it
    if (tb_status !== 6'h0) begin
      check(1'b0, $sformatf("sweep ended after episode %0d with tb_status %h, %0d episodes not run", i, tb_status,
                            runs.size() - i - 1));
      break;
    end
  end
  stall_step_watch_run = 1'b0;

  $display("stall step: phase  episodes  failed  largest |XC_OFFSET|");
  covered = 0;
  for (int phase = 0; phase < SNAP_TICKS; phase++) begin
    $display("stall step: %5d  %8d  %6d  %.3f ns", phase, episodes[phase], failures[phase], largest[phase]);
    if (episodes[phase] > 0) covered++;
  end
  check(count == runs.size(), $sformatf("%0d of %0d episodes run", count, runs.size()));
  check(covered == SNAP_TICKS, $sformatf("%0d of %0d phases run", covered, SNAP_TICKS));
  check(episodes[STALL_STEP_APPLY_PHASE] == STALL_STEP_EXTRA_RUNS + 1,
        $sformatf("%0d runs at phase %0d", episodes[STALL_STEP_APPLY_PHASE], STALL_STEP_APPLY_PHASE));
endtask

task automatic run_stall_step_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "stall_step": test_stall_step();
    default: known = 1'b0;
  endcase
endtask

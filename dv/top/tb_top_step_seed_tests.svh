// Top-level tests of a step next to the first seed after a clk_ref reset and to a reseed that waits

localparam int STEP_SEED_CASES = 10;
localparam int STEP_SEED_STALL_CASES = 2;
// Apply ticks aimed at, against the snapshot tick. Each write goes out as many ticks before its
// target as the last case took from its write to its apply tick.
localparam int STEP_SEED_TARGETS[STEP_SEED_CASES] = '{-5, -4, -3, -2, -1, 0, 0, 1, 2, 3};
localparam longint STEP_SEED_LATENCY = 4;
// OP_STATUS.applied is set in the cycle that observes the apply tick, 2 to 3 cycles after its edge,
// so a read that samples it set lies at least 2 cycles after that edge. The apply tick is the
// last tick whose edge comes 1.5 cycles or more before the sample, because polls are 2 cycles
// apart and the next edge is 7.2 cycles later.
localparam real STEP_SEED_APPLIED_CYCLES = 1.5;
localparam int STEP_SEED_POLLS = 200;
// The output shows the step at most 9 cycles after the primary holds it, which is by the
// observation of tick A + 1
localparam real STEP_SEED_OUTPUT_CYCLES = 9.0 + 2.0 * 7.2 + 4.0;
// The first pair judged after the seed is the second after the snapshot aimed at, because the seed
// may take the snapshot after it, and the pair of that one is left out. The offset is read 6 ticks
// after each pair's tick.
localparam longint STEP_SEED_JUDGED_TICKS = 2 * SNAP_TICKS + 6;
localparam int STEP_SEED_OFFSET_READS = 4;
// bins of the apply tick against the snapshot it is aimed at: earlier, 1 to 3 before, on it,
// 1 to 3 after, later
localparam int STEP_SEED_BINS = 5;

bit          step_seed_run = 1'b0;
logic [95:0] step_seed_amount = '0;
bit          step_seed_seen = 1'b0;
realtime     step_seed_jump = 0.0;
longint      step_seed_apply = -1;
longint      step_seed_latency = STEP_SEED_LATENCY;
realtime     step_seed_apply_edge = 0.0;
real         step_seed_lead_min = 1.0e9;
real         step_seed_lead_max = -1.0e9;
int          step_seed_secondary = 0;
longint      step_seed_ticks[$];
realtime     step_seed_times[$];

function automatic int step_seed_errors();
  return errors + agent.board.errors + dut.u_chk.failures + tsb.errors + fo.errors + net.errors;
endfunction

function automatic int step_seed_bin(longint relative);
  if (relative <= -4) return 0;
  if (relative < 0) return 1;
  if (relative == 0) return 2;
  if (relative <= 3) return 3;
  return 4;
endfunction

function automatic real step_seed_increments(int count);
  return real'(count) * ns_of(96'(model.pri_inc()));
endfunction

// Recent clk_ref edges with the tick each one starts
task automatic step_seed_edges();
  while (step_seed_run) begin
    @(posedge clk_ref);
    #0.01;
    step_seed_ticks.push_back(model.tick);
    step_seed_times.push_back($realtime - 0.01);
    if (step_seed_ticks.size() > 8) begin
      void'(step_seed_ticks.pop_front());
      void'(step_seed_times.pop_front());
    end
  end
endtask

// Output select and the step, every clk_sys cycle. The step is the one advance of PRI_INC plus
// the amount, to within 1 ns.
task automatic step_seed_output();
  logic [95:0] previous;
  bit          previous_valid;
  previous_valid = 1'b0;
  while (step_seed_run) begin
    @(posedge clk_sys);
    #0.05;
    if (rst_sys_n !== 1'b1) begin
      previous_valid = 1'b0;
      continue;
    end
    if (tb_status[0] === 1'b1) step_seed_secondary++;
    if (step_seed_amount != '0 && previous_valid && tb_valid === 1'b1 &&
        tb_time - previous - 96'(model.pri_inc()) - step_seed_amount + (96'd1 << 32) < (96'd2 << 32)) begin
      step_seed_seen = 1'b1;
      step_seed_jump = $realtime - 0.05;
      step_seed_amount = '0;
    end
    previous = tb_time;
    previous_valid = tb_valid === 1'b1;
  end
endtask

task automatic step_seed_start();
  step_seed_run = 1'b1;
  fork
    step_seed_edges();
    step_seed_output();
  join_none
endtask

// The write starts 1 ns after a clk_ref edge without an idle gap, so that its crossing into
// clk_ref takes the same number of ticks every time.
task automatic step_seed_write(input longint amount, input string what);
  logic [31:0] data;
  bit          error;
  step_seed_seen = 1'b0;
  step_seed_apply = -1;
  step_seed_amount = 96'(amount) << 32;
  agent.access(A_OP_CTRL, 1'b1, 32'd1, data, error, 4'hF, 3'b001, 1'b1);
  check(!error, $sformatf("%s: step refused", what));
endtask

task automatic step_seed_write_at(input longint write_tick, input longint amount, input string what);
  do begin
    @(posedge clk_ref);
    #1;
  end while (model.tick < write_tick);
  step_seed_write(amount, what);
  step_seed_poll(what);
  if (step_seed_apply >= 0) step_seed_latency = step_seed_apply - write_tick;
endtask

// Back-to-back OP_STATUS reads until applied, which places the apply tick
task automatic step_seed_poll(input string what);
  logic [31:0] data;
  bit          error;
  realtime     sample;
  int          polls;
  polls = 0;
  do begin
    agent.access(A_OP_STATUS, 1'b0, 32'h0, data, error, 4'hF, 3'b001, 1'b1);
    polls++;
  end while (!data[OP_APPLIED] && polls < STEP_SEED_POLLS);
  check(data[OP_APPLIED], $sformatf("%s: OP_STATUS %h after %0d reads", what, data, polls));
  // the driver samples 0.05 ns after the falling edge of the access phase
  sample = $realtime - 0.05 - SYS_PERIOD_NS / 2.0;
  foreach (step_seed_ticks[i])
    if (step_seed_times[i] <= sample - STEP_SEED_APPLIED_CYCLES * SYS_PERIOD_NS) begin
      step_seed_apply = step_seed_ticks[i];
      step_seed_apply_edge = step_seed_times[i];
    end
endtask

// The output jump after the apply tick's edge
task automatic step_seed_wait_output(input string what);
  real lead;
  fork
    begin
      fork
        wait (step_seed_seen);
        wait_ticks(4);
      join_any
      disable fork;
    end
  join
  step_seed_amount = '0;
  check(step_seed_seen, $sformatf("%s: the output did not step by the amount", what));
  if (!step_seed_seen || step_seed_apply < 0) return;
  lead = (step_seed_jump - step_seed_apply_edge) / SYS_PERIOD_NS;
  if (lead < step_seed_lead_min) step_seed_lead_min = lead;
  if (lead > step_seed_lead_max) step_seed_lead_max = lead;
  check(lead >= 2.0 && lead <= STEP_SEED_OUTPUT_CYCLES,
        $sformatf("%s: the output stepped %.1f clk_sys cycles after the edge of apply tick %0d", what, lead,
                  step_seed_apply));
endtask

// XC_OFFSET of consecutive pairs, once they are judged again
task automatic step_seed_offsets(input longint from_tick, input string what, output real worst_ns);
  real offset_ns;
  real bound_ns;
  bound_ns = step_seed_increments(SEED_OFFSET_INCREMENTS);
  worst_ns = 0.0;
  for (int n = 0; n < STEP_SEED_OFFSET_READS; n++) begin
    do @(negedge clk_ref); while (model.tick < from_tick + longint'(n * SNAP_TICKS));
    seed_read_offset(offset_ns);
    if (offset_ns * offset_ns > worst_ns * worst_ns) worst_ns = offset_ns;
  end
  check(worst_ns <= bound_ns && worst_ns >= -bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns after the seed, bound %.3f ns", what, worst_ns, bound_ns));
endtask

// A failed case can leave the output on the secondary or decaying toward it. A clk_sys reset puts
// it back on the primary, so that the next case starts from the same state.
task automatic step_seed_recover();
  if (tb_status[0] !== 1'b1 && tb_status[3] !== 1'b1) return;
  $display("step seed: tb_status %b, clk_sys reset before the next case", tb_status);
  @(negedge clk_ref);
  rst_sys_n = 1'b0;
  model.sys_reset_event();
  slot_disturbed = 1'b1;
  #100;
  @(negedge clk_sys);
  rst_sys_n = 1'b1;
  wait (tb_valid === 1'b1);
  agent.unlock();
  wait_slots(3);
  clear_fault_status();
endtask

// Faults, output phase, select and operation status at the end of a case
task automatic step_seed_finish(input string what, input longint relative, input real worst_ns,
                                input real expected_ns, input real bound_ns, input real phase_before_ns,
                                input int secondary_before, input int errors_before, inout int failed);
  logic [31:0] data;
  real phase_after_ns;
  real moved_ns;
  seed_check_faults(what);
  rd(A_OP_STATUS, data);
  check(data[OP_APPLIED] && !data[OP_BUSY], $sformatf("%s: OP_STATUS %h after the step", what, data));
  seed_phase(phase_after_ns);
  moved_ns = phase_after_ns - phase_before_ns;
  check(moved_ns - expected_ns <= bound_ns && moved_ns - expected_ns >= -bound_ns,
        $sformatf("%s: output phase moved %.3f ns, expected %.3f ns", what, moved_ns, expected_ns));
  check(step_seed_secondary == secondary_before,
        $sformatf("%s: output on the secondary for %0d cycles", what, step_seed_secondary - secondary_before));
  check(tb_valid === 1'b1, $sformatf("%s: tb_valid %b at the end", what, tb_valid));
  if (step_seed_errors() != errors_before) failed++;
  $display("step seed %s: apply tick %0d (%0d from the aimed snapshot), XC_OFFSET %.3f ns, phase moved %.3f ns for %.3f expected, %0d cycles on the secondary: %s",
           what, step_seed_apply, relative, worst_ns, moved_ns, expected_ns, step_seed_secondary - secondary_before,
           step_seed_errors() == errors_before ? "pass" : "FAIL");
  step_seed_recover();
endtask

// clk_ref reset under register traffic on the primary, then a step whose apply tick is aimed at
// tick 16, the first snapshot tick of the new count, or a few ticks from it
task automatic step_seed_reset_case(input int index, input int target, inout int hits[STEP_SEED_BINS],
                                    inout int failed);
  longint amount;
  longint write_tick;
  real    phase_before_ns;
  real    worst_ns;
  bit     released;
  int     errors_before;
  int     secondary_before;
  logic [31:0] data;
  string  what;

  amount = $urandom_range(1000, 4000);
  write_tick = SNAP_TICKS + target - step_seed_latency;
  what = $sformatf("reset case %0d (write at tick %0d, step %0d ns)", index, write_tick, amount);
  errors_before = step_seed_errors();
  secondary_before = step_seed_secondary;
  wait_ticks($urandom_range(200, 400));
  seed_phase(phase_before_ns);
  wr(A_OP_AMOUNT_LO, 32'(amount));
  wr(A_OP_AMOUNT_HI, 32'h0);

  // clk_ref reset
  released = 1'b0;
  fork
    while (!released) rd(($urandom_range(0, 1) == 0) ? A_REF_SCRATCH : A_STATUS, data);
    begin
      wait_ticks($urandom_range(1, 16));
      @(negedge clk_ref);
      rst_ref_n = 1'b0;
      model.ref_reset_event();
      #(seed_uniform_ns(100.0, 300.0));
      @(negedge clk_ref);
      rst_ref_n = 1'b1;
      model.ref_release_event();
      slots_since_reset = 0;
      have_boundary = 1'b0;
      released = 1'b1;
    end
  join

  step_seed_write_at(write_tick, amount, what);
  step_seed_wait_output(what);
  if (step_seed_apply >= 0) hits[step_seed_bin(step_seed_apply - SNAP_TICKS)]++;

  step_seed_offsets(SNAP_TICKS + STEP_SEED_JUDGED_TICKS, what, worst_ns);
  step_seed_finish(what, step_seed_apply - SNAP_TICKS, worst_ns, real'(amount), step_seed_increments(SEED_PHASE_INCREMENTS),
                   phase_before_ns, secondary_before, errors_before, failed);
endtask

// clk_ref stall on the primary, then a clk_sys stall of 90 to 125 ns that ends 5 to 25 ns before
// the edge of the first snapshot tick after the clk_ref restart. That snapshot carries ref_lost
// and src_stale, so the reseed waits for the next one. The step is written during the clk_ref
// stall, with its apply tick before the clk_sys stall, or while the reseed waits, aimed at the
// snapshot the reseed waits for. The clk_ref stall is kept shorter than the clk_sys stall. The
// reload puts the primary back by the clk_ref outage, and a longer one would bring it back below
// the held output, so that the monotonic guard would hold it and fault 12 would fail over.
task automatic step_seed_wait_case(input int index, input bit in_stall, input int target,
                                   inout int hits[STEP_SEED_BINS], inout int failed);
  longint  amount;
  real     ref_stall_ns;
  real     sys_stall_ns;
  real     lead_ns;
  real     phase_before_ns;
  real     worst_ns;
  real     outage_ns;
  real     restart_lead_ns;
  realtime last_edge;
  realtime stop_time;
  realtime first_edge;
  realtime sys_restart;
  longint  restart_tick;
  longint  snapshot;
  longint  aimed;
  longint  write_tick;
  longint  sys_stop_tick;
  int      errors_before;
  int      secondary_before;
  bit      declared;
  string   what;

  amount = $urandom_range(1000, 4000);
  ref_stall_ns = seed_uniform_ns(60.0, 90.0);
  sys_stall_ns = seed_uniform_ns(90.0, 125.0);
  lead_ns = seed_uniform_ns(5.0, 25.0);
  what = in_stall ? $sformatf("wait case %0d (write in the clk_ref stall, step %0d ns)", index, amount) :
      $sformatf("wait case %0d (apply tick aimed %0d from the snapshot, step %0d ns)", index, target, amount);
  errors_before = step_seed_errors();
  secondary_before = step_seed_secondary;
  wait_ticks($urandom_range(200, 400));
  seed_phase(phase_before_ns);
  wr(A_OP_AMOUNT_LO, 32'(amount));
  wr(A_OP_AMOUNT_HI, 32'h0);

  // clk_ref stall, restarting 14 (step in the stall) or 10 ticks before a snapshot tick
  do begin
    @(posedge clk_ref);
    #0.01;
  end while ((model.tick + (in_stall ? 14 : 10) + 1) % SNAP_TICKS != 0);
  last_edge = $realtime - 0.01;
  stop_time = $realtime;
  u_osc_ref.stop();
  model.ref_stop_event();
  model.ref_state_unknown($realtime + ref_stall_ns + 2000.0);
  if (in_stall) begin
    #(seed_uniform_ns(1.0, 10.0));
    step_seed_write(amount, what);
    check($realtime < stop_time + ref_stall_ns, $sformatf("%s: the step write outlasted the clk_ref stall", what));
  end
  #(stop_time + ref_stall_ns - $realtime);
  model.ref_declared_event();
  u_osc_ref.start();
  model.ref_start_event();
  slot_disturbed = 1'b1;
  @(posedge clk_ref);
  first_edge = $realtime;
  #0.01;
  restart_tick = model.tick;
  snapshot = (restart_tick + SNAP_TICKS - 1) / SNAP_TICKS * SNAP_TICKS;
  aimed = in_stall ? snapshot : snapshot + SNAP_TICKS;
  if (in_stall) step_seed_poll(what);

  // clk_sys stall. The edge of the snapshot tick comes 150 ns after the falling edge of tick
  // snapshot - 8.
  do @(negedge clk_ref); while (model.tick < snapshot - 8);
  #(150.0 - lead_ns - sys_stall_ns);
  sys_stop_tick = model.tick;
  u_osc_sys.stop();
  model.sys_stop_event();
  slot_disturbed = 1'b1;
  #(sys_stall_ns);
  u_osc_sys.start();
  model.sys_start_event();
  @(posedge clk_sys);
  sys_restart = $realtime;
  restart_lead_ns = first_edge + real'(snapshot - restart_tick) * u_osc_ref.current_period_ns() - sys_restart;
  check(restart_lead_ns > 0.0 && restart_lead_ns <= 40.0,
        $sformatf("%s: clk_sys restarted %.1f ns before the edge of snapshot tick %0d", what, restart_lead_ns, snapshot));

  // step while the reseed waits
  if (!in_stall) begin
    write_tick = aimed + target - step_seed_latency;
    step_seed_write_at(write_tick, amount, what);
  end
  step_seed_wait_output(what);
  if (in_stall)
    check(step_seed_apply >= 0 && step_seed_apply < sys_stop_tick,
          $sformatf("%s: apply tick %0d not before the clk_sys stall at tick %0d", what, step_seed_apply, sys_stop_tick));
  else if (step_seed_apply >= 0) hits[step_seed_bin(step_seed_apply - aimed)]++;

  seed_lost_flag(declared);
  check(declared, $sformatf("%s: clk_ref not declared lost", what));
  step_seed_offsets(aimed + STEP_SEED_JUDGED_TICKS, what, worst_ns);

  // The reload brings the primary to the secondary, which stood still for the outage.
  outage_ns = (first_edge - last_edge) - REF_PERIOD_NS;
  $display("step seed %s: clk_ref restart at tick %0d after %.1f ns, clk_sys stall of %.1f ns from tick %0d, restart %.1f ns before snapshot tick %0d",
           what, restart_tick, outage_ns, sys_stall_ns, sys_stop_tick, restart_lead_ns, snapshot);
  step_seed_finish(what, step_seed_apply - aimed, worst_ns, real'(amount) - outage_ns,
                   step_seed_increments(SEED_OFFSET_INCREMENTS + SEED_PHASE_INCREMENTS), phase_before_ns,
                   secondary_before, errors_before, failed);
endtask

// Every bin next to the snapshot must have been hit once
task automatic step_seed_summary(input string name, input int cases, input int failed, input int hits[STEP_SEED_BINS]);
  $display("step seed %s: %0d cases, %0d failed; apply ticks 4 or more before the snapshot %0d, 1 to 3 before %0d, on it %0d, 1 to 3 after %0d, later %0d",
           name, cases, failed, hits[0], hits[1], hits[2], hits[3], hits[4]);
  $display("step seed %s: the output stepped %.1f to %.1f clk_sys cycles after the edge of the apply tick", name,
           step_seed_lead_min, step_seed_lead_max);
  for (int bin = 0; bin < 4; bin++)
    check(hits[bin] > 0, $sformatf("%s: no apply tick in bin %0d next to the snapshot", name, bin));
endtask

task automatic step_seed_test_start(output int hits[STEP_SEED_BINS], output int failed);
  reseed_from_plusarg();
  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  hits = '{default: 0};
  failed = 0;
  step_seed_start();
endtask

task automatic test_ref_reset_step();
  int hits[STEP_SEED_BINS];
  int failed;
  step_seed_test_start(hits, failed);
  for (int index = 0; index < STEP_SEED_CASES; index++) step_seed_reset_case(index, STEP_SEED_TARGETS[index], hits, failed);
  step_seed_run = 1'b0;
  step_seed_summary("ref_reset_step", STEP_SEED_CASES, failed, hits);
endtask

task automatic test_stall_step_wait();
  int hits[STEP_SEED_BINS];
  int failed;
  step_seed_test_start(hits, failed);
  for (int index = 0; index < STEP_SEED_STALL_CASES; index++) step_seed_wait_case(index, 1'b1, 0, hits, failed);
  for (int index = 0; index < STEP_SEED_CASES; index++)
    step_seed_wait_case(STEP_SEED_STALL_CASES + index, 1'b0, STEP_SEED_TARGETS[index], hits, failed);
  step_seed_run = 1'b0;
  step_seed_summary("stall_step_wait", STEP_SEED_STALL_CASES + STEP_SEED_CASES, failed, hits);
endtask

task automatic run_step_seed_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "ref_reset_step": test_ref_reset_step();
    "stall_step_wait": test_stall_step_wait();
    default: known = 1'b0;
  endcase
endtask

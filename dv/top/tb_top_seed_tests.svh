// Top-level tests of the secondary reseed after a clk_ref loss that meets a clk_sys stall

localparam int SEED_SYS_REF_PAIRS = 32;
localparam int SEED_REF_SYS_PAIRS = 12;
// A step written in the clk_ref stall applies 4 ticks after the stop. Stops at snapshot phases 4
// to 15 place the apply tick from 8 ticks before the reseed snapshot to 3 ticks after it, so the
// step rule holds back the reseed from phase 9 on.
localparam int SEED_STEP_PHASE_FIRST = 4;
localparam int SEED_STEP_PHASES = 12;
// ticks from the clk_ref restart until the reseed and the first usable pair after it are done
localparam int SEED_SETTLE_TICKS = 100;

// Phase tolerance of a pair in PRI_INC. On the primary the reload and the reseed each place a
// tick observation to half a clk_sys cycle, the secondary stands up to the XC_OFFSET bound off
// the primary before the pair, and each phase sample adds one cycle.
localparam int SEED_PHASE_INCREMENTS = 3;
// Bound of XC_OFFSET once the secondary is reseeded from the primary: the observation of the
// reseed tick and of the pair tick, each to half a cycle, and the servo's move in between
localparam int SEED_OFFSET_INCREMENTS = 2;

int  seed_guard_cycles = 0;
int  seed_secondary_cycles = 0;
int  seed_primary_cycles = 0;
bit  seed_watch_run = 1'b0;

// Output select and guard, every clk_sys cycle
task automatic seed_watch();
  seed_watch_run = 1'b1;
  while (seed_watch_run) begin
    @(posedge clk_sys);
    #0.05;
    if (rst_sys_n !== 1'b1) continue;
    if (tb_status[2] === 1'b1) seed_guard_cycles++;
    if (tb_status[0] === 1'b1) seed_secondary_cycles++;
    else seed_primary_cycles++;
  end
endtask

function automatic real seed_uniform_ns(real low_ns, real high_ns);
  return low_ns + (high_ns - low_ns) * real'($urandom_range(0, 1_000_000)) / 1.0e6;
endfunction

// Output phase against simulation time, taken at the twelfth clk_sys edge after a clk_ref edge,
// so that the interpolator on the secondary is sampled at the same point of its tick every time.
// The clocks are nominal, so on the primary the phase stands still between loads.
task automatic seed_phase(output real phase_ns);
  @(posedge clk_ref);
  repeat (12) @(posedge clk_sys);
  #0.05;
  phase_ns = ns_of(tb_time) - $realtime;
endtask

task automatic seed_read_offset(output real offset_ns);
  logic [31:0] low;
  logic [31:0] high;
  rd(A_XC_OFFSET_LO, low);
  rd(A_XC_OFFSET_HI, high);
  offset_ns = real'(longint'({{16{high[15]}}, high[15:0], low})) / 65536.0;
endtask

// The sticky lost flag of clk_sys, cleared afterwards so that the ref window answers again
task automatic seed_lost_flag(output bit declared);
  logic [31:0] data;
  rd(A_SYS_FAULT, data);
  declared = data[SF_REF_LOST];
  wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
endtask

// Faults 6 and 12 must stay clear, and every status bit is cleared for the next pair
task automatic seed_check_faults(input string what);
  logic [31:0] status;
  rd(A_FAULT_STATUS_LO, status);
  check(!status[6], $sformatf("%s: cross-check band fault (6) confirmed, FAULT_STATUS_LO %h", what, status));
  check(!status[12], $sformatf("%s: monotonic guard fault (12) confirmed, FAULT_STATUS_LO %h", what, status));
  wr(A_FAULT_STATUS_LO, 32'hFFFF_FFFF);
  wr(A_FAULT_STATUS_HI, 32'hFFFF_FFFF);
endtask

// clk_sys stall on the primary, then a short clk_ref stop 0 to 21 clk_sys cycles after the
// restart, so that clk_sys declares clk_ref lost while the sys_reload episode is still due. The
// reload wins the clk_sys stall back, and the reseed must take the reloaded primary. In an aimed
// pair the first clk_ref edge after the restart falls one or two ticks before a snapshot tick,
// which puts the ref_lost snapshot ahead of the first tick with sys_reload.
task automatic seed_sys_ref_pair(input int index, input bit aim, output bit declared, output bit snapshot_first);
  real    sys_stall_ns;
  real    ref_stall_ns;
  int     gap_cycles;
  int     gap_ticks;
  int     advance;
  longint start_tick;
  longint restart_tick;
  real    offset_before_ns;
  real    offset_after_ns;
  real    phase_before_ns;
  real    phase_after_ns;
  real    phase_bound_ns;
  real    phase_moved_ns;
  real    offset_bound_ns;
  real    outage_ns;
  realtime last_edge;
  real    pri_inc_ns;
  string  what;

  sys_stall_ns = $exp($ln(100.0) + ($ln(3000.0) - $ln(100.0)) * real'($urandom_range(0, 1_000_000)) / 1.0e6);
  ref_stall_ns = seed_uniform_ns(45.0, 90.0);
  gap_cycles = $urandom_range(0, 17);
  gap_ticks = $urandom_range(300, 600);
  pri_inc_ns = ns_of(96'(model.pri_inc()));
  what = $sformatf("pair %0d (clk_sys %.0f ns, %0d cycles, clk_ref %.1f ns)", index, sys_stall_ns, gap_cycles,
                   ref_stall_ns);

  seed_read_offset(offset_before_ns);
  seed_phase(phase_before_ns);
  start_tick = model.tick;

  // aim at a clk_ref restart two ticks before a snapshot tick
  if (aim) begin
    advance = int'((sys_stall_ns + real'(gap_cycles) * SYS_PERIOD_NS) / REF_PERIOD_NS) + 1;
    do @(negedge clk_ref); while ((model.tick + longint'(advance)) % SNAP_TICKS != SNAP_TICKS - 3);
  end
  #(seed_uniform_ns(0.0, REF_PERIOD_NS));

  // clk_sys stall
  u_osc_sys.stop();
  model.sys_stop_event();
  slot_disturbed = 1'b1;
  #(sys_stall_ns);
  u_osc_sys.start();
  model.sys_start_event();
  repeat (gap_cycles) @(posedge clk_sys);

  // clk_ref stop in its high phase, at most 4 clk_sys cycles later. Its next edge then comes at
  // least 55 ns after the last one, which clk_sys always declares lost.
  if (clk_ref !== 1'b1) @(posedge clk_ref);
  #0.01;
  last_edge = crystal_edge_time;
  u_osc_ref.stop();
  model.ref_stop_event();
  model.ref_state_unknown($realtime + ref_stall_ns + 2000.0);
  #(ref_stall_ns);
  u_osc_ref.start();
  model.ref_declared_event();
  model.ref_start_event();
  @(posedge clk_ref);
  #0.01;
  outage_ns = ($realtime - 0.01) - last_edge - REF_PERIOD_NS;
  restart_tick = model.tick;
  snapshot_first = (SNAP_TICKS - restart_tick % SNAP_TICKS) % SNAP_TICKS <= 2;

  wait_ticks(SEED_SETTLE_TICKS);
  slot_disturbed = 1'b1;
  seed_lost_flag(declared);
  wait_ticks(2);
  seed_read_offset(offset_after_ns);
  seed_phase(phase_after_ns);

  // The reload brings the primary to the secondary, which ran through the clk_sys stall. A reload
  // before the clk_ref stop wins the stall back in full, and one after it takes a secondary that
  // stood still for the outage. The reseed then brings the secondary to the reloaded primary.
  offset_bound_ns = real'(SEED_OFFSET_INCREMENTS) * pri_inc_ns;
  phase_bound_ns = real'(SEED_OFFSET_INCREMENTS + SEED_PHASE_INCREMENTS) * pri_inc_ns;
  phase_moved_ns = phase_after_ns - phase_before_ns;
  $display("seed %s: restart at tick %0d (%0d before a snapshot), lost %0d, outage %.1f ns, XC_OFFSET %.3f then %.3f ns, output phase moved %.3f ns",
           what, restart_tick, (SNAP_TICKS - restart_tick % SNAP_TICKS) % SNAP_TICKS, declared, outage_ns,
           offset_before_ns, offset_after_ns, phase_moved_ns);
  check(offset_after_ns <= offset_bound_ns && offset_after_ns >= -offset_bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns after the reseed, bound %.3f ns", what, offset_after_ns, offset_bound_ns));
  check(phase_moved_ns <= phase_bound_ns && phase_moved_ns >= -outage_ns - phase_bound_ns,
        $sformatf("%s: output phase against true time moved by %.3f ns, bound %.3f to %.3f ns", what, phase_moved_ns,
                  -outage_ns - phase_bound_ns, phase_bound_ns));
  check(tb_status[0] === 1'b0 && tb_valid === 1'b1,
        $sformatf("%s: tb_status %b, tb_valid %b after the pair", what, tb_status, tb_valid));

  // the rest of the gap, then the faults of the whole pair
  while (model.tick < start_tick + longint'(gap_ticks)) wait_ticks(1);
  seed_check_faults(what);
endtask

task automatic test_seed_sys_ref();
  int pairs;
  int declared_pairs;
  int snapshot_first_pairs;
  bit declared;
  bit snapshot_first;
  reseed_from_plusarg();
  if (!$value$plusargs("pairs=%d", pairs)) pairs = SEED_SYS_REF_PAIRS;
  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  fork
    seed_watch();
  join_none

  declared_pairs = 0;
  snapshot_first_pairs = 0;
  for (int index = 0; index < pairs; index++) begin
    seed_sys_ref_pair(index, index % 2 == 0, declared, snapshot_first);
    if (declared) declared_pairs++;
    if (declared && snapshot_first) snapshot_first_pairs++;
  end
  seed_watch_run = 1'b0;

  $display("seed sys_ref: %0d pairs, clk_ref declared lost in %0d, restart within 2 ticks before a snapshot tick in %0d of those",
           pairs, declared_pairs, snapshot_first_pairs);
  $display("seed sys_ref: %0d cycles on the secondary, %0d held by the monotonic guard", seed_secondary_cycles,
           seed_guard_cycles);
  check(seed_secondary_cycles == 0, $sformatf("output on the secondary for %0d cycles", seed_secondary_cycles));
  check(seed_guard_cycles == 0, $sformatf("monotonic guard held the output for %0d cycles", seed_guard_cycles));
  check(declared_pairs == pairs, $sformatf("clk_ref declared lost in only %0d of %0d pairs", declared_pairs, pairs));
  check(snapshot_first_pairs >= 4, $sformatf("a ref_lost snapshot ahead of the reload tick in only %0d pairs",
                                             snapshot_first_pairs));
endtask

// The output on the secondary in lockout, the servo off so that the secondary runs at exactly
// SEC_INC from its seed. clk_ref stops long enough to freeze the output, and 0 to 4 ticks after
// it restarts clk_sys stops for 100 to 150 ns. In an aimed pair the first tick after the clk_ref
// restart comes at most three ticks before a snapshot tick, which the clk_sys stall often covers.
// With step_ns set, a step of that many ns is written in the clk_ref stall, which stops at the
// snapshot phase given by the index.
task automatic seed_ref_sys_pair(input int index, input bit aim, input int step_ns = 0);
  real    ref_stall_ns;
  real    sys_stall_ns;
  int     ticks_after;
  longint stop_tick;
  longint sys_stop_tick;
  longint sys_start_tick;
  realtime last_edge;
  realtime first_edge;
  real    phase_before_ns;
  real    phase_after_ns;
  real    loss_ns;
  real    outage_ns;
  real    bound_ns;
  bit     declared;
  string  what;

  ref_stall_ns = seed_uniform_ns(300.0, 800.0);
  sys_stall_ns = seed_uniform_ns(100.0, 150.0);
  // a clk_sys stall that covers the apply tick of the step is left out
  ticks_after = (step_ns > 0) ? $urandom_range(4, 6) : $urandom_range(0, 4);
  what = $sformatf("pair %0d (clk_ref %.0f ns, %0d ticks, clk_sys %.1f ns)", index, ref_stall_ns, ticks_after,
                   sys_stall_ns);

  wait_ticks($urandom_range(200, 400));
  seed_phase(phase_before_ns);
  sec.stop_output_checks();
  if (step_ns > 0) begin
    int phase;
    phase = SEED_STEP_PHASE_FIRST + index % SEED_STEP_PHASES;
    do @(negedge clk_ref); while (model.tick % SNAP_TICKS != phase - 1);
    what = $sformatf("%s, step of %0d ns at phase %0d", what, step_ns, phase);
  end else if (aim) begin
    do @(negedge clk_ref); while (model.tick % SNAP_TICKS < SNAP_TICKS - 5 || model.tick % SNAP_TICKS > SNAP_TICKS - 2);
  end

  // clk_ref stop right after an edge
  @(posedge clk_ref);
  #0.01;
  last_edge = $realtime;
  stop_tick = model.tick;
  u_osc_ref.stop();
  model.ref_stop_event();
  model.ref_state_unknown($realtime + ref_stall_ns + 2000.0);
  #100;
  model.ref_declared_event();
  if (step_ns > 0) begin
    wr(A_OP_AMOUNT_LO, 32'(step_ns));
    wr(A_OP_AMOUNT_HI, 32'h0);
    wr(A_OP_CTRL, 32'(OP_KIND_STEP));
  end
  #(last_edge + ref_stall_ns - $realtime);
  u_osc_ref.start();
  model.ref_start_event();
  slot_disturbed = 1'b1;
  @(posedge clk_ref);
  first_edge = $realtime;
  wait_ticks(ticks_after);

  // clk_sys stall
  #(seed_uniform_ns(0.0, REF_PERIOD_NS));
  sys_stop_tick = model.tick;
  u_osc_sys.stop();
  model.sys_stop_event();
  #(sys_stall_ns);
  sys_start_tick = model.tick;
  u_osc_sys.start();
  model.sys_start_event();

  wait_ticks(SEED_SETTLE_TICKS);
  slot_disturbed = 1'b1;
  seed_lost_flag(declared);
  check(declared, $sformatf("%s: clk_ref not declared lost", what));
  seed_phase(phase_after_ns);

  // The secondary stood still for the outage, which is the edge gap less one period, and then took
  // the step. The phase samples and the reseed each add at most one increment.
  loss_ns = phase_before_ns - phase_after_ns + real'(step_ns);
  outage_ns = (first_edge - last_edge) - REF_PERIOD_NS;
  bound_ns = real'(SEED_PHASE_INCREMENTS) * ns_of(96'(model.pri_inc()));
  $display("seed %s: stop after tick %0d, clk_sys stopped from tick %0d to %0d, outage %.3f ns, output lost %.3f ns",
           what, stop_tick, sys_stop_tick, sys_start_tick, outage_ns, loss_ns);
  check(loss_ns - outage_ns <= bound_ns && loss_ns - outage_ns >= -bound_ns,
        $sformatf("%s: output lost %.3f ns over an outage of %.3f ns, bound %.3f ns", what, loss_ns, outage_ns,
                  bound_ns));
  check(tb_status[0] === 1'b1 && tb_valid === 1'b1,
        $sformatf("%s: tb_status %b, tb_valid %b after the pair", what, tb_status, tb_valid));
  seed_check_faults(what);

  sec.reseed_after_stall(stop_tick, sys_stop_tick, sys_start_tick);
  sec.start_output_checks();
endtask

// With steps, every pair writes a step in the clk_ref stall, and the failover model follows the
// controller through the reseeds that the steps hold back
task automatic test_seed_ref_sys(input bit with_steps = 1'b0);
  cfg_write_t writes[$];
  bit error;
  longint done_tick;
  int pairs;
  int held;
  reseed_from_plusarg();
  if (!$value$plusargs("pairs=%d", pairs)) pairs = SEED_REF_SYS_PAIRS;

  // servo off before its first decision, so the trim stays zero
  sec = new(model);
  sec.seed_from_zero(SNAP_TICKS, 2 * SNAP_TICKS);
  sec.hold();
  fo.enabled = with_steps;
  check(model.tick < SLOT_TICKS - 200, $sformatf("configuration written at tick %0d, after the first slot", model.tick));
  writes.push_back(cw(A_SERVO_KP, 32'h0));
  writes.push_back(cw(A_SERVO_KI, 32'h0));
  commit(writes, error);
  check(!error, "servo gains of zero accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
  clear_fault_status();

  // manual switch, then the lockout with the switch offset decayed
  agent.unlock();
  wr(A_CTRL, 32'h1 << CTRL_SWITCH_SECONDARY);
  fork
    wait (tb_status[4] === 1'b1 && tb_status[3] === 1'b0 && tb_valid === 1'b1);
    wait_slots(4);
  join_any
  disable fork;
  check(tb_status[0] === 1'b1 && tb_status[4] === 1'b1 && tb_status[3] === 1'b0,
        $sformatf("on the secondary in lockout with no offset, tb_status %b", tb_status));
  clear_fault_status();
  sec.start_output_checks();
  fork
    seed_watch();
  join_none

  held = 0;
  for (int index = 0; index < pairs; index++) begin
    if (with_steps) begin
      seed_ref_sys_pair(index, 1'b0, $urandom_range(50, 200));
      if (SEED_STEP_PHASE_FIRST + index % SEED_STEP_PHASES + 8 > SNAP_TICKS) held++;
    end else begin
      seed_ref_sys_pair(index, index % 2 == 0);
    end
  end
  wait_ticks(200);
  seed_watch_run = 1'b0;

  $display("seed ref_sys: %0d pairs, %0d cycles on the primary, %0d held by the monotonic guard", pairs,
           seed_primary_cycles, seed_guard_cycles);
  check(seed_primary_cycles == 0, $sformatf("output on the primary for %0d cycles", seed_primary_cycles));
  check(seed_guard_cycles == 0, $sformatf("monotonic guard held the output for %0d cycles", seed_guard_cycles));
  check(sec.outputs_checked >= pairs * 100, $sformatf("only %0d ticks of the output checked against the secondary",
                                                      sec.outputs_checked));
  if (with_steps) begin
    $display("seed step: %0d reseeds held back by a step, %0d pairs with the apply tick less than 4 ticks before the snapshot",
             sec.step_waits, held);
    check(sec.step_waits >= held, $sformatf("only %0d reseeds held back by a step, %0d expected", sec.step_waits, held));
  end
endtask

task automatic run_seed_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "seed_sys_ref": test_seed_sys_ref();
    "seed_ref_sys": test_seed_ref_sys();
    "seed_step": test_seed_ref_sys(1'b1);
    default: known = 1'b0;
  endcase
endtask

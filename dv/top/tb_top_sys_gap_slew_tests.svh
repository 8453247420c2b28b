// Top-level test of a slew whose apply tick falls into a short clk_sys gap

localparam int     SYS_GAP_SLEW_POLL_TICKS = 64;
// back-to-back reads of OP_STATUS start this many ticks before the slew is due to end
localparam int     SYS_GAP_SLEW_CLOSE_TICKS = 4;
// A step is added in the cycle that observes the apply tick and a slew from the next one, so the
// last slew step reaches the output as many cycles after a step would as the slew has steps. The
// observation may move by a cycle against the calibration step, because the restart sets a new
// clk_sys phase.
localparam int     SYS_GAP_SLEW_END_SLACK = 1;
// busy may clear from the cycle of the last slew step on, which the output shows 9 cycles later
localparam int     SYS_GAP_SLEW_BUSY_EARLY = 9;
localparam int     SYS_GAP_SLEW_BUSY_LATE = 8;
// slots for the servo to judge the offset once both timers have ended their slew
localparam int     SYS_GAP_SLEW_SERVO_SLOTS = 2;
// The servo carries the lag of one case into the next, where a reload leaves its trim in place.
// A case starts once the trim moves the offset by under 0.1 ns a slot, 40 slots at most.
localparam int     SYS_GAP_SLEW_SETTLE_SLOTS = 40;
localparam int     SYS_GAP_SLEW_SETTLED_TRIM = 419430;
localparam int     SYS_GAP_SLEW_SETTLE_READ_TICKS = 40;

// clk_sys cycles of the primary's slew at the active slew step
function automatic longint sys_gap_slew_cycles(longint amount_ns);
  logic [95:0] magnitude;
  logic [95:0] step;
  magnitude = 96'(amount_ns < 0 ? -amount_ns : amount_ns) << 32;
  step = model.pri_slew_step();
  return longint'((magnitude + step - 1) / step);
endfunction

// Slew steps that the secondary takes while the primary does not, over the stop and the ticks
// around it, and by which the primary may absorb more after a reload
function automatic real sys_gap_slew_slack_ns(sys_gap_run_t st);
  real rate;
  rate = real'(model.active[cfg_index(A_SLEW_RATE)][10:0]) / 1048576.0;
  return (st.first_edge - st.last_edge + 8.0 * REF_PERIOD_NS) * rate;
endfunction

// Servo near rest, with the offset within one PRI_INC and a small trim, read after a boundary pair
task automatic sys_gap_slew_settle(input string what);
  logic [31:0] trim;
  real         offset_ns;
  real         pri_inc_ns;
  int          slots;
  bit          settled;
  pri_inc_ns = ns_of(96'(model.pri_inc()));
  settled = 1'b0;
  slots = 0;
  while (!settled && slots < SYS_GAP_SLEW_SETTLE_SLOTS) begin
    wait_slots(1);
    stall_step_wait_tick(model.tick / SLOT_TICKS * SLOT_TICKS + SYS_GAP_SLEW_SETTLE_READ_TICKS);
    rd(A_SERVO_TRIM_ACT, trim);
    seed_read_offset(offset_ns);
    settled = $signed(trim) <= SYS_GAP_SLEW_SETTLED_TRIM && $signed(trim) >= -SYS_GAP_SLEW_SETTLED_TRIM &&
              offset_ns <= pri_inc_ns && offset_ns >= -pri_inc_ns;
    slots++;
  end
  check(settled, $sformatf("%s: servo not at rest after %0d slots, trim %0d, XC_OFFSET %.3f ns", what, slots,
                           $signed(trim), offset_ns));
endtask

task automatic sys_gap_slew_episode(input int index, input int phase, input sys_gap_case_t run,
                                    input longint amount_ns, output bit passed);
  sys_gap_run_t st;
  logic [31:0]  data;
  logic [31:0]  status_early;
  logic [31:0]  faults;
  longint       cycles;
  longint       end_tick;
  longint       busy_edge;
  longint       clear_edge;
  longint       end_edge;
  real          offset_ns;
  real          end_offset_ns;
  real          phase_moved_ns;
  real          slack_ns;
  real          expected_ns;
  real          bound_ns;
  int           errors_before;
  bit           error;
  string        what;

  errors_before = stall_step_errors();
  what = sys_gap_name(index, phase, run, "slew", amount_ns);
  cycles = sys_gap_slew_cycles(amount_ns);
  sys_gap_slew_settle(what);
  sys_gap_prepare(what, run, st);
  sys_gap_launch(what, run, OP_KIND_SLEW, amount_ns, st);
  slack_ns = sys_gap_slew_slack_ns(st);

  // first pair after the gap, then the slew running
  sys_gap_check_first_pair(what, st, slack_ns, offset_ns);
  stall_step_wait_tick(st.restart_tick + SYS_GAP_STATUS_TICKS);
  rd(A_OP_STATUS, status_early);
  check(status_early[5:0] == 6'h25, $sformatf("%s: OP_STATUS %h %0d ticks after the restart, expected 25", what,
                                              status_early[5:0], model.tick - st.restart_tick));

  // Busy until the primary has absorbed the amount. The slew ends late by the ticks that clk_sys
  // skipped, so the last reads run back to back from shortly before the earliest end.
  end_tick = st.apply_tick + cycles * 5 / 36;
  busy_edge = -1;
  clear_edge = -1;
  data = 32'h1;
  while (data[OP_BUSY] && model.tick < end_tick - SYS_GAP_SLEW_CLOSE_TICKS) begin
    stall_step_wait_tick(model.tick + SYS_GAP_SLEW_POLL_TICKS < end_tick - SYS_GAP_SLEW_CLOSE_TICKS ?
                         model.tick + SYS_GAP_SLEW_POLL_TICKS : end_tick - SYS_GAP_SLEW_CLOSE_TICKS);
    rd(A_OP_STATUS, data);
    if (data[OP_BUSY]) busy_edge = sys_edges;
    else clear_edge = sys_edges;
  end
  while (data[OP_BUSY] && model.tick < end_tick + SYS_GAP_SLEW_POLL_TICKS) begin
    agent.access(A_OP_STATUS, 1'b0, 32'h0, data, error, 4'h0, 3'b001, 1'b1);
    if (data[OP_BUSY]) busy_edge = sys_edges;
    else clear_edge = sys_edges;
  end
  check(!data[OP_BUSY], $sformatf("%s: OP_STATUS %h %0d ticks after the slew was due to end", what, data[5:0],
                                  model.tick - end_tick));
  if (data[OP_BUSY]) begin
    passed = 1'b0;
    return;
  end
  wait_ticks(SYS_GAP_STATUS_TICKS);
  rd(A_OP_STATUS, data);
  check(data[5:0] == 6'h24, $sformatf("%s: OP_STATUS %h after the slew, expected 24", what, data[5:0]));

  // the last slew step at the output against the first tick at or after A that clk_sys observed
  end_edge = sys_gap_moved_edge;
  check(end_edge - sys_gap_apply_sys_edge >= cycles + st.step_delay - SYS_GAP_SLEW_END_SLACK &&
        end_edge - sys_gap_apply_sys_edge <= cycles + st.step_delay + SYS_GAP_SLEW_END_SLACK,
        $sformatf("%s: last slew step at the output %0d cycles after the first clk_sys edge past tick A, expected %0d +- %0d",
                  what, end_edge - sys_gap_apply_sys_edge, cycles + st.step_delay, SYS_GAP_SLEW_END_SLACK));
  check(busy_edge < end_edge - SYS_GAP_SLEW_BUSY_EARLY + SYS_GAP_SLEW_BUSY_LATE &&
        clear_edge >= end_edge - SYS_GAP_SLEW_BUSY_EARLY,
        $sformatf("%s: OP_STATUS busy last read in cycle %0d and clear first in cycle %0d, last slew step at the output in cycle %0d",
                  what, busy_edge - end_edge, clear_edge - end_edge, 0));

  // amount absorbed exactly, or by the slew of the stop more after a reload
  sys_gap_check_advance(what, st, amount_ns, slack_ns, phase_moved_ns);

  // Both timers have ended their slew. The servo has pulled the lag of a short gap in by now and
  // may overshoot, by less than that lag. Near zero it moves the offset within one more PRI_INC.
  seed_read_offset(end_offset_ns);
  expected_ns = sys_gap_expected_offset(st);
  bound_ns = (expected_ns < 0.0 ? -expected_ns : expected_ns) + stall_step_offset_bound(SNAP_TICKS) + st.pri_inc_ns +
             slack_ns;
  check(end_offset_ns <= bound_ns && end_offset_ns >= -bound_ns,
        $sformatf("%s: XC_OFFSET %.3f ns after the slew, expected within +- %.3f ns", what, end_offset_ns,
                  bound_ns));
  seed_check_faults(what);
  wait_slots(SYS_GAP_SLEW_SERVO_SLOTS);
  rd(A_FAULT_STATUS_LO, faults);
  check(!faults[6] && !faults[8], $sformatf("%s: FAULT_STATUS_LO %h %0d slots after the slew, expected faults 6 and 8 clear",
                                            what, faults, SYS_GAP_SLEW_SERVO_SLOTS));
  wr(A_FAULT_STATUS_LO, 32'hFFFF_FFFF);
  sys_gap_check_output(what, run, st);
  sys_gap_follow_up(what);

  passed = stall_step_errors() == errors_before;
  $display("sys gap %s: apply tick %0d (%0d after the write), gap %.3f ns from %.3f ns before the edge, apply tick %s, %0d slew cycles, last slew step at the output %0d cycles after the first clk_sys edge past tick A, a step %0d",
           what, st.apply_tick, st.lag, st.first_edge - st.last_edge, st.edge_time - st.last_edge,
           sys_gap_fate(run, 0), cycles, end_edge - sys_gap_apply_sys_edge, st.step_delay);
  $display("sys gap %s: OP_STATUS %h, busy cleared between cycles %0d and %0d of the output's last slew step, XC_OFFSET %.3f, %.3f, %.3f ns (expected %.3f), %s, output moved %.3f ns beside the slew, FAULT_STATUS_LO %h, %s",
           what, status_early[5:0], busy_edge - end_edge, clear_edge - end_edge, st.offset_before_ns, offset_ns,
           end_offset_ns, expected_ns, st.reload ? "reload expected" : "no reload expected", phase_moved_ns, faults,
           passed ? "testbench checks pass" : "testbench checks FAIL");
endtask

// clk_ref takes the reset set while it sees a clk_sys reset alone

localparam int RELOAD_PERIOD = 40;
localparam int RELOAD_RESET_PERIOD = 25000;
localparam int RELOAD_WATCH_DELAY = 20;
localparam int RELOAD_WATCH_MIN = 400;
// fault_in inputs of the cases that change the fault unit's set
localparam int RELOAD_HELD_INPUT = 5;
localparam int RELOAD_NEW_INPUT = 9;

typedef struct {
  int position;
  int length;
  bit fault_set;
  bit reset_period;
} reload_case_t;

// error_out toggles, by clk_ref edge
bit     reload_watch = 1'b0;
logic   reload_level;
longint reload_toggles[$];

always @(posedge clk_ref) begin
  if (reload_watch) begin
    #0.1;
    if (error_out !== reload_level) begin
      reload_toggles.push_back(crystal_edges);
      reload_level = error_out;
    end
  end
end

function automatic int reload_toggles_in(longint first_edge, longint last_edge);
  int count;
  count = 0;
  foreach (reload_toggles[i])
    if (reload_toggles[i] >= first_edge && reload_toggles[i] <= last_edge) count++;
  return count;
endfunction

// Reaction pins {safe_state, reset_req, nmi, irq} that the status bits give with the set of the
// model. Of faults 0 to 31 only fault 2 is set in these cases.
function automatic logic [3:0] reload_pins_expected(bit sys_reset_seen);
  logic [3:0] pins;
  logic [63:0] status;
  status = model.fault_status;
  status[2] = sys_reset_seen;
  pins = '0;
  for (int f = 0; f < 64; f++)
    for (int p = 0; p < 4; p++)
      if (status[f] && model.fault_cfg(f)[REACTION_BIT[p]]) pins[p] = 1'b1;
  return pins;
endfunction

// Commit of the case's set, then its load and the LKG update at the end of the one-slot grace
// period. The second kind also gives one fault_in the nmi reaction and severity 0, enables
// another with the reset_req reaction, and clears the servo gains.
task automatic reload_commit(input reload_case_t run, input string what);
  cfg_write_t writes[$];
  bit error;
  longint done_tick;
  int updates;
  logic [31:0] data;
  writes.push_back(cw(A_ERR_OUT, 32'h0002_0000 | RELOAD_PERIOD));
  writes.push_back(cw(A_GRACE, 32'd1));
  if (run.fault_set) begin
    writes.push_back(cw(A_FAULT_CFG + 12'(4 * (32 + RELOAD_HELD_INPUT)), 32'h0000_0011));
    writes.push_back(cw(A_FAULT_CFG + 12'(4 * (32 + RELOAD_NEW_INPUT)), 32'h0000_0041));
    writes.push_back(cw(A_SERVO_KP, 32'h0));
    writes.push_back(cw(A_SERVO_KI, 32'h0));
  end
  updates = model.lkg_updates;
  commit(writes, error);
  check(!error, $sformatf("%s: commit accepted", what));
  wait_commit_done(2, done_tick);
  for (int waited = 0; waited < 3 * SLOT_TICKS && model.lkg_updates == updates; waited++) wait_ticks(1);
  check(model.lkg_updates != updates, $sformatf("%s: no LKG update within three slots of the load", what));
  wait_ticks(4);
  rd(A_ERR_OUT + 12'h600, data);
  check(data == (32'h0002_0000 | RELOAD_PERIOD), $sformatf("%s: LKG ERR_OUT %h", what, data));
endtask

// State that the committed set gives before the reset: error_out at the short period, and for
// the second kind the status of the held input with its nmi and the servo gains off.
task automatic reload_before(input reload_case_t run, input string what);
  int toggles;
  int first_interval;
  bit exact;
  logic [31:0] data;
  count_error_out(6 * RELOAD_PERIOD, toggles, first_interval, exact, RELOAD_PERIOD);
  check(toggles >= 5 && exact, $sformatf("%s: %0d toggles of error_out before the reset, period %0d exact %0d",
                                         what, toggles, RELOAD_PERIOD, exact));
  if (!run.fault_set) return;
  @(negedge clk_ref);
  fault_in[RELOAD_HELD_INPUT] = 1'b1;
  wait_ticks(6);
  @(negedge clk_ref);
  fault_in[RELOAD_HELD_INPUT] = 1'b0;
  wait_ticks(6);
  check(nmi === 1'b1, $sformatf("%s: nmi %b with the held input confirmed", what, nmi));
  rd(A_FAULT_STATUS_HI, data);
  check(data[RELOAD_HELD_INPUT], $sformatf("%s: FAULT_STATUS_HI %h before the reset", what, data));
  rd(A_SERVO_STATUS, data);
  check(data[2] == model.servo_gain_set() && !data[2], $sformatf("%s: SERVO_STATUS %h with the gains off", what,
                                                                 data));
  count_error_out(4 * RELOAD_PERIOD, toggles, first_interval, exact, RELOAD_PERIOD);
  check(toggles >= 3 && exact, $sformatf("%s: %0d toggles with a severity 0 status set", what, toggles));
endtask

task automatic reload_case(input reload_case_t run, input int index);
  string what;
  longint assert_edge;
  longint release_edge;
  longint watch_first;
  longint watch_last;
  longint boundary_edge;
  real time_before_ns;
  int log_before;
  int sys_reset_entries;
  int held_entries;
  int new_entries;
  int pin_errors;
  int late_toggles;
  logic [31:0] data;
  logic [3:0] pins;
  bit error;
  bit ready_first;
  int waits;
  what = $sformatf("case %0d, %0d clk_ref cycles at tick %0d of the slot", index, run.length, run.position);
  if (run.fault_set) what = {what, ", fault set"};

  agent.unlock();
  clear_fault_status();
  drain_log();
  log_before = log_read.size();
  reload_commit(run, what);
  reload_before(run, what);
  wait_tick_phase(run.position);

  // the reset, from a falling clk_ref edge
  time_before_ns = ns_of(tb_time);
  assert_edge = crystal_edges;
  rst_sys_n = 1'b0;
  model.sys_reset_event();
  slot_disturbed = 1'b1;
  slots_since_reset = 0;
  repeat (run.length) @(negedge clk_ref);
  @(negedge clk_sys);
  rst_sys_n = 1'b1;
  release_edge = crystal_edges;
  boundary_edge = crystal_edges + longint'(SLOT_TICKS - int'(model.tick % SLOT_TICKS));
  watch_first = release_edge + RELOAD_WATCH_DELAY;
  watch_last = boundary_edge + 100;
  if (watch_last < watch_first + RELOAD_WATCH_MIN) watch_last = watch_first + RELOAD_WATCH_MIN;
  $display("sys reset cfg: %s, reset from clk_ref edge %0d to %0d, watched to %0d, boundary at %0d", what,
           assert_edge, release_edge, watch_last, boundary_edge);

  // setup phase in the first cycle after the reset
  first_cycle_access(A_ERR_OUT + 12'h300, data, error, ready_first, 3, waits);
  check(ready_first && !error && data == 32'h0002_61A8,
        $sformatf("%s: first-cycle read of the active ERR_OUT %h, error %0d, ready at once %0d", what, data,
                  error, ready_first));

  // the servo gains of the set clk_ref uses, read through the ref window
  rd(A_SERVO_STATUS, data);
  check(data[2] == model.servo_gain_set(), $sformatf("%s: SERVO_STATUS %h after the reset, gain bit expected %0d",
                                                     what, data, model.servo_gain_set()));
  while (crystal_edges < watch_first) @(posedge clk_ref);

  // pins by the reset set, and a new input that the reset set leaves disabled
  pin_errors = 0;
  fork
    begin
      while (crystal_edges < watch_last) begin
        logic [3:0] expected;
        @(posedge clk_ref);
        #0.1;
        expected = reload_pins_expected(1'b1);
        if ({safe_state, reset_req, nmi, irq} !== expected) begin
          if (pin_errors++ == 0)
            $display("%s: pins %b at clk_ref edge %0d, expected %b", what, {safe_state, reset_req, nmi, irq},
                     crystal_edges, expected);
        end
      end
    end
    begin
      if (run.fault_set) begin
        @(negedge clk_ref);
        fault_in[RELOAD_NEW_INPUT] = 1'b1;
        wait_ticks(8);
        @(negedge clk_ref);
        fault_in[RELOAD_NEW_INPUT] = 1'b0;
        wait_ticks(6);
      end
      pins = reload_pins_expected(1'b1);
      rd(A_FAULT_REACT, data);
      check(data[4:0] == {pins[3:2], 1'b0, pins[1:0]}, $sformatf("%s: FAULT_REACT %h after the reset, pins %b",
                                                               what, data, pins));
      rd(A_FAULT_STATUS_LO, data);
      check(data == 32'h4, $sformatf("%s: FAULT_STATUS_LO %h after the reset, fault 2 alone expected", what,
                                     data));
      rd(A_FAULT_STATUS_HI, data);
      check(data == model.fault_status[63:32], $sformatf("%s: FAULT_STATUS_HI %h, expected %h", what, data,
                                                         model.fault_status[63:32]));
    end
  join
  check(pin_errors == 0, $sformatf("%s: reaction pins off the reset set in %0d clk_ref cycles", what,
                                   pin_errors));

  // error_out after the reset
  late_toggles = reload_toggles_in(watch_first, watch_last);
  $display("sys reset cfg: %s, %0d toggles of error_out in the %0d clk_ref cycles from %0d after the release",
           what, late_toggles, watch_last - watch_first + 1, RELOAD_WATCH_DELAY);
  check(late_toggles == 0, $sformatf("%s: error_out toggled %0d times after the reset, none expected", what,
                                     late_toggles));
  if (run.reset_period) begin
    longint last_before;
    longint first_after;
    last_before = -1;
    foreach (reload_toggles[i]) if (reload_toggles[i] < watch_first) last_before = reload_toggles[i];
    while (crystal_edges < last_before + RELOAD_RESET_PERIOD + 50 &&
           reload_toggles[$] < watch_first) @(posedge clk_ref);
    wait_ticks(1);
    first_after = reload_toggles[$] >= watch_first ? reload_toggles[$] : -1;
    $display("sys reset cfg: %s, first toggle after the reset %0d clk_ref edges after the one before it", what,
             first_after - last_before);
    check(first_after - last_before == RELOAD_RESET_PERIOD,
          $sformatf("%s: first toggle after the reset %0d edges after the previous one, expected %0d", what,
                    first_after < 0 ? -1 : first_after - last_before, RELOAD_RESET_PERIOD));
  end

  // fault 2 logged once, close to the assertion, and the new input never. The reset locked the
  // unit, and LOG_INDEX and LOG_RETIRE are protected.
  agent.unlock();
  drain_log();
  sys_reset_entries = 0;
  held_entries = 0;
  new_entries = 0;
  for (int i = log_before; i < log_read.size(); i++) begin
    if (log_read[i].vector[2]) begin
      real logged_ns;
      sys_reset_entries++;
      logged_ns = real'(log_read[i].time_ns);
      check(logged_ns >= time_before_ns - 100.0 && logged_ns <= time_before_ns + 200.0,
            $sformatf("%s: fault 2 logged at %.0f ns, reset asserted at %.0f ns", what, logged_ns, time_before_ns));
    end
    if (log_read[i].vector[32 + RELOAD_HELD_INPUT]) held_entries++;
    if (log_read[i].vector[32 + RELOAD_NEW_INPUT]) new_entries++;
  end
  check(sys_reset_entries == 1, $sformatf("%s: %0d log entries of fault 2", what, sys_reset_entries));
  check(held_entries == int'(run.fault_set), $sformatf("%s: %0d log entries of the held input", what, held_entries));
  check(new_entries == 0, $sformatf("%s: %0d log entries of the input that the reset set disables", what,
                                    new_entries));
  wait_slots(1);
endtask

task automatic test_sys_reset_cfg();
  reload_case_t runs[$];
  runs.push_back('{100, 10, 1'b0, 1'b1});
  runs.push_back('{100, 3, 1'b0, 1'b0});
  runs.push_back('{20, 54, 1'b1, 1'b0});
  runs.push_back('{500, 95, 1'b0, 1'b0});
  runs.push_back('{300, 10, 1'b1, 1'b0});
  runs.push_back('{600, 3, 1'b1, 1'b0});
  runs.push_back('{40, 75, 1'b0, 1'b0});
  runs.push_back('{1000, 20, 1'b0, 1'b0});
  runs.push_back('{1015, 54, 1'b1, 1'b0});
  reload_level = error_out;
  reload_watch = 1'b1;
  wait_slots(2);
  foreach (runs[i]) reload_case(runs[i], i);
  reload_watch = 1'b0;
endtask

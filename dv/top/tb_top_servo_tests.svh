// Holdover entry, restore and base correction against the servo model

// tb_time at the twelfth clk_sys edge after the clk_ref edge of the next tick at a slot position.
// On the primary this is the primary of the cycle that observes the tick, and on the interpolated
// secondary with no offset it is sec_time + lat, each within one PRI_INC. The result is kept at
// module level, so the task can run in a forked process.
longint      sampled_tick = -1;
logic [95:0] sampled_time;

task automatic sample_at_tick(input int position);
  sampled_tick = -1;
  do begin
    @(posedge clk_ref);
    #0.01;
  end while (!ref_logic_running || int'(model.tick % SLOT_TICKS) != position);
  sampled_tick = model.tick;
  repeat (12) @(posedge clk_sys);
  #0.05;
  sampled_time = tb_time;
endtask

// SEC_TIME, one word at a time, against the secondary model over the ticks of each read
task automatic read_secondary_time();
  logic [11:0] address[3];
  logic [31:0] data;
  longint first;
  address = '{A_SEC_TIME_LO, A_SEC_TIME_MID, A_SEC_TIME_HI};
  for (int word = 0; word < 3; word++) begin
    first = model.tick;
    rd(address[word], data);
    sec.observe_register(first - 1, model.tick, word, data);
  end
endtask

// LOG_TIME of the detector confirmations logged from position first on. A check whose level rose
// in the read of slot s was confirmed at the edge of s * 1024 + 17.
task automatic check_log_times(input int first, ref longint confirm_ticks[3][$]);
  logic [31:0] status;
  logic [31:0] vector;
  logic [31:0] low;
  logic [31:0] high;
  int skipped;
  skipped = 0;
  agent.unlock();
  rd(A_LOG_STATUS, status);
  check(status[15:8] == 8'h0, $sformatf("log overflow count %0d", status[15:8]));
  for (int i = first; i < int'(status[4:0]); i++) begin
    longint ticks[$];
    wr(A_LOG_INDEX, 32'(i));
    rd(A_LOG_VEC_LO, vector);
    for (int c = 0; c < 3; c++)
      if (vector[3+c] && confirm_ticks[c].size() > 0) ticks.push_back(confirm_ticks[c].pop_front());
      else if (vector[3+c]) skipped++;
    if (ticks.size() == 0) continue;
    foreach (ticks[t])
      check(ticks[t] == ticks[0], $sformatf("log entry %0d holds detector confirmations of ticks %0d and %0d", i,
                                            ticks[0], ticks[t]));
    rd(A_LOG_TIME_LO, low);
    rd(A_LOG_TIME_HI, high);
    sec.observe_log(ticks[0], {high, low});
  end
  $display("secondary model: %0d log times of detector confirmations checked, %0d confirmed after the reads",
           sec.logs_checked, skipped);
  check(sec.logs_checked > 0, "no detector confirmation in the log to check against the secondary");
endtask

// Secondary advance over ticks first + 1 to last from the trims read per slot. A trim visible at
// position 41 first applies at tick 45 of its slot.
function automatic logic [95:0] secondary_advance(input longint first, input longint last, input logic [39:0] sec_inc,
                                                  input longint trim_of_slot[longint]);
  logic [95:0] sum;
  sum = '0;
  for (longint k = first + 1; k <= last; k++) begin
    longint period;
    period = (k - 45) / SLOT_TICKS;
    if (!trim_of_slot.exists(period)) begin
      check(1'b0, $sformatf("no trim read for slot %0d", period));
      return '0;
    end
    sum += 96'(sec_inc) + 96'(trim_of_slot[period]);
  end
  return sum;
endfunction

// The detector's evaluation of the current slot, read after position 16: for each check its
// fault level in DET_STATUS and whether its value went over its on-threshold
task automatic read_detector(ref bit over_history[3][$], ref bit level_history[3][$],
                             output logic [31:0] detector_status);
  logic [31:0] value;
  logic [11:0] value_address[3];
  int on_threshold[3];
  value_address = '{A_DET_FAST_VAL, A_DET_SLOW_VAL, A_DET_PHASE_VAL};
  on_threshold[0] = int'(model.active[cfg_index(A_DET_FAST_THR)][15:0]);
  on_threshold[1] = int'(model.active[cfg_index(A_DET_SLOW_THR)][15:0]);
  on_threshold[2] = int'(model.active[cfg_index(A_DET_PHASE_THR)][15:0]);
  rd(A_DET_STATUS, detector_status);
  for (int i = 0; i < 3; i++) begin
    int magnitude;
    rd(value_address[i], value);
    magnitude = ($signed(value) < 0) ? -int'($signed(value)) : int'($signed(value));
    over_history[i].push_back(magnitude > on_threshold[i]);
    level_history[i].push_back(detector_status[i]);
  end
endtask

// Restore depth n at a holdover decision from the check levels and their ages
function automatic int restore_depth(input bit over_history[3][$], input bit level_history[3][$],
                                     input logic [31:0] detector_status, output int check_used);
  int window_bits[3];
  int window_count[3];
  int depth;
  window_count[0] = int'(model.active[cfg_index(A_DET_NOFM)][7:4]);
  window_count[1] = int'(model.active[cfg_index(A_DET_NOFM)][15:12]);
  window_count[2] = int'(model.active[cfg_index(A_DET_NOFM)][23:20]);
  window_bits[0] = int'(model.active[cfg_index(A_DET_WIN)][4:0]);
  window_bits[1] = int'(model.active[cfg_index(A_DET_WIN)][12:8]);
  window_bits[2] = window_bits[1];
  depth = 1;
  check_used = 0;
  for (int i = 0; i < 3; i++)
    if (detector_status[i]) begin
      int term;
      term = wtb_servo_model::age_of(over_history[i], level_history[i], window_count[i]) +
          (1 << (window_bits[i] - 10));
      if (term > depth || check_used == 0) begin
        depth = term;
        check_used = i + 1;
      end
    end
  return depth;
endfunction

// Discipline for 64 slots with every trim checked against the exact model, a frequency fault of
// clk_sys, then the holdover entry: the restored trim, SERVO_STATUS, the secondary's phase with
// the base correction and its rate. The fast kind then stalls clk_ref in holdover.
task automatic test_holdover_model();
  wtb_servo_model servo;
  string kind;
  real fault_ppm;
  bit over_history[3][$];
  bit level_history[3][$];
  longint trim_of_slot[longint];
  logic [31:0] status;
  logic [31:0] trim_word;
  logic [39:0] sec_inc;
  longint offset;
  longint error;
  longint restored;
  longint hold_corr;
  longint fault_slot;
  longint decision_slot;
  longint start_tick;
  longint end_tick;
  longint start_offset;
  logic [95:0] start_time;
  logic [95:0] end_time;
  int arrival;
  int predicted_check;
  logic [31:0] detector_status;
  real rate_ppm;
  longint confirm_ticks[3][$];
  logic [31:0] previous_levels;
  int log_first;
  longint stop_tick;
  if (!$value$plusargs("fault=%s", kind)) kind = "slow";
  fault_ppm = (kind == "fast") ? 30000.0 : -300.0;
  servo = new();
  sec = new(model);
  sec.seed_from_zero(SNAP_TICKS, 2 * SNAP_TICKS);
  previous_levels = '0;
  log_first = 0;
  check(model.tick < SLOT_TICKS - 4, $sformatf("holdover model started at tick %0d, after the first update", model.tick));
  decision_slot = -1;
  fault_slot = -1;
  restored = 0;
  hold_corr = 0;
  start_offset = 0;
  start_tick = -1;
  for (int slot = 1; slot <= 140 && decision_slot < 0; slot++) begin
    longint absolute_slot;
    if (slot == 66) begin
      fork
        sample_at_tick(0);
      join_none
    end
    read_boundary_offset(slot, offset, arrival);
    absolute_slot = model.tick / SLOT_TICKS;
    sec.observe_offset(absolute_slot * SLOT_TICKS, offset);
    if (slot == 66) begin
      wait (sampled_tick >= 0);
      repeat (12) @(posedge clk_sys);
      #0.1;
      start_tick = sampled_tick;
      start_time = sampled_time;
      start_offset = offset;
    end
    error = wtb_servo_model::error_of(48'(offset));

    wait_tick_phase(44);
    read_detector(over_history, level_history, detector_status);
    for (int c = 0; c < 3; c++)
      if (detector_status[c] && !previous_levels[c]) confirm_ticks[c].push_back(absolute_slot * SLOT_TICKS + 17);
    previous_levels = detector_status;
    rd(A_SERVO_STATUS, status);
    rd(A_SERVO_TRIM_ACT, trim_word);
    if (status[0]) begin
      int used;
      bit limited;
      int depth;
      depth = restore_depth(over_history, level_history, detector_status, predicted_check);
      servo.enter_holdover(depth, model.active[cfg_index(A_SERVO_CLAMP)], restored, hold_corr, limited, used);
      decision_slot = absolute_slot;
      $display("holdover model (%s): holdover in slot %0d of the fault, n %0d, check %0d, restored %0d (%.3f ppm), hold_corr %.3f ns",
               kind, absolute_slot - fault_slot, used, predicted_check, restored,
               real'(restored) / (20.0 * 4294967296.0) * 1.0e6, real'(hold_corr) / 65536.0);
      check(status[5:4] == 2'(predicted_check) && status[3] == limited,
            $sformatf("SERVO_STATUS %h, model: check %0d, history limited %0d", status, predicted_check, limited));
    end else if (status[6]) begin
      servo.update(error, model.active[cfg_index(A_SERVO_KP)], model.active[cfg_index(A_SERVO_KI)],
                   model.active[cfg_index(A_SERVO_CLAMP)]);
    end
    check(longint'($signed(trim_word)) == servo.trim,
          $sformatf("slot %0d: SERVO_TRIM_ACT %0d, model %0d (error %0d, status %h)", slot, $signed(trim_word),
                    servo.trim, error, status));
    trim_of_slot[absolute_slot] = longint'($signed(trim_word));
    servo.record_period(longint'($signed(trim_word)));
    sec.set_trim(absolute_slot * SLOT_TICKS + 45, servo.trim);
    if (status[0]) begin
      sec.add_correction(absolute_slot * SLOT_TICKS + 44, hold_corr);
      sec.hold();
    end

    // servo saturation without failover, so the detector alone moves the output
    if (slot == 2) begin
      cfg_write_t writes[$];
      bit error_flag;
      writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
      writes.push_back(cw(A_GRACE, 32'd1));
      writes.push_back(cw(A_FO_CTRL, 32'd1));
      commit(writes, error_flag);
      check(!error_flag, "holdover configuration accepted");
    end
    if (slot == 66) begin
      check(!status[0] && tb_status[0] === 1'b0, "disciplined on the primary before the fault");
      clear_fault_status();
      begin
        logic [31:0] log_status;
        rd(A_LOG_STATUS, log_status);
        log_first = int'(log_status[4:0]);
      end
      wait_tick_phase(512);
      u_osc_sys.set_ppm(fault_ppm);
      fault_slot = absolute_slot;
      fork
        step_watch();
      join_none
    end
    read_secondary_time();
  end
  check(decision_slot >= 0, $sformatf("%s fault: no holdover within 74 slots", kind));
  if (decision_slot < 0) return;
  read_sec_inc(sec_inc);

  // the correction is loaded by position 44, so the watch ends 2 slots later
  wait_slots(2);
  step_watch_run = 1'b0;
  $display("holdover model (%s): largest output step around the correction %.3f ns (limit 40 ns)", kind,
           step_watch_max_ns);
  check(step_watch_max_ns <= 40.0, $sformatf("step of %.3f ns at the holdover entry", step_watch_max_ns));
  check_log_times(log_first, confirm_ticks);
  read_secondary_time();

  // frozen trim, offset decay, then the phase
  fork
    wait (tb_status[3] === 1'b0);
    wait_slots(40);
  join_any
  disable fork;
  check(tb_status[3] === 1'b0 && tb_status[0] === 1'b1, "offset decayed within 40 slots, on the secondary");
  sec.start_output_checks();
  rd(A_SERVO_STATUS, status);
  read_trim(arrival);
  check(status[0] && longint'(arrival) == restored, $sformatf("trim %0d in holdover, restored %0d, SERVO_STATUS %h",
                                                         arrival, restored, status));
  sample_at_tick(200);
  end_tick = sampled_tick;
  end_time = sampled_time;
  for (longint period = decision_slot + 1; period <= end_tick / SLOT_TICKS; period++) trim_of_slot[period] = restored;
  begin
    logic [95:0] predicted;
    logic [95:0] measured;
    real error_ns;
    real bound_ns;
    predicted = secondary_advance(start_tick, end_tick, sec_inc, trim_of_slot) + 96'(hold_corr <<< 16) -
        96'(start_offset <<< 16);
    measured = end_time - start_time;
    error_ns = (measured >= predicted) ? ns_of(measured - predicted) : -ns_of(predicted - measured);
    // each sample is up to one PRI_INC late, by the tick's observation cycle
    bound_ns = ns_of(96'(model.pri_inc())) + 0.001;
    $display("holdover model (%s): secondary phase over %0d ticks %.4f ns from the model with a correction of %.3f ns (limit %.3f ns)",
             kind, end_tick - start_tick, error_ns, real'(hold_corr) / 65536.0, bound_ns);
    check(error_ns <= bound_ns && error_ns >= -bound_ns,
          $sformatf("secondary phase %.3f ns from the model with a correction of %.3f ns", error_ns,
                    real'(hold_corr) / 65536.0));
  end
  holdover_rate({"holdover model ", kind}, 8, sec_inc, int'(restored), rate_ppm);

  if (kind == "fast") begin
    logic [31:0] data;
    // clk_ref stall in holdover: both sources distrusted while it lasts, then the secondary is
    // reseeded and keeps the restored trim
    @(posedge clk_ref);
    sec.stop_output_checks();
    stop_tick = model.tick;
    u_osc_ref.stop();
    model.ref_stop_event();
    model.ref_state_unknown($realtime + 2us);
    #500;
    model.ref_declared_event();
    check(tb_valid === 1'b0 && tb_status[1] === 1'b1 && tb_status[0] === 1'b1,
          $sformatf("clk_ref stalled in holdover: tb_valid %b, tb_status %b", tb_valid, tb_status));
    #1us;
    u_osc_ref.start();
    model.ref_start_event();
    slot_disturbed = 1'b1;
    wait_slots(3);
    sec.reseed_after_stall(stop_tick);
    sec.start_output_checks();
    wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
    check(tb_valid === 1'b1 && tb_status[1] === 1'b0 && tb_status[0] === 1'b1,
          $sformatf("after the stall: tb_valid %b, tb_status %b", tb_valid, tb_status));
    rd(A_SERVO_STATUS, data);
    read_trim(arrival);
    check(data[0] && longint'(arrival) == restored,
          $sformatf("after the stall: trim %0d, restored %0d, SERVO_STATUS %h", arrival, restored, data));
    fork
      wait (tb_status[3] === 1'b0);
      wait_slots(40);
    join_any
    disable fork;
    holdover_rate("holdover model after the clk_ref stall", 8, sec_inc, int'(restored), rate_ppm);
  end
  read_secondary_time();
  check(sec.outputs_checked >= 7 * SLOT_TICKS, $sformatf("only %0d ticks of the output checked against the secondary",
                                                        sec.outputs_checked));
endtask

// Scenarios of the freshness unit testbench

function automatic bit scripts_done();
  for (int c = 0; c < FRESH_N; c++) if (scripts[c].size() != 0) return 0;
  return 1;
endfunction

task automatic run_scripts(int unsigned ns_advance, int unsigned tail);
  while (!scripts_done()) run(1, ns_advance);
  run(tail, ns_advance);
endtask

// Intervals one ns each side of every limit, with time advancing 1 ns per cycle
task automatic test_limits();
  set_chan(0, 1, 0, 1, 100, 200, 3);
  set_chan(1, 1, 1, 0, 100, 200, 4);
  set_chan(2, 1, 0, 0, 100, 200, 1);
  set_chan(3, 1, 0, 1, 10, 30, 8'd255);
  for (int c = 4; c < FRESH_N; c++) set_chan(c, 1, c[0], 1, 40, 60, 4);
  run(20, 1);

  // Toggle channel: opening, early by 1 ns, at both limits, late by 1 ns, late while idle
  add_gaps(0, 150, 2);
  add_gaps(0, 99, 1);
  add_gaps(0, 150, 1);
  add_gaps(0, 100, 1);
  add_gaps(0, 200, 1);
  add_gaps(0, 201, 1);
  add_gaps(0, 150, 1);
  add_gaps(0, 400, 1);
  add_gaps(0, 150, 2);
  // sequence +2, then +1
  add_gaps(0, 150, 1, 2);
  add_gaps(0, 150, 2);
  // CRC repeated crc_limit times, then once more
  add_gaps(0, 150, 1);
  add_gaps(0, 150, 3, 1, 1);
  add_gaps(0, 150, 1, 1, 1);
  add_gaps(0, 150, 2);

  // Heartbeat channel: the same intervals
  add_gaps(1, 150, 2);
  add_gaps(1, 99, 1);
  add_gaps(1, 150, 1);
  add_gaps(1, 100, 1);
  add_gaps(1, 200, 1);
  add_gaps(1, 201, 1);
  add_gaps(1, 150, 1);
  add_gaps(1, 400, 1);
  add_gaps(1, 150, 2);

  // Sequence slips without seq_check, a frozen frame at crc_limit 1
  add_gaps(2, 150, 3, 3);
  add_gaps(2, 150, 1, 1, 1);
  add_gaps(2, 150, 1, 1, 1);
  add_gaps(2, 150, 2);

  // 260 repeats saturate the count at 255 without a frozen frame
  add_gaps(3, 20, 1);
  add_gaps(3, 20, 260, 1, 1);
  add_gaps(3, 20, 2);

  for (int c = 4; c < FRESH_N; c++) add_gaps(c, 50, 60);

  run_scripts(1, 300);
  expect_cause(0, "too-early");
  expect_cause(1, "too-late");
  expect_cause(2, "sequence");
  expect_cause(3, "frozen-frame");
  check(models[3].max_repeats == 255 && models[3].alarms == 0,
        "repeat count saturates without alarm");
  check(models[2].alarms == 1, "sequence slips raise no alarm without seq_check");
  for (int c = 4; c < FRESH_N; c++) check(models[c].alarms == 0, "steady channel raised an alarm");
  check(latency_seen >= 8, $sformatf("only %0d alarm latencies measured", latency_seen));
endtask

// Configuration loads in mid-stream, all channels running
task automatic test_reconfig();
  for (int c = 0; c < FRESH_N; c++) set_chan(c, 1, c >= 4 && c[0], 0, 100, 200, 5);
  set_chan(1, 0, 1, 0, 100, 200, 5);
  run(20, 1);
  for (int c = 0; c < FRESH_N; c++) add_gaps(c, 150, 40);

  // Channel 0, tightened maximum inside an interval, then loosened inside a late one
  run(3 * 150 + 40, 1);
  set_chan(0, 1, 0, 0, 100, 120, 5);
  // Channel 6, loosened minimum inside an interval
  set_chan(6, 1, 0, 0, 20, 200, 5);
  run(300, 1);
  check(models[0].alarm, "tightened maximum judged from the next interval");
  set_chan(0, 1, 0, 0, 100, 200, 5);
  // Channel 6, tightened minimum (above the period) is the looser one only for this interval
  set_chan(6, 1, 0, 0, 160, 200, 5);
  // Channel 1 enabled in mid-stream
  set_chan(1, 1, 1, 0, 100, 200, 5);
  run(450, 1);
  check(!models[0].alarm, "alarm ends after loosened maximum");
  check(models[6].alarm && models[6].cause[0], "tightened minimum applies from the next interval");
  check(models[1].armed && !models[1].alarm, "channel enabled in mid-stream only starts");
  set_chan(6, 1, 0, 0, 100, 200, 5);

  // Channel 2 stops, goes late, and is disabled with the alarm high
  scripts[2].delete();
  run(300, 1);
  check(models[2].alarm, "stopped channel is late");
  set_chan(2, 0, 0, 0, 100, 200, 5);
  run(20, 1);
  check(alarm[2] == 1'b0 && status[10] == 1'b0 && last[2] == '0, "disable clears the channel");
  set_chan(2, 1, 0, 0, 100, 200, 5);
  add_gaps(2, 150, 10);

  // Channel 3 switches to heartbeat and back
  set_chan(3, 1, 1, 0, 100, 200, 5);
  run(500, 1);
  check(models[3].armed, "heartbeat mode starts on its first heartbeat");
  set_chan(3, 1, 0, 0, 100, 200, 5);

  // Channel 4 (toggle) lowers crc_limit inside a run of repeats
  scripts[4].delete();
  add_gaps(4, 150, 1);
  add_gaps(4, 150, 3, 1, 1);
  add_gaps(4, 150, 4, 1, 1);
  add_gaps(4, 150, 2);
  set_chan(4, 1, 0, 0, 100, 200, 5);
  run(4 * 150 + 60, 1);
  set_chan(4, 1, 0, 0, 100, 200, 2);
  // Channel 5 sets seq_check after slips
  scripts[5].delete();
  add_gaps(5, 150, 2, 3);
  add_gaps(5, 150, 3);
  add_gaps(5, 150, 1, 2);
  add_gaps(5, 150, 2);
  set_chan(5, 1, 1, 0, 100, 200, 5);
  set_chan(5, 1, 0, 0, 100, 200, 5);
  run(2 * 150 + 60, 1);
  set_chan(5, 1, 0, 1, 100, 200, 5);
  run_scripts(1, 400);
  check(models[4].cause == '0 && models[4].alarms >= 1, "lowered crc_limit raised a frozen frame");
  expect_cause(3, "frozen-frame");
  expect_cause(2, "sequence");

  // Channel 7, a commit every few intervals with random limits around the period
  scripts[7].delete();
  add_gaps(7, 150, 60);
  while (scripts[7].size() != 0) begin
    logic [31:0] lo;
    lo = 32'($urandom_range(160, 60));
    set_chan(7, 1, 0, 0, lo, lo + 32'($urandom_range(120, 1)), 5);
    run($urandom_range(400, 50), 1);
  end
  run(300, 1);
endtask

// Suspended time: tb_valid low, steps, and failover jumps inside intervals
task automatic test_timebase();
  for (int c = 0; c < FRESH_N; c++) set_chan(c, 1, c[0], 1, 300, 600, 4);
  run(20);
  for (int c = 0; c < FRESH_N; c++) begin
    sources[c].period = 150;
    sources[c].jitter = 4;
    sources[c].slip_pct = 0;
    sources[c].repeat_pct = 0;
    sources[c].miss_pct = 0;
    sources[c].early_pct = 0;
    sources[c].post_randomize();
    use_source[c] = 1;
  end
  run(2000);
  check(cause_count[0] + cause_count[1] == 0, "steady traffic raised an alarm");

  // Steps of 1 ms, applied to the time a few cycles after the apply tick
  repeat (6) begin
    run($urandom_range(400, 20));
    step_next = 1'b1;
    run(1);
    run($urandom_range(30, 2));
    now_jump = 64'd1_000_000;
    run($urandom_range(300, 10));
  end
  check(cause_count[0] + cause_count[1] == 0, "a step raised an alarm");

  // Failover jumps of up to 40 ns inside intervals, with limits leaving that margin
  repeat (20) begin
    run($urandom_range(200, 20));
    now_jump = 64'($urandom_range(40, 1));
  end
  check(cause_count[0] + cause_count[1] == 0, "a failover jump raised an alarm");

  // tb_valid low over several intervals, with events in it
  repeat (4) begin
    run($urandom_range(500, 50));
    valid_next = 1'b0;
    run($urandom_range(900, 1));
    valid_next = 1'b1;
  end
  run(800);
  check(cause_count[0] + cause_count[1] == 0, "tb_valid low raised an alarm");

  // Channels 0 and 1 stop inside a suspension and are late one maximum after it ends
  run(100);
  use_source[0] = 0;
  use_source[1] = 0;
  valid_next = 1'b0;
  run(1000);
  valid_next = 1'b1;
  run(800);
  check(models[0].alarm && models[1].alarm, "channels stopped in a suspension are late after it");
  check(models[2].alarms == 0, "running channel raised an alarm");
  // A step while the two are late, and their restart
  step_next = 1'b1;
  run(400);
  use_source[0] = 1;
  use_source[1] = 1;
  run(1200);
  check(!models[0].alarm && !models[1].alarm, "alarms end after the sources resume");
endtask

// clk_sys reset in mid-traffic, and an event in the first cycle after it
task automatic test_resets();
  for (int c = 0; c < FRESH_N; c++) set_chan(c, 1, 0, 1, 50, 400, 4);
  run(20);
  for (int c = 0; c < FRESH_N; c++) begin
    void'(sources[c].randomize() with {period inside {[40 : 120]}; jitter <= 4;});
    use_source[c] = 1;
  end
  repeat (5) begin
    run($urandom_range(3000, 200));
    reset_dut($urandom_range(6, 1));
  end
  // Toggle change on the cycle the reset ends
  for (int c = 0; c < FRESH_N; c++) use_source[c] = 0;
  run(200);
  // The pins return low in reset, so the change after it is a rising edge
  rst_next = 1'b0;
  run(3);
  evt_tgl = '0;
  for (int c = 0; c < FRESH_N; c++) tgl_next[c] = 1;
  rst_next = 1'b1;
  run(1);
  since_reset = 0;
  run(20);
  check(status[15:8] == 8'hFF, $sformatf("an event in the first cycle after reset is judged, armed %02h", status[15:8]));
  for (int c = 0; c < FRESH_N; c++) use_source[c] = 1;
  run(2000);
endtask

// Events faster than the port rule on channels 1 and 2, the other channels checked throughout
task automatic test_overrun();
  for (int c = 0; c < FRESH_N; c++) set_chan(c, 1, c == 1, 0, 50, 1000, 4);
  run(20);
  for (int c = 0; c < FRESH_N; c++) begin
    void'(sources[c].randomize() with {period inside {[60 : 150]}; jitter <= 4;});
    use_source[c] = c != 1 && c != 2;
  end
  run(500);
  repeat (8) begin
    int unsigned burst;
    run($urandom_range(400, 200));
    watch[1] = 0;
    watch[2] = 0;
    burst = $urandom_range(6, 3);
    // Heartbeats in back-to-back cycles, toggles every one to three cycles
    for (int i = 0; i < burst; i++) begin
      hb_next[1] = 1;
      tgl_next[2] = 1;
      run_sources();
      next_cycle();
      if (i[0]) begin
        run_sources();
        next_cycle();
      end
    end
    run(9);
    check(alarm[1] && last[1][20], "heartbeat burst raised an overrun");
    check(alarm[2], "toggle burst raised an alarm");
    // Two slow events end the alarms, then the channels restart to resynchronize the model
    repeat (2) begin
      hb_next[1] = 1;
      send(2, 8'($urandom()), $urandom());
      tgl_delay[2] = 2;
      run(150);
    end
    check(!alarm[1] && !alarm[2], "channels recover after the burst");
    set_chan(1, 0, 1, 0, 50, 1000, 4);
    set_chan(2, 0, 0, 0, 50, 1000, 4);
    run(2);
    set_chan(1, 1, 1, 0, 50, 1000, 4);
    set_chan(2, 1, 0, 0, 50, 1000, 4);
    run(HISTORY);
    watch[1] = 1;
    watch[2] = 1;
  end
  run(300);
endtask

// All channels with random sources, random commits, suspensions, steps and failover jumps
task automatic test_random();
  int unsigned rounds;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 120;
  for (int c = 0; c < FRESH_N; c++) begin
    void'(sources[c].randomize());
    use_source[c] = 1;
  end
  repeat (rounds) begin
    for (int c = 0; c < FRESH_N; c++) begin
      logic [31:0] lo;
      logic [31:0] hi;
      int unsigned period_ns;
      if ($urandom_range(3, 0) == 0) begin
        period_ns = sources[c].period * 3;
        lo = 32'($urandom_range(period_ns, period_ns / 2));
        hi = lo + 32'($urandom_range(period_ns, 1));
        set_chan(c, $urandom_range(9, 0) != 0, $urandom_range(2, 0) == 0,
                 $urandom_range(1, 0) != 0, lo, hi, 8'($urandom_range(4, 1)));
      end
    end
    run($urandom_range(1500, 100));
    case ($urandom_range(5, 0))
      0: begin
        step_next = 1'b1;
        run($urandom_range(40, 2));
        now_jump = 64'($urandom_range(100000, 0));
      end
      1: begin
        valid_next = 1'b0;
        run($urandom_range(600, 1));
        valid_next = 1'b1;
      end
      2: now_jump = 64'($urandom_range(40, 0));
      default: ;
    endcase
  end
  run(1000);
  for (int b = 0; b < 4; b++) expect_cause(b, "random");
endtask

// Every channel goes late, and one to four cycles after the first late cycle a looser maximum is
// loaded, or the time is suspended. The channels differ in their rotation phase, so each delay
// meets some channels before their next visit. The alarm must rise all the same. In the second
// half an event comes in the cycle of the load or in the suspension and passes, so the alarm
// rises and ends again: it must be seen high for at least one cycle.
task automatic late_loosen_round(int unsigned delay, bit suspend, bit with_event);
  for (int c = 0; c < FRESH_N; c++) set_chan(c, 1, 1, 0, 0, 300, 5);
  run(30, 1);
  for (int c = 0; c < FRESH_N; c++) hb_next[c] = 1;
  run(1, 1);
  while (!models[0].alarm) run(1, 1);
  alarm_seen = '0;
  repeat (delay - 1) run(1, 1);
  if (suspend) begin
    valid_next = 1'b0;
    if (with_event) begin
      run(2, 1);
      for (int c = 0; c < FRESH_N; c++) hb_next[c] = 1;
    end
  end else begin
    for (int c = 0; c < FRESH_N; c++) begin
      set_chan(c, 1, 1, 0, 0, 3000, 5);
      if (with_event) hb_next[c] = 1;
    end
  end
  run(20, 1);
  valid_next = 1'b1;
  for (int c = 0; c < FRESH_N; c++) begin
    if (with_event) begin
      check(alarm_seen[c] && !alarm[c], $sformatf(
            "ch%0d %s %0d cycles after the first late cycle, a passing event: alarm seen %0b, now %0b",
            c, suspend ? "suspension" : "looser maximum", delay, alarm_seen[c], alarm[c]));
    end else begin
      check(alarm[c], $sformatf("ch%0d late alarm lost to a %s %0d cycles later", c,
                                suspend ? "suspension" : "looser maximum", delay));
    end
    set_chan(c, 0, 1, 0, 0, 300, 5);
  end
  run(300, 1);
endtask

task automatic test_late_loosen();
  for (int with_event = 0; with_event < 2; with_event++) begin
    for (int suspend = 0; suspend < 2; suspend++) begin
      for (int delay = 1; delay <= 4; delay++) late_loosen_round(delay, 1'(suspend), 1'(with_event));
    end
  end
  expect_cause(1, "late");
  check(pulses_seen != 0, "no channel took a late interval into its slot with the closing event");
endtask

// Top-level tests of the freshness monitors, self-test and lockstep

import wtb_fresh_model_pkg::*;
import wtb_top_fresh_pkg::*;

fresh_model  fm;
// faults of the optional units that the running test expects, any other must never rise
logic [31:0] optv_expected_faults = 32'h0;

// Output time model: in normal operation the output advances by PRI_INC every clk_sys cycle, so
// the testbench timestamps events from a count of clk_sys edges and one anchor.
logic [95:0] out_base;
longint      out_base_edge;
logic [39:0] out_inc = 40'h02_C71C_71C7;
int          fresh_rises[FRESH_CHANNELS];
longint      fresh_toggle_edge[FRESH_CHANNELS];
int          fresh_masked_bits = 0;
bit          fresh_rises_open[FRESH_CHANNELS];
// rises that may come on top: a passing event seen just before its late limit is judged a few
// cycles later, and the late check may fire in between
int          fresh_rises_extra[FRESH_CHANNELS];
// output time of every certain rise, the late limit for a late alarm and the event otherwise
longint      fresh_rise_ns[FRESH_CHANNELS][$];

function automatic longint out_ns(longint at_edge);
  logic [95:0] value;
  value = out_base + 96'(at_edge - out_base_edge) * 96'(out_inc);
  return longint'(value[95:32]);
endfunction

function automatic longint now_ns();
  return out_ns(sys_edges);
endfunction

// Suspensions of the channels' time: tb_valid low, and 64 cycles from a step's apply tick. The
// step is located by the jump of tb_time, and the jump is placed 9 cycles after the apply tick by
// the output pipeline; the model moves by exactly the step.
bit          fresh_watch = 1'b0;
logic [95:0] step_expected = '0;
longint      step_resume_edge = -1;
logic [95:0] watch_previous;

always @(posedge clk_sys) begin
  #0.02;
  if (fresh_watch && fm != null) begin
    if (tb_valid !== 1'b1 && !fm.channel[0].suspended)
      foreach (fm.channel[c]) fm.channel[c].suspend();
    if (step_expected != '0 && tb_valid === 1'b1 && tb_time - watch_previous > step_expected / 2) begin
      out_base += step_expected;
      foreach (fm.channel[c]) fm.channel[c].suspend();
      step_resume_edge = sys_edges - 9 + 64;
      step_expected = '0;
    end
    if (tb_valid === 1'b1 && fm.channel[0].suspended && (step_resume_edge < 0 || sys_edges >= step_resume_edge)) begin
      step_resume_edge = -1;
      foreach (fm.channel[c]) fm.channel[c].resume(out_ns(sys_edges));
    end
  end
  watch_previous = tb_time;
end

// The anchor is the only value taken from tb_time
task automatic out_anchor();
  @(posedge clk_sys);
  #0.05;
  out_base = tb_time;
  out_base_edge = sys_edges;
  out_inc = model.pri_inc();
endtask

// The model and the output agree while the output runs on the primary
task automatic out_model_check(string where, real tolerance_ns = 1.0);
  real difference;
  @(posedge clk_sys);
  #0.05;
  difference = ns_of(tb_time) - real'(out_ns(sys_edges));
  check(difference > -tolerance_ns - 1.0 && difference < tolerance_ns + 1.0,
        $sformatf("%s: tb_time %.1f ns away from the output model", where, difference));
endtask

function automatic void fresh_note(int c, bit alarm_before, fresh_verdict_t verdict);
  if (verdict.interval_open && !fresh_rises_open[c])
    $display("channel %0d: judgement at %0d ns open, its log entries are not counted", c, now_ns());
  if (verdict.interval_open) begin
    fresh_rises_open[c] = 1'b1;
  end else if (verdict.alarm && !alarm_before) begin
    fresh_rises[c]++;
    fresh_rise_ns[c].push_back(fm.channel[c].event_ns);
  end
endfunction

// One event on the toggle of channel c: sequence and CRC two cycles ahead, held for eight after
task automatic fresh_event(int c, logic [7:0] seq, logic [31:0] crc);
  longint at_edge;
  @(negedge clk_sys);
  fresh_evt_seq[8*c+:8] = seq;
  fresh_evt_crc[32*c+:32] = crc;
  repeat (2) @(negedge clk_sys);
  fresh_evt_tgl[c] = ~fresh_evt_tgl[c];
  @(posedge clk_sys);
  #0.05;
  at_edge = sys_edges;
  fresh_toggle_edge[c] = at_edge;
  if (rst_sys_n === 1'b1) fresh_model_event(c, out_ns(at_edge), seq, crc, 1'b0);
  repeat (8) @(negedge clk_sys);
endtask

function automatic void fresh_model_event(int c, longint at_ns, logic [7:0] seq, logic [31:0] crc, bit heartbeat);
  bit alarm_before;
  bit near_late;
  fresh_verdict_t verdict;
  fresh_advance_channel(c, at_ns - 1);
  alarm_before = fm.channel[c].alarm;
  near_late = fm.channel[c].late_near(at_ns, fm.late_margin_ns);
  verdict = fm.channel[c].event_seen(at_ns, seq, crc, heartbeat);
  // a late alarm may have risen and fallen just before a passing event
  if (near_late && !verdict.alarm) fresh_rises_extra[c]++;
  fresh_note(c, alarm_before, verdict);
endfunction

// Heartbeat write, timestamped at the edge that completes it
task automatic fresh_heartbeat(logic [7:0] channels);
  longint at_ns;
  wr(A_HEARTBEAT, 32'(channels));
  at_ns = now_ns();
  foreach (fm.channel[c]) if (channels[c]) fresh_model_event(c, at_ns, 8'h0, 32'h0, 1'b1);
endtask

// Late alarms rise while no event comes
function automatic void fresh_advance_channel(int c, longint at_ns);
  bit alarm_before;
  longint due_ns;
  alarm_before = fm.channel[c].alarm;
  due_ns = fm.channel[c].late_due_ns();
  fm.channel[c].advance(at_ns);
  if (fm.channel[c].alarm && !alarm_before) begin
    fresh_rises[c]++;
    fresh_rise_ns[c].push_back(due_ns + 1);
  end
endfunction

function automatic void fresh_advance(longint at_ns);
  foreach (fm.channel[c]) fresh_advance_channel(c, at_ns);
endfunction

task automatic fresh_check(string where);
  logic [31:0] data;
  logic [31:0] care;
  longint      at_ns;
  // fresh_event returns 8 cycles after the toggle, and the judgement can take 11
  wait_sys(12);
  rd(A_FRESH_STATUS, data);
  at_ns = now_ns();
  fresh_advance(at_ns);
  care = fm.status_care(at_ns);
  fresh_masked_bits += $countones(~care);
  check(((data ^ fm.status_word()) & care) == 32'h0,
        $sformatf("%s: FRESH_STATUS %h, expected %h (mask %h)", where, data, fm.status_word(), care));
  foreach (fm.channel[c]) begin
    rd(A_FRESH_LAST + 12'(4 * c), data);
    at_ns = now_ns();
    fresh_advance(at_ns);
    care = fm.last_care(c, at_ns);
    check(((data ^ fm.last_word(c)) & care) == 32'h0,
          $sformatf("%s: FRESH_LAST[%0d] %h, expected %h (mask %h)", where, c, data, fm.last_word(c), care));
  end
endtask

// Commit freshness words and load them into the model where the design loads them
task automatic fresh_commit(fresh_cfg_t cfg[FRESH_CHANNELS], logic [7:0] channels, cfg_write_t extra[$] = {});
  cfg_write_t writes[$];
  bit error;
  longint done_tick;
  writes = extra;
  foreach (cfg[c]) begin
    if (!channels[c]) continue;
    writes.push_back(cw(A_FRESH + 12'(12 * c), cfg[c].min_ns));
    writes.push_back(cw(A_FRESH + 12'(12 * c + 4), cfg[c].max_ns));
    writes.push_back(cw(A_FRESH + 12'(12 * c + 8), cfg[c].ctrl));
  end
  commit(writes, error);
  check(!error, "freshness configuration accepted");
  while (model.commit_pending) @(posedge clk_sys);
  fresh_advance(now_ns());
  foreach (cfg[c]) if (channels[c]) fm.channel[c].load(cfg[c], now_ns());
  wait_commit_done(2, done_tick);
endtask

function automatic fresh_cfg_t fresh_cfg(longint min_ns, longint max_ns, bit seq_check, int crc_limit,
                                         bit heartbeat = 1'b0, bit enable = 1'b1);
  fresh_cfg_t cfg;
  cfg.min_ns = 32'(min_ns);
  cfg.max_ns = 32'(max_ns);
  cfg.ctrl = {16'h0, 8'(crc_limit), 5'h0, seq_check, heartbeat, enable};
  return cfg;
endfunction

// Alarms against the fault log: every certain rise of a channel's alarm is one confirmation
task automatic fresh_log_check(string where);
  int rises;
  int open_channels;
  wait_ticks(8);
  drain_log();
  rises = 0;
  open_channels = 0;
  foreach (fm.channel[c]) begin
    rises += fresh_rises[c];
    if (fresh_rises_open[c]) open_channels++;
  end
  $display("%s: %0d alarm rises predicted, %0d FRESH_STATUS bits left out of the comparison, %0d channels not counted in the log",
           where, rises, fresh_masked_bits, open_channels);
  foreach (fm.channel[c]) begin
    if (fresh_rises_open[c]) continue;
    check(count_log(16 + c) >= fresh_rises[c] && count_log(16 + c) <= fresh_rises[c] + fresh_rises_extra[c],
          $sformatf("%s: fault %0d logged %0d times, %0d alarm rises predicted and %0d possible", where, 16 + c,
                    count_log(16 + c), fresh_rises[c], fresh_rises_extra[c]));
  end
endtask

task automatic fresh_setup();
  check(EN_FRESH, "built with the freshness monitors");
  fm = new(EN_FRESH);
  agent.unlock();
  foreach (fresh_rises[c]) begin
    fresh_rise_ns[c].delete();
    fresh_rises[c] = 0;
    fresh_rises_extra[c] = 0;
    fresh_rises_open[c] = 1'b0;
  end
  wait_slots(3);
  clear_fault_status();
  wait_ticks(10);
  drain_log();
  log_read.delete();
  out_anchor();
  fresh_watch = 1'b1;
endtask

// Interval one output step each side of FRESH_MIN and FRESH_MAX, sequence +1 and +2, crc_limit
// and crc_limit + 1 repeats. The limits are whole multiples of the output step, so each interval
// is one step clear of its limit.
localparam int STEPS_MIN = 1080;  // 3,000 ns
localparam int STEPS_MAX = 2160;  // 6,000 ns

task automatic fresh_gap(int c, int steps, logic [7:0] seq, logic [31:0] crc);
  longint previous;
  previous = fresh_toggle_edge[c];
  fresh_event_at(c, previous + steps, seq, crc);
  check(fresh_toggle_edge[c] - previous == steps,
        $sformatf("testbench: toggle %0d cycles after the last one, meant %0d", fresh_toggle_edge[c] - previous, steps));
endtask

// Toggle so that the given edge samples it. From a falling edge after edge n, fresh_event
// toggles so that edge n + 4 samples the toggle.
task automatic fresh_event_at(int c, longint target_edge, logic [7:0] seq, logic [31:0] crc);
  @(negedge clk_sys);
  while (sys_edges < target_edge - 4) @(negedge clk_sys);
  fresh_event(c, seq, crc);
endtask

task automatic test_fresh_limits();
  fresh_cfg_t cfg[FRESH_CHANNELS];
  logic [7:0] seq;
  fresh_setup();
  cfg[0] = fresh_cfg(3000, 6000, 1'b1, 3);
  fresh_commit(cfg, 8'h01);
  fresh_check("after enabling channel 0");
  seq = 8'h20;
  fresh_event(0, seq, 32'h1);
  fresh_check("first event starts the timing");
  // FRESH_MIN
  seq++;
  fresh_gap(0, STEPS_MIN - 1, seq, 32'h2);
  fresh_check("one step below FRESH_MIN");
  check(fm.channel[0].alarm && fm.channel[0].cause == 4'b0001, "model: early alarm expected");
  seq++;
  fresh_gap(0, STEPS_MIN + 1, seq, 32'h3);
  fresh_check("one step above FRESH_MIN");
  check(!fm.channel[0].alarm, "model: no alarm expected");
  // FRESH_MAX, read while the interval runs
  seq++;
  wait_sys(STEPS_MAX - 300);
  fresh_check("inside FRESH_MAX");
  fresh_gap(0, STEPS_MAX - 1, seq, 32'h4);
  fresh_check("one step below FRESH_MAX");
  check(!fm.channel[0].alarm, "model: no alarm expected");
  seq++;
  fresh_gap(0, STEPS_MAX + 1, seq, 32'h5);
  fresh_check("one step above FRESH_MAX");
  check(fm.channel[0].alarm && fm.channel[0].cause == 4'b0010, "model: late alarm expected");
  seq++;
  fresh_gap(0, 2000, seq, 32'h6);
  fresh_check("good event ends the alarm");
  // no event: the late alarm rises while waiting
  wait_sys(STEPS_MAX + 200);
  fresh_check("late while no event comes");
  check(fm.channel[0].alarm, "model: late alarm while waiting");
  seq++;
  fresh_event(0, seq, 32'h7);
  fresh_check("event after the late alarm");
  seq++;
  fresh_gap(0, 1500, seq, 32'h8);
  fresh_check("good event");
  // sequence +1 passes, +2 alarms
  seq++;
  fresh_gap(0, 1500, seq, 32'h9);
  fresh_check("sequence +1");
  seq += 2;
  fresh_gap(0, 1500, seq, 32'hA);
  fresh_check("sequence +2");
  check(fm.channel[0].alarm && fm.channel[0].cause == 4'b0100, "model: sequence alarm expected");
  seq++;
  fresh_gap(0, 1500, seq, 32'hB);
  fresh_check("sequence back in step");
  // crc_limit repeats pass, one more alarms
  repeat (3) begin
    seq++;
    fresh_gap(0, 1500, seq, 32'hB);
    fresh_check("repeated CRC within crc_limit");
  end
  check(!fm.channel[0].alarm, "model: crc_limit repeats pass");
  seq++;
  fresh_gap(0, 1500, seq, 32'hB);
  fresh_check("crc_limit + 1 repeats");
  check(fm.channel[0].alarm && fm.channel[0].cause == 4'b1000, "model: frozen frame expected");
  seq++;
  fresh_gap(0, 1500, seq, 32'hC);
  fresh_check("new CRC ends the frozen frame");
  // two causes at once
  seq += 3;
  fresh_gap(0, STEPS_MIN - 1, seq, 32'hC);
  fresh_check("early and sequence together");
  seq++;
  fresh_gap(0, 1500, seq, 32'hD);
  fresh_check("recovered");
  out_model_check("end of the limits");
  fresh_log_check("limits");
  rd(A_FAULT_STATUS_LO, data_scratch);
  check(data_scratch[16] && data_scratch[23:17] == 7'h0,
        $sformatf("FAULT_STATUS_LO %h after alarms of channel 0", data_scratch));
endtask

logic [31:0] data_scratch;

// Heartbeat channels: writes of 1 to HEARTBEAT are the events and the toggle is ignored
task automatic test_fresh_heartbeat();
  fresh_cfg_t cfg[FRESH_CHANNELS];
  heartbeat_source source;
  fresh_setup();
  cfg[1] = fresh_cfg(1000, 12000, 1'b1, 1, 1'b1);
  cfg[2] = fresh_cfg(1000, 12000, 1'b0, 1, 1'b1);
  cfg[3] = fresh_cfg(1000, 12000, 1'b0, 4);
  fresh_commit(cfg, 8'h0E);
  source = new();
  check(source.randomize() with { channels inside {8'h06, 8'h0E, 8'h02, 8'h04}; }, "heartbeat source randomized");
  $display("heartbeat: period %0d ns, jitter %0d ns, %0d beats, channels %h, missing beat %0d", source.period_ns,
           source.jitter_ns, source.beats, source.channels, source.missing_beat);
  foreach (source.gap_ns[i]) begin
    if (source.gap_ns[i] == 0) continue;
    #(source.gap_ns[i] * 1ns);
    fresh_heartbeat(source.channels);
    // the toggle of a heartbeat channel is ignored
    if (i % 3 == 1) fresh_event(1, 8'(i), 32'h0);
    fresh_check($sformatf("heartbeat %0d", i));
  end
  // too early
  fresh_heartbeat(8'h06);
  // HEARTBEAT writes closer than four cycles may overrun, so these keep six apart
  wait_sys(6);
  fresh_heartbeat(8'h06);
  fresh_check("two heartbeats 20 ns apart");
  #3000ns;
  fresh_heartbeat(8'h06);
  fresh_check("heartbeat after the early one");
  // writes of 0 are no event, and bits of toggle channels are ignored
  wr(A_HEARTBEAT, 32'h0);
  wr(A_HEARTBEAT, 32'h08);
  fresh_check("heartbeat bit of a toggle channel");
  fresh_log_check("heartbeat");
endtask

// Random frame sources on all eight channels while random commits change their windows
task automatic test_fresh_random();
  fresh_cfg_t cfg[FRESH_CHANNELS];
  int unsigned commits;
  bit sources_done[FRESH_CHANNELS];
  if (!$value$plusargs("commits=%d", commits)) commits = 6;
  fresh_setup();
  foreach (cfg[c]) cfg[c] = random_window(c);
  fresh_commit(cfg, 8'hFF);
  fork
    for (int k = 0; k < FRESH_CHANNELS; k++) begin
      automatic int c = k;
      fork
        begin
          vsync_source timing;
          crc_source content;
          fresh_frame_t frames[$];
          timing = new();
          content = new();
          void'(timing.randomize());
          void'(content.randomize() with { frames == timing.frames; });
          merge_frames(timing, content, frames);
          $display("channel %0d: period %0d ns, jitter %0d, %0d frames, missing %0d, early %0d, %0d slips, %0d runs",
                   c, timing.period_ns, timing.jitter_ns, frames.size(), timing.missing_frame, timing.early_frame,
                   content.slips, content.runs);
          foreach (frames[i]) begin
            #(frames[i].gap_ns * 1ns);
            fresh_event(c, frames[i].seq, frames[i].crc);
          end
          sources_done[c] = 1'b1;
        end
      join_none
    end
  join_none
  // one APB process: register checks and random commits
  for (int n = 0; n < int'(commits); n++) begin
    logic [7:0] channels;
    repeat (4) begin
      wait_sys($urandom_range(400, 1500));
      fresh_check("random traffic");
    end
    channels = 8'($urandom());
    foreach (cfg[c]) if (channels[c]) cfg[c] = random_window(c);
    fresh_commit(cfg, channels);
    // eight channels alarm more often than the 16 entries hold over the run
    drain_log();
  end
  wait fork;
  fresh_check("end of the random traffic");
  out_model_check("end of the random traffic");
  fresh_log_check("random");
endtask

function automatic fresh_cfg_t random_window(int c);
  longint low;
  low = longint'($urandom_range(1000, 3000));
  return fresh_cfg(low, low + longint'($urandom_range(3000, 9000)), 1'($urandom_range(1)),
                   $urandom_range(1, 6), 1'b0, 1'($urandom_range(9) != 0));
endfunction

// Each rule of a configuration load in mid-stream
task automatic test_fresh_reconfig();
  fresh_cfg_t cfg[FRESH_CHANNELS];
  logic [7:0] seq;
  longint start;
  fresh_setup();
  cfg[0] = fresh_cfg(3000, 6000, 1'b1, 4);
  fresh_commit(cfg, 8'h01);
  seq = 8'h40;
  fresh_event(0, seq, 32'h100);

  // a raised FRESH_MIN applies from the next interval, the running one keeps the looser minimum
  wait_tick_phase(900);
  seq++;
  fresh_event(0, seq, 32'h101);
  start = fresh_toggle_edge[0];
  cfg[0].min_ns = 32'd4000;
  fork
    fresh_commit(cfg, 8'h01);
    fresh_event_at(0, start + 1260, seq + 8'd1, 32'h102);
  join
  seq++;
  fresh_check("raised FRESH_MIN in the interval: 3,500 ns passes");
  seq++;
  fresh_gap(0, 1260, seq, 32'h103);
  fresh_check("raised FRESH_MIN in the next interval: 3,500 ns is early");
  seq++;
  fresh_gap(0, 1800, seq, 32'h104);
  fresh_check("5,000 ns passes");

  // a lowered FRESH_MAX likewise, and a raised one applies at once
  wait_tick_phase(900);
  seq++;
  fresh_event(0, seq, 32'h105);
  start = fresh_toggle_edge[0];
  cfg[0].max_ns = 32'd5000;
  fork
    fresh_commit(cfg, 8'h01);
    fresh_event_at(0, start + 2000, seq + 8'd1, 32'h106);
  join
  seq++;
  fresh_check("lowered FRESH_MAX in the interval: 5,556 ns passes");
  seq++;
  fresh_gap(0, 2000, seq, 32'h107);
  fresh_check("lowered FRESH_MAX in the next interval: 5,556 ns is late");
  seq++;
  fresh_gap(0, 1500, seq, 32'h108);
  fresh_check("4,167 ns passes");
  wait_tick_phase(900);
  seq++;
  fresh_event(0, seq, 32'h109);
  start = fresh_toggle_edge[0];
  cfg[0].max_ns = 32'd8000;
  fork
    fresh_commit(cfg, 8'h01);
    fresh_event_at(0, start + 2500, seq + 8'd1, 32'h10A);
  join
  seq++;
  fresh_check("raised FRESH_MAX in the interval: 6,944 ns passes");

  // a lowered crc_limit that the count already exceeds alarms at the next repeat
  repeat (3) begin
    fresh_gap(0, 1500, ++seq, 32'h10A);
  end
  fresh_check("three repeats within crc_limit 4");
  cfg[0].ctrl[15:8] = 8'd2;
  fresh_commit(cfg, 8'h01);
  fresh_event(0, ++seq, 32'h10A);
  fresh_check("repeat after crc_limit lowered to 2");
  fresh_gap(0, 1500, ++seq, 32'h10B);
  fresh_check("new CRC");

  // seq_check cleared keeps the sequence, set again checks against the last one
  cfg[0].ctrl[FRESH_SEQ_CHECK] = 1'b0;
  fresh_commit(cfg, 8'h01);
  seq += 5;
  fresh_event(0, seq, 32'h10C);
  fresh_check("sequence jump without seq_check");
  cfg[0].ctrl[FRESH_SEQ_CHECK] = 1'b1;
  fresh_commit(cfg, 8'h01);
  fresh_event(0, ++seq, 32'h10D);
  fresh_check("seq_check set again, sequence in step with the last one");

  // disable while the alarm is high: the alarm falls without a fault and the fields read zero
  fresh_gap(0, 1000, ++seq, 32'h10E);
  fresh_check("early event");
  cfg[0].ctrl[FRESH_ENABLE] = 1'b0;
  fresh_commit(cfg, 8'h01);
  fresh_check("disabled channel");
  fresh_event(0, ++seq, 32'h10F);
  fresh_check("event of a disabled channel");
  // enabling only starts the channel, the first event opens an interval without checks
  cfg[0].ctrl[FRESH_ENABLE] = 1'b1;
  fresh_commit(cfg, 8'h01);
  seq += 9;
  fresh_event(0, seq, 32'h10F);
  fresh_check("first event after enabling");
  fresh_gap(0, 1500, ++seq, 32'h110);
  fresh_check("second event after enabling");

  // a change of the heartbeat bit restarts the channel
  cfg[0].ctrl[FRESH_HEARTBEAT] = 1'b1;
  fresh_commit(cfg, 8'h01);
  fresh_check("switched to heartbeat");
  fresh_event(0, ++seq, 32'h111);
  fresh_heartbeat(8'h01);
  fresh_check("first heartbeat");
  wait_sys(1500);
  fresh_heartbeat(8'h01);
  fresh_check("second heartbeat");
  cfg[0].ctrl[FRESH_HEARTBEAT] = 1'b0;
  fresh_commit(cfg, 8'h01);
  fresh_event(0, ++seq, 32'h112);
  fresh_gap(0, 1500, ++seq, 32'h113);
  fresh_check("back on the toggle");
  out_model_check("end of the reconfiguration");
  fresh_log_check("reconfiguration");
endtask

// A step and a failover inside an interval
task automatic test_fresh_timebase();
  fresh_cfg_t cfg[FRESH_CHANNELS];
  logic [7:0] seq;
  logic [31:0] data;
  fresh_setup();
  agent.unlock();
  cfg[0] = fresh_cfg(1000, 8000, 1'b1, 4);
  cfg[1] = fresh_cfg(2900, 3100, 1'b1, 4);
  fresh_commit(cfg, 8'h03);
  seq = 8'h10;
  fresh_event(0, seq, 32'h1);
  fresh_event(1, seq, 32'h1);
  fresh_gap(0, 1080, seq + 8'd1, 32'h2);
  fresh_check("before the step");

  // a step of 10,000 ns would make the interval late, but the step suspends the time
  seq++;
  agent.unlock();
  wr(A_OP_AMOUNT_LO, 32'd10000);
  wr(A_OP_AMOUNT_HI, 32'd0);
  step_expected = 96'(10000) << 32;
  dut.u_chk.step_pending = step_expected;
  dut.u_chk.step_seen = 1'b0;
  dut.u_chk.step_watch = 1'b1;
  wr(A_OP_CTRL, 32'd1);
  wait (step_expected == '0);
  while (fm.channel[0].suspended) @(posedge clk_sys);
  fresh_check("after the step");
  wait_sys(300);
  fresh_event(0, ++seq, 32'h3);
  fresh_check("first event after the step");
  fresh_gap(0, 1080, ++seq, 32'h4);
  fresh_check("second event after the step");
  rd(A_OP_STATUS, data);
  check(data[OP_APPLIED], $sformatf("step applied, OP_STATUS %h", data));
  out_model_check("after the step");
  fresh_log_check("step");

  // channel 1 at 3,000 ns with limits 100 ns away, a manual failover inside an interval
  fresh_event(1, 8'h20, 32'h20);
  fresh_gap(1, 1080, 8'h21, 32'h21);
  fresh_check("channel 1 before the switch");
  fm.channel[1].extra_tolerance_ns = 40;
  fork
    fresh_gap(1, 1080, 8'h22, 32'h22);
    begin
      wait_sys(400);
      agent.unlock();
      wr(A_CTRL, 32'h1 << CTRL_SWITCH_SECONDARY);
    end
  join
  check(tb_status[0] === 1'b1, "output on the secondary");
  fresh_check("interval with the switch");
  fm.channel[1].extra_tolerance_ns = 40;
  fresh_gap(1, 1080, 8'h23, 32'h23);
  fresh_check("interval after the switch");
  out_model_check("on the secondary", 40.0);
  fresh_log_check("switch");
endtask

// clk_sys reset and clk_ref reset, each alone in mid-traffic, with an event and an access in the
// first cycle after each
task automatic test_fresh_resets();
  fresh_cfg_t cfg[FRESH_CHANNELS];
  logic [31:0] data;
  bit error;
  bit ready_first;
  int waits;
  bit traffic;
  fresh_setup();
  for (int c = 0; c < 4; c++) cfg[c] = fresh_cfg(1000, 6000, 1'b1, 4);
  fresh_commit(cfg, 8'h0F);
  traffic = 1'b1;
  fork
    for (int k = 0; k < 4; k++) begin
      automatic int c = k;
      fork
        begin
          logic [7:0] seq;
          seq = 8'(16 * c);
          while (traffic) begin
            fresh_event(c, seq++, 32'(seq));
            wait_sys(900 + 50 * c);
          end
        end
      join_none
    end
  join_none
  repeat (4) begin
    wait_sys(1500);
    fresh_check("traffic before the clk_sys reset");
  end

  // clk_sys reset in mid-traffic: every channel returns to reset and the reset set disables them
  @(negedge clk_sys);
  rst_sys_n = 1'b0;
  model.sys_reset_event();
  slot_disturbed = 1'b1;
  fresh_watch = 1'b0;
  fm.reset();
  #100;
  @(negedge clk_sys);
  rst_sys_n = 1'b1;
  // the logic leaves reset at the second edge: an event seen in the first cycle after it
  fork
    begin
      @(posedge clk_sys);
      fresh_evt_tgl[5] <= ~fresh_evt_tgl[5];
    end
    first_cycle_access(A_FRESH_STATUS, data, error, ready_first, 3, waits);
  join
  check(!error && data == 32'h0, $sformatf("FRESH_STATUS %h in the first cycle after the clk_sys reset", data));
  wait (tb_valid === 1'b1);
  wait_sys(20);
  out_anchor();
  fresh_watch = 1'b1;
  fresh_check("after the clk_sys reset");
  cfg[5] = fresh_cfg(1000, 6000, 1'b1, 4);
  fresh_commit(cfg, 8'h2F);
  repeat (4) begin
    wait_sys(1500);
    fresh_check("traffic after the clk_sys reset");
  end

  // clk_ref reset in mid-traffic: the channels run on, tb_valid decides the suspension
  @(negedge clk_sys);
  rst_ref_n = 1'b0;
  model.ref_reset_event();
  #200;
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;
  @(posedge clk_ref);
  fresh_evt_tgl[6] <= ~fresh_evt_tgl[6];
  repeat (4) begin
    wait_sys(1500);
    fresh_check("traffic after the clk_ref reset");
  end
  traffic = 1'b0;
  wait fork;
  fresh_check("end of the traffic");
  rd(A_FRESH_LAST + 12'(4 * 6), data);
  check(data == 32'h0, $sformatf("FRESH_LAST[6] %h of a disabled channel", data));
endtask

// A freshness fault with the failover reaction switches the output
task automatic test_fresh_failover();
  fresh_cfg_t cfg[FRESH_CHANNELS];
  cfg_write_t extra[$];
  longint toggle_edge;
  longint switch_edge;
  fresh_setup();
  cfg[3] = fresh_cfg(3000, 6000, 1'b1, 4);
  extra.push_back(cw(A_FAULT_CFG + 12'(4 * 19), 32'h02B));
  extra.push_back(cw(A_FO_CTRL, 32'd2));
  extra.push_back(cw(A_GRACE, 32'd1));
  wait_tick_phase(200);
  fresh_commit(cfg, 8'h08, extra);
  wait_slots(2);
  fresh_event(3, 8'h1, 32'h1);
  fresh_gap(3, 1500, 8'h2, 32'h2);
  fresh_check("on the primary");
  check(tb_status[0] === 1'b0, "on the primary before the alarm");
  fork
    begin
      wait (tb_status[0] === 1'b1);
      switch_edge = sys_edges;
    end
    fresh_gap(3, 500, 8'h3, 32'h3);
  join
  toggle_edge = fresh_toggle_edge[3];
  $display("freshness failover: on_secondary %0d clk_sys cycles after the edge that sampled the toggle", switch_edge - toggle_edge);
  // 3 cycles until the event is seen and 8 until the alarm, then the 32 of the failover bound
  check(switch_edge - toggle_edge <= 3 + 8 + 32,
        $sformatf("failover %0d cycles after the toggle, bound 43", switch_edge - toggle_edge));
  fresh_check("after the failover");
  fresh_log_check("failover");
endtask

// Self-test: a comparator stuck at "not over", a calm answer stuck at false, or an answer that
// never comes is found by the next round. The compare forces sit in the compare result that real
// evaluations and injections share, and a healthy clk_sys never needs "over" or "calm" there, so
// nothing but the self-test notices them.
`ifdef OPTV_FORCES
typedef enum int {
  ST_FORCE_FAST_OVER,
  ST_FORCE_BAND,
  ST_FORCE_CALM,
  ST_FORCE_DET_READY,
  ST_FORCE_DET_DONE,
  ST_FORCE_XC_READY,
  ST_FORCE_XC_DONE
} st_force_e;

// A missing answer breaks the handshake rules of the self-test, detector and cross-check
// checkers, so they are off while it is forced. Verilator ignores the scope and turns every
// assertion off.
task automatic selftest_force_apply(input st_force_e what, input bit on);
  if (on) begin
    if (what >= ST_FORCE_DET_READY)
      $assertoff(0, dut.g_selftest.u_selftest.u_selftest_chk, dut.u_detector, dut.u_xcheck);
    case (what)
      ST_FORCE_FAST_OVER: force dut.u_detector.u_fast.over = 1'b0;
      ST_FORCE_BAND: force dut.u_xcheck.over_band = 1'b0;
      ST_FORCE_CALM: force dut.st_det_under = 1'b0;
      ST_FORCE_DET_READY: force dut.st_det_ready = 1'b0;
      ST_FORCE_DET_DONE: force dut.st_det_done = 1'b0;
      ST_FORCE_XC_READY: force dut.st_xc_ready = 1'b0;
      default: force dut.st_xc_done = 1'b0;
    endcase
  end else begin
    case (what)
      ST_FORCE_FAST_OVER: release dut.u_detector.u_fast.over;
      ST_FORCE_BAND: release dut.u_xcheck.over_band;
      ST_FORCE_CALM: release dut.st_det_under;
      ST_FORCE_DET_READY: release dut.st_det_ready;
      ST_FORCE_DET_DONE: release dut.st_det_done;
      ST_FORCE_XC_READY: release dut.st_xc_ready;
      default: release dut.st_xc_done;
    endcase
    // a released flop output keeps the forced value until its next edge
    wait_ticks(4);
    if (what >= ST_FORCE_DET_READY)
      $asserton(0, dut.g_selftest.u_selftest.u_selftest_chk, dut.u_detector, dut.u_xcheck);
  end
endtask

task automatic selftest_force(input st_force_e what);
  logic [31:0] data;
  logic [31:0] status_before;
  logic [31:0] status_flagged;
  longint force_tick;
  longint irq_tick;
  int fault;
  int status_bit;
  int period;
  int offset;
  int bound;
  bit missing;
  fault = what inside {ST_FORCE_BAND, ST_FORCE_XC_READY, ST_FORCE_XC_DONE} ? 15 : 14;
  status_bit = fault + 2;
  missing = what >= ST_FORCE_DET_READY;
  period = 4;
  agent.unlock();
  clear_fault_status();
  drain_log();
  log_read.delete();
  // rounds run and pass before the force
  wait_slots(2 * period);
  rd(A_SELFTEST_STATUS, status_before);
  check(status_before[7:0] != 8'h0 && status_before[15:8] != 8'h0 && status_before[17:16] == 2'b00,
        $sformatf("rounds pass before the force, SELFTEST_STATUS %h", status_before));
  check(irq === 1'b0, "irq low before the force");
  optv_expected_faults = 32'h1 << fault;

  // The fault unit confirms the level at the next edge, so irq rises at most 17 clk_ref cycles
  // after the round's start at position 512
  wait_tick_phase(600);
  force_tick = model.tick;
  selftest_force_apply(what, 1'b1);
  irq_tick = -1;
  while (model.tick < force_tick + longint'(period + 1) * SLOT_TICKS) begin
    @(posedge clk_ref);
    #0.05;
    if (irq === 1'b1) begin
      irq_tick = model.tick;
      break;
    end
  end
  offset = int'(irq_tick % SLOT_TICKS) - 512;
  bound = period * SLOT_TICKS + 17;
  $display("self-test %s: irq %0d clk_ref cycles after the force, %0d after the round's start (bound %0d and 17)",
           what.name(), irq_tick - force_tick, offset, bound);
  check(irq_tick >= 0 && irq_tick - force_tick <= longint'(bound) && offset >= 1 && offset <= 17,
        $sformatf("irq %0d cycles after the force and %0d after the round's start", irq_tick - force_tick,
                  offset));
  if (missing) check(offset == 17, $sformatf("a missing answer flagged at the deadline, offset %0d", offset));
  rd(A_FAULT_LIVE_LO, data);
  check(data[fault], $sformatf("fault %0d live, FAULT_LIVE_LO %h", fault, data));
  rd(A_SELFTEST_STATUS, status_flagged);
  check(status_flagged[status_bit] && !status_flagged[33 - status_bit],
        $sformatf("SELFTEST_STATUS %h with one stuck answer", status_flagged));
  rd(A_FAULT_STATUS_LO, data);
  check(data[fault] && !data[29 - fault] && data[13:3] == 11'h0,
        $sformatf("FAULT_STATUS_LO %h: only the self-test fault", data));
  drain_log();
  check(log_read.size() == 1 && log_read[0].vector == 64'h1 << fault,
        $sformatf("one log entry of fault %0d, %0d entries, first vector %h", fault, log_read.size(),
                  log_read.size() > 0 ? log_read[0].vector : 64'h0));
  check(tb_status[0] === 1'b0, "no failover from the self-test fault");

  // A round without all its answers is not counted, the other unit's rounds go on
  if (missing) begin
    logic [31:0] later;
    wait_slots(period + 1);
    rd(A_SELFTEST_STATUS, later);
    if (fault == 14)
      check(later[7:0] == status_flagged[7:0] && later[15:8] != status_flagged[15:8] && later[16],
            $sformatf("detector rounds stop and cross-check rounds go on, SELFTEST_STATUS %h then %h",
                      status_flagged, later));
    else
      check(later[15:8] == status_flagged[15:8] && later[7:0] != status_flagged[7:0] && later[17],
            $sformatf("cross-check rounds stop and detector rounds go on, SELFTEST_STATUS %h then %h",
                      status_flagged, later));
  end

  // released outside a round, the next round passes and the level falls
  wait_tick_phase(600);
  selftest_force_apply(what, 1'b0);
  wait_slots(period + 1);
  rd(A_FAULT_LIVE_LO, data);
  check(!data[fault], $sformatf("fault %0d low after a passing round, FAULT_LIVE_LO %h", fault, data));
  rd(A_SELFTEST_STATUS, data);
  check(!data[status_bit], $sformatf("SELFTEST_STATUS %h after a passing round", data));
endtask
`endif

// Lockstep: one state bit of a lockstepped unit, main or copy, flipped in mid-traffic between two
// rising edges. The bits are the quiet-slot count of the failover controller and the error pin
// counter of the fault core, whose flips the unit checkers allow.
`ifdef OPTV_LOCKSTEP_NAMES
`define LOCKSTEP_FO_MAIN dut.u_failover.u_ctrl.state_q.quiet[0]
`define LOCKSTEP_FO_COPY dut.u_failover.g_lockstep.u_lockstep_sys.u_copy.state_q.quiet[0]
`define LOCKSTEP_FO_LEVEL dut.ls_failover_mismatch
`define LOCKSTEP_FC_MAIN dut.u_fault.u_core.state_q.err_count[0]
`define LOCKSTEP_FC_COPY dut.u_fault.g_lockstep.u_lockstep_ref.u_copy.state_q.err_count[0]
`define LOCKSTEP_FC_LEVEL dut.ls_fault_mismatch
`endif

`ifdef OPTV_LOCKSTEP_NAMES
task automatic lockstep_flip(input bit fault_core, input bit in_copy);
  logic [31:0] data;
  longint flip_edge;
  longint level_edge;
  int fault;
  bit traffic;
  fault = fault_core ? 25 : 24;
  optv_expected_faults = 32'h1 << fault;
  agent.unlock();
  clear_fault_status();
  // fault_in[3] (fault 35) confirms with irq, so the fault core logs while the bit flips
  begin
    cfg_write_t writes[$];
    bit error;
    longint done_tick;
    writes.push_back(cw(A_FAULT_CFG + 12'(4 * 35), 32'h00B));
    // fault 25 disabled with no reaction: safe_state and the frozen pin come without the fault core
    if (fault_core) begin
      writes.push_back(cw(A_FAULT_CFG + 12'(4 * 25), 32'h004));
      writes.push_back(cw(A_ERR_OUT, 32'h0002_0032));
    end
    commit(writes, error);
    check(!error, "traffic configuration accepted");
    wait_commit_done(2, done_tick);
    wait_slots(1);
  end
  traffic = 1'b1;
  fork
    while (traffic) begin
      @(negedge clk_ref);
      fault_in[3] = ~fault_in[3];
      wait_ticks($urandom_range(3, 12));
    end
  join_none
  wait_slots(1);
  check(safe_state === 1'b0 && nmi === 1'b0, "no safe state and no nmi status_before the flip");
  level_edge = -1;
  if (fault_core) begin
    logic pin_before;
    @(negedge clk_ref);
    flip_edge = ref_edges_since_release;
    if (in_copy) begin
      `LOCKSTEP_FC_COPY = ~`LOCKSTEP_FC_COPY;
    end else begin
      `LOCKSTEP_FC_MAIN = ~`LOCKSTEP_FC_MAIN;
    end
    for (int cycle = 1; cycle <= 6 && level_edge < 0; cycle++) begin
      pin_before = error_out;
      @(posedge clk_ref);
      #0.05;
      if (`LOCKSTEP_FC_LEVEL === 1'b1) begin
        level_edge = ref_edges_since_release;
        check(safe_state === 1'b1, "safe_state rises with the fault 25 level");
        check(error_out === pin_before, "error_out keeps its level in the cycle of the fault 25 level");
      end
    end
    $display("lockstep: fault 25 level %0d clk_ref cycles after the flip (bound 3)", level_edge - flip_edge);
    check(level_edge > 0 && level_edge - flip_edge <= 3,
          $sformatf("fault 25 level %0d clk_ref cycles after the flip", level_edge - flip_edge));
    // error_out stays frozen over several periods, safe_state stays set
    begin
      logic frozen;
      frozen = error_out;
      repeat (200) begin
        @(posedge clk_ref);
        #0.05;
        if (error_out !== frozen || safe_state !== 1'b1) break;
      end
      check(error_out === frozen && safe_state === 1'b1, "error_out frozen and safe_state held after fault 25");
    end
  end else begin
    @(negedge clk_sys);
    flip_edge = sys_edges;
    if (in_copy) begin
      `LOCKSTEP_FO_COPY = ~`LOCKSTEP_FO_COPY;
    end else begin
      `LOCKSTEP_FO_MAIN = ~`LOCKSTEP_FO_MAIN;
    end
    for (int cycle = 1; cycle <= 6 && level_edge < 0; cycle++) begin
      @(posedge clk_sys);
      #0.05;
      if (`LOCKSTEP_FO_LEVEL === 1'b1) level_edge = sys_edges;
    end
    $display("lockstep: fault 24 level %0d clk_sys cycles after the flip (bound 3)", level_edge - flip_edge);
    check(level_edge > 0 && level_edge - flip_edge <= 3,
          $sformatf("fault 24 level %0d clk_sys cycles after the flip", level_edge - flip_edge));
    wait_ticks(8);
    check(nmi === 1'b1, "fault 24 raises nmi with the reset configuration");
  end
  traffic = 1'b0;
  wait_ticks(13);
  @(negedge clk_ref);
  fault_in[3] = 1'b0;
  // sticky: no write clears it
  wait_slots(1);
  clear_fault_status();
  wait_ticks(8);
  rd(A_FAULT_LIVE_LO, data);
  if (fault == 25) begin
    check(data[fault], $sformatf("fault %0d level sticky, FAULT_LIVE_LO %h", fault, data));
    check(data[25:24] == 2'(1 << (fault - 24)), $sformatf("only fault %0d, FAULT_LIVE_LO %h", fault, data));
  end else begin
    // A sys-side fault reaches clk_ref as one pulse per event, so its stickiness shows in clk_sys
    check(`LOCKSTEP_FO_LEVEL === 1'b1, "fault 24 level sticky in clk_sys");
    check(!data[25], $sformatf("no fault 25 with fault 24, FAULT_LIVE_LO %h", data));
  end
endtask
`endif

// The fault levels of the self-test and lockstep stay low in every test that does not expect them
bit optv_level_reported = 1'b0;

function automatic void optv_level_check(logic [31:0] levels);
  if (optv_level_reported || (levels & ~optv_expected_faults) == 32'h0) return;
  optv_level_reported = 1'b1;
  check(1'b0, $sformatf("unexpected fault level of the self-test or lockstep, faults %h", levels));
endfunction

always @(posedge clk_ref)
  if (rst_ref_n === 1'b1)
    optv_level_check({6'h0, dut.ls_fault_mismatch === 1'b1, 9'h0, dut.st_fault_xc === 1'b1,
                      dut.st_fault_det === 1'b1, 14'h0});

always @(posedge clk_sys)
  if (rst_sys_n === 1'b1) optv_level_check({7'h0, dut.ls_failover_mismatch === 1'b1, 24'h0});

task automatic optv_final_check();
  logic [31:0] status;
  logic [31:0] selftest;
  logic [31:0] unexpected;
  bit error;
  if (rst_ref_n !== 1'b1 || model.ref_lost || model.ref_in_reset) return;
  agent.access(A_FAULT_STATUS_LO, 1'b0, 32'h0, status, error);
  if (error) return;
  agent.access(A_SELFTEST_STATUS, 1'b0, 32'h0, selftest, error);
  unexpected = (status & 32'h0300_C000) & ~optv_expected_faults;
  check(unexpected == 32'h0, $sformatf("faults of the self-test or lockstep in FAULT_STATUS_LO %h", status));
  if (!error && optv_expected_faults[15:14] == 2'b00)
    check(selftest[17:16] == 2'b00, $sformatf("failed self-test round, SELFTEST_STATUS %h", selftest));
endtask

// A read that the scoreboard does not see, for words on which the transaction model and the
// specification part ways
task automatic raw_rd(input logic [11:0] address, output logic [31:0] data, output bit error);
  apb_txn t;
  t = new();
  t.address = address;
  t.write = 1'b0;
  t.strobe = 4'h0;
  t.prot = 3'b001;
  agent.driver.run(t);
  data = t.rdata;
  error = t.error;
endtask

// Minimal build: the words of the absent units are not stored, their registers and faults stay zero
task automatic test_opt_minimal();
  logic [31:0] data;
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  logic [11:0] words[$];
  check(!EN_FRESH && !EN_SELFTEST && !EN_LOCKSTEP, "built without the optional units");
  rd(A_BUILD, data);
  check(data[18:16] == 3'b000, $sformatf("BUILD %h without unit bits", data));
  words.push_back(A_SELFTEST_CTRL);
  for (int c = 0; c < FRESH_CHANNELS; c++)
    for (int w = 0; w < 3; w++) words.push_back(A_FRESH + 12'(12 * c + 4 * w));
  // reset values
  foreach (words[i]) begin
    for (int set = 0; set < 3; set++) begin
      raw_rd(words[i] + 12'(set * 'h300), data, error);
      check(!error && data == 32'h0, $sformatf("word 0x%03h reads %h (error %0d) after reset", words[i] + 12'(set * 'h300), data, error));
    end
  end
  // writes complete without an error and are not stored, and neither rule is checked at the commit
  agent.unlock();
  wait_tick_phase(100);
  foreach (words[i]) writes.push_back(cw(words[i], 32'hFFFF_FFFF));
  writes.push_back(cw(A_FRESH, 32'd500));
  writes.push_back(cw(A_FRESH + 12'd4, 32'd100));
  writes.push_back(cw(A_FRESH + 12'd8, 32'h0000_0007));
  writes.push_back(cw(A_SELFTEST_CTRL, 32'h0001_0000));
  agent.unlock();
  foreach (writes[i]) begin
    agent.write_err(writes[i].address, writes[i].value, error);
    check(!error, $sformatf("write of word 0x%03h completes without an error", writes[i].address));
  end
  agent.write_err(A_CTRL, 32'h1, error);
  check(!error, "commit accepted with an invalid freshness channel and a zero self-test period");
  agent.unlock();
  wait_commit_done(2, done_tick);
  wait_slots(1);
  foreach (words[i]) begin
    for (int set = 0; set < 3; set++) begin
      raw_rd(words[i] + 12'(set * 'h300), data, error);
      check(!error && data == 32'h0, $sformatf("word 0x%03h reads %h (error %0d) after writes and a commit", words[i] + 12'(set * 'h300), data, error));
    end
  end
  clear_fault_status();
  // events, heartbeats and traffic leave the unit registers and faults 14 to 25 at zero
  for (int i = 0; i < 40; i++) begin
    wait_sys(30);
    fresh_evt_seq = {$urandom(), $urandom()};
    fresh_evt_crc[31:0] = 32'h0;
    wait_sys(4);
    fresh_evt_tgl <= fresh_evt_tgl ^ 8'($urandom());
    wr(A_HEARTBEAT, 32'hFF);
  end
  wait_slots(3);
  raw_rd(A_FRESH_STATUS, data, error);
  check(data == 32'h0, $sformatf("FRESH_STATUS %h", data));
  for (int c = 0; c < FRESH_CHANNELS; c++) begin
    raw_rd(A_FRESH_LAST + 12'(4 * c), data, error);
    check(data == 32'h0, $sformatf("FRESH_LAST[%0d] %h", c, data));
  end
  raw_rd(A_SELFTEST_STATUS, data, error);
  check(data == 32'h0, $sformatf("SELFTEST_STATUS %h", data));
  raw_rd(A_FAULT_STATUS_LO, data, error);
  check(data[25:14] == 12'h0, $sformatf("no fault of an absent unit, FAULT_STATUS_LO %h", data));
  raw_rd(A_FAULT_LIVE_LO, data, error);
  check(data[25:14] == 12'h0, $sformatf("inputs of absent units tied low, FAULT_LIVE_LO %h", data));
endtask

// The commit rule of SELFTEST_CTRL: enabled with a zero period is refused
task automatic test_selftest_rule();
  logic [31:0] data;
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  agent.unlock();
  wr(A_SYS_FAULT, 32'hFF);
  writes.push_back(cw(A_SELFTEST_CTRL, 32'h0001_0000));
  commit(writes, error);
  check(error, "SELFTEST_CTRL enabled with period 0 refused");
  rd(A_STATUS, data);
  check(data[3:0] == 4'(CS_BAD_THRESH), $sformatf("commit_status %0d, expected CS_BAD_THRESH", data[3:0]));
  rd(A_SYS_FAULT, data);
  check(data[SF_COMMIT_REFUSED], "SYS_FAULT commit refused");
  writes.delete();
  writes.push_back(cw(A_SELFTEST_CTRL, 32'h0000_0000));
  commit(writes, error);
  check(!error, "SELFTEST_CTRL disabled with period 0 accepted");
  wait_commit_done(2, done_tick);
  writes.delete();
  writes.push_back(cw(A_SELFTEST_CTRL, 32'h0001_0001));
  commit(writes, error);
  check(!error, "SELFTEST_CTRL enabled with period 1 accepted");
  wait_commit_done(2, done_tick);
  wait_slots(3);
  rd(A_SELFTEST_STATUS, data);
  check(data[7:0] >= 8'd2 && data[15:8] >= 8'd2 && data[17:16] == 2'b00,
        $sformatf("rounds in every slot with period 1, SELFTEST_STATUS %h", data));
endtask

// Test dispatch of this file
task automatic run_optv_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "fresh_limits": test_fresh_limits();
    "fresh_heartbeat": test_fresh_heartbeat();
    "fresh_random": test_fresh_random();
    "fresh_reconfig": test_fresh_reconfig();
    "fresh_timebase": test_fresh_timebase();
    "fresh_resets": test_fresh_resets();
    "fresh_failover": test_fresh_failover();
    "fresh_late_loosen": test_fresh_late_loosen();
    "opt_minimal": test_opt_minimal();
    "selftest_rule": test_selftest_rule();
    "cov_held": test_cov_held();
    "cov_bus": test_cov_bus();
    "cov_op_resets": test_cov_op_resets();
    "cov_states": test_cov_states();
    "cov_decay": test_cov_decay();
    "cov_checks": test_cov_checks();
    "ref_timeout": test_ref_timeout();
    "ref_timeout_zero": test_ref_timeout_zero();
    "lost_flag_clear": test_lost_flag_clear();
    "lost_clear_stall": test_lost_clear_stall();
`ifdef OPTV_FORCES
    "selftest_stuck_det": selftest_force(ST_FORCE_FAST_OVER);
    "selftest_stuck_xc": selftest_force(ST_FORCE_BAND);
    "selftest_calm": selftest_force(ST_FORCE_CALM);
    "selftest_answer_det": begin
      selftest_force(ST_FORCE_DET_READY);
      selftest_force(ST_FORCE_DET_DONE);
    end
    "selftest_answer_xc": begin
      selftest_force(ST_FORCE_XC_READY);
      selftest_force(ST_FORCE_XC_DONE);
    end
`endif
`ifdef OPTV_LOCKSTEP_NAMES
    "lockstep_fo_main": lockstep_flip(1'b0, 1'b0);
    "lockstep_fo_copy": lockstep_flip(1'b0, 1'b1);
    "lockstep_fault_main": lockstep_flip(1'b1, 1'b0);
    "lockstep_fault_copy": lockstep_flip(1'b1, 1'b1);
`endif
    default: known = 1'b0;
  endcase
endtask

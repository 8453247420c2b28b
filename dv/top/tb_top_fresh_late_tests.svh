// Top-level test of a late interval whose FRESH_MAX is loosened after its deadline

// Heartbeat writes keep every channel's intervals this short between the tested ones
localparam int LATE_FILL_CYCLES = 300;
// clk_sys observes the boundary tick in the cycle that starts at the third clk_sys edge after the
// clk_ref edge, and the loaded set is first seen in the next cycle. With N edges before the clk_ref
// edge, a deadline in cycle N + 3 is late under one reading and not under the other.
localparam int LATE_LOAD_OBSERVE = 3;
localparam int LATE_LOAD_SEEN = 4;
// closing events keep this far from the loosened deadline, so the model is sure of their verdict
localparam int LATE_CLOSE_CLEAR = 25;
// a log entry's time, the secondary at the confirming tick, against the late limit
localparam longint LATE_LOG_EARLY_NS = 20;
localparam longint LATE_LOG_LATE_NS = 300;

// The clk_ref edge of the boundary that loads the loosened set, in clk_sys edges before it
longint late_boundary_tick = -1;
longint late_boundary_edges;
bit     late_boundary_seen;
bit     late_boundary_close;
// late limits of the intervals whose alarm may or may not rise, per channel
longint late_open_deadline_ns[FRESH_CHANNELS][$];
int     late_events;

always @(posedge clk_ref) begin
  realtime at;
  real     period;
  at = $realtime;
  #0.001;
  if (late_boundary_tick >= 0 && !late_boundary_seen && ref_logic_running && model.tick == late_boundary_tick) begin
    period = u_osc_sys.current_period_ns();
    late_boundary_edges = sys_edges;
    // a clk_sys edge within 50 ps of the clk_ref edge leaves N open
    late_boundary_close = at - sys_edge_time < 0.05 || sys_edge_time + period - at < 0.05;
    late_boundary_seen = 1'b1;
  end
end

// First cycle in which an interval opened in cycle open_edge is above max_ns
function automatic longint late_deadline(longint open_edge, longint max_ns);
  longint edge_now;
  edge_now = open_edge + max_ns * 9 / 25 - 2;
  while (out_ns(edge_now) - out_ns(open_edge) <= max_ns) edge_now++;
  return edge_now;
endfunction

// The latest opening cycle whose deadline is not after the given cycle
function automatic longint late_open_for(longint deadline, longint max_ns);
  longint open_edge;
  open_edge = deadline - max_ns * 9 / 25;
  while (late_deadline(open_edge, max_ns) > deadline) open_edge--;
  while (late_deadline(open_edge + 1, max_ns) <= deadline) open_edge++;
  return open_edge;
endfunction

// Predicted count of clk_sys edges before the clk_ref edge of a tick ahead
function automatic longint late_edges_before(longint tick);
  real at;
  at = crystal_edge_time + real'(tick - model.tick) * u_osc_ref.current_period_ns();
  return sys_edges + longint'($floor((at - sys_edge_time) / u_osc_sys.current_period_ns()));
endfunction

// HEARTBEAT write seen in the given cycle, or as soon as the bus allows; returns the cycle
task automatic late_heartbeat(input logic [7:0] channels, input longint target, output longint seen);
  logic [31:0] rdata;
  bit error;
  do begin
    @(posedge clk_sys);
    #0.05;
  end while (sys_edges < target - 2);
  agent.access(A_HEARTBEAT, 1'b1, 32'(channels), rdata, error, 4'hF, 3'b001, 1'b1);
  check(!error, "HEARTBEAT write accepted");
  seen = sys_edges;
  late_events += $countones(channels);
  foreach (fm.channel[c]) if (channels[c]) fresh_model_event(c, out_ns(seen), 8'h0, 32'h0, 1'b1);
endtask

// Heartbeats to every channel that is not between its tested events, when one is due
task automatic late_fill(input logic [7:0] held, inout longint last_fill);
  longint seen;
  if (sys_edges - last_fill < LATE_FILL_CYCLES || held == 8'hFF) return;
  late_heartbeat(~held, sys_edges + 2, seen);
  last_fill = seen;
endtask

// Every channel on heartbeats with FRESH_MIN zero. In each slot every channel opens an interval
// whose FRESH_MAX deadline falls a drawn number of cycles before or after the slot boundary at
// which a commit loosens FRESH_MAX, and closes it after the load. Every late interval must alarm
// once and every other interval never, whatever the new maximum.
task automatic test_fresh_late_loosen();
  fresh_cfg_t cfg[FRESH_CHANNELS];
  late_loosen_round draw;
  longint max_ns[FRESH_CHANNELS];
  longint open_edge[FRESH_CHANNELS];
  longint deadline[FRESH_CHANNELS];
  logic [7:0] held;
  longint last_fill;
  int rounds;
  int late_by_delay[int];
  int kept;
  int undecided;
  int failed_alarms;
  logic [31:0] data;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
  fresh_setup();
  late_events = 0;
  foreach (cfg[c]) begin
    late_open_deadline_ns[c].delete();
    max_ns[c] = longint'($urandom_range(1500, 3000));
    cfg[c] = fresh_cfg(0, max_ns[c], 1'b0, 1, 1'b1);
    fm.channel[c].load_margin_ns = 3;
  end
  fresh_commit(cfg, 8'hFF);
  late_heartbeat(8'hFF, sys_edges + 2, last_fill);
  draw = new();
  kept = 0;
  undecided = 0;
  failed_alarms = 0;

  for (int round = 0; round < rounds; round++) begin
    bit error;
    longint boundary;
    longint edges_before;
    longint edges;
    logic [7:0] expected;
    logic [7:0] care;
    logic [7:0] undecided_now;
    longint max_before[FRESH_CHANNELS];
    int open_first;
    int open_last;
    cfg_write_t writes[$];
    longint close_edge[FRESH_CHANNELS];

    // draw the slot and commit the looser maxima
    draw.draw_kinds();
    check(draw.randomize(), "late-loosen slot randomized");
    late_fill(8'h00, last_fill);
    foreach (cfg[c]) begin
      cfg[c].max_ns = 32'(max_ns[c] + longint'(draw.loosen_ns[c]));
      writes.push_back(cw(A_FRESH + 12'(12 * c + 4), cfg[c].max_ns));
    end
    commit(writes, error);
    check(!error && model.commit_pending, "looser FRESH_MAX committed");
    boundary = model.commit_boundary;
    late_boundary_tick = boundary;
    late_boundary_seen = 1'b0;
    edges_before = late_edges_before(boundary);

    // opening events, each placed so that its deadline lands the drawn delay before the load
    held = 8'h00;
    foreach (open_edge[c]) open_edge[c] = late_open_for(edges_before + LATE_LOAD_SEEN - draw.delay[c], max_ns[c]);
    while (held != 8'hFF) begin
      longint next_open;
      logic [7:0] channels;
      longint seen;
      next_open = -1;
      foreach (open_edge[c]) if (!held[c] && (next_open < 0 || open_edge[c] < next_open)) next_open = open_edge[c];
      if (next_open - sys_edges > 12) begin
        late_fill(held, last_fill);
        @(posedge clk_sys);
        continue;
      end
      channels = 8'h00;
      foreach (open_edge[c]) if (!held[c] && open_edge[c] == next_open) channels[c] = 1'b1;
      late_heartbeat(channels, next_open, seen);
      foreach (open_edge[c]) begin
        if (!channels[c]) continue;
        open_edge[c] = seen;
        deadline[c] = late_deadline(seen, max_ns[c]);
      end
      held |= channels;
    end

    // the load, and the model's verdict on each channel from the actual cycles
    wait (late_boundary_seen);
    edges = late_boundary_edges;
    while (sys_edges < edges + LATE_LOAD_SEEN + 1) @(posedge clk_sys);
    #0.05;
    // a clk_sys edge next to the clk_ref edge moves the load by a cycle either way
    open_first = late_boundary_close ? 0 : LATE_LOAD_SEEN - LATE_LOAD_OBSERVE;
    open_last = late_boundary_close ? 2 : LATE_LOAD_SEEN - LATE_LOAD_OBSERVE;
    fresh_advance(out_ns(edges + LATE_LOAD_SEEN - open_last - 1));
    expected = 8'h00;
    care = 8'hFF;
    undecided_now = 8'h00;
    foreach (fm.channel[c]) begin
      int delay;
      delay = int'(edges + LATE_LOAD_SEEN - deadline[c]);
      expected[c] = fm.channel[c].alarm;
      if (delay >= open_first && delay <= open_last) begin
        // late under one reading of the load cycle: the alarm may rise, once
        care[c] = 1'b0;
        fm.channel[c].open = 1'b1;
        fresh_rises_extra[c]++;
        late_open_deadline_ns[c].push_back(out_ns(deadline[c]));
        undecided_now[c] = 1'b1;
        undecided++;
      end else if (delay > 0) begin
        late_by_delay[delay > 6 ? (delay > 60 ? 61 : 7) : delay]++;
      end else begin
        kept++;
      end
      fm.channel[c].load(cfg[c], out_ns(edges + LATE_LOAD_SEEN));
      max_before[c] = max_ns[c];
      max_ns[c] = longint'(cfg[c].max_ns);
    end

    // FRESH_STATUS once every certain late alarm has had its 7 cycles
    while (sys_edges < edges + 10) @(posedge clk_sys);
    #0.05;
    agent.access(A_FRESH_STATUS, 1'b0, 32'h0, data, error, 4'hF, 3'b001, 1'b1);
    for (int c = 0; c < FRESH_CHANNELS; c++) begin
      if (!care[c] || data[c] == expected[c]) continue;
      if (expected[c]) failed_alarms++;
      check(1'b0, $sformatf({"slot %0d: channel %0d alarm %0d in FRESH_STATUS %h, expected %0d. FRESH_MAX %0d ns, ",
                             "late in cycle %0d, FRESH_MAX %0d ns in force from cycle %0d (boundary tick %0d)"},
                            round, c, data[c], data, expected[c], max_before[c], deadline[c], cfg[c].max_ns,
                            edges + LATE_LOAD_SEEN, boundary));
    end

    // closing events after the load, clear of the loosened deadline
    foreach (close_edge[c]) begin
      longint earliest;
      longint loosened;
      earliest = ((deadline[c] > edges + LATE_LOAD_SEEN) ? deadline[c] : edges + LATE_LOAD_SEEN) + 12;
      close_edge[c] = earliest + longint'(draw.close_after[c]);
      loosened = late_deadline(open_edge[c], max_ns[c]);
      // an undecided alarm must end at its closing event, or its log entry could not be told apart
      if (undecided_now[c] && close_edge[c] > loosened - LATE_CLOSE_CLEAR) close_edge[c] = loosened - LATE_CLOSE_CLEAR;
      if (close_edge[c] > loosened - LATE_CLOSE_CLEAR && close_edge[c] < loosened + LATE_CLOSE_CLEAR)
        close_edge[c] = (loosened - LATE_CLOSE_CLEAR >= earliest) ? loosened - LATE_CLOSE_CLEAR :
            loosened + LATE_CLOSE_CLEAR;
    end
    while (held != 8'h00) begin
      longint next_close;
      logic [7:0] channels;
      longint seen;
      next_close = -1;
      foreach (close_edge[c]) if (held[c] && (next_close < 0 || close_edge[c] < next_close)) next_close = close_edge[c];
      channels = 8'h00;
      foreach (close_edge[c]) if (held[c] && close_edge[c] == next_close) channels[c] = 1'b1;
      late_heartbeat(channels, next_close, seen);
      held &= ~channels;
    end
    last_fill = sys_edges;

    // a late closing event leaves the alarm high until the next passing event
    wait_sys(LATE_FILL_CYCLES / 2);
    late_fill(8'h00, last_fill);
    drain_log();
    if (round % 4 == 3) fresh_check($sformatf("slot %0d", round));
  end

  late_boundary_tick = -1;
  wait_sys(LATE_FILL_CYCLES);
  late_fill(8'h00, last_fill);
  wait_ticks(8);
  drain_log();
  fresh_check("end of the late-loosen slots");
  out_model_check("end of the late-loosen slots");
  foreach (late_by_delay[d]) begin
    string span;
    span = (d == 7) ? "7 to 60" : (d == 61) ? "over 60" : $sformatf("%0d", d);
    $display("late loosen: %0d intervals late %s cycles before the load", late_by_delay[d], span);
  end
  $display("late loosen: %0d events judged, %0d intervals not late at the load, %0d undecided", late_events, kept,
           undecided);
  $display("late loosen: %0d late alarms missing at the read", failed_alarms);
  late_log_match();
  fresh_log_check("late loosen");
endtask

// Every certain rise of a channel's alarm has its own log entry of fault 16 + c soon after the
// late limit, and every entry belongs to a certain or an undecided late interval
task automatic late_log_match();
  foreach (fm.channel[c]) begin
    longint entries[$];
    bit used[$];
    int matched;
    if (fresh_rises_open[c]) begin
      $display("late loosen: channel %0d has an open judgement, its log is not matched", c);
      continue;
    end
    foreach (log_read[i]) if (log_read[i].vector[16+c]) entries.push_back(longint'(log_read[i].time_ns));
    used = '{};
    foreach (entries[i]) used.push_back(1'b0);
    matched = 0;
    foreach (fresh_rise_ns[c][r]) begin
      bit found;
      found = 1'b0;
      foreach (entries[i]) begin
        if (used[i] || found) continue;
        if (entries[i] >= fresh_rise_ns[c][r] - LATE_LOG_EARLY_NS &&
            entries[i] <= fresh_rise_ns[c][r] + LATE_LOG_LATE_NS) begin
          used[i] = 1'b1;
          found = 1'b1;
        end
      end
      if (found) matched++;
      check(found, $sformatf("channel %0d: late limit at %0d ns has no log entry of fault %0d", c,
                             fresh_rise_ns[c][r], 16 + c));
    end
    foreach (entries[i]) begin
      bit found;
      if (used[i]) continue;
      found = 1'b0;
      foreach (late_open_deadline_ns[c][r])
        if (entries[i] >= late_open_deadline_ns[c][r] - LATE_LOG_EARLY_NS &&
            entries[i] <= late_open_deadline_ns[c][r] + LATE_LOG_LATE_NS)
          found = 1'b1;
      check(found, $sformatf("channel %0d: log entry at %0d ns belongs to no late interval", c, entries[i]));
    end
    $display("late loosen: channel %0d, %0d late intervals matched to their log entries, %0d entries", c, matched,
             entries.size());
  end
endtask

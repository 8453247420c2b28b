// Top-level tests of the network input and the vote

localparam logic [31:0] NET_CTRL_OFF = 32'h0014_0000;
localparam logic [31:0] NET_CTRL_ON = 32'h0014_0001;
localparam logic [31:0] NET_CTRL_REARM = 32'h0014_0003;

localparam int NET_STATE_OFF = 0;
localparam int NET_STATE_QUALIFY = 1;
localparam int NET_STATE_ADMITTED = 2;
localparam int NET_STATE_EXCLUDED = 3;

localparam int FAULT_REF_OUTLIER = 26;
localparam int FAULT_NET_OUTLIER = 27;
localparam int FAULT_NET_LOST = 28;

// Deviation sources
localparam int SOURCE_SYS = 0;
localparam int SOURCE_REF = 1;
localparam int SOURCE_NET = 2;

// Select moves while watched
bit     net_watch_select = 1'b0;
int     net_select_rises = 0;
bit     net_select_before = 1'b0;
realtime net_last_edge = 0.0;

always @(posedge clk_sys) begin
  if (net_watch_select && rst_sys_n && tb_status[0] === 1'b1 && !net_select_before) net_select_rises++;
  net_select_before = (tb_status[0] === 1'b1);
end

always @(posedge clk_net) net_last_edge = $realtime;

function automatic string source_name(int source);
  case (source)
    SOURCE_SYS: return "clk_sys";
    SOURCE_REF: return "clk_ref";
    default: return "network";
  endcase
endfunction

task automatic set_deviation(input int source, input real ppm);
  case (source)
    SOURCE_SYS: u_osc_sys.set_ppm(ppm);
    SOURCE_REF: u_osc_ref.set_ppm(ppm);
    default: net_set_ppm(ppm);
  endcase
endtask

task automatic watch_select(input bit on);
  net_select_rises = 0;
  net_select_before = (tb_status[0] === 1'b1);
  net_watch_select = on;
endtask

// A tb_status bit reaching the level, or the time-out. It polls, because a wait on an
// expression of task arguments inside a fork crashes the simulator.
task automatic wait_status(input int bit_index, input bit level, input int slots);
  int boundaries;
  longint last_tick;
  boundaries = 0;
  last_tick = model.tick;
  while (tb_status[bit_index] !== level && boundaries < slots) begin
    @(posedge clk_sys);
    if (model.tick != last_tick) begin
      last_tick = model.tick;
      if (model.tick % SLOT_TICKS == 0) boundaries++;
    end
  end
endtask

// Commit, wait for the load and the end of its one-slot grace period
task automatic net_commit(input cfg_write_t writes[$], input string what, output longint boundary);
  bit error;
  longint done_tick;
  commit(writes, error);
  boundary = model.commit_boundary;
  check(!error, $sformatf("%s: commit accepted", what));
  wait_commit_done(3, done_tick);
endtask

task automatic wait_net_state(input int state, input int slots, input string what);
  logic [31:0] status;
  longint limit;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  forever begin
    rd(A_NET_STATUS, status);
    if (int'(status[1:0]) == state || model.tick > limit) break;
    wait_ticks(64);
  end
  check(int'(status[1:0]) == state, $sformatf("%s: NET_STATUS %h, state %0d expected within %0d slots", what,
                                              status, state, slots));
endtask

// Waits for a live fault level, returns the ticks waited or -1
task automatic wait_live(input int fault, input bit level, input int slots, output longint waited);
  logic [31:0] live;
  longint start;
  longint limit;
  start = model.tick;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  waited = -1;
  forever begin
    rd(A_FAULT_LIVE_LO, live);
    if (live[fault] == level) begin
      waited = model.tick - start;
      break;
    end
    if (model.tick > limit) break;
    wait_ticks(16);
  end
endtask

task automatic wait_any_live(input logic [31:0] faults, input int slots, output longint waited,
                             output logic [31:0] seen);
  longint start;
  longint limit;
  start = model.tick;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  waited = -1;
  forever begin
    rd(A_FAULT_LIVE_LO, seen);
    if ((seen & faults) != 0) begin
      waited = model.tick - start;
      break;
    end
    if (model.tick > limit) break;
    wait_ticks(16);
  end
endtask

// Episodes of faults 3 to 6 and 26 all closed
task automatic wait_episodes_closed(input int slots, input string what);
  logic [31:0] live;
  longint limit;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  forever begin
    rd(A_FAULT_LIVE_LO, live);
    if ((live & 32'h0400_0078) == 0 || model.tick > limit) break;
    wait_ticks(64);
  end
  if ((live & 32'h0400_0078) != 0) begin
    logic [31:0] net_status;
    rd(A_NET_STATUS, net_status);
    check(1'b0, $sformatf("%s: episodes closed within %0d slots, FAULT_LIVE_LO %h NET_STATUS %h", what, slots, live,
                          net_status));
  end
endtask

// Enable the vote with the given extra words and wait for admission
task automatic net_setup(input cfg_write_t extra[$], input int admit_slots);
  cfg_write_t writes[$];
  longint boundary;
  agent.unlock();
  wait_slots(2);
  wait_tick_phase(200);
  writes.push_back(cw(A_NET_CTRL, NET_CTRL_ON));
  writes.push_back(cw(A_GRACE, 32'd1));
  // servo saturation keeps its log entry but drops its irq
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
  foreach (extra[i]) writes.push_back(extra[i]);
  net_commit(writes, "vote enabled", boundary);
  if (admit_slots > 0) wait_net_state(NET_STATE_ADMITTED, admit_slots, "admission after enabling");
  wait_slots(1);
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();
  dut.u_chk.pri_inc = model.pri_inc();
endtask

// Re-arm an excluded network source, then clear the command again
task automatic net_rearm(input int admit_slots);
  cfg_write_t writes[$];
  longint boundary;
  writes.push_back(cw(A_NET_CTRL, NET_CTRL_REARM));
  net_commit(writes, "re-arm", boundary);
  writes.delete();
  writes.push_back(cw(A_NET_CTRL, NET_CTRL_ON));
  net_commit(writes, "re-arm cleared", boundary);
  wait_net_state(NET_STATE_ADMITTED, admit_slots, "admission after the re-arm");
endtask

task automatic read_ns(input logic [11:0] address, output int value);
  logic [31:0] data;
  rd(address, data);
  value = int'(signed'(data));
endtask

function automatic int fast_window_slots();
  return 1 << (int'(model.active[cfg_index(A_DET_WIN)][4:0]) - 10);
endfunction

function automatic int slow_window_slots();
  return 1 << (int'(model.active[cfg_index(A_DET_WIN)][12:8]) - 10);
endfunction

// One deviation of one source, from a random slot position to its blame and back to nominal.
// clk_sys must be blamed on the primary (faults 3 to 6, failover), clk_ref on the reference
// (fault 26, select never moves) and the network on itself (fault 27, exclusion).
task automatic blame_case(input int source, input real ppm, input int timeout_slots, input int hold_slots,
                          input bit requirement_windows);
  logic [31:0] blames_before;
  logic [31:0] net_before;
  logic [31:0] blames_after;
  logic [31:0] net_after;
  logic [31:0] status;
  logic [31:0] seen;
  logic [31:0] expected_faults;
  longint waited;
  int onset;
  int latency;
  string label;
  label = $sformatf("%s %.0f ppm", source_name(source), ppm);
  rd(A_VOTE_BLAMES, blames_before);
  rd(A_VOTE_NET, net_before);
  clear_fault_status();
  wait_ticks(20);
  check(!irq, $sformatf("%s: irq low before the onset", label));
  onset = $urandom_range(0, SLOT_TICKS - 1);
  wait_tick_phase(onset);
  watch_select(source != SOURCE_SYS);
  set_deviation(source, ppm);
  case (source)
    SOURCE_SYS: expected_faults = 32'h0000_0078;
    SOURCE_REF: expected_faults = 32'h1 << FAULT_REF_OUTLIER;
    default: expected_faults = 32'h1 << FAULT_NET_OUTLIER;
  endcase

  if (source == SOURCE_SYS) begin
    measure_failover(timeout_slots, latency);
    $display("TARGET failover_cycles %0d limit 32 (%s, primary blamed)", latency, label);
    check(latency >= 0 && latency <= 32, $sformatf("%s: failover %0d cycles after irq", label, latency));
    waited = model.tick;
  end
  wait_any_live(expected_faults, timeout_slots, waited, seen);
  $display("blame: %s at slot position %0d, %s blamed after %.2f slots (%.1f us)", label, onset,
           source == SOURCE_SYS ? "primary" : (source == SOURCE_REF ? "reference" : "network"),
           real'(waited) / SLOT_TICKS, real'(waited) * REF_PERIOD_NS / 1000.0);
  if (requirement_windows)
    $display("TARGET blame_us %.1f limit %0d (%s)", real'(waited) * REF_PERIOD_NS / 1000.0,
             (ppm > 1000.0 || ppm < -1000.0) ? 164 : 2621, label);
  check(waited >= 0, $sformatf("%s: blamed within %0d slots", label, timeout_slots));
  wait_slots(hold_slots);
  rd(A_FAULT_STATUS_LO, status);
  rd(A_NET_STATUS, seen);
  case (source)
    SOURCE_SYS: begin
      check(status[6:3] != 0 && !status[FAULT_REF_OUTLIER] && !status[FAULT_NET_OUTLIER],
            $sformatf("%s: primary blamed only, FAULT_STATUS_LO %h", label, status));
      check(tb_status[0], $sformatf("%s: output on the secondary", label));
    end
    SOURCE_REF: begin
      check(status[6:3] == 0 && status[FAULT_REF_OUTLIER] && !status[FAULT_NET_OUTLIER],
            $sformatf("%s: reference blamed only, FAULT_STATUS_LO %h", label, status));
      check(seen[5], $sformatf("%s: secondary distrusted, NET_STATUS %h", label, seen));
    end
    default: begin
      check(status[6:3] == 0 && !status[FAULT_REF_OUTLIER] && status[FAULT_NET_OUTLIER],
            $sformatf("%s: network blamed only, FAULT_STATUS_LO %h", label, status));
      check(seen[1:0] == 2'(NET_STATE_EXCLUDED), $sformatf("%s: network excluded, NET_STATUS %h", label, seen));
    end
  endcase
  check(!status[FAULT_NET_LOST], $sformatf("%s: no fault 28, FAULT_STATUS_LO %h", label, status));

  set_deviation(source, 0.0);
  if (source == SOURCE_SYS) begin
    wait_status(0, 1'b0, 3 * slow_window_slots() + 40);
    check(!tb_status[0], $sformatf("%s: failed back after the recovery", label));
  end
  wait_episodes_closed(3 * slow_window_slots() + 12, label);
  rd(A_FAULT_STATUS_LO, status);
  if (source != SOURCE_SYS)
    check(status[6:3] == 0, $sformatf("%s: no primary-reference fault over the episode, FAULT_STATUS_LO %h", label,
                                      status));
  check(net_select_rises == 0, $sformatf("%s: select moved %0d times", label, net_select_rises));
  watch_select(1'b0);
  rd(A_VOTE_BLAMES, blames_after);
  rd(A_VOTE_NET, net_after);
  case (source)
    SOURCE_SYS:
    check(blames_after[15:0] > blames_before[15:0] && blames_after[31:16] == blames_before[31:16],
          $sformatf("%s: VOTE_BLAMES %h before, %h after", label, blames_before, blames_after));
    SOURCE_REF:
    check(blames_after[15:0] == blames_before[15:0] && blames_after[31:16] > blames_before[31:16],
          $sformatf("%s: VOTE_BLAMES %h before, %h after", label, blames_before, blames_after));
    default: begin
      check(blames_after == blames_before, $sformatf("%s: VOTE_BLAMES %h before, %h after", label, blames_before,
                                                     blames_after));
      check(net_after[15:0] == net_before[15:0] + 16'd1,
            $sformatf("%s: one network blame, VOTE_NET %h before, %h after", label, net_before, net_after));
      net_rearm(slow_window_slots() + 4);
    end
  endcase
  check(net_after[31:16] == net_before[31:16], $sformatf("%s: no network loss, VOTE_NET %h before, %h after", label,
                                                         net_before, net_after));
  if (source != SOURCE_NET) wait_net_state(NET_STATE_ADMITTED, 2, $sformatf("%s: still admitted", label));
endtask

// Windows of 4 slots: 0.5% of each source and each sign
task automatic test_net_blame_fast();
  cfg_write_t extra[$];
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  extra.push_back(cw(A_FO_CTRL, 32'd2));
  net_setup(extra, 8);
  for (int s = 0; s < 3; s++) begin
    int source;
    source = (s == 0) ? SOURCE_REF : (s == 1 ? SOURCE_NET : SOURCE_SYS);
    blame_case(source, 5000.0, 10, 1, 1'b1);
    blame_case(source, -5000.0, 10, 1, 1'b1);
  end
endtask

// 300 ppm of each source and each sign. The slow window is cut to 8 slots and its thresholds
// scaled with it, so the figures are not those of the requirement's windows.
function automatic void slow_config(ref cfg_write_t extra[$]);
  extra.push_back(cw(A_DET_WIN, 32'h0D0C));
  extra.push_back(cw(A_DET_SLOW_THR, 32'h0008_0010));
  extra.push_back(cw(A_NET_SLOW_THR, 32'h0014_0028));
endfunction

task automatic test_net_blame_slow();
  cfg_write_t extra[$];
  slow_config(extra);
  extra.push_back(cw(A_FO_CTRL, 32'd2));
  net_setup(extra, 14);
  for (int s = 0; s < 3; s++) begin
    int source;
    source = (s == 0) ? SOURCE_REF : (s == 1 ? SOURCE_NET : SOURCE_SYS);
    blame_case(source, 300.0, 24, 1, 1'b0);
    blame_case(source, -300.0, 24, 1, 1'b0);
  end
endtask

// A leak just under the slot deviation of a 0.5% fault keeps both phase sums below their ON
// thresholds, so the episodes end a few slots after the recovery instead of hundreds
function automatic void leak_config(ref cfg_write_t extra[$]);
  extra.push_back(cw(A_DET_PHASE_LEAK, 32'h2000));
  extra.push_back(cw(A_NET_PHASE_LEAK, 32'h5A00));
endfunction

// The vote at rest: no episode open or pending, no NR or PN check confirmed and faults 3 to 6 and
// 26 low, in two reads a slot apart. A single read can fall between a band episode that closed
// and a detector episode of the same deviation that has not risen yet.
task automatic wait_vote_calm(input int slots, input string what);
  logic [31:0] live;
  logic [31:0] status;
  longint limit;
  int calm_reads;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  calm_reads = 0;
  while (calm_reads < 2 && model.tick <= limit) begin
    wait_tick_phase(40);
    rd(A_FAULT_LIVE_LO, live);
    rd(A_NET_STATUS, status);
    calm_reads = ((live & 32'h0400_0078) == 0 && status[21:6] == 0) ? calm_reads + 1 : 0;
  end
  check(calm_reads == 2, $sformatf("%s: vote calm within %0d slots, FAULT_LIVE_LO %h NET_STATUS %h", what, slots,
                                   live, status));
endtask

task automatic read_xc_offset(output longint offset);
  logic [31:0] low;
  logic [31:0] high;
  rd(A_XC_OFFSET_LO, low);
  rd(A_XC_OFFSET_HI, high);
  offset = longint'({high, low});
endtask

// With the servo off a cross-check offset stays where a case left it. The servo is turned on
// with a band wide enough for that offset until the offset has been under 2 ns for four slots,
// then the case's band and the servo off go back in.
task automatic recentre_cross_check(input logic [31:0] band, input string what);
  cfg_write_t writes[$];
  longint boundary;
  longint offset;
  int settled;
  read_xc_offset(offset);
  if (offset > -longint'(2) * 65536 && offset < longint'(2) * 65536) return;
  $display("band: %s, cross-check offset %.3f ns, recentred by the servo", what, real'(offset) / 65536.0);
  writes.push_back(cw(A_XC_BAND, 32'h03E8_0000));
  writes.push_back(cw(A_SERVO_KP, reset_word(A_SERVO_KP)));
  writes.push_back(cw(A_SERVO_KI, reset_word(A_SERVO_KI)));
  net_commit(writes, {what, ", servo on"}, boundary);
  settled = 0;
  for (int slot = 0; slot < 120 && settled < 4; slot++) begin
    wait_slots(1);
    wait_tick_phase(40);
    read_xc_offset(offset);
    settled = (offset > -longint'(2) * 65536 && offset < longint'(2) * 65536) ? settled + 1 : 0;
  end
  check(settled == 4, $sformatf("%s: offset %.3f ns after the servo ran", what, real'(offset) / 65536.0));
  writes.delete();
  writes.push_back(cw(A_XC_BAND, band));
  writes.push_back(cw(A_SERVO_KP, 32'h0));
  writes.push_back(cw(A_SERVO_KI, 32'h0));
  net_commit(writes, {what, ", servo off"}, boundary);
endtask

// V-1: a band narrow enough to fire before the detector, with the servo off so the offset grows
// at the full deviation
task automatic test_net_v1_band_ref();
  cfg_write_t extra[$];
  real cases[4] = '{5000.0, -5000.0, 300.0, -300.0};
  longint offset;
  slow_config(extra);
  extra.push_back(cw(A_XC_BAND, 32'h0019_0000));
  extra.push_back(cw(A_SERVO_KP, 32'h0));
  extra.push_back(cw(A_SERVO_KI, 32'h0));
  net_setup(extra, 14);
  foreach (cases[i]) begin
    logic [31:0] status;
    logic [31:0] seen;
    logic [31:0] band_seen;
    longint waited;
    bit band_first;
    string label;
    label = $sformatf("before clk_ref %.0f ppm", cases[i]);
    recentre_cross_check(32'h0019_0000, label);
    read_xc_offset(offset);
    $display("band: cross-check offset %.3f ns before clk_ref %.0f ppm", real'(offset) / 65536.0, cases[i]);
    check(offset > -longint'(8) * 65536 && offset < longint'(8) * 65536, "offset well inside the 25 ns band");
    clear_fault_status();
    wait_ticks(20);
    wait_tick_phase($urandom_range(0, SLOT_TICKS - 1));
    watch_select(1'b1);
    u_osc_ref.set_ppm(cases[i]);
    // the band opens first and waits for the network evaluations
    band_first = 1'b0;
    repeat (24 * SLOT_TICKS / 16) begin
      rd(A_NET_STATUS, band_seen);
      if (band_seen[11]) begin
        band_first = band_seen[10:8] == 3'b000;
        break;
      end
      if (band_seen[10:8] != 0) break;
      wait_ticks(8);
    end
    check(band_first, $sformatf("clk_ref %.0f ppm: band episode open before any detector episode, NET_STATUS %h",
                                cases[i], band_seen));
    // the network values of every evaluation while the band decision is pending
    for (int slot = 0; slot < 16; slot++) begin
      int nr_slow;
      int pn_slow;
      wait_tick_phase(40);
      rd(A_NET_STATUS, seen);
      if (seen[11:8] == 0 || seen[15:12] != 0 || seen[3:0] != 4'h6) break;
      read_ns(A_NET_NR_SLOW, nr_slow);
      read_ns(A_NET_PN_SLOW, pn_slow);
      $display("band: clk_ref %.0f ppm, NET_STATUS %h, NR slow %0d ns, PN slow %0d ns, model %0d and %0d", cases[i],
               seen, nr_slow, pn_slow, net.nr.slow_value, net.pn.slow_value);
    end
    wait_live(FAULT_REF_OUTLIER, 1'b1, 16, waited);
    if (waited < 0) begin
      int nr_slow;
      int pn_slow;
      rd(A_NET_STATUS, seen);
      read_ns(A_NET_NR_SLOW, nr_slow);
      read_ns(A_NET_PN_SLOW, pn_slow);
      $display("band: clk_ref %.0f ppm not blamed on the reference, NET_STATUS %h, NR slow %0d ns, PN slow %0d ns",
               cases[i], seen, nr_slow, pn_slow);
    end
    check(waited >= 0, $sformatf("clk_ref %.0f ppm: reference blamed", cases[i]));
    wait_slots(2);
    rd(A_FAULT_STATUS_LO, status);
    check(status[6:3] == 0 && status[FAULT_REF_OUTLIER],
          $sformatf("clk_ref %.0f ppm: fault 26 and none of 3 to 6, FAULT_STATUS_LO %h", cases[i], status));
    u_osc_ref.set_ppm(0.0);
    wait_vote_calm(3 * slow_window_slots() + 12, "band case");
    rd(A_FAULT_STATUS_LO, status);
    check(status[6:3] == 0 && !status[FAULT_NET_OUTLIER],
          $sformatf("clk_ref %.0f ppm: no primary blame over the episode, FAULT_STATUS_LO %h", cases[i], status));
    check(net_select_rises == 0, $sformatf("clk_ref %.0f ppm: select moved %0d times", cases[i], net_select_rises));
    watch_select(1'b0);
    wait_net_state(NET_STATE_ADMITTED, 2, "still admitted after the band case");
  end
endtask

// V-2: a clk_ref fault while the primary slews at the largest rate, and after a step
task automatic test_net_v2_slew_step();
  cfg_write_t extra[$];
  logic [31:0] status;
  longint waited;
  slow_config(extra);
  extra.push_back(cw(A_SLEW_RATE, 32'd1048));
  net_setup(extra, 14);
  watch_select(1'b1);
  clear_fault_status();
  wr(A_OP_AMOUNT_LO, 32'd10000);
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr(A_OP_CTRL, 32'(OP_KIND_SLEW));
  wait_slots(2);
  rd(A_OP_STATUS, status);
  check(status[OP_BUSY], $sformatf("slew of 10 us running, OP_STATUS %h", status));
  wait_tick_phase($urandom_range(0, SLOT_TICKS - 1));
  u_osc_ref.set_ppm(300.0);
  wait_live(FAULT_REF_OUTLIER, 1'b1, 24, waited);
  check(waited >= 0, "clk_ref +300 ppm during the slew blamed on the reference");
  rd(A_FAULT_STATUS_LO, status);
  check(status[6:3] == 0, $sformatf("no primary blame during the slew, FAULT_STATUS_LO %h", status));
  u_osc_ref.set_ppm(0.0);
  wait_episodes_closed(3 * slow_window_slots() + 12, "slew case");

  wr(A_OP_AMOUNT_LO, 32'd1_000_000);
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr(A_OP_CTRL, 32'(OP_KIND_STEP));
  wait_slots(1);
  clear_fault_status();
  wait_tick_phase($urandom_range(0, SLOT_TICKS - 1));
  u_osc_ref.set_ppm(-5000.0);
  wait_live(FAULT_REF_OUTLIER, 1'b1, 10, waited);
  check(waited >= 0, "clk_ref -0.5% after a 1 ms step blamed on the reference");
  rd(A_FAULT_STATUS_LO, status);
  check(status[6:3] == 0, $sformatf("no primary blame after the step, FAULT_STATUS_LO %h", status));
  u_osc_ref.set_ppm(0.0);
  wait_episodes_closed(3 * slow_window_slots() + 12, "step case");
  check(net_select_rises == 0, $sformatf("select moved %0d times", net_select_rises));
  watch_select(1'b0);
endtask

// clk_ref stop and restart with the model told as test_ref_stall does
task automatic ref_stall(input realtime length);
  @(posedge clk_ref);
  u_osc_ref.stop();
  model.ref_stop_event();
  model.ref_state_unknown($realtime + length + 1us);
  wait_sys(60);
  model.ref_declared_event();
  #(length);
  u_osc_ref.start();
  model.ref_start_event();
  slot_disturbed = 1'b1;
  wait_ticks(40);
  wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
endtask

// V-3: a clk_ref reset and a clk_ref stall during a reference blame
task automatic test_net_v3_ref_reset_stall();
  cfg_write_t extra[$];
  logic [31:0] status;
  longint waited;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  leak_config(extra);
  net_setup(extra, 8);
  watch_select(1'b1);
  u_osc_ref.set_ppm(5000.0);
  wait_live(FAULT_REF_OUTLIER, 1'b1, 10, waited);
  check(waited >= 0, "clk_ref +0.5% blamed on the reference");
  wait_slots(1);

  ref_reset_pulse(200);
  wait_ticks(30);
  wait_net_state(NET_STATE_ADMITTED, 2, "admission kept across the clk_ref reset");
  wait_live(FAULT_REF_OUTLIER, 1'b1, 12, waited);
  $display("ref reset: reference blamed again %0d ticks after the reset", waited);
  check(waited >= 0, "reference blamed again after the clk_ref reset");
  rd(A_FAULT_STATUS_LO, status);
  check(status[6:3] == 0, $sformatf("no primary blame after the clk_ref reset, FAULT_STATUS_LO %h", status));
  check(!tb_status[0], "on the primary after the clk_ref reset");

  clear_fault_status();
  ref_stall(1us);
  wait_net_state(NET_STATE_ADMITTED, 2, "admission kept across the clk_ref stall");
  wait_live(FAULT_REF_OUTLIER, 1'b1, 12, waited);
  check(waited >= 0, "reference blamed after the clk_ref stall");
  wait_slots(4);
  rd(A_FAULT_STATUS_LO, status);
  check(status[6:3] == 0, $sformatf("no primary blame after the clk_ref stall, FAULT_STATUS_LO %h", status));
  u_osc_ref.set_ppm(0.0);
  wait_episodes_closed(20, "after the stall");
  check(net_select_rises == 0, $sformatf("select moved %0d times", net_select_rises));
  watch_select(1'b0);
endtask

// Failover on fault_in[0], then a clk_ref fault in the lockout. Returns the output phase against
// real time measured on the healthy secondary before the fault.
task automatic ref_fault_in_lockout(input logic [31:0] slew_rate, output real phase_before,
                                    output longint lockout_tick);
  cfg_write_t extra[$];
  longint waited;
  logic [31:0] live;
  logic [31:0] net_status;
  logic [31:0] fast_value;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  extra.push_back(cw(A_FO_CTRL, 32'd16));
  extra.push_back(cw(A_SLEW_RATE, slew_rate));
  extra.push_back(cw(A_FAULT_CFG + 12'(4 * 32), 32'h029));
  leak_config(extra);
  net_setup(extra, 8);
  @(negedge clk_ref);
  fault_in[0] = 1'b1;
  wait_ticks(6);
  @(negedge clk_ref);
  fault_in[0] = 1'b0;
  wait_status(4, 1'b1, 8);
  check(tb_status[0] && tb_status[4], $sformatf("lockout on the secondary after fault_in, tb_status %h", tb_status));
  lockout_tick = model.tick;
  wait_ticks(100);
  phase_before = ns_of(tb_time) - $realtime;
  wait_tick_phase($urandom_range(0, SLOT_TICKS - 1));
  u_osc_ref.set_ppm(5000.0);
  wait_status(0, 1'b0, 10);
  $display("holdover: failback %0d ticks after the lockout began (lockout 16 slots), discontinuity %.3f ns",
           model.tick - lockout_tick, dut.u_chk.last_discontinuity_ns);
  rd(A_FAULT_LIVE_LO, live);
  rd(A_NET_STATUS, net_status);
  rd(A_DET_FAST_VAL, fast_value);
  check(!tb_status[0], $sformatf("failback on the reference blame, FAULT_LIVE_LO %h NET_STATUS %h DET_FAST_VAL %0d (model %0d)",
                                 live, net_status, int'(signed'(fast_value)), model.det.fast_value));
  check(model.tick - lockout_tick < 16 * SLOT_TICKS, "failback before the lockout ends");
  wait_sys(10);
  check(dut.u_chk.last_discontinuity_ns <= 40.0, $sformatf("failback discontinuity %.3f ns",
                                                            dut.u_chk.last_discontinuity_ns));
  wait_live(FAULT_REF_OUTLIER, 1'b1, 2, waited);
  check(waited >= 0, "fault 26 at the failback");
endtask

// V-4: the reference blamed in the lockout fails back at once and never re-phases the primary
task automatic test_net_v4_holdover_ref();
  real phase_before;
  real phase_after;
  longint lockout_tick;
  logic [31:0] status;
  ref_fault_in_lockout(32'h418, phase_before, lockout_tick);
  check(tb_status[3], "offset decaying after the failback");
  wait_status(3, 1'b0, 20);
  check(!tb_status[3], "decay ended");
  wait_sys(20);
  phase_after = ns_of(tb_time) - $realtime;
  $display("holdover: output phase against real time %.3f ns before the clk_ref fault, %.3f ns after the decay",
           phase_before, phase_after);
  // a re-phase from the fast secondary would add about 100 ns a slot
  check(phase_after - phase_before < 10.0 && phase_before - phase_after < 10.0,
        "the primary was not re-phased from the distrusted secondary");
  u_osc_ref.set_ppm(0.0);
  wait_episodes_closed(20, "after the reference fault");
  rd(A_FAULT_STATUS_LO, status);
  check(status[6:3] == 0, $sformatf("no primary blame, FAULT_STATUS_LO %h", status));
  check(!tb_status[0], "still on the primary");
endtask

// A software step in the decay of a failback after a reference blame
task automatic test_net_step_failback();
  real phase_before;
  longint lockout_tick;
  logic [31:0] data;
  int steps_before;
  // a slow slew keeps the offset decaying well past the step
  ref_fault_in_lockout(32'd32, phase_before, lockout_tick);
  wait_sys(200);
  check(tb_status[3] && !tb_status[0], $sformatf("decaying on the primary, tb_status %h", tb_status));
  steps_before = tsb.steps_seen;
  dut.u_chk.step_pending = 96'(1000) << 32;
  dut.u_chk.step_seen = 1'b0;
  dut.u_chk.step_count = 0;
  dut.u_chk.step_watch = 1'b1;
  wr(A_OP_AMOUNT_LO, 32'd1000);
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr(A_OP_CTRL, 32'(OP_KIND_STEP));
  wait_ticks(20);
  wait_sys(5);
  dut.u_chk.step_watch = 1'b0;
  rd(A_OP_STATUS, data);
  check(data[OP_APPLIED], $sformatf("step applied, OP_STATUS %h", data));
  begin
    real extra_ns;
    extra_ns = ns_of(dut.u_chk.step_advance - 96'(dut.u_chk.pri_inc));
    $display("step in failback: %0d step cycles, extra %.6f ns", dut.u_chk.step_count, extra_ns);
    check(dut.u_chk.step_count == 1, $sformatf("the output stepped %0d times", dut.u_chk.step_count));
    check(extra_ns > 999.9 && extra_ns < 1000.1, $sformatf("step of %.6f ns at the output", extra_ns));
  end
  check(tsb.steps_seen == steps_before + 1, "the time model placed the step once");
  check(tb_status[3] && !tb_status[0], "still decaying on the primary after the step");
  dut.u_chk.step_pending = '0;
  u_osc_ref.set_ppm(0.0);
  wait_episodes_closed(20, "after the reference fault");
  check(!tb_status[0], "still on the primary");
endtask

// Real times of the last clk_ref edges and of the last snapshot ticks, for the clk_sys reset
realtime ref_edge_times[$];
realtime snapshot_times[$];
longint  snapshot_tick_seen = -1;

always @(negedge clk_ref) begin
  if (ref_logic_running) begin
    ref_edge_times.push_back(crystal_edge_time);
    if (ref_edge_times.size() > 64) void'(ref_edge_times.pop_front());
    if (model.tick % 16 == 0 && model.tick != snapshot_tick_seen) begin
      snapshot_tick_seen = model.tick;
      snapshot_times.push_back(crystal_edge_time);
      if (snapshot_times.size() > 8) void'(snapshot_times.pop_front());
    end
  end
end

// A clk_sys reset of 100 ns at a random tick phase. Returns how far the output resumed from the
// time before the reset, the length of the reset and the trim in force before it, in ns per tick.
// The printed terms come from the testbench: the last snapshot tick observed before the reset,
// and the load, which shows 4 cycles after the cycle that observed its tick.
task automatic sys_reset_measured(input string what, output real shift, output real reset_ns, output real trim_ns);
  longint offset;
  real lowest;
  real highest;
  real mean;
  real phase_before;
  real phase_after;
  realtime reset_start;
  realtime reset_end;
  realtime load_cycle;
  realtime load_edge;
  realtime last_snapshot;
  realtime valid_delay;
  logic [31:0] trim;
  lowest = 1.0e9;
  highest = -1.0e9;
  mean = 0.0;
  for (int pair = 0; pair < 16; pair++) begin
    wait_ticks(16);
    read_xc_offset(offset);
    mean += real'(offset) / 65536.0 / 16.0;
    if (real'(offset) / 65536.0 < lowest) lowest = real'(offset) / 65536.0;
    if (real'(offset) / 65536.0 > highest) highest = real'(offset) / 65536.0;
  end
  rd(A_SERVO_TRIM_ACT, trim);
  wait_ticks($urandom_range(0, 200));
  // both phases are read at a clk_sys edge, so the sampling adds no increment
  @(posedge clk_sys);
  phase_before = ns_of(tb_time) - $realtime;
  reset_start = $realtime;
  last_snapshot = snapshot_times[$];
  rst_sys_n = 1'b0;
  model.sys_reset_event();
  slot_disturbed = 1'b1;
  #100;
  @(negedge clk_sys);
  rst_sys_n = 1'b1;
  reset_end = $realtime;
  // the primary holds zero until its load, which shows 4 cycles after the cycle that observed it
  do @(posedge clk_sys); while (tb_time == '0);
  load_cycle = $realtime - 4.0 * SYS_PERIOD_NS;
  wait (tb_valid === 1'b1);
  valid_delay = $realtime - load_cycle;
  wait_sys(20);
  phase_after = ns_of(tb_time) - $realtime;
  load_edge = 0.0;
  foreach (ref_edge_times[i]) if (ref_edge_times[i] <= load_cycle - 2.0 * SYS_PERIOD_NS) load_edge = ref_edge_times[i];
  shift = phase_after - phase_before;
  reset_ns = reset_end - reset_start;
  trim_ns = real'(int'(signed'(trim))) / 4294967296.0;
  $display("sys reset, %s: cross-check offsets of 16 pairs before it from %.3f to %.3f ns, trim %0d", what, lowest,
           highest, int'(signed'(trim)));
  $display("sys reset, %s: last snapshot %.3f ns before the reset, reset %.3f ns, load tick %.3f ns after the release, load observed %.3f ns after its edge, tb_valid %.3f ns after the load",
           what, reset_start - last_snapshot, reset_end - reset_start, load_edge - reset_end, load_cycle - load_edge,
           valid_delay);
  // the load puts the primary where the secondary stood, that is the mean offset behind it
  $display("sys reset, %s: output phase %.3f ns before the reset, %.3f ns after, moved by %.3f ns, %.3f ns from the mean offset",
           what, phase_before, phase_after, shift, shift + mean);
endtask

// V-5: a clk_sys reset during a reference blame resumes at the time before the reset. A reset
// with the clocks calm follows, as the reference for the load itself.
task automatic test_net_v5_sys_reset();
  cfg_write_t extra[$];
  longint waited;
  real shift;
  real reset_ns;
  real trim_ns;
  real deviation;
  real span_ns;
  real bound;
  logic [31:0] status;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  leak_config(extra);
  net_setup(extra, 8);
  u_osc_ref.set_ppm(-5000.0);
  wait_live(FAULT_REF_OUTLIER, 1'b1, 10, waited);
  check(waited >= 0, "clk_ref -0.5% blamed on the reference");
  // the secondary would fall 2 us behind in these slots without the reseed
  wait_slots(20);
  check(!tb_status[0], "on the primary");
  sys_reset_measured("reference blamed", shift, reset_ns, trim_ns);
  // The bound of the specification: the secondary's rate error from the edge of the last rebased
  // snapshot tick (one of the last two) to the first tick after the reset, and one clk_sys period
  // for the two observations
  deviation = (REF_PERIOD_NS + trim_ns) / u_osc_ref.current_period_ns() - 1.0;
  span_ns = 33.0 * u_osc_ref.current_period_ns() + reset_ns + 2.0 * SYS_PERIOD_NS;
  bound = (deviation < 0.0 ? -deviation : deviation) * span_ns + SYS_PERIOD_NS;
  $display("sys reset: secondary rate error %.0f ppm over at most %.3f ns, bound %.3f ns", deviation * 1.0e6, span_ns,
           bound);
  check(shift < bound && -shift < bound, "output resumes at the time before the clk_sys reset");
  check(!tb_status[0], "on the primary after the clk_sys reset");
  wait_slots(2);
  rd(A_FAULT_STATUS_LO, status);
  check(status[6:3] == 0, $sformatf("no primary blame, FAULT_STATUS_LO %h", status));
  // the clk_sys reset brought back the reset set with its 64-slot slow window, so the short
  // windows and leaks go in again before the episodes are waited for
  net_setup(extra, 0);
  u_osc_ref.set_ppm(0.0);
  wait_episodes_closed(20, "after the reference fault");
  wait_slots(40);
  sys_reset_measured("clocks calm", shift, reset_ns, trim_ns);
endtask

// V-6: clk_net at both ends of its range with clk_ref 3% fast and slow
task automatic test_net_v6_net_clock();
  cfg_write_t extra[$];
  real periods[2] = '{10.0, 4.0};
  real ref_ppm[2] = '{30000.0, -30000.0};
  logic [31:0] status;
  logic [31:0] counts_before;
  logic [31:0] counts_after;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  // largest leaks, so the phase sums of the 3% runs drain within the wait for the episodes
  extra.push_back(cw(A_DET_PHASE_LEAK, 32'hFF00));
  extra.push_back(cw(A_NET_PHASE_LEAK, 32'hFF00));
  net_setup(extra, 8);
  foreach (periods[p]) begin
    net_clock_period(periods[p]);
    wait_slots(2);
    clear_fault_status();
    rd(A_VOTE_NET, counts_before);
    foreach (ref_ppm[r]) begin
      u_osc_ref.set_ppm(ref_ppm[r]);
      for (int i = 0; i < 6; i++) begin
        wait_slots(1);
        rd(A_NET_STATUS, status);
        check(!status[3] && !status[7], $sformatf("clk_net %.0f MHz, clk_ref %.0f ppm: NET_STATUS %h",
                                                  1000.0 / periods[p], ref_ppm[r], status));
      end
      u_osc_ref.set_ppm(0.0);
      wait_episodes_closed(20, "after the clk_ref deviation");
    end
    rd(A_FAULT_STATUS_LO, status);
    rd(A_VOTE_NET, counts_after);
    $display("clk_net %.0f MHz: FAULT_STATUS_LO %h, VOTE_NET %h", 1000.0 / periods[p], status, counts_after);
    check(!status[FAULT_NET_LOST] && !status[FAULT_NET_OUTLIER],
          $sformatf("clk_net %.0f MHz: no fault 27 or 28, FAULT_STATUS_LO %h", 1000.0 / periods[p], status));
    check(counts_after == counts_before, $sformatf("VOTE_NET %h before, %h after", counts_before, counts_after));
  end
  net_clock_period(8.0);
endtask

// V-7: net_valid low inside a grace period rolls nothing back
task automatic test_net_v7_grace();
  cfg_write_t extra[$];
  cfg_write_t writes[$];
  longint boundary;
  logic [31:0] data;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  net_setup(extra, 8);
  writes.push_back(cw(A_GRACE, 32'd4));
  writes.push_back(cw(A_SERVO_KP, 32'h000A_4001));
  net_commit(writes, "commit with a grace period of 4 slots", boundary);
  wait_ticks($urandom_range(100, 2000));
  net_step(64'd5000, 1'b1, 2000.0);
  wait_slots(6);
  rd(A_STATUS, data);
  check(data[3:0] == 4'(CS_OK), $sformatf("commit kept, STATUS %h", data));
  rd(A_SYS_FAULT, data);
  check(!data[SF_ROLLBACK], $sformatf("no rollback, SYS_FAULT %h", data));
  rd(A_FAULT_STATUS_LO, data);
  check(data[FAULT_NET_LOST] && !data[FAULT_ROLLBACK] && !data[FAULT_NET_OUTLIER],
        $sformatf("fault 28 only, FAULT_STATUS_LO %h", data));
  rd(A_SERVO_KP + ACTIVE_OFFSET, data);
  check(data == 32'h000A_4001, $sformatf("active SERVO_KP %h", data));
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 4, "admitted again after the guarded step");
endtask

// V-8: all three sources within 100 ppm of each other, with jitter, over many windows
task automatic test_net_v8_tolerance();
  cfg_write_t extra[$];
  real offsets[3];
  logic [31:0] status;
  logic [31:0] blames_before;
  logic [31:0] net_before;
  logic [31:0] data;
  int slots;
  if (!$value$plusargs("slots=%d", slots)) slots = 200;
  foreach (offsets[i]) offsets[i] = real'($urandom_range(0, 1000)) / 10.0 - 50.0;
  $display("tolerance: clk_sys %.1f ppm, clk_ref %.1f ppm, network %.1f ppm, jitter 20, 50 and 50 ps",
           offsets[0], offsets[1], offsets[2]);
  u_osc_sys.set_ppm(offsets[0]);
  u_osc_ref.set_ppm(offsets[1]);
  net_set_ppm(offsets[2]);
  u_osc_sys.set_jitter_bound(20.0);
  u_osc_ref.set_jitter_bound(50.0);
  u_osc_net.set_jitter_bound(50.0);
  net_setup(extra, 72);
  rd(A_VOTE_BLAMES, blames_before);
  rd(A_VOTE_NET, net_before);
  for (int i = 0; i < slots / 8; i++) begin
    wait_slots(8);
    rd(A_NET_STATUS, status);
    check(status[1:0] == 2'(NET_STATE_ADMITTED) && status[21:16] == 0 && !status[5],
          $sformatf("slot %0d: NET_STATUS %h", 8 * i, status));
  end
  rd(A_FAULT_STATUS_LO, status);
  check((status & 32'h1C00_0078) == 0, $sformatf("no blame, exclusion or loss in %0d slots, FAULT_STATUS_LO %h",
                                                 slots, status));
  rd(A_VOTE_BLAMES, data);
  check(data == blames_before, $sformatf("VOTE_BLAMES %h before, %h after", blames_before, data));
  rd(A_VOTE_NET, data);
  check(data == net_before, $sformatf("VOTE_NET %h before, %h after", net_before, data));
  $display("tolerance: %0d slots (%0d fast and %0d slow windows) admitted without a blame", slots,
           slots / fast_window_slots(), slots / slow_window_slots());
endtask

// V-9: the network 100 ppm off both clocks. NR and PN follow from the rate, and the phase checks
// never confirm because the slot deviation stays under the leak.
task automatic test_net_v9_phase();
  cfg_write_t extra[$];
  real rates[2] = '{100.0, -100.0};
  net_setup(extra, 72);
  foreach (rates[r]) begin
    real slot_ns;
    net_set_ppm(rates[r]);
    slot_ns = rates[r] * 1.0e-6 * SLOT_TICKS * REF_PERIOD_NS;
    // the windows fill with the new rate first
    wait_slots(66);
    for (int i = 0; i < 10; i++) begin
      int values[6];
      real expected[3];
      logic [31:0] status;
      real tolerance;
      wait_slots(4);
      wait_ticks(40);
      read_ns(A_NET_NR_FAST, values[0]);
      read_ns(A_NET_NR_SLOW, values[1]);
      read_ns(A_NET_NR_PHASE, values[2]);
      read_ns(A_NET_PN_FAST, values[3]);
      read_ns(A_NET_PN_SLOW, values[4]);
      read_ns(A_NET_PN_PHASE, values[5]);
      rd(A_NET_STATUS, status);
      expected[0] = slot_ns * fast_window_slots();
      expected[1] = slot_ns * slow_window_slots();
      // one clk_net period of sample noise at each end of a window
      tolerance = 2.0 * 8.0 + 1.0;
      if (i == 0)
        $display("phase: network %.0f ppm, NR %0d %0d %0d ns, PN %0d %0d %0d ns, expected +-%.1f and +-%.1f ns",
                 rates[r], values[0], values[1], values[2], values[3], values[4], values[5], expected[0],
                 expected[1]);
      for (int k = 0; k < 2; k++) begin
        check(real'(values[k]) > expected[k] - tolerance && real'(values[k]) < expected[k] + tolerance,
              $sformatf("network %.0f ppm: NR value %0d ns of kind %0d, expected %.1f", rates[r], values[k], k,
                        expected[k]));
        check(real'(values[3+k]) > -expected[k] - tolerance && real'(values[3+k]) < -expected[k] + tolerance,
              $sformatf("network %.0f ppm: PN value %0d ns of kind %0d, expected %.1f", rates[r], values[3+k], k,
                        -expected[k]));
      end
      check(values[2] < 356 && values[2] > -356 && values[5] < 356 && values[5] > -356,
            $sformatf("network %.0f ppm: phase values %0d and %0d ns under the OFF threshold", rates[r], values[2],
                      values[5]));
      check(status[1:0] == 2'(NET_STATE_ADMITTED) && status[21:16] == 0,
            $sformatf("network %.0f ppm: admitted, no check confirmed, NET_STATUS %h", rates[r], status));
    end
  end
  net_set_ppm(0.0);
endtask

// A network step with net_valid high blames the network, one with net_valid low does not
task automatic test_net_step_valid();
  cfg_write_t extra[$];
  logic [31:0] status;
  logic [31:0] counts_before;
  logic [31:0] counts_after;
  longint waited;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  net_setup(extra, 8);
  watch_select(1'b1);
  rd(A_VOTE_NET, counts_before);
  wait_tick_phase($urandom_range(0, SLOT_TICKS - 1));
  net_step(64'd1_000_000, 1'b0);
  wait_live(FAULT_NET_OUTLIER, 1'b1, 8, waited);
  $display("network step: excluded %.2f slots after a 1 ms step with net_valid high", real'(waited) / SLOT_TICKS);
  check(waited >= 0, "step with net_valid high blames the network");
  rd(A_FAULT_STATUS_LO, status);
  check((status & 32'h1400_0078) == 0, $sformatf("fault 27 only, FAULT_STATUS_LO %h", status));
  rd(A_VOTE_NET, counts_after);
  check(counts_after[15:0] == counts_before[15:0] + 16'd1, $sformatf("VOTE_NET %h before, %h after", counts_before,
                                                                     counts_after));
  // net_valid falling and rising re-arms the excluded source
  net_set_valid(1'b0);
  wait_ticks(20);
  wait_net_state(NET_STATE_EXCLUDED, 1, "still excluded while net_valid is low");
  net_set_valid(1'b1);
  wait_ticks(20);
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 4, "admitted again after net_valid fell and rose");

  clear_fault_status();
  rd(A_VOTE_NET, counts_before);
  wait_tick_phase($urandom_range(0, SLOT_TICKS - 1));
  net_step(-64'd1_000_000, 1'b1, 2000.0);
  wait_ticks(40);
  rd(A_NET_STATUS, status);
  check(status[1:0] == 2'(NET_STATE_QUALIFY), $sformatf("qualify after the guarded step, NET_STATUS %h", status));
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 4, "admitted again after the guarded step");
  rd(A_FAULT_STATUS_LO, status);
  check(status[FAULT_NET_LOST] && (status & 32'h0C00_0078) == 0,
        $sformatf("fault 28 only for the guarded step, FAULT_STATUS_LO %h", status));
  rd(A_VOTE_NET, counts_after);
  check(counts_after == counts_before + 32'h0001_0000, $sformatf("one loss and no network blame, VOTE_NET %h before, %h after",
                                                                 counts_before, counts_after));
  check(net_select_rises == 0, $sformatf("select moved %0d times", net_select_rises));
  watch_select(1'b0);
endtask

// net_valid flapping: every separate low pulse is one loss, nothing else is blamed
task automatic test_net_valid_flap();
  cfg_write_t extra[$];
  logic [31:0] status;
  logic [31:0] counts_before;
  logic [31:0] counts_after;
  int pulses;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  net_setup(extra, 8);
  watch_select(1'b1);
  rd(A_VOTE_NET, counts_before);
  pulses = 8;
  for (int i = 0; i < pulses; i++) begin
    wait_ticks($urandom_range(200, 3 * SLOT_TICKS));
    net_set_valid(1'b0);
    #(real'($urandom_range(100, 3000)));
    net_set_valid(1'b1);
  end
  // a burst faster than clk_ref may merge, so it counts at least once
  wait_ticks(200);
  for (int i = 0; i < 6; i++) begin
    net_set_valid(1'b0);
    #(real'($urandom_range(5, 60)));
    net_set_valid(1'b1);
    #(real'($urandom_range(5, 60)));
  end
  wait_ticks(40);
  rd(A_VOTE_NET, counts_after);
  $display("flapping: %0d losses counted for %0d separate pulses and a burst of 6", counts_after[31:16] -
           counts_before[31:16], pulses);
  check(counts_after[31:16] >= counts_before[31:16] + 16'(pulses + 1) &&
        counts_after[31:16] <= counts_before[31:16] + 16'(pulses + 6),
        $sformatf("losses: VOTE_NET %h before, %h after", counts_before, counts_after));
  check(counts_after[15:0] == counts_before[15:0], "no network blame");
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 4, "admitted after the flapping");
  rd(A_FAULT_STATUS_LO, status);
  check(status[FAULT_NET_LOST] && (status & 32'h0C00_0078) == 0,
        $sformatf("fault 28 only, FAULT_STATUS_LO %h", status));
  check(net_select_rises == 0, $sformatf("select moved %0d times", net_select_rises));
  watch_select(1'b0);
endtask

// Boundary tick of every detector confirmation the model predicts, in order
function automatic void confirmation_ticks(ref longint ticks[$]);
  ticks.delete();
  for (int k = 0; k < 3; k++) foreach (model.det.confirm_slot[k][i])
    ticks.push_back(longint'(model.det.confirm_slot[k][i]) * SLOT_TICKS);
endfunction

// Commits the given NET_CTRL so that it loads at the boundary of the evaluation that confirms
// the fast check, as the detector model predicts it. Returns the load boundary.
task automatic commit_at_confirmation(input logic [31:0] control, output longint boundary, output bit aligned);
  cfg_write_t writes[$];
  int confirmed_before;
  aligned = 1'b0;
  boundary = -1;
  confirmed_before = model.det.confirmations[0];
  writes.push_back(cw(A_NET_CTRL, control));
  repeat (12) begin
    int overs;
    int depth;
    wait_tick_phase(40);
    if (model.det.confirmations[0] != confirmed_before) break;
    depth = model.det.fast_history.size();
    overs = 0;
    for (int i = 0; i < model.det.fast_m - 1 && i < depth; i++) overs += model.det.fast_history[depth-1-i];
    // one more over evaluation confirms, and the window sum only grows
    if (overs == model.det.fast_n - 1 && model.det.fast_history[depth-1]) begin
      net_commit(writes, "NET_CTRL at the confirmation", boundary);
      aligned = 1'b1;
      break;
    end
  end
endtask

// Expected blame of the episodes that opened after a load of a disabled or newly enabled vote:
// a detector level that rises at or after the load boundary is voted without an admitted source
function automatic bit primary_after(longint boundary, longint since);
  longint ticks[$];
  confirmation_ticks(ticks);
  foreach (ticks[i]) if (ticks[i] >= since && ticks[i] >= boundary) return 1'b1;
  return 1'b0;
endfunction

// A commit that disables the vote mid-episode keeps the blame. One that loads at the boundary of
// the confirming evaluation, to disable or to enable the vote, leaves that episode to the primary.
task automatic test_net_commit_vote();
  cfg_write_t extra[$];
  cfg_write_t writes[$];
  logic [31:0] status;
  longint waited;
  longint boundary;
  longint since;
  bit aligned;
  bit primary;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  extra.push_back(cw(A_FO_CTRL, 32'd2));
  extra.push_back(cw(A_XC_BAND, 32'h7FFF_0000));
  extra.push_back(cw(A_DET_PHASE_THR, 32'h8000_FFFF));
  extra.push_back(cw(A_NET_PHASE_THR, 32'h8000_FFFF));
  // Confirmations land inside the grace period of the NET_CTRL loads, so faults 3 to 6 and 26
  // are made insensitive to keep those loads from being rolled back
  for (int f = 3; f <= 6; f++) extra.push_back(cw(A_FAULT_CFG + 12'(4 * f), 32'h02D));
  extra.push_back(cw(A_FAULT_CFG + 12'(4 * FAULT_REF_OUTLIER), 32'h00D));
  net_setup(extra, 8);

  // disable mid-episode
  watch_select(1'b1);
  since = model.tick;
  u_osc_ref.set_ppm(5000.0);
  wait_live(FAULT_REF_OUTLIER, 1'b1, 10, waited);
  check(waited >= 0, "clk_ref +0.5% blamed on the reference");
  wait_slots(3);
  writes.push_back(cw(A_NET_CTRL, NET_CTRL_OFF));
  net_commit(writes, "vote disabled mid-episode", boundary);
  wait_ticks(40);
  wait_net_state(NET_STATE_OFF, 1, "off after the disabling load");
  rd(A_FAULT_LIVE_LO, status);
  check(status[FAULT_REF_OUTLIER], $sformatf("reference blame kept after the disabling load, FAULT_LIVE_LO %h", status));
  u_osc_ref.set_ppm(0.0);
  wait_episodes_closed(16, "disable mid-episode");
  primary = primary_after(boundary, since);
  rd(A_FAULT_STATUS_LO, status);
  $display("commit vote: disabled at boundary %0d mid-episode, FAULT_STATUS_LO %h, primary blame expected %0d",
           boundary, status, primary);
  check((status[5:3] != 0) == primary, $sformatf("mid-episode: primary blame %0d, expected %0d", status[5:3] != 0,
                                                 primary));
  check((net_select_rises != 0) == primary, $sformatf("mid-episode: %0d select moves", net_select_rises));
  watch_select(1'b0);

  // disable at the confirming boundary
  writes.delete();
  writes.push_back(cw(A_NET_CTRL, NET_CTRL_ON));
  net_commit(writes, "vote enabled again", boundary);
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 4, "admitted again");
  clear_fault_status();
  wait_slots(1);
  since = model.tick;
  u_osc_ref.set_ppm(5000.0);
  commit_at_confirmation(NET_CTRL_OFF, boundary, aligned);
  check(aligned, "disabling load placed at the boundary of the confirming evaluation");
  wait_slots(2);
  primary = primary_after(boundary, since);
  rd(A_FAULT_STATUS_LO, status);
  $display("commit vote: disabled at boundary %0d, confirmations at %p, FAULT_STATUS_LO %h", boundary,
           model.det.confirm_slot[0], status);
  check(primary, "the disabling load precedes the confirmation in its slot");
  check(status[3] && !status[FAULT_REF_OUTLIER], $sformatf("confirmation in the load slot blamed on the primary, FAULT_STATUS_LO %h",
                                                         status));
  check(tb_status[0], "failover on the primary blame");
  u_osc_ref.set_ppm(0.0);
  wait_status(0, 1'b0, 40);
  check(!tb_status[0], "failed back after the recovery");
  wait_episodes_closed(16, "disable at the confirmation");
  wait_net_state(NET_STATE_OFF, 1, "still off after the disabling load");

  // enable at the confirming boundary, from off
  clear_fault_status();
  wait_slots(1);
  since = model.tick;
  u_osc_ref.set_ppm(5000.0);
  commit_at_confirmation(NET_CTRL_ON, boundary, aligned);
  check(aligned, "enabling load placed at the boundary of the confirming evaluation");
  wait_slots(2);
  rd(A_FAULT_STATUS_LO, status);
  $display("commit vote: enabled at boundary %0d, FAULT_STATUS_LO %h", boundary, status);
  check(status[3] && !status[FAULT_REF_OUTLIER], $sformatf("confirmation with the vote just enabled blamed on the primary, FAULT_STATUS_LO %h",
                                                         status));
  rd(A_NET_STATUS, status);
  check(status[1:0] == 2'(NET_STATE_QUALIFY) && status[15:12] == 0,
        $sformatf("qualify and no reference blame, NET_STATUS %h", status));
  u_osc_ref.set_ppm(0.0);
  wait_status(0, 1'b0, 40);
  check(!tb_status[0], "failed back after the recovery");
endtask

// The secondary fails (clk_ref stops) in holdover after a primary blame, with the network
// admitted and with it qualifying. Both sources are distrusted in either case.
task automatic test_net_sec_holdover();
  cfg_write_t extra[$];
  logic [31:0] status;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  extra.push_back(cw(A_FO_CTRL, 32'd2));
  leak_config(extra);
  net_setup(extra, 8);
  for (int admitted = 1; admitted >= 0; admitted--) begin
    string label;
    label = admitted ? "admitted" : "qualifying";
    if (!admitted) begin
      net_set_valid(1'b0);
      wait_ticks(40);
    end
    clear_fault_status();
    u_osc_sys.set_ppm(5000.0);
    wait_status(5, 1'b1, 10);
    check(tb_status[0] && tb_status[5], $sformatf("%s: holdover after the clk_sys fault", label));
    wait_slots(1);
    @(posedge clk_ref);
    u_osc_ref.stop();
    model.ref_stop_event();
    model.ref_state_unknown($realtime + 3us);
    wait_sys(60);
    model.ref_declared_event();
    #800;
    check(!tb_valid && tb_status[1], $sformatf("%s: tb_valid low and both distrusted, tb_valid %0d tb_status %h", label,
                                              tb_valid, tb_status));
    u_osc_ref.start();
    model.ref_start_event();
    slot_disturbed = 1'b1;
    wait_ticks(40);
    wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
    wait_slots(2);
    rd(A_FAULT_STATUS_LO, status);
    check(status[13] && !status[FAULT_REF_OUTLIER], $sformatf("%s: fault 13 and no fault 26, FAULT_STATUS_LO %h", label,
                                                             status));
    rd(A_NET_STATUS, status);
    check(int'(status[1:0]) == (admitted ? NET_STATE_ADMITTED : NET_STATE_QUALIFY),
          $sformatf("%s: admission state reloaded after the stall, NET_STATUS %h", label, status));
    u_osc_sys.set_ppm(0.0);
    if (!admitted) net_set_valid(1'b1);
    wait_status(0, 1'b0, 40);
    check(!tb_status[0], $sformatf("%s: failed back after the recovery", label));
    wait_episodes_closed(16, label);
    wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
  end
endtask

// A primary flapping at its fast threshold with the network admitted: every confirmation is
// logged once and blamed on the primary
task automatic test_net_flapping_primary();
  cfg_write_t extra[$];
  logic [31:0] blames_before;
  logic [31:0] blames_after;
  int confirmed_before[3];
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  net_setup(extra, 8);
  foreach (confirmed_before[c]) confirmed_before[c] = model.det.confirmations[c];
  rd(A_VOTE_BLAMES, blames_before);
  for (int i = 0; i < 4; i++) begin
    wait_tick_phase(512);
    u_osc_sys.set_ppm(8000.0);
    wait_slots(3);
    wait_tick_phase(512);
    begin
      logic [31:0] live;
      logic [31:0] net_status;
      logic [31:0] fast_value;
      rd(A_FAULT_LIVE_LO, live);
      rd(A_NET_STATUS, net_status);
      rd(A_DET_FAST_VAL, fast_value);
      $display("flapping %0d: FAULT_LIVE_LO %h NET_STATUS %h DET_FAST_VAL %0d (model %0d), tb_status %h", i, live,
               net_status, int'(signed'(fast_value)), model.det.fast_value, tb_status);
    end
    u_osc_sys.set_ppm(0.0);
    wait_slots(8);
    drain_log();
  end
  wait_slots(1);
  wait_ticks(100);
  drain_log();
  rd(A_VOTE_BLAMES, blames_after);
  for (int c = 0; c < 3; c++) begin
    int predicted;
    predicted = model.det.confirmations[c] - confirmed_before[c];
    $display("flapping: fault %0d predicted %0d confirmations, logged %0d", 3 + c, predicted, count_log(3 + c));
    check(count_log(3 + c) == predicted, $sformatf("fault %0d: %0d entries, model %0d", 3 + c, count_log(3 + c),
                                                   predicted));
  end
  check(model.det.confirmations[0] - confirmed_before[0] >= 2, "the fast check confirmed more than once");
  check(count_log(FAULT_REF_OUTLIER) == 0 && count_log(FAULT_NET_OUTLIER) == 0, "no reference or network blame logged");
  check(blames_after[31:16] == blames_before[31:16], $sformatf("no reference blame, VOTE_BLAMES %h before, %h after",
                                                               blames_before, blames_after));
  check(int'(blames_after[15:0] - blames_before[15:0]) >= count_log(3) + count_log(4) + count_log(5),
        $sformatf("every detector episode counted as a primary blame, VOTE_BLAMES %h before, %h after", blames_before,
                  blames_after));
  wait_net_state(NET_STATE_ADMITTED, 2, "still admitted");
endtask

// clk_net reset alone in mid-traffic, an access in the first cycle after it, and clk_net stop
// and restart with the loss timed
task automatic test_net_reset_stop();
  cfg_write_t extra[$];
  logic [31:0] data;
  logic [31:0] counts_before;
  logic [31:0] counts_after;
  bit error;
  bit ready_first;
  int waits;
  realtime stop_edge;
  int ref_edges;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  net_setup(extra, 8);
  watch_select(1'b1);
  rd(A_VOTE_NET, counts_before);
  fork
    repeat (80) rd(12'(A_NET_STATUS + 4 * $urandom_range(0, 8)), data);
    begin
      wait_ticks($urandom_range(20, 400));
      net_reset(4);
    end
  join
  wait_ticks(10);
  rd(A_NET_STATUS, data);
  check(data[1:0] == 2'(NET_STATE_QUALIFY), $sformatf("qualify after the clk_net reset, NET_STATUS %h", data));
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 4, "admitted again after the clk_net reset");

  // the access phase in the first clk_sys cycle after the pin rises
  clear_fault_status();
  wait_ticks(20);
  @(negedge clk_ref);
  rst_net_n = 1'b0;
  repeat (4) @(negedge clk_ref);
  @(negedge clk_sys);
  rst_net_n = 1'b1;
  first_cycle_access(A_NET_STATUS, data, error, ready_first, 1, waits);
  check(!error, $sformatf("NET_STATUS read right after the clk_net reset, PSLVERR %0d", error));
  check(data[1:0] == 2'(NET_STATE_QUALIFY), $sformatf("qualify right after the clk_net reset, NET_STATUS %h", data));
  // The in-reset flag clears two clk_net edges and two clk_ref cycles after the pin, which can be
  // before the ref-window read completes, so the fault 28 rise is taken from its status bit.
  rd(A_FAULT_STATUS_LO, data);
  check(data[FAULT_NET_LOST], $sformatf("fault 28 for the second clk_net reset, FAULT_STATUS_LO %h", data));
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 4, "admitted again after the second clk_net reset");
  rd(A_VOTE_NET, counts_after);
  check(counts_after == counts_before + 32'h0002_0000, $sformatf("two losses, VOTE_NET %h before, %h after",
                                                                 counts_before, counts_after));

  // stop and restart
  clear_fault_status();
  wait_ticks(20);
  check(!irq, "irq low before the clk_net stop");
  wait_ticks($urandom_range(0, 40));
  net_clock_stop();
  #40;
  stop_edge = net_last_edge;
  ref_edges = 0;
  fork
    begin
      forever begin
        @(posedge clk_ref);
        if ($realtime > stop_edge) ref_edges++;
      end
    end
    wait (irq === 1'b1);
    #2us;
  join_any
  disable fork;
  // lost within 4 clk_ref cycles, one more for the fault level and one for the fault unit
  $display("TARGET net_lost_ref_cycles %0d limit 6 (4 to lost, 1 to fault 28, 1 to irq), last clk_net edge at %.1f ns",
           ref_edges, stop_edge);
  check(irq === 1'b1 && ref_edges <= 6, $sformatf("irq %b %0d clk_ref cycles after the last clk_net edge", irq, ref_edges));
  rd(A_FAULT_STATUS_LO, data);
  check(data[FAULT_NET_LOST] && (data & 32'h0C00_0078) == 0, $sformatf("fault 28 only, FAULT_STATUS_LO %h", data));
  rd(A_NET_STATUS, data);
  check(data[3] && data[7] && data[1:0] == 2'(NET_STATE_QUALIFY), $sformatf("clk_net lost, NET_STATUS %h", data));
  wait_slots(2);
  net_clock_start();
  wait_ticks(20);
  rd(A_NET_STATUS, data);
  check(!data[3], $sformatf("clk_net running again, NET_STATUS %h", data));
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 4, "admitted again after the clk_net restart");
  check(net_select_rises == 0, $sformatf("select moved %0d times", net_select_rises));
  watch_select(1'b0);
endtask

// A primary blame fails over within 32 clk_sys cycles. A distrusted secondary never takes the
// output, neither on a failover request nor on a manual switch.
task automatic test_net_failover();
  cfg_write_t extra[$];
  logic [31:0] status;
  longint waited;
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  extra.push_back(cw(A_FO_CTRL, 32'd2));
  extra.push_back(cw(A_FAULT_CFG + 12'(4 * 32), 32'h029));
  leak_config(extra);
  net_setup(extra, 8);
  blame_case(SOURCE_SYS, ($urandom_range(0, 1) == 1) ? 5000.0 : -5000.0, 10, 1, 1'b1);

  clear_fault_status();
  watch_select(1'b1);
  u_osc_ref.set_ppm(5000.0);
  wait_live(FAULT_REF_OUTLIER, 1'b1, 10, waited);
  check(waited >= 0, "clk_ref +0.5% blamed on the reference");
  @(negedge clk_ref);
  fault_in[0] = 1'b1;
  wait_ticks(30);
  check(!tb_status[0] && !tb_valid && tb_status[1],
        $sformatf("failover request against a distrusted secondary: tb_valid %0d tb_status %h", tb_valid, tb_status));
  rd(A_FAULT_STATUS_LO, status);
  check(status[13], $sformatf("fault 13, FAULT_STATUS_LO %h", status));
  @(negedge clk_ref);
  fault_in[0] = 1'b0;
  wait_ticks(30);
  check(tb_valid && !tb_status[0], "valid on the primary once the request ended");
  wr(A_CTRL, 32'h1 << CTRL_SWITCH_SECONDARY);
  wait_slots(2);
  check(net_select_rises == 0, "manual switch to a distrusted secondary waits");
  u_osc_ref.set_ppm(0.0);
  wait_live(FAULT_REF_OUTLIER, 1'b0, 20, waited);
  check(waited >= 0, "reference blame ended");
  wait_status(0, 1'b1, 2);
  check(tb_status[0], "the waiting manual switch moved the select once the secondary was trusted");
  watch_select(1'b0);
endtask

// Minimal build: no network registers, no faults 26 to 28, every episode blames the primary
task automatic test_net_minimal();
  logic [31:0] data;
  cfg_write_t writes[$];
  longint boundary;
  check(!EN_NET, "built without the network input");
  rd(A_BUILD, data);
  check(!data[19], $sformatf("BUILD %h", data));
  agent.unlock();
  for (logic [11:0] a = A_NET_CTRL; a <= A_NET_PHASE_LEAK; a += 4) wr(a, 32'hFFFF_FFFF);
  for (logic [11:0] a = A_NET_CTRL; a <= A_NET_PHASE_LEAK; a += 4) begin
    rd(a, data);
    check(data == 0, $sformatf("shadow %h reads %h", a, data));
  end
  wait_slots(2);
  wait_tick_phase(200);
  writes.push_back(cw(A_NET_CTRL, NET_CTRL_ON));
  writes.push_back(cw(A_DET_WIN, 32'h0C0C));
  writes.push_back(cw(A_GRACE, 32'd1));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
  net_commit(writes, "minimal build", boundary);
  for (logic [11:0] a = A_NET_CTRL; a <= A_NET_PHASE_LEAK; a += 4) begin
    rd(a + ACTIVE_OFFSET, data);
    check(data == 0, $sformatf("active %h reads %h", a, data));
    rd(a + LKG_OFFSET, data);
    check(data == 0, $sformatf("LKG %h reads %h", a, data));
  end
  wait_slots(3);
  clear_fault_status();
  dut.u_chk.pri_inc = model.pri_inc();

  // network events are ignored
  net_set_valid(1'b0);
  wait_ticks(100);
  net_set_valid(1'b1);
  net_reset(4);
  net_clock_stop();
  wait_ticks(200);
  net_clock_start();
  net_step(64'd1_000_000, 1'b0);
  wait_slots(6);
  for (logic [11:0] a = A_NET_STATUS; a <= A_VOTE_NET; a += 4) begin
    rd(a, data);
    check(data == 0, $sformatf("ref window %h reads %h", a, data));
  end

  // a clk_ref deviation blames the primary
  wait_tick_phase($urandom_range(0, SLOT_TICKS - 1));
  u_osc_ref.set_ppm(5000.0);
  wait_status(0, 1'b1, 10);
  check(tb_status[0], "clk_ref +0.5% fails over in the minimal build");
  wait_slots(2);
  rd(A_FAULT_STATUS_LO, data);
  check(data[5:3] != 0 && data[28:26] == 0, $sformatf("primary blamed, FAULT_STATUS_LO %h", data));
  rd(A_FAULT_LIVE_LO, data);
  check(data[28:26] == 0, $sformatf("faults 26 to 28 tied low, FAULT_LIVE_LO %h", data));
  u_osc_ref.set_ppm(0.0);
endtask

task automatic run_net_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "net_blame_fast": test_net_blame_fast();
    "net_blame_slow": test_net_blame_slow();
    "net_v1_band_ref": test_net_v1_band_ref();
    "net_v2_slew_step": test_net_v2_slew_step();
    "net_v3_ref_reset_stall": test_net_v3_ref_reset_stall();
    "net_v4_holdover_ref": test_net_v4_holdover_ref();
    "net_v5_sys_reset": test_net_v5_sys_reset();
    "net_v6_net_clock": test_net_v6_net_clock();
    "net_v7_grace": test_net_v7_grace();
    "net_v8_tolerance": test_net_v8_tolerance();
    "net_v9_phase": test_net_v9_phase();
    "net_step_valid": test_net_step_valid();
    "net_valid_flap": test_net_valid_flap();
    "net_commit_vote": test_net_commit_vote();
    "net_sec_holdover": test_net_sec_holdover();
    "net_flapping_primary": test_net_flapping_primary();
    "net_step_failback": test_net_step_failback();
    "net_reset_stop": test_net_reset_stop();
    "net_failover": test_net_failover();
    "net_minimal": test_net_minimal();
    default: known = 1'b0;
  endcase
endtask

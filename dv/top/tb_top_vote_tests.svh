// Top-level tests of the re-phase, which leaves the detector's slots alone, and of the band decision

// A 0.5% deviation must be confirmed within two fast windows of its onset
localparam real FAST_BOUND_US = 164.0;

// Fault_in[0] with the failover reaction, raised for 6 ticks
task automatic vote_external_failover();
  @(negedge clk_ref);
  fault_in[0] = 1'b1;
  wait_ticks(6);
  @(negedge clk_ref);
  fault_in[0] = 1'b0;
endtask

// Polls FAULT_STATUS_LO until the fault's bit is set, returns the time it was first seen or -1
task automatic wait_status_bit(input int fault, input int slots, output realtime seen_time,
                               output longint seen_tick);
  logic [31:0] status;
  longint limit;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  seen_time = -1.0;
  seen_tick = -1;
  forever begin
    rd(A_FAULT_STATUS_LO, status);
    if (status[fault]) begin
      seen_time = $realtime;
      seen_tick = model.tick;
      break;
    end
    if (model.tick > limit) break;
    wait_ticks(4);
  end
endtask

// N-1 in the minimal build: the output is on the secondary in lockout after an external-fault
// failover when clk_ref goes 0.5% fast. Every band excursion re-phases the primary, and the
// detector must still confirm fault 3 within the bound of the requirement.
task automatic test_lockout_ref_fast();
  cfg_write_t writes[$];
  bit error;
  longint done_tick;
  longint lockout_tick;
  longint onset_tick;
  longint seen_tick;
  longint predicted_tick;
  realtime onset_time;
  realtime seen_time;
  int confirmations_before;
  real elapsed_us;
  bit logged;
  reseed_from_plusarg();
  check(!EN_NET, "built without the network input");
  agent.unlock();
  wait_slots(2);
  wait_tick_phase(200);
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 32), 32'h029));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
  writes.push_back(cw(A_FO_CTRL, 32'd16));
  writes.push_back(cw(A_GRACE, 32'd1));
  commit(writes, error);
  check(!error, "failover configuration accepted");
  wait_commit_done(3, done_tick);
  wait_slots(2);
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();

  vote_external_failover();
  wait_status(4, 1'b1, 8);
  check(tb_status[0] && tb_status[4], $sformatf("lockout on the secondary after fault_in, tb_status %h", tb_status));
  lockout_tick = model.tick;
  wait_ticks($urandom_range(40, SLOT_TICKS + 40));
  check(tb_status[0] && tb_status[4], $sformatf("still in the lockout before the onset, tb_status %h", tb_status));

  confirmations_before = model.det.confirmations[0];
  @(posedge clk_ref);
  onset_tick = model.tick;
  onset_time = $realtime;
  u_osc_ref.set_ppm(5000.0);
  wait_status_bit(3, 12, seen_time, seen_tick);
  elapsed_us = (seen_time - onset_time) / 1000.0;
  $display("lockout: clk_ref +0.5%% from tick %0d (%0d ticks into the lockout), fault 3 seen at tick %0d, %.1f us",
           onset_tick, onset_tick - lockout_tick, seen_tick, elapsed_us);
  check(seen_tick >= 0, "fault 3 confirmed after clk_ref went 0.5% fast in the lockout");
  if (seen_tick >= 0) begin
    $display("TARGET fast_confirm_us %.1f limit %.0f (clk_ref +0.5%% in the lockout, minimal build)", elapsed_us,
             FAST_BOUND_US);
    check(elapsed_us <= FAST_BOUND_US, $sformatf("fault 3 %.1f us after the onset, bound %.0f us", elapsed_us,
                                                 FAST_BOUND_US));
  end

  // the model's confirmation edge, S + 17 of the evaluation that confirmed
  check(model.det.confirmations[0] > confirmations_before, "the detector model confirms the fast check");
  if (model.det.confirmations[0] > confirmations_before && seen_tick >= 0) begin
    predicted_tick = longint'(model.det.confirm_slot[0][confirmations_before]) * SLOT_TICKS + 17;
    $display("lockout: the detector model confirms at tick %0d", predicted_tick);
    // the poll sees the status bit a few ticks after its edge
    check(seen_tick >= predicted_tick && seen_tick <= predicted_tick + 12,
          $sformatf("fault 3 seen at tick %0d, model confirms at %0d", seen_tick, predicted_tick));
  end
  wait_ticks(20);
  drain_log();
  logged = 1'b0;
  foreach (log_read[i]) if (log_read[i].vector[3]) logged = 1'b1;
  check(logged, "fault 3 logged");
  check(tb_status[0] === 1'b1, "output still on the secondary");

  // four slots at 0.5% also confirm the slow check, which stays over until the deviation has
  // left its window of 64 slots, and the lockout of 16 slots follows the re-phase after that
  u_osc_ref.set_ppm(0.0);
  wait_status(0, 1'b0, 110);
  check(tb_status[0] === 1'b0, "failback once clk_ref is nominal again and the lockout has run");
endtask

// Rises of irq and of tb_status.on_secondary, watched at every clk_sys edge
longint vote_irq_ticks[$];
longint vote_irq_cycles[$];
longint vote_switch_cycles[$];
bit     vote_irq_before = 1'b0;
bit     vote_select_before = 1'b0;

always @(posedge clk_sys) begin
  if (rst_sys_n && model != null) begin
    if (irq === 1'b1 && !vote_irq_before) begin
      vote_irq_ticks.push_back(model.tick);
      vote_irq_cycles.push_back(dut.u_chk.sys_cycle);
    end
    if (tb_status[0] === 1'b1 && !vote_select_before) vote_switch_cycles.push_back(dut.u_chk.sys_cycle);
  end
  vote_irq_before = irq === 1'b1;
  vote_select_before = tb_status[0] === 1'b1;
end

function automatic void vote_watch_restart();
  vote_irq_ticks.delete();
  vote_irq_cycles.delete();
  vote_switch_cycles.delete();
endfunction

function automatic string blame_name(blame_e blame);
  case (blame)
    BLAME_PRIMARY: return "primary";
    BLAME_REFERENCE: return "reference";
    default: return "none";
  endcase
endfunction

// The band level of the latest pair. A pair reaches clk_ref a few ticks after its snapshot tick,
// so a read that starts at position 10 of the pair's 16 ticks shows it and no later one.
task automatic band_poll();
  logic [31:0] status;
  longint pair_tick;
  do @(posedge clk_ref); while (!ref_logic_running || model.tick % 16 != 10);
  pair_tick = model.tick - 10;
  rd(A_XC_STATUS, status);
  net.band_pair(pair_tick, status[0]);
  if (net.trace) begin
    logic [31:0] offset;
    rd(A_XC_OFFSET_LO, offset);
    $display("band poll: pair %0d, XC_STATUS %h, XC_OFFSET_LO %.3f ns", pair_tick, status,
             real'(int'(offset)) / 65536.0);
  end
endtask

// A band episode that the polls missed, taken from its fault. An episode decided at its rise
// and failed over is cleared by the re-phase at the next tick, before the poll of its pair, so
// only fault 6 or 26 shows it. The fault rises 1 to 16 ticks after the pair that raised the band,
// and the restart clears the band before the next pair.
task automatic band_from_fault(input int first);
  logic [31:0] status;
  longint rise_pair;
  if (net.band_episodes.size() > first || vote_irq_ticks.size() == 0 || model.tick <= vote_irq_ticks[0] + 20) return;
  rd(A_FAULT_STATUS_LO, status);
  if (!status[6] && !status[FAULT_REF_OUTLIER]) return;
  rise_pair = (vote_irq_ticks[0] - 1) / 16 * 16;
  $display("band: episode of pair %0d taken from the fault at tick %0d, FAULT_STATUS_LO %h", rise_pair,
           vote_irq_ticks[0], status);
  net.band_pair(rise_pair, 1'b1);
  net.band_pair(rise_pair + 16, 1'b0);
endtask

// Polls the band at every pair until the first band episode from index first is decided and
// its fault has been seen, or the time-out. Returns the index of that episode or -1.
task automatic band_follow(input int first, input int slots, output int episode);
  longint limit;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  episode = -1;
  while (model.tick < limit) begin
    band_poll();
    band_from_fault(first);
    if (net.band_episodes.size() > first && !net.band_episodes[first].waiting &&
        vote_irq_ticks.size() > 0 && model.tick > vote_irq_ticks[0] + 20) begin
      episode = first;
      break;
    end
  end
endtask

// Log entries with fault 6 or fault 26 since the last drain, and which of the two they carry
task automatic band_log(output int entries, output int primary, output int reference);
  drain_log();
  entries = 0;
  primary = 0;
  reference = 0;
  foreach (log_read[i]) begin
    if (log_read[i].vector[6] || log_read[i].vector[FAULT_REF_OUTLIER]) entries++;
    if (log_read[i].vector[6]) primary++;
    if (log_read[i].vector[FAULT_REF_OUTLIER]) reference++;
  end
endtask

// The first band episode after a calm start is judged against the model: the blame and the
// tick of its fault, failover within 32 clk_sys cycles of the confirmation on a primary blame,
// and no select move on a reference blame
task automatic band_judge(input string label, input int episode, output blame_e blame);
  logic [31:0] status;
  bit sure;
  longint irq_tick;
  blame_e seen;
  rd(A_FAULT_STATUS_LO, status);
  sure = net.band_blame_sure(net.band_episodes[episode], blame);
  check(status[5:3] == 3'b000, $sformatf("%s: no detector fault before the band decision, FAULT_STATUS_LO %h", label,
                                         status));
  check(status[6] != status[FAULT_REF_OUTLIER],
        $sformatf("%s: exactly one of faults 6 and 26, FAULT_STATUS_LO %h", label, status));
  seen = status[6] ? BLAME_PRIMARY : (status[FAULT_REF_OUTLIER] ? BLAME_REFERENCE : BLAME_NONE);
  irq_tick = vote_irq_ticks.size() > 0 ? vote_irq_ticks[0] : -1;
  $display("band: %s, episode from pair %0d, model %s%s, seen %s at tick %0d", label,
           net.band_episodes[episode].rise_pair, blame_name(blame), sure ? "" : " (either)", blame_name(seen),
           irq_tick);
  foreach (net.band_episodes[episode].outcomes[i])
    $display("band:   model outcome %s in ticks %0d to %0d (%s)",
             blame_name(net.band_episodes[episode].outcomes[i].blame), net.band_episodes[episode].outcomes[i].first,
             net.band_episodes[episode].outcomes[i].last, net.band_episodes[episode].outcomes[i].how);
  check(net.band_fits(net.band_episodes[episode], seen, irq_tick),
        $sformatf("%s: the %s blamed at tick %0d, which no outcome of the model allows", label, blame_name(seen),
                  irq_tick));
  check(irq_tick >= 0 && irq_tick <= net.band_episodes[episode].rise_pair + SLOT_TICKS + 16 + 8,
        $sformatf("%s: decided at tick %0d, more than one slot and 16 cycles after the pair of tick %0d", label,
                  irq_tick, net.band_episodes[episode].rise_pair));
  if (seen == BLAME_PRIMARY) begin
    longint latency;
    latency = (vote_switch_cycles.size() > 0) ? vote_switch_cycles[0] - vote_irq_cycles[0] : -1;
    $display("TARGET failover_cycles %0d limit 32 (%s, band episode blamed on the primary)", latency, label);
    check(latency >= 0 && latency <= 32, $sformatf("%s: failover %0d clk_sys cycles after the confirmation", label,
                                                   latency));
  end else begin
    check(vote_switch_cycles.size() == 0, $sformatf("%s: select moved %0d times on a reference blame", label,
                                                    vote_switch_cycles.size()));
  end
  blame = seen;
endtask

// Back to a calm start: on the primary, offset decay over, band low, no episode open and no
// evidence left in the network values of the case before
task automatic band_calm(input string label, input int slots);
  logic [31:0] live;
  logic [31:0] xc_status;
  longint limit;
  int polls;
  limit = model.tick + longint'(slots) * SLOT_TICKS;
  polls = 0;
  forever begin
    band_poll();
    polls++;
    if (polls % 4 == 0) begin
      rd(A_FAULT_LIVE_LO, live);
      rd(A_XC_STATUS, xc_status);
      if ((live & 32'h0400_0078) == 0 && !xc_status[0] && tb_status[0] === 1'b0 && tb_status[3] === 1'b0 &&
          net.band_evidence_calm())
        break;
    end
    if (model.tick > limit && polls >= 4) break;
  end
  check((live & 32'h0400_0078) == 0 && !xc_status[0] && tb_status[0] === 1'b0 && tb_status[3] === 1'b0 &&
        net.band_evidence_calm(),
        $sformatf("%s: calm again within %0d slots, FAULT_LIVE_LO %h XC_STATUS %h tb_status %h, evidence calm %0d",
                  label, slots, live, xc_status, tb_status, net.band_evidence_calm()));
endtask

// Network admitted with the requirement's windows, a 250 MHz clk_net and the given band
task automatic band_setup(input logic [31:0] band, input bit servo_on);
  cfg_write_t extra[$];
  reseed_from_plusarg();
  net_clock_period(4.0);
  extra.push_back(cw(A_XC_BAND, band));
  extra.push_back(cw(A_FO_CTRL, 32'd2));
  if (!servo_on) begin
    extra.push_back(cw(A_SERVO_KP, 32'h0));
    extra.push_back(cw(A_SERVO_KI, 32'h0));
  end
  net_setup(extra, 72);
endtask

// After a reference blame the servo resumes from the trim it held, which moves the offset for a
// few slots, so the band is widened to 50 ns with the servo on
task automatic band_servo(input bit servo_on, input logic [31:0] kp, input logic [31:0] ki);
  cfg_write_t writes[$];
  longint boundary;
  writes.push_back(cw(A_SERVO_KP, servo_on ? kp : 32'h0));
  writes.push_back(cw(A_SERVO_KI, servo_on ? ki : 32'h0));
  writes.push_back(cw(A_XC_BAND, servo_on ? 32'h0032_0000 : 32'h0019_0000));
  net_commit(writes, servo_on ? "servo on" : "servo off", boundary);
  wait_slots(2);
endtask

// One source at one deviation from a calm start, judged on its first band episode
task automatic band_first_case(input int source, input real ppm, input bit servo_on);
  string label;
  int first;
  int episode;
  blame_e blame;
  logic [31:0] status;
  label = $sformatf("%s %.0f ppm, servo %s", source_name(source), ppm, servo_on ? "on" : "off");
  band_calm(label, 100);
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();
  first = net.band_episodes.size();
  if (net.band_level) first--;
  wait_tick_phase($urandom_range(0, SLOT_TICKS - 1));
  vote_watch_restart();
  set_deviation(source, ppm);
  band_follow(first, 40, episode);
  check(episode >= 0, $sformatf("%s: a band episode decided and its fault seen within 40 slots", label));
  if (episode < 0) begin
    set_deviation(source, 0.0);
    return;
  end
  band_judge(label, episode, blame);
  check(blame == (source == SOURCE_REF ? BLAME_REFERENCE : BLAME_PRIMARY),
        $sformatf("%s: the %s blamed", label, blame_name(blame)));
  set_deviation(source, 0.0);
  band_calm(label, 80);
  rd(A_FAULT_STATUS_LO, status);
  if (source == SOURCE_REF)
    check(status[6:3] == 0, $sformatf("%s: no primary blame over the case, FAULT_STATUS_LO %h", label, status));
  else
    check(!status[FAULT_REF_OUTLIER], $sformatf("%s: no reference blame over the case, FAULT_STATUS_LO %h", label,
                                                status));
endtask

task automatic band_first_source(input int source);
  real cases[4] = '{5000.0, -5000.0, 300.0, -300.0};
  logic [31:0] kp;
  logic [31:0] ki;
  kp = model.active[cfg_index(A_SERVO_KP)];
  ki = model.active[cfg_index(A_SERVO_KI)];
  band_setup(32'h0019_0000, 1'b0);
  foreach (cases[i]) band_first_case(source, cases[i], 1'b0);
  band_servo(1'b1, kp, ki);
  foreach (cases[i]) band_first_case(source, cases[i], 1'b1);
endtask

task automatic test_net_band_first_ref();
  band_first_source(SOURCE_REF);
endtask

task automatic test_net_band_first_sys();
  band_first_source(SOURCE_SYS);
endtask

// Exactly one log entry of fault 6 or 26 for the episode, the one the model decided
task automatic band_one_entry(input string label, input int episode);
  int entries;
  int primary;
  int reference;
  blame_e blame;
  bit sure;
  band_log(entries, primary, reference);
  sure = net.band_blame_sure(net.band_episodes[episode], blame);
  $display("band: %s, %0d log entries with fault 6 or 26 (%0d and %0d)", label, entries, primary, reference);
  check(entries == 1 && primary + reference == 1, $sformatf("%s: exactly one of faults 6 and 26 logged, %0d entries",
                                                            label, entries));
  if (sure)
    check(blame == BLAME_PRIMARY ? primary == 1 : reference == 1,
          $sformatf("%s: the logged fault is that of the %s", label, blame_name(blame)));
endtask

// N-2: a phase fault of the primary with no rate change. No port can move the primary's time
// alone, so the low nanosecond register of the primary is forced to its own value with bit k
// set, within one clk_sys cycle and released before the next rising edge, so the register counts
// on from the forced value. The bit is the lowest clear one from 9 up, so the jump is at least
// 512 ns against a band of 100 ns, and time never goes back.
task automatic test_net_phase_fault();
  logic [31:0] value;
  logic [31:0] forced;
  logic [31:0] live;
  int k;
  int first;
  int episode;
  blame_e blame;
  string label;
  label = "phase fault";
  band_setup(32'h0064_0000, 1'b1);
  band_calm(label, 20);
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();
  first = net.band_episodes.size();
  wait_tick_phase($urandom_range(100, 900));
  vote_watch_restart();
  @(negedge clk_sys);
  value = dut.u_primary.lo_q;
  // the primary runs a few cycles ahead of the registered output
  check(value - tb_time[63:32] < 32'd64, $sformatf("the forced register holds the primary's nanoseconds, %0d and tb_time %0d",
                                                   value, tb_time[63:32]));
  k = 9;
  while (value[k]) k++;
  forced = value | (32'h1 << k);
  tsb.expect_jump(96'(32'h1 << k) << 32, 16);
  $display("phase fault: bit %0d of the primary's nanoseconds set at tick %0d, a jump of %0d ns", k, model.tick,
           forced - value);
`ifdef PRIMARY_TIME_FORCE
  force dut.u_primary.lo_q = forced;
  #(SYS_PERIOD_NS / 4.0);
  release dut.u_primary.lo_q;
`else
  check(1'b0, "phase fault: built without PRIMARY_TIME_FORCE, the primary's time cannot be forced");
`endif
  band_follow(first, 4, episode);
  check(episode >= 0, "phase fault: a band episode decided and its fault seen within 4 slots");
  if (episode < 0) return;
  band_judge(label, episode, blame);
  check(blame == BLAME_PRIMARY, $sformatf("phase fault: the %s blamed", blame_name(blame)));
  // the re-phase ends the episode
  repeat (6 * SLOT_TICKS / 16) band_poll();
  rd(A_FAULT_LIVE_LO, live);
  check(!live[6] && !live[FAULT_REF_OUTLIER], $sformatf("phase fault: episode over, FAULT_LIVE_LO %h", live));
  band_one_entry(label, episode);
endtask

// N-2: band excursions shorter than a slot. The source runs 2% fast for 200 ticks and 2% slow
// for as long, so the offset leaves the 25 ns band for about 17 pairs and comes back, and the
// slot's clock counts are those of a healthy clock.
task automatic test_net_band_short();
  int sources[2] = '{SOURCE_SYS, SOURCE_REF};
  band_setup(32'h0019_0000, 1'b0);
  foreach (sources[i]) begin
    string label;
    int first;
    int episode;
    longint limit;
    label = $sformatf("%s excursion", source_name(sources[i]));
    band_calm(label, 40);
    clear_fault_status();
    wait_ticks(20);
    drain_log();
    log_read.delete();
    first = net.band_episodes.size();
    wait_tick_phase($urandom_range(40, 200));
    vote_watch_restart();
    set_deviation(sources[i], 20000.0);
    repeat (200 / 16) band_poll();
    set_deviation(sources[i], -20000.0);
    repeat (200 / 16) band_poll();
    set_deviation(sources[i], 0.0);
    episode = -1;
    limit = model.tick + 2 * SLOT_TICKS;
    while (model.tick < limit && episode < 0) begin
      band_poll();
      if (net.band_episodes.size() > first && net.band_episodes[first].fall_pair >= 0 &&
          !net.band_episodes[first].waiting)
        episode = first;
    end
    check(episode >= 0, $sformatf("%s: a band episode opened and closed", label));
    if (episode < 0) continue;
    check(net.band_episodes[episode].fall_pair - net.band_episodes[episode].rise_pair < SLOT_TICKS,
          $sformatf("%s: episode from pair %0d to pair %0d, shorter than a slot", label,
                    net.band_episodes[episode].rise_pair, net.band_episodes[episode].fall_pair));
    wait_ticks(64);
    begin
      blame_e blame;
      band_judge(label, episode, blame);
    end
    band_one_entry(label, episode);
  end
endtask

task automatic run_vote_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "lockout_ref_fast": test_lockout_ref_fast();
    "net_band_first_ref": test_net_band_first_ref();
    "net_band_first_sys": test_net_band_first_sys();
    "net_phase_fault": test_net_phase_fault();
    "net_band_short": test_net_band_short();
    default: known = 1'b0;
  endcase
endtask

// Top-level tests of episodes whose blame moves from the reference to the primary

localparam real EPISODE_PPM = 6000.0;
// clk_ref runs off for 6 slots, and clk_sys follows half a slot after clk_ref is back
localparam int EPISODE_REF_TICKS = 6 * SLOT_TICKS;
localparam int EPISODE_GAP_TICKS = 512;
// tb_time trails the source by the 9-cycle output pipeline
localparam int OUTPUT_PIPELINE_CYCLES = 9;

// First irq rise and first select move while watched, and cycles with tb_valid low
bit          episode_watch = 1'b0;
bit          episode_irq_before = 1'b0;
longint      episode_irq_tick = -1;
longint      episode_irq_cycle = -1;
logic [95:0] episode_irq_time = '0;
longint      episode_switch_cycle = -1;
realtime     episode_switch_time = 0.0;
int          episode_invalid_cycles = 0;

always @(posedge clk_sys) begin
  if (episode_watch && rst_sys_n && model != null) begin
    if (irq === 1'b1 && !episode_irq_before && episode_irq_tick < 0) begin
      episode_irq_tick = model.tick;
      episode_irq_cycle = dut.u_chk.sys_cycle;
      episode_irq_time = tb_time;
    end
    if (tb_status[0] === 1'b1 && episode_switch_cycle < 0) begin
      episode_switch_cycle = dut.u_chk.sys_cycle;
      episode_switch_time = $realtime;
    end
    if (tb_valid !== 1'b1) episode_invalid_cycles++;
  end
  episode_irq_before = irq === 1'b1;
end

function automatic void episode_watch_start();
  episode_irq_tick = -1;
  episode_irq_cycle = -1;
  episode_switch_cycle = -1;
  episode_invalid_cycles = 0;
  episode_irq_before = irq === 1'b1;
  episode_watch = 1'b1;
endfunction

task automatic wait_until_tick(input longint target);
  do @(negedge clk_ref); while (model.tick < target);
endtask

typedef enum int {
  EPISODE_CASE_WINDOWS,
  EPISODE_RESET_WINDOWS,
  EPISODE_SLOW_CHECK
} episode_windows_e;

// Vote admitted with the windows of the case. The phase leaks lie above the 0.6% deviation of a
// slot (44 counts, 123 ns), so only the rate checks rise. Fault 26 loses its irq, so that irq
// marks the confirmation of a primary fault. For the slow check the windows are swapped to a
// fast one of 2 slots and a slow one of 4, and the fast thresholds are raised out of reach.
task automatic episode_setup(input episode_windows_e windows);
  cfg_write_t extra[$];
  reseed_from_plusarg();
  if (windows == EPISODE_CASE_WINDOWS) extra.push_back(cw(A_DET_WIN, 32'h0000_0B0C));
  if (windows == EPISODE_SLOW_CHECK) begin
    extra.push_back(cw(A_DET_WIN, 32'h0000_0C0B));
    extra.push_back(cw(A_DET_FAST_THR, 32'h0800_1000));
    extra.push_back(cw(A_NET_FAST_THR, 32'h0800_1000));
  end
  extra.push_back(cw(A_DET_PHASE_LEAK, 32'h0000_3000));
  extra.push_back(cw(A_NET_PHASE_LEAK, 32'h0000_9000));
  extra.push_back(cw(A_FO_CTRL, 32'd1));
  extra.push_back(cw(A_FAULT_CFG + 12'(4 * FAULT_REF_OUTLIER), 32'h105));
  net_setup(extra, windows == EPISODE_RESET_WINDOWS ? 72 : 8);
endtask

// Log entries since the last drain: those with fault 26 and those with a primary fault 3 to 6
task automatic episode_log(output int reference, output int primary, output dut_log_t primary_entry);
  drain_log();
  reference = 0;
  primary = 0;
  foreach (log_read[i]) begin
    if (log_read[i].vector[FAULT_REF_OUTLIER]) reference++;
    if (log_read[i].vector[6:3] != 4'h0) begin
      primary++;
      primary_entry = log_read[i];
    end
  end
  log_read.delete();
endtask

// clk_ref 0.6% off for 6 slots from a random slot position. A rate episode must rise and be
// blamed on the reference before clk_ref is back. Returns the tick at which clk_ref is nominal.
task automatic episode_reference(input string label, input real ppm, output longint back_tick);
  logic [31:0] data;
  longint onset_tick;
  wait_tick_phase($urandom_range(0, SLOT_TICKS - 1));
  onset_tick = model.tick;
  u_osc_ref.set_ppm(ppm);
  wait_until_tick(onset_tick + EPISODE_REF_TICKS - 300);
  net_read(A_NET_STATUS, data);
  check(data[9:8] != 2'b00 && data[13:12] == data[9:8] && data[5],
        $sformatf("%s: rate episode open and blamed on the reference, NET_STATUS %h", label, data));
  check((net.episode_open[0] && net.blame[0] == BLAME_REFERENCE) ||
        (net.episode_open[1] && net.blame[1] == BLAME_REFERENCE),
        $sformatf("%s: the model blames a rate episode on the reference", label));
  net_read(A_FAULT_STATUS_LO, data);
  check(data[FAULT_REF_OUTLIER] && data[6:3] == 4'h0,
        $sformatf("%s: fault 26 and no primary fault, FAULT_STATUS_LO %h", label, data));
  wait_until_tick(onset_tick + EPISODE_REF_TICKS);
  u_osc_ref.set_ppm(0.0);
  back_tick = model.tick;
  $display("episode: %s, clk_ref %.0f ppm from tick %0d to tick %0d", label, ppm, onset_tick, back_tick);
endtask

// A clk_sys deviation inside a rate episode blamed on the reference: the blame moves to the
// primary, and the output fails over within 164 us of the clk_sys onset.
task automatic episode_sys_after_ref(input episode_windows_e windows);
  string label;
  logic [31:0] blames_before;
  logic [31:0] blames_after;
  logic [31:0] data;
  longint back_tick;
  longint onset_tick;
  longint onset_cycle;
  realtime onset_time;
  logic [2:0] open_before;
  int reference_entries;
  int primary_entries;
  dut_log_t entry;
  real failover_us;
  case (windows)
    EPISODE_RESET_WINDOWS: label = "clk_sys after clk_ref, reset windows";
    EPISODE_SLOW_CHECK: label = "clk_sys after clk_ref, slow check";
    default: label = "clk_sys after clk_ref";
  endcase
  episode_setup(windows);
  rd(A_VOTE_BLAMES, blames_before);
  watch_select(1'b1);

  episode_reference(label, EPISODE_PPM, back_tick);
  wait_until_tick(back_tick + EPISODE_GAP_TICKS);
  for (int k = 0; k < 3; k++) open_before[k] = net.episode_open[k] && net.blame[k] == BLAME_REFERENCE;
  check(windows == EPISODE_SLOW_CHECK ? open_before == 3'b010 : open_before[0],
        $sformatf("%s: the model holds the %s episode on the reference at the clk_sys onset, %b", label,
                  windows == EPISODE_SLOW_CHECK ? "slow" : "fast", open_before));
  check(!irq, $sformatf("%s: irq low before the clk_sys onset", label));
  check(!tb_status[0], $sformatf("%s: output on the primary before the clk_sys onset", label));

  // clk_sys onset, with slot deviations of the same sign as those of clk_ref
  episode_watch_start();
  onset_tick = model.tick;
  onset_cycle = dut.u_chk.sys_cycle;
  onset_time = $realtime;
  u_osc_sys.set_ppm(-EPISODE_PPM);
  wait_status(0, 1'b1, 16);
  wait_sys(6);
  failover_us = (episode_switch_time - onset_time) / 1000.0;
  if (episode_switch_cycle >= 0) begin
    $display("episode: %s, clk_sys %.0f ppm from tick %0d, irq at tick %0d, failover %.1f us after the onset",
             label, -EPISODE_PPM, onset_tick, episode_irq_tick, failover_us);
    $display("TARGET failover_us %.1f limit %.0f (%s)", failover_us, FAST_BOUND_US, label);
  end
  check(episode_switch_cycle >= 0 && failover_us <= FAST_BOUND_US,
        $sformatf("%s: failover within %.0f us of the clk_sys onset", label, FAST_BOUND_US));
  if (episode_switch_cycle < 0) begin
    rd(A_FAULT_STATUS_LO, data);
    $display("episode: %s, no failover, FAULT_STATUS_LO %h", label, data);
  end

  // confirmation and failover
  check(episode_irq_tick >= 0, $sformatf("%s: a primary fault confirmed after the clk_sys onset", label));
  if (episode_irq_tick >= 0 && episode_switch_cycle >= 0) begin
    $display("TARGET failover_cycles %0d limit 32 (%s, blame moved)", episode_switch_cycle - episode_irq_cycle,
             label);
    check(episode_switch_cycle >= episode_irq_cycle && episode_switch_cycle - episode_irq_cycle <= 32,
          $sformatf("%s: failover %0d clk_sys cycles after the confirmation", label,
                    episode_switch_cycle - episode_irq_cycle));
  end
  check(net.move_tick > onset_tick && net.move_kinds == open_before,
        $sformatf("%s: the model moves the episodes %b after the onset, moved %b at tick %0d", label, open_before,
                  net.move_kinds, net.move_tick));
  if (net.move_tick > onset_tick && episode_irq_tick >= 0) begin
    $display("episode: %s, the model moves at the evaluation of tick %0d, %.1f us after the onset", label,
             net.move_tick, real'(net.move_tick - onset_tick) * REF_PERIOD_NS / 1000.0);
    check(episode_irq_tick >= net.move_tick + 17 && episode_irq_tick <= net.move_tick + 18,
          $sformatf("%s: primary fault confirmed at tick %0d, the model confirms at %0d", label, episode_irq_tick,
                    net.move_tick + 17));
  end

  // output around the switch
  $display("episode: %s, discontinuity %.3f ns at the switch, %0d decreases, %0d cycles with tb_valid low", label,
           dut.u_chk.last_discontinuity_ns, dut.u_chk.decrease_count, episode_invalid_cycles);
  check(dut.u_chk.decrease_count == 0, $sformatf("%s: tb_time never decreased", label));
  check(episode_switch_cycle < 0 || dut.u_chk.last_discontinuity_ns <= 40.0,
        $sformatf("%s: discontinuity %.3f ns at the switch", label, dut.u_chk.last_discontinuity_ns));
  check(episode_invalid_cycles == 0, $sformatf("%s: tb_valid low for %0d cycles", label, episode_invalid_cycles));

  // state after the move
  net_check_registers();
  rd(A_NET_STATUS, data);
  check(data[14:12] == 3'b000 && !data[5],
        $sformatf("%s: no episode blamed on the reference, secondary trusted, NET_STATUS %h", label, data));
  rd(A_FAULT_STATUS_LO, data);
  check(data[5:3] == open_before && !data[6] && !data[13] && !data[FAULT_NET_OUTLIER] && !data[FAULT_NET_LOST],
        $sformatf("%s: faults %b of the moved episodes and none of 6, 13, 27, 28, FAULT_STATUS_LO %h", label,
                  open_before, data));
  rd(A_VOTE_BLAMES, blames_after);
  check(blames_after[15:0] == blames_before[15:0] + 16'($countones(open_before)) &&
        blames_after[31:16] == blames_before[31:16] + 16'($countones(open_before)),
        $sformatf("%s: each moved episode counts once on either side, VOTE_BLAMES %h before, %h after", label,
                  blames_before, blames_after));
  check(tb_status[0] && tb_valid, $sformatf("%s: on the secondary with tb_valid high, tb_status %h", label,
                                            tb_status));

  // one entry of the moved faults, stamped with the secondary of the confirming tick, which was
  // rebased onto the output at the pair before
  episode_log(reference_entries, primary_entries, entry);
  check(reference_entries == 1, $sformatf("%s: fault 26 logged %0d times", label, reference_entries));
  check(primary_entries == 1, $sformatf("%s: a primary fault logged %0d times", label, primary_entries));
  if (primary_entries == 1 && episode_irq_tick >= 0) begin
    real expected_ns;
    real tolerance_ns;
    expected_ns = ns_of(episode_irq_time) + OUTPUT_PIPELINE_CYCLES * ns_of(96'(model.pri_inc()));
    // a clk_sys period for the irq sample and one for each observation, 32 ticks of the
    // deviation since the rebase, and the truncation to whole nanoseconds
    tolerance_ns = 3.0 * SYS_PERIOD_NS + 32.0 * REF_PERIOD_NS * EPISODE_PPM * 1.0e-6 + 1.0;
    $display("episode: %s, log entry %h at %0d ns, output at the confirmation %.1f ns ahead by the pipeline", label,
             entry.vector, entry.time_ns, expected_ns);
    check(entry.vector[5:3] == open_before && !entry.vector[6] && !entry.vector[FAULT_REF_OUTLIER],
          $sformatf("%s: logged vector %h", label, entry.vector));
    check(real'(entry.time_ns) >= expected_ns - tolerance_ns && real'(entry.time_ns) <= expected_ns + tolerance_ns,
          $sformatf("%s: log time %0d ns, output time %.1f ns, tolerance %.1f ns", label, entry.time_ns, expected_ns,
                    tolerance_ns));
  end

  // holds on the secondary while clk_sys stays slow
  wait_slots(4);
  check(tb_status[0] && tb_valid, $sformatf("%s: still on the secondary, tb_status %h", label, tb_status));
  check(net_select_rises == 1, $sformatf("%s: select moved %0d times", label, net_select_rises));
  episode_watch = 1'b0;
  watch_select(1'b0);
endtask

// The tail of a genuine clk_ref fault with healthy clk_sys and network: NR drains while the
// detector's level is held by its hysteresis, and the blame must stay on the reference.
task automatic episode_ref_tail_case(input real ppm);
  string label;
  logic [31:0] blames_before;
  logic [31:0] blames_after;
  logic [31:0] net_status;
  logic [31:0] status;
  longint back_tick;
  int slots;
  int tail_slots;
  int reference_entries;
  int primary_entries;
  dut_log_t entry;
  label = $sformatf("clk_ref %.0f ppm tail", ppm);
  rd(A_VOTE_BLAMES, blames_before);
  watch_select(1'b1);
  episode_watch_start();

  episode_reference(label, ppm, back_tick);
  slots = 0;
  tail_slots = 0;
  do begin
    net_check_registers();
    net_read(A_NET_STATUS, net_status);
    net_read(A_FAULT_STATUS_LO, status);
    slots++;
    if (net_status[8]) tail_slots++;
    check(!net_status[8] || (net_status[12] && net_status[5]),
          $sformatf("%s: open fast episode blamed on the reference, NET_STATUS %h", label, net_status));
    check(status[6:3] == 4'h0, $sformatf("%s: no primary fault, FAULT_STATUS_LO %h", label, status));
    check(!net.episode_open[0] || net.blame[0] == BLAME_REFERENCE,
          $sformatf("%s: the model keeps the blame on the reference", label));
  end while (net_status[11:8] != 4'h0 && slots < 16);
  $display("episode: %s, the fast episode stayed open for %0d slots after clk_ref was back, NET_STATUS %h", label,
           tail_slots, net_status);
  check(net_status[11:8] == 4'h0 && !net_status[5],
        $sformatf("%s: episode closed and secondary trusted within 16 slots, NET_STATUS %h", label, net_status));
  check(tail_slots > 0, $sformatf("%s: the episode outlived the deviation", label));

  rd(A_VOTE_BLAMES, blames_after);
  check(blames_after[15:0] == blames_before[15:0] && blames_after[31:16] == blames_before[31:16] + 16'd1,
        $sformatf("%s: one reference blame and no primary blame, VOTE_BLAMES %h before, %h after", label,
                  blames_before, blames_after));
  check(net.moved_blames == 0, $sformatf("%s: the model moved %0d blames", label, net.moved_blames));
  episode_log(reference_entries, primary_entries, entry);
  check(reference_entries == 1 && primary_entries == 0,
        $sformatf("%s: fault 26 logged %0d times, a primary fault %0d times", label, reference_entries,
                  primary_entries));
  check(net_select_rises == 0, $sformatf("%s: select moved %0d times", label, net_select_rises));
  check(episode_invalid_cycles == 0, $sformatf("%s: tb_valid low for %0d cycles", label, episode_invalid_cycles));
  episode_watch = 1'b0;
  watch_select(1'b0);
  clear_fault_status();
  wait_ticks(20);
endtask

task automatic test_net_episode_ref_tail();
  episode_setup(EPISODE_CASE_WINDOWS);
  episode_ref_tail_case(EPISODE_PPM);
  wait_slots(4);
  episode_ref_tail_case(-EPISODE_PPM);
endtask

task automatic run_vote_episode_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "net_episode_sys_after_ref": episode_sys_after_ref(EPISODE_CASE_WINDOWS);
    "net_episode_sys_after_ref_reset": episode_sys_after_ref(EPISODE_RESET_WINDOWS);
    "net_episode_sys_after_ref_slow": episode_sys_after_ref(EPISODE_SLOW_CHECK);
    "net_episode_ref_tail": test_net_episode_ref_tail();
    default: known = 1'b0;
  endcase
endtask

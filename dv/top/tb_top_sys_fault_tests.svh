// clk_sys faults with the failover reaction at the top level, included in tb_top

localparam int  SFS_ROUNDS = 4;
localparam int  SFS_GUARD_ROUNDS = 3;
localparam int  SFS_SWITCH_LIMIT = 32;
localparam real SFS_DISCONTINUITY_NS = 40.0;
// -85,000,000 LSB a tick is 990 ppm of 20 ns, so the secondary falls behind by 20.3 ns a slot
localparam int  SFS_LEAD_TRIM = -85_000_000;

int sfs_worst_cycles = -1;

// Phase of the present instant within the clk_ref cycle, in ns
function automatic real sfs_ref_phase_ns();
  return $realtime - crystal_edge_time;
endfunction

// Cross-check offset of the latest pair, primary minus secondary and latency, in ns
task automatic read_lead_ns(output real lead_ns);
  logic [31:0] low;
  logic [31:0] high;
  rd(A_XC_OFFSET_LO, low);
  rd(A_XC_OFFSET_HI, high);
  lead_ns = real'(longint'({{16{high[15]}}, high[15:0], low})) / 65536.0;
endtask

// Discontinuity of the switch just seen, once the checker has taken its window
task automatic sfs_check_discontinuity(input string what);
  wait_sys(6);
  $display("sys fault switch: %s, discontinuity %.3f ns (limit 40 ns)", what, dut.u_chk.last_discontinuity_ns);
  check(dut.u_chk.last_discontinuity_ns <= SFS_DISCONTINUITY_NS,
        $sformatf("%s: discontinuity %.3f ns", what, dut.u_chk.last_discontinuity_ns));
endtask

// Failback through the gate, then the fault logged once and nothing else switched the output
task automatic sfs_finish_round(input int fault, input string what);
  logic [31:0] data;
  fork
    wait (tb_status[0] === 1'b0);
    wait_slots(12);
  join_any
  disable fork;
  check(tb_status[0] === 1'b0, $sformatf("%s: failed back", what));
  sfs_check_discontinuity({what, ", failback"});
  wait_ticks(40);
  rd(A_FAULT_STATUS_LO, data);
  check(data[fault], $sformatf("%s: fault %0d confirmed, FAULT_STATUS_LO %h", what, fault, data));
  check(data[6:3] == 4'h0, $sformatf("%s: no detector or band fault, FAULT_STATUS_LO %h", what, data));
  drain_log();
  check(count_log(fault) == 1, $sformatf("%s: fault %0d logged %0d times, once expected", what, fault,
                                         count_log(fault)));
  log_read.delete();
  clear_fault_status();
  wait_slots(1);
endtask

function automatic void sfs_note_switch(int cycles, string what, real phase_ns);
  $display("sys fault switch: %s at %.3f ns into the clk_ref cycle, on_secondary after %0d clk_sys cycles (limit 32)",
           what, phase_ns, cycles);
  check(cycles >= 1 && cycles <= SFS_SWITCH_LIMIT, $sformatf("%s: on_secondary after %0d clk_sys cycles", what,
                                                             cycles));
  if (cycles > sfs_worst_cycles) sfs_worst_cycles = cycles;
endfunction

// DR-4 at the top level. The clk_sys register integrity mismatch is forced for one cycle, the
// way top_sys_fault_events raises it, because no port can cause it. The monotonic guard is
// caused from the ports: a trim makes the primary lead the secondary, and a clk_sys stall
// shorter than the lead reloads the primary below the output. The switch is counted in clk_sys
// edges, from the edge that samples the forced level, or from the first output with
// tb_status.guard_hold, to the first output with tb_status.on_secondary.
task automatic test_sys_fault_switch();
  cfg_write_t writes[$];
  logic [31:0] data;
  bit error;
  longint done_tick;
  reseed_from_plusarg();
  agent.unlock();
  wait_slots(2);

  // Faults 10 and 12 fail over. With both gains zero the trim is SERVO_TRIM, and the band of
  // 2 us keeps a lead of some hundred ns from failing over.
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 10), 32'h03F));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 12), 32'h02F));
  writes.push_back(cw(A_SERVO_KP, 32'h0));
  writes.push_back(cw(A_SERVO_KI, 32'h0));
  writes.push_back(cw(A_SERVO_CLAMP, 32'd85_899_345));
  writes.push_back(cw(A_XC_BAND, 32'h07D0_0000));
  writes.push_back(cw(A_FO_CTRL, 32'd2));
  writes.push_back(cw(A_GRACE, 32'd1));
  wait_tick_phase(100);
  commit(writes, error);
  check(!error, "failover configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();
  model.told_causes = (64'h1 << 0) | (64'h1 << 7) | (64'h1 << 10) | (64'h1 << 12);

  // register integrity, one cycle at a random clk_sys edge of a tick
  for (int round = 0; round < SFS_ROUNDS; round++) begin
    string what;
    int cycles;
    real phase_ns;
    what = $sformatf("integrity %0d", round);
    wait_tick_phase($urandom_range(100, 900));
    repeat ($urandom_range(0, 7)) @(negedge clk_sys);
    check(tb_status[0] === 1'b0 && tb_valid === 1'b1, $sformatf("%s: on the primary before the mismatch", what));
    phase_ns = sfs_ref_phase_ns();
    force dut.sys_integrity = 1'b1;
    @(posedge clk_sys);
    @(negedge clk_sys);
    release dut.sys_integrity;
    cycles = 1;
    while (tb_status[0] !== 1'b1 && cycles < 2000) begin
      @(negedge clk_sys);
      cycles++;
    end
    sfs_note_switch(cycles, what, phase_ns);
    sfs_check_discontinuity(what);
    check(tb_status[0] === 1'b1 && tb_status[5] === 1'b1, $sformatf("%s: holdover on the secondary, tb_status %h",
                                                                    what, tb_status));
    sfs_finish_round(10, what);
  end

  // Monotonic guard, stalls of 100 to 150 ns at a random instant of a tick. These are long enough
  // for clk_ref to declare clk_sys lost, so the bundles carry sys_reload and the primary load ends
  // the invalid interval. The reloaded primary runs on until it is valid, about 100 ns after the
  // restart in top_cov_checks, so the lead must exceed the stall by more than that for the first
  // valid value to come back below the output.
  wr(A_SERVO_TRIM, SFS_LEAD_TRIM);
  for (int round = 0; round < SFS_GUARD_ROUNDS; round++) begin
    string what;
    int cycles;
    int held;
    int hold_start;
    int slots;
    real phase_ns;
    real stall_ns;
    real lead_ns;
    what = $sformatf("guard %0d", round);
    stall_ns = real'($urandom_range(100_000, 150_000)) / 1000.0;
    slots = 0;
    do begin
      wait_slots(1);
      wait_tick_phase(40);
      read_lead_ns(lead_ns);
      slots++;
    end while ((lead_ns < stall_ns + 150.0 || tb_status[3]) && slots < 25);
    check(lead_ns >= stall_ns + 150.0 && !tb_status[3],
          $sformatf("%s: primary %.1f ns ahead after %0d slots, tb_status %h", what, lead_ns, slots, tb_status));
    wait_tick_phase($urandom_range(100, 900));
    #(real'($urandom_range(0, 19_999)) / 1000.0);
    check(tb_status[0] === 1'b0 && tb_valid === 1'b1, $sformatf("%s: on the primary before the stall", what));
    phase_ns = sfs_ref_phase_ns();
    slot_disturbed = 1'b1;
    u_osc_sys.stop();
    model.sys_stop_event();
    #(stall_ns);
    u_osc_sys.start();
    model.sys_start_event();

    // the output holds, then switches without software
    held = 0;
    hold_start = -1;
    cycles = -1;
    for (int edge_index = 0; edge_index < 3000 && cycles < 0; edge_index++) begin
      @(negedge clk_sys);
      if (tb_status[2]) held++;
      if (hold_start < 0 && tb_status[2]) hold_start = edge_index;
      if (hold_start < 0 && tb_status[0])
        check(1'b0, $sformatf("%s: on the secondary before any guard hold", what));
      if (hold_start >= 0 && tb_status[0]) cycles = edge_index - hold_start;
    end
    $display("sys fault switch: %s, primary %.1f ns ahead, stall %.3f ns, %0d held outputs before the switch", what,
             lead_ns, stall_ns, held);
    check(hold_start >= 0, $sformatf("%s: guard hold after the stall", what));
    sfs_note_switch(cycles, what, phase_ns);
    sfs_check_discontinuity(what);
    sfs_finish_round(12, what);
  end

  wr(A_SERVO_TRIM, 32'h0);
  $display("sys fault switch: worst switch %0d clk_sys cycles over %0d faults (limit 32)", sfs_worst_cycles,
           SFS_ROUNDS + SFS_GUARD_ROUNDS);
  check(dut.u_chk.decrease_count == 0, $sformatf("tb_time decreased %0d times", dut.u_chk.decrease_count));
  check(dut.u_chk.switch_count == 2 * (SFS_ROUNDS + SFS_GUARD_ROUNDS),
        $sformatf("%0d switches, %0d expected", dut.u_chk.switch_count, 2 * (SFS_ROUNDS + SFS_GUARD_ROUNDS)));
  model.told_causes = UNMODELLED_FAULTS;
endtask

// Top-level tests of the failover controller model

// Slow detector window of 2^10 ticks, so a request is held for 3 slot ticks after an outage
localparam logic [31:0] FO_DET_WIN = 32'h0000_0A0A;
// Band of 20 us, so the lag after both sources were distrusted raises no band excursion
localparam logic [31:0] FO_WIDE_BAND = 32'h4E20_0000;
localparam logic [31:0] FO_FAULT11_FAILOVER = 32'h0000_002B;
localparam int FO_FAULT_ACCESS = 11;

int fo_inputs[$];
logic [31:0] fo_words[int];

// Commit the failover settings and the fault_in words of the test
task automatic fo_configure(input int lockout_slots, input logic [31:0] band);
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  agent.unlock();
  writes.push_back(cw(A_FO_CTRL, 32'(lockout_slots)));
  writes.push_back(cw(A_DET_WIN, FO_DET_WIN));
  writes.push_back(cw(A_XC_BAND, band));
  // a one-slot grace period, so that no later confirmation rolls the set back
  writes.push_back(cw(A_GRACE, 32'd1));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 11), FO_FAULT11_FAILOVER));
  foreach (fo_inputs[i]) writes.push_back(cw(A_FAULT_CFG + 12'(4 * (32 + fo_inputs[i])), fo_words[fo_inputs[i]]));
  commit(writes, error);
  check(!error, "failover configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
endtask

// Inputs with random reaction words, half of them with the failover reaction
task automatic fo_pick_inputs(input int count);
  wtb_fault_injection injection;
  injection = new();
  injection.allow_failover = 1'b1;
  while (fo_inputs.size() < count) begin
    int index;
    index = $urandom_range(0, 31);
    if (!fo_words.exists(index)) begin
      check(injection.randomize() with { failover == (fo_inputs.size() % 2 == 0); }, "fault word randomized");
      fo_inputs.push_back(index);
      fo_words[index] = injection.cfg_word();
    end
  end
endtask

// clk_sys requests are kept away from slot ticks, so that the model knows their order
task automatic fo_wait_mid_slot();
  while (!ref_logic_running || model.tick % SLOT_TICKS < 64 || model.tick % SLOT_TICKS > 900) wait_ticks(1);
endtask

task automatic fo_switch(input bit to_secondary);
  fo_wait_mid_slot();
  agent.unlock();
  wr(A_CTRL, to_secondary ? 32'h2 : 32'h4);
endtask

// An access violation, a clk_sys fault whose level rises with the erroring transfer
task automatic fo_access_violation();
  fo_wait_mid_slot();
  wr(A_LOCK, 32'h0);
  wr_expect(A_GRACE, 32'h5, 1'b1, "locked shadow write");
  fo.sys_fault_event(FO_FAULT_ACCESS);
  agent.unlock();
endtask

// A commit of FO_CTRL that changes sel_secondary, with a new lockout length
task automatic fo_select_commit(input bit to_secondary, input int lockout_slots);
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  agent.unlock();
  writes.push_back(cw(A_FO_CTRL, {15'h0, to_secondary, 16'(lockout_slots)}));
  commit(writes, error);
  check(!error, "FO_CTRL commit accepted");
  wait_commit_done(2, done_tick);
endtask

task automatic fo_pulse(input int index, input int high_ticks);
  @(negedge clk_ref);
  fault_in[index] = 1'b1;
  wait_ticks(high_ticks);
  @(negedge clk_ref);
  fault_in[index] = 1'b0;
endtask

// Wait until the model's first reading is back on the primary and the output shows it
task automatic fo_wait_primary(input int slots, input string what);
  longint limit;
  limit = sys_edges + longint'(slots) * 7400;
  while ((fo.candidates[0].state != CTL_PRIMARY || tb_status[0] !== 1'b0) && sys_edges < limit) @(posedge clk_sys);
  check(fo.candidates[0].state == CTL_PRIMARY && tb_status[0] === 1'b0, what);
endtask

task automatic fo_wait_state(input ctl_state_e state, input int slots, input string what);
  longint limit;
  limit = sys_edges + longint'(slots) * 7400;
  while (fo.candidates[0].state != state && sys_edges < limit) @(posedge clk_sys);
  check(fo.candidates[0].state == state, what);
endtask

// The model covers only these failover causes; a detector, band or guard fault would be a cause
// it does not predict
task automatic fo_final_check();
  logic [31:0] data;
  rd(A_FAULT_STATUS_LO, data);
  check(data[6:3] == 4'h0 && !data[12], $sformatf("no detector, band or guard fault, FAULT_STATUS_LO %h", data));
  check(fo.checks > 0, "failover model checked the output");
endtask

// Random fault_in pulses and levels, manual switches, source-select commits and access
// violations, inside and outside the lockout
task automatic test_fo_predict();
  int events;
  int counts[string];
  bit selected;
  reseed_from_plusarg();
  if (!$value$plusargs("events=%d", events)) events = 30;
  fo.enabled = 1'b1;
  fo_pick_inputs(6);
  fo_configure(1, 32'h01F4_0000);
  clear_fault_status();
  selected = 1'b0;
  for (int e = 0; e < events; e++) begin
    int roll;
    roll = $urandom_range(0, 99);
    if (roll < 40) begin
      int index;
      bit level;
      index = fo_inputs[$urandom_range(0, fo_inputs.size() - 1)];
      level = $urandom_range(0, 1);
      counts[level ? "fault_in level" : "fault_in pulse"]++;
      fo_pulse(index, level ? $urandom_range(300, 2500) : $urandom_range(2, 40));
    end else if (roll < 60) begin
      bit to_secondary;
      to_secondary = $urandom_range(0, 1);
      counts[to_secondary ? "switch to the secondary" : "switch to the primary"]++;
      fo_switch(to_secondary);
    end else if (roll < 72) begin
      selected = !selected;
      counts[selected ? "commit of sel_secondary" : "commit of sel_primary"]++;
      fo_select_commit(selected, $urandom_range(1, 3));
    end else if (roll < 84) begin
      counts["access violation"]++;
      fo_access_violation();
    end
    wait_ticks($urandom_range(0, 2 * SLOT_TICKS));
  end

  // back to the primary with nothing pending
  fo_select_commit(1'b0, 1);
  fo_switch(1'b0);
  fo_wait_primary(12, "back on the primary at the end");
  foreach (counts[kind]) $display("fo predict: %0d x %s", counts[kind], kind);
  fo_final_check();
endtask

// A failover input flapping at periods near the slot length: each rise is confirmed and logged
// once, and the failback comes only after a whole low slot and the lockout
task automatic test_fo_flap();
  int index;
  int rises;
  int lockout_slots;
  int failbacks;
  longint last_fall_tick;
  longint fall_ticks[$];
  reseed_from_plusarg();
  fo.enabled = 1'b1;
  index = $urandom_range(0, 31);
  fo_inputs.push_back(index);
  fo_words[index] = 32'h0000_002B;
  lockout_slots = 2;
  fo_configure(lockout_slots, 32'h01F4_0000);
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();
  rises = 0;
  failbacks = 0;
  last_fall_tick = -1;
  fork
    begin
      for (int i = 0; i < 24; i++) begin
        @(negedge clk_ref);
        fault_in[index] = 1'b1;
        rises++;
        wait_ticks($urandom_range(100, 900));
        @(negedge clk_ref);
        fault_in[index] = 1'b0;
        fall_ticks.push_back(model.tick);
        wait_ticks($urandom_range(600, 1600));
        if (i % 6 == 5) drain_log();
      end
      fo_wait_primary(2 + lockout_slots + 2, "failback after the last fall");
    end
    // every failback comes at least one whole slot plus the lockout after the last fall
    forever begin
      @(negedge tb_status[0]);
      failbacks++;
      if (fall_ticks.size() > 0)
        check(model.tick >= fall_ticks[$] + longint'(lockout_slots + 1) * SLOT_TICKS,
              $sformatf("failback at tick %0d, last fall at tick %0d", model.tick, fall_ticks[$]));
    end
  join_any
  disable fork;
  wait_ticks(40);
  drain_log();
  $display("fo flap: %0d rises, %0d logged, %0d failbacks", rises, count_log(32 + index), failbacks);
  check(count_log(32 + index) == rises, $sformatf("fault_in[%0d] logged %0d times, rose %0d times", index,
                                                   count_log(32 + index), rises));
  check(failbacks > 0, "the controller failed back at least once");
  fo_final_check();
endtask

// clk_ref outage of the given kind and length in ns. The model hears of the reset from the pin
// and of the stall from the reference model's declaration.
task automatic fo_ref_outage(input bit reset, input int length_ns);
  slot_disturbed = 1'b1;
  if (reset) begin
    rst_ref_n = 1'b0;
    model.ref_reset_event();
    #(length_ns);
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    model.ref_release_event();
    slots_since_reset = 0;
    have_boundary = 1'b0;
  end else begin
    u_osc_ref.stop();
    model.ref_stop_event();
    model.ref_state_unknown($realtime + real'(length_ns) + 2000.0);
    // declared lost within LOST_REF + 4 clk_sys cycles of the last edge
    #100;
    model.ref_declared_event();
    #(length_ns - 100);
    u_osc_ref.start();
    model.ref_start_event();
  end
endtask

// The output while the secondary fails on the secondary: tb_valid low, both_bad set, tb_time
// frozen, and afterwards a resume from the frozen value that leaves the outage out
task automatic fo_watch_freeze(input int length_ns, input string what);
  logic [95:0] frozen;
  int          cycles;
  bit          seen;
  seen = 1'b0;
  cycles = 0;
  fork
    begin
      wait (tb_status[1] === 1'b1);
      seen = 1'b1;
      // the interpolator is at its clamp by the time clk_ref is declared away
      wait_sys(20);
      frozen = tb_time;
      while (tb_status[1] === 1'b1) begin
        @(posedge clk_sys);
        cycles++;
        if (tb_status[1] === 1'b1) begin
          check(tb_valid === 1'b0, {what, ": tb_valid low while both sources are distrusted"});
          check(tb_time == frozen, $sformatf("%s: tb_time moved from %h to %h while frozen", what, frozen, tb_time));
        end
      end
      wait (tb_valid === 1'b1);
      @(posedge clk_sys);
      check(tb_time >= frozen && ns_of(tb_time - frozen) < real'(length_ns) / 2.0 + 1000.0,
            $sformatf("%s: output resumed %.1f ns after the frozen value, outage %0d ns", what,
                      ns_of(tb_time - frozen), length_ns));
    end
    begin
      wait_slots(2);
    end
  join_any
  disable fork;
  check(seen, {what, ": both_bad set"});
  $display("fo both: %s, frozen for %0d cycles", what, cycles);
endtask

// The secondary fails during a failover: a stall or reset of clk_ref a few ticks after the
// failover request, or after a manual switch
task automatic test_fo_both();
  int index;
  reseed_from_plusarg();
  fo.enabled = 1'b1;
  index = $urandom_range(0, 31);
  fo_inputs.push_back(index);
  fo_words[index] = 32'h0000_002B;
  fo_configure(2, FO_WIDE_BAND);
  clear_fault_status();
  for (int round = 0; round < 4; round++) begin
    bit reset;
    int length_ns;
    reset = round % 2;
    length_ns = $urandom_range(2000, 6000);
    fo_wait_mid_slot();
    if (round < 2) begin
      @(negedge clk_ref);
      fault_in[index] = 1'b1;
      // the request reaches the bundle three edges after the first sample
      wait_ticks(5 + $urandom_range(0, 3));
    end else begin
      fo_switch(1'b1);
      wait_sys($urandom_range(0, 12));
    end
    fork
      fo_ref_outage(reset, length_ns);
      fo_watch_freeze(length_ns, $sformatf("round %0d, clk_ref %s of %0d ns", round, reset ? "reset" : "stall",
                                           length_ns));
    join
    check(tb_status[0] === 1'b1, "still on the secondary after the outage");
    wait_slots(5);
    @(negedge clk_ref);
    fault_in[index] = 1'b0;
    if (round >= 2) fo_switch(1'b0);
    fo_wait_primary(12, "back on the primary");
  end
  fo_final_check();
endtask

// The model's re-phase after a quiet slot lasts from the slot tick's clk_ref edge to the next one,
// so an outage in it is timed from that edge. A stall stops the clock in its high phase, and a
// reset waits until clk_sys has surely observed the slot tick.
localparam real FO_REPHASE_STALL_NS = 4.0;
localparam real FO_REPHASE_RESET_NS = 14.0;

// A clk_ref reset and a stall in every controller state. The request held over the outage keeps
// the holdover until three slot ticks after clk_ref returns.
task automatic test_fo_refreset();
  int index;
  logic [31:0] data;
  reseed_from_plusarg();
  fo.enabled = 1'b1;
  index = $urandom_range(0, 31);
  fo_inputs.push_back(index);
  fo_words[index] = 32'h0000_002B;
  fo_configure(2, 32'h01F4_0000);
  clear_fault_status();
  for (int round = 0; round < 14; round++) begin
    bit reset;
    int scenario;
    int length_ns;
    string what;
    reset = round % 2;
    scenario = round / 2;
    length_ns = reset ? $urandom_range(200, 2000) : $urandom_range(300, 1500);
    fo_wait_mid_slot();
    case (scenario)
      0: what = "primary";
      1: begin
        what = "holdover, input high across the outage";
        @(negedge clk_ref);
        fault_in[index] = 1'b1;
        fo_wait_state(CTL_HOLDOVER, 1, "holdover on the input");
        wait_ticks($urandom_range(100, 600));
      end
      2: begin
        what = "holdover, input falls in the outage";
        @(negedge clk_ref);
        fault_in[index] = 1'b1;
        fo_wait_state(CTL_HOLDOVER, 1, "holdover on the input");
        wait_ticks($urandom_range(100, 600));
      end
      3: begin
        what = "re-phase";
        fo_switch(1'b1);
        fo_wait_state(CTL_REPHASE, 4, "re-phase after the switch");
        // after clk_sys has observed the re-phase tick and before the next edge
        #9;
      end
      4: begin
        what = "lockout";
        fo_switch(1'b1);
        fo_wait_state(CTL_LOCKOUT, 4, "lockout after the switch");
        wait_ticks($urandom_range(100, 600));
      end
      5: begin
        what = "ready";
        fo_switch(1'b1);
        fo_wait_state(CTL_READY, 6, "ready after the switch");
        fo_wait_mid_slot();
      end
      default: begin
        real delay_ns;
        what = "re-phase after an access violation";
        fo_access_violation();
        fo_wait_state(CTL_REPHASE, 3, "re-phase a whole low slot after the access violation");
        delay_ns = crystal_edge_time + (reset ? FO_REPHASE_RESET_NS : FO_REPHASE_STALL_NS) - $realtime;
        check(delay_ns > 0.0, $sformatf("re-phase seen %.3f ns after its slot tick", $realtime - crystal_edge_time));
        if (delay_ns > 0.0) #(delay_ns);
      end
    endcase
    $display("fo refreset: clk_ref %s of %0d ns in %s", reset ? "reset" : "stall", length_ns, what);
    if (scenario == 2) begin
      fork
        fo_ref_outage(reset, length_ns);
        begin
          #(length_ns / 2);
          fault_in[index] = 1'b0;
        end
      join
    end else begin
      fo_ref_outage(reset, length_ns);
    end
    // a ref-window access right after the release ends with an error or the reset value
    if (reset) rd(A_REF_SCRATCH, data);
    if (scenario == 1) begin
      wait_slots(5);
      @(negedge clk_ref);
      fault_in[index] = 1'b0;
    end
    if (scenario >= 3 && scenario <= 5) begin
      wait_slots(4);
      fo_switch(1'b0);
    end
    fo_wait_primary(16, {"back on the primary after the outage in ", what});
    wait_slots(1);
  end
  fo_final_check();
endtask

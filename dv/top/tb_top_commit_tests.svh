// Commit and rollback tests of the active set, included in tb_top

// Every word of the active or LKG set through the scoreboard
task automatic read_set_words(logic [11:0] set_offset);
  logic [31:0] data;
  for (int i = 0; i < CFG_WORDS; i++) rd(A_PRI_INC_LO + set_offset + 12'(4 * i), data);
endtask

// Two sets that differ in every word that can change without moving the timebase: set A is the
// reset set, set B moves each such word by a little. Fault 32 rolls back in both.
typedef logic [31:0] cfg_words_t[CFG_WORDS];

function automatic void whole_sets(output cfg_words_t set_a, output cfg_words_t set_b);
  for (int i = 0; i < CFG_WORDS; i++) begin
    bit mapped;
    logic [31:0] mask;
    logic [31:0] value;
    logic [11:0] offset;
    cfg_word_info(i, mapped, mask, value, EN_FRESH);
    if (!EN_SELFTEST && i == cfg_index(A_SELFTEST_CTRL)) begin
      mask  = 32'h0;
      value = 32'h0;
    end
    offset = A_PRI_INC_LO + 12'(4 * i);
    set_a[i] = value;
    set_b[i] = value;
    case (offset)
      A_PRI_INC_LO, A_SEC_INC_LO, A_DET_EXPECT, A_XC_LATENCY: set_b[i] = value + 32'd1;
      A_SLEW_RATE: set_b[i] = value - 32'd1;
      A_DET_WIN: set_b[i] = 32'h0000_100B;
      A_DET_FAST_THR: set_b[i] = 32'h0026_004C;
      A_DET_SLOW_THR: set_b[i] = 32'h003D_0060;
      A_DET_PHASE_THR: set_b[i] = 32'h0081_0102;
      A_DET_PHASE_LEAK: set_b[i] = 32'h0000_0190;
      A_DET_NOFM: set_b[i] = 32'h0022_4343;
      A_LOST_REF: set_b[i] = 32'd17;
      A_XC_BAND: set_b[i] = 32'h0190_0000;
      A_XC_NOFM: set_b[i] = 32'h0000_0043;
      A_SERVO_KP: set_b[i] = 32'h000A_4001;
      A_SERVO_KI: set_b[i] = 32'h000E_4001;
      A_SERVO_CLAMP: set_b[i] = value - 32'd1;
      A_FO_CTRL: set_b[i] = 32'd15;
      A_ERR_OUT: set_b[i] = 32'h0002_61A7;
      A_SELFTEST_CTRL: if (EN_SELFTEST) set_b[i] = 32'h0001_0005;
      default: begin
        if (offset >= A_FRESH && offset < A_FAULT_CFG) begin
          // disabled channels, so the limits have no effect
          if (mask != 32'h0) set_b[i] = (value ^ 32'h0000_0100) & mask;
        end else if (offset >= A_FAULT_CFG + 12'(4 * 26)) begin
          // disabled inputs, only the severity moves
          set_b[i] = value ^ 32'h0000_0002;
        end
      end
    endcase
    set_a[i] &= mask;
    set_b[i] &= mask;
    if (offset == A_FAULT_CFG + 12'(4 * 32)) begin
      set_a[i] = 32'h10B;
      set_b[i] = 32'h10B;
    end
    if (offset == A_GRACE) begin
      set_a[i] = 32'd2;
      set_b[i] = 32'd2;
    end
  end
endfunction

task automatic write_words(cfg_words_t words);
  agent.unlock();
  for (int i = 0; i < CFG_WORDS; i++) begin
    bit mapped;
    logic [31:0] mask;
    logic [31:0] value;
    cfg_word_info(i, mapped, mask, value, EN_FRESH);
    if (mapped && mask != 32'h0) wr(A_PRI_INC_LO + 12'(4 * i), words[i]);
  end
endtask

// Sweeps over every stored active word until the given tick. Each read that tells the two sets
// apart is classed as old or new, and the class may move from old to new once, at the load.
task automatic sweep_active(input cfg_words_t old_set, input cfg_words_t new_set, input longint until_tick,
                            input longint load_tick, input string what, output int sweeps);
  logic [31:0] data;
  longint last_old_tick;
  longint first_new_tick;
  int moves_back;
  int foreign;
  bit seen_new;
  last_old_tick = -1;
  first_new_tick = -1;
  moves_back = 0;
  foreign = 0;
  seen_new = 1'b0;
  sweeps = 0;
  while (model.tick < until_tick) begin
    for (int i = 0; i < CFG_WORDS; i++) begin
      if (old_set[i] == new_set[i]) continue;
      rd(A_PRI_INC_LO + ACTIVE_OFFSET + 12'(4 * i), data);
      if (data == old_set[i]) begin
        last_old_tick = model.tick;
        if (seen_new) moves_back++;
      end else if (data == new_set[i]) begin
        if (!seen_new) first_new_tick = model.tick;
        seen_new = 1'b1;
      end else begin
        foreign++;
        $display("ASSERTION FAILED: %s: active word 0x%03h = %h belongs to neither set (%h, %h)", what,
                 A_PRI_INC_LO + 12'(4 * i), data, old_set[i], new_set[i]);
      end
    end
    sweeps++;
  end
  if (load_tick >= 0)
    $display("whole: %s: %0d sweeps, the last old read %0d and the first new read %0d ticks from the load at %0d",
             what, sweeps, last_old_tick - load_tick, first_new_tick - load_tick, load_tick);
  else
    $display("whole: %s: %0d sweeps without a change", what, sweeps);
  check(foreign == 0, $sformatf("%s: every active word from one of the two sets", what));
  check(moves_back == 0, $sformatf("%s: %0d reads of the old set after the new one was seen", what, moves_back));
  if (load_tick >= 0) begin
    check(seen_new && last_old_tick <= load_tick + 1 && first_new_tick >= load_tick,
          $sformatf("%s: the set changed between ticks %0d and %0d, load at %0d", what, last_old_tick,
                    first_new_tick, load_tick));
  end else begin
    check(!seen_new, $sformatf("%s: the active set did not change", what));
  end
endtask

// The active set read word by word without pause across commits, LKG updates and a rollback.
// Every sweep must hold one set, and the set may change only at the load tick.
task automatic test_commit_whole();
  cfg_words_t set_a;
  cfg_words_t set_b;
  logic [31:0] data;
  bit error;
  int sweeps;
  int total_sweeps;
  int differing;
  longint boundary;
  longint done_tick;
  bit on_b;
  whole_sets(set_a, set_b);
  on_b = 1'b0;
  differing = 0;
  for (int i = 0; i < CFG_WORDS; i++) if (set_a[i] != set_b[i]) differing++;
  $display("whole: the two sets differ in %0d words", differing);
  total_sweeps = 0;
  agent.driver.max_gap = 2;
  wait_slots(2);
  clear_fault_status();

  // set A, with fault 32 sensitive, as the starting point
  write_words(set_a);
  wait_tick_phase(100);
  agent.write_err(A_CTRL, 32'h1, error);
  check(!error, "set A accepted");
  wait_commit_done(2, done_tick);
  wait_slots(3);

  // commits from A to B and back, and a rollback of the third, which stays on the old set
  for (int round = 0; round < 4; round++) begin
    cfg_words_t old_set;
    cfg_words_t new_set;
    bit roll;
    old_set = on_b ? set_b : set_a;
    new_set = on_b ? set_a : set_b;
    roll = (round == 2);
    write_words(new_set);
    wait_tick_phase(700);
    agent.write_err(A_CTRL, 32'h1, error);
    check(!error, $sformatf("round %0d: commit accepted", round));
    boundary = model.commit_boundary;
    // the load, with sweeps from 300 ticks before it
    sweep_active(old_set, new_set, boundary + 300, boundary, $sformatf("round %0d commit", round), sweeps);
    total_sweeps += sweeps;
    if (roll) begin
      longint rollback;
      // a fault_in pulse in the first slot of the grace period rolls back to the old set
      @(negedge clk_ref);
      fault_in[0] = 1'b1;
      wait_ticks(4);
      @(negedge clk_ref);
      fault_in[0] = 1'b0;
      wait_ticks(4);
      check(model.rollback_pending, "model expects a rollback");
      rollback = model.rollback_tick;
      sweep_active(new_set, old_set, rollback + 300, rollback, "rollback", sweeps);
      total_sweeps += sweeps;
      rd(A_STATUS, data);
      check(data[3:0] == 4'(CS_ROLLED_BACK), $sformatf("commit_status %0d after the rollback", data[3:0]));
      // no LKG update follows a rollback, and the active set holds
      sweep_active(old_set, new_set, model.tick + 2 * SLOT_TICKS + 300, -1, "after the rollback", sweeps);
      total_sweeps += sweeps;
      wr(A_SYS_FAULT, 32'h1 << SF_ROLLBACK);
    end else begin
      // through the grace period and its LKG update, with no change of the active set
      sweep_active(new_set, old_set, model.grace_end_tick + 300, -1, $sformatf("round %0d grace", round),
                   sweeps);
      total_sweeps += sweeps;
      read_set_words(LKG_OFFSET);
      on_b = !on_b;
    end
    wait_slots(1);
    agent.unlock();
    clear_fault_status();
  end
  $display("whole: %0d sweeps of the active set, %0d LKG updates and %0d rollbacks in the model", total_sweeps,
           model.lkg_updates, model.rollbacks);
  check(model.rollbacks == 1, "one rollback");
endtask

// Neighbours of a rollback within the grace period, with fault_in pulses the model places
// exactly. Fault 32 is sensitive and fault 33 is not.
task automatic pulse_fault_in(int index, longint confirm_tick);
  // the status edge comes two edges after the first edge that samples the pin
  do @(negedge clk_ref); while (model.tick + 3 < confirm_tick);
  fault_in[index] = 1'b1;
  wait_ticks(4);
  @(negedge clk_ref);
  fault_in[index] = 1'b0;
endtask

task automatic commit_grace(int serial, int grace, output longint boundary);
  cfg_write_t writes[$];
  bit error;
  wait_tick_phase(300);
  writes.push_back(cw(A_SERVO_KP, 32'h000A_4000 + 32'(serial)));
  writes.push_back(cw(A_GRACE, 32'(grace)));
  commit(writes, error);
  check(!error, $sformatf("commit %0d accepted", serial));
  boundary = model.commit_boundary;
endtask

task automatic setup_edge_faults();
  cfg_write_t writes[$];
  bit error;
  longint done_tick;
  agent.unlock();
  wait_slots(2);
  wait_tick_phase(100);
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 32), 32'h10B));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 33), 32'h00B));
  writes.push_back(cw(A_GRACE, 32'd1));
  commit(writes, error);
  check(!error, "setup commit accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
  clear_fault_status();
endtask

// The log is drained as the test goes, so that it never fills, and fault 9 is counted
int edge_rollbacks_logged = 0;

task automatic drain_edge_log();
  agent.unlock();
  drain_log();
  edge_rollbacks_logged += count_log(FAULT_ROLLBACK);
  log_read.delete();
endtask

task automatic check_rollbacks_logged();
  check(edge_rollbacks_logged == model.rollback_requests,
        $sformatf("fault 9 logged %0d times for %0d rollbacks", edge_rollbacks_logged,
                  model.rollback_requests));
endtask

// A sensitive confirmation from two edges before to two edges after the end of a grace period of
// G slots. Before the edge of S + 1024 * G it rolls back at S + 1024 * G, the last cycle of the
// grace period included. From that edge on it is after the grace period.
task automatic test_grace_end();
  logic [31:0] data;
  int serial;
  longint boundary;
  setup_edge_faults();
  serial = 1;
  for (int grace = 1; grace <= 2; grace++) begin
    for (int d = -2; d <= 2; d++) begin
      longint end_tick;
      longint expected_load;
      longint seen_tick;
      int rollbacks_before;
      rollbacks_before = model.rollbacks;
      commit_grace(serial++, grace, boundary);
      end_tick = boundary + longint'(SLOT_TICKS) * grace;
      expected_load = (d < 0) ? end_tick : -1;
      pulse_fault_in(0, end_tick + d);
      wait_ticks(2);
      check((model.rollback_requests > 0 && model.rollback_request_tick == end_tick + d) == (d < 0),
            $sformatf("grace %0d, confirmation at %0d: model request", grace, d));
      if (d < 0)
        check(model.rollback_tick == expected_load, $sformatf("grace %0d, confirmation at %0d: model loads at %0d",
                                                              grace, d, model.rollback_tick - end_tick));
      // STATUS polled through the next slot boundary
      seen_tick = -1;
      while (model.tick < end_tick + SLOT_TICKS + 40) begin
        rd(A_STATUS, data);
        if (data[3:0] == 4'(CS_ROLLED_BACK) && seen_tick < 0) seen_tick = model.tick;
        wait_ticks(2);
      end
      $display("edges: grace %0d, confirmation %0d ticks from its end: rollback seen %0d ticks after the end",
               grace, d, (seen_tick < 0) ? -1 : seen_tick - end_tick);
      if (expected_load < 0) begin
        check(seen_tick < 0, $sformatf("grace %0d, confirmation %0d ticks after the end: no rollback", grace, d));
      end else begin
        check(seen_tick >= expected_load && seen_tick <= expected_load + 8,
              $sformatf("grace %0d, confirmation %0d ticks from the end: rollback seen at %0d, expected at %0d",
                        grace, d, seen_tick - end_tick, expected_load - end_tick));
      end
      check((model.rollbacks != rollbacks_before) == (expected_load >= 0), "model rollback as the rule says");
      read_set_words(LKG_OFFSET);
      rd(A_SERVO_KP + ACTIVE_OFFSET, data);
      drain_edge_log();
      clear_fault_status();
      wait_slots(1);
    end
  end
  check_rollbacks_logged();

  // A commit written in the first slot of a grace period of one slot loads at its end. The LKG
  // set takes the old active set first, then the active set takes the new one.
  begin
    logic [31:0] first_kp;
    logic [31:0] second_kp;
    longint done_tick;
    longint end_tick;
    int updates_before;
    commit_grace(serial++, 1, boundary);
    first_kp = 32'h000A_4000 + 32'(serial - 1);
    wait_commit_done(2, done_tick);
    end_tick = model.grace_end_tick;
    updates_before = model.lkg_updates;
    commit_grace(serial++, 1, boundary);
    second_kp = 32'h000A_4000 + 32'(serial - 1);
    $display("edges: second commit loads at %0d, the grace period of the first ends at %0d", boundary, end_tick);
    check(boundary == end_tick, "the second commit loads at the end of the first grace period");
    while (model.tick < end_tick - 30) begin
      rd(A_SERVO_KP + LKG_OFFSET, data);
      wait_ticks(8);
    end
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data != first_kp, $sformatf("LKG SERVO_KP %h before the end of the grace period", data));
    while (model.tick < end_tick + 30) wait_ticks(4);
    check(model.lkg_updates == updates_before + 1, "model updates the LKG set at the load");
    rd(A_STATUS, data);
    check(!data[STATUS_PENDING] && data[3:0] == 4'(CS_OK), $sformatf("STATUS %h after the load", data));
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data == first_kp, $sformatf("LKG SERVO_KP %h at the load, expected the first commit's %h", data,
                                      first_kp));
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == second_kp, $sformatf("active SERVO_KP %h at the load, expected %h", data, second_kp));
    read_set_words(LKG_OFFSET);
    read_set_words(ACTIVE_OFFSET);
    // and the second commit's own grace period ends with its LKG update
    while (model.tick < end_tick + SLOT_TICKS + 30) wait_ticks(8);
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data == second_kp, $sformatf("LKG SERVO_KP %h after the second grace period", data));
  end
endtask

// Neighbours of a rollback within the grace period, with fault_in pulses the model places
// exactly (fault 32 is sensitive and fault 33 is not), and the missing pair of a clk_sys stall
task automatic test_rollback_edges();
  logic [31:0] data;
  bit error;
  int serial;
  int rollbacks_before;
  longint boundary;
  longint done_tick;
  setup_edge_faults();
  serial = 1;

  // a sensitive fault just after the grace period: the LKG update, no rollback
  rollbacks_before = model.rollbacks;
  commit_grace(serial++, 1, boundary);
  pulse_fault_in(0, boundary + SLOT_TICKS + 3);
  wait_slots(2);
  wait_ticks(20);
  rd(A_STATUS, data);
  check(data[3:0] == 4'(CS_OK), $sformatf("commit_status %0d after a fault past the grace period", data[3:0]));
  check(model.rollbacks == rollbacks_before, "no rollback for a fault past the grace period");
  rd(A_SERVO_KP + LKG_OFFSET, data);
  check(data == 32'h000A_4000 + 32'(serial - 1), $sformatf("LKG SERVO_KP %h after the grace period", data));
  drain_edge_log();
  clear_fault_status();

  // a fault that is not sensitive, within the grace period: no rollback, the LKG update follows
  rollbacks_before = model.rollbacks;
  commit_grace(serial++, 2, boundary);
  pulse_fault_in(1, boundary + SLOT_TICKS / 2);
  wait_slots(3);
  wait_ticks(20);
  rd(A_STATUS, data);
  check(data[3:0] == 4'(CS_OK), $sformatf("commit_status %0d after a fault that is not sensitive", data[3:0]));
  check(model.rollbacks == rollbacks_before, "no rollback for a fault that is not sensitive");
  read_set_words(LKG_OFFSET);
  rd(A_SERVO_KP + LKG_OFFSET, data);
  check(data == 32'h000A_4000 + 32'(serial - 1), $sformatf("LKG SERVO_KP %h after the clean grace period", data));
  agent.unlock();
  clear_fault_status();

  // a rollback and a pending commit at one slot boundary: the rollback loads first, and the
  // commit one slot later, which starts its own grace period
  begin
    cfg_write_t writes[$];
    longint rollback;
    logic [31:0] good_kp;
    rd(A_SERVO_KP + LKG_OFFSET, good_kp);
    commit_grace(serial++, 2, boundary);
    wait_commit_done(2, done_tick);
    pulse_fault_in(0, boundary + 200);
    wait_ticks(8);
    check(model.rollback_pending, "model expects a rollback");
    rollback = model.rollback_tick;
    writes.push_back(cw(A_SERVO_KP, 32'h000A_4000 + 32'(serial++)));
    writes.push_back(cw(A_GRACE, 32'd1));
    commit(writes, error);
    check(!error, "commit before the rollback accepted");
    $display("edges: rollback at %0d, commit written at %0d loads at %0d", rollback - boundary,
             model.tick - boundary, model.commit_boundary - boundary);
    check(model.commit_boundary == rollback + SLOT_TICKS, "the commit loads one slot after the rollback");
    while (model.tick < rollback + 40) begin
      rd(A_SERVO_KP + ACTIVE_OFFSET, data);
      rd(A_STATUS, data);
      wait_ticks(4);
    end
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == good_kp, $sformatf("active SERVO_KP %h after the rollback, expected %h", data, good_kp));
    rd(A_STATUS, data);
    check(data[STATUS_PENDING] && data[3:0] == 4'(CS_PENDING), $sformatf("STATUS %h: the commit still pending", data));
    rd(A_SYS_FAULT, data);
    check(data[SF_ROLLBACK], "SYS_FAULT rollback bit set");
    wait_commit_done(2, done_tick);
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == 32'h000A_4000 + 32'(serial - 1), $sformatf("active SERVO_KP %h after the delayed commit", data));
    wait_slots(2);
    wait_ticks(20);
    read_set_words(LKG_OFFSET);
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data == 32'h000A_4000 + 32'(serial - 1), "the delayed commit becomes the LKG set");
  end

  // The missing-pair fault made sensitive, with reset_req as its only reaction, so that the
  // model tells it from fault 0 of the same clk_sys stall, which raises irq
  begin
    cfg_write_t writes[$];
    int requests_before;
    wait_slots(1);
    agent.unlock();
    clear_fault_status();
    wait_tick_phase(300);
    writes.push_back(cw(A_FAULT_CFG + 12'(4 * 7), 32'h145));
    writes.push_back(cw(A_GRACE, 32'd3));
    commit(writes, error);
    check(!error, "commit of the sensitive missing pair accepted");
    boundary = model.commit_boundary;
    wait_commit_done(2, done_tick);
    model.told_causes = 64'h81;
    requests_before = model.rollback_requests;
    wait_tick_phase(400);
    slot_disturbed = 1'b1;
    u_osc_sys.stop();
    #600;
    u_osc_sys.start();
    wait_ticks(40);
    $display("edges: clk_sys stall in the grace period, rollback requested %0d ticks after the load",
             model.rollback_request_tick - boundary);
    check(model.rollback_requests == requests_before + 1, "model expects a rollback for the missing pair");
    check(reset_req === 1'b1, "reset_req raised by the missing pair");
    wait_slots(2);
    slot_disturbed = 1'b1;
    wait_ticks(20);
    rd(A_STATUS, data);
    check(data[3:0] == 4'(CS_ROLLED_BACK), $sformatf("commit_status %0d after the missing pair", data[3:0]));
    rd(A_FAULT_CFG + ACTIVE_OFFSET + 12'(4 * 7), data);
    check(data == 32'h00D, $sformatf("active FAULT_CFG[7] %h after the rollback", data));
    read_set_words(LKG_OFFSET);
    model.told_causes = UNMODELLED_FAULTS;
  end

  drain_edge_log();
  check_rollbacks_logged();

  // A commit while clk_ref is in reset: the timeout copies the set, which stays pending until
  // clk_ref loads it at its first slot boundary and starts the grace period
  begin
    cfg_write_t writes[$];
    wait_slots(1);
    agent.unlock();
    wr(A_COMMIT_TIMEOUT, 32'd200);
    rst_ref_n = 1'b0;
    model.ref_reset_event();
    #100;
    writes.push_back(cw(A_SERVO_KP, 32'h000A_4000 + 32'(serial++)));
    writes.push_back(cw(A_GRACE, 32'd1));
    commit(writes, error);
    check(!error, "commit in the clk_ref reset accepted");
    repeat (40) begin
      rd(A_STATUS, data);
      rd(A_SERVO_KP + ACTIVE_OFFSET, data);
      wait_sys(10);
    end
    check(model.timeout_applied, "model applied the commit timeout");
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == 32'h000A_4000 + 32'(serial - 1), $sformatf("active SERVO_KP %h after the commit timeout", data));
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    model.ref_release_event();
    slots_since_reset = 0;
    have_boundary = 1'b0;
    wait_ticks(20);
    rd(A_STATUS, data);
    check(data[STATUS_PENDING], "the timed-out commit pending after the clk_ref reset");
    wait_commit_done(3, done_tick);
    $display("edges: commit timed out in the clk_ref reset loaded at tick %0d", done_tick);
    wait_slots(1);
    wait_ticks(20);
    read_set_words(LKG_OFFSET);
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data == 32'h000A_4000 + 32'(serial - 1), "the timed-out commit becomes the LKG set after its grace period");
  end
  $display("edges: %0d rollbacks, %0d LKG updates", model.rollbacks, model.lkg_updates);
endtask

// Loads missed by clk_sys: the slots of a long clk_sys stall stay excluded from the detector,
// and so do the two slots after it
task automatic mark_disturbed_until(longint until_tick);
  fork
    while (model.tick < until_tick) begin
      @(negedge clk_ref);
      slot_disturbed = 1'b1;
    end
  join_none
endtask

task automatic stall_sys_until(longint restart_tick);
  u_osc_sys.stop();
  model.sys_stop_event();
  do @(negedge clk_ref); while (model.tick < restart_tick);
  u_osc_sys.start();
  model.sys_start_event();
endtask

// clk_sys stopped over a commit load and over the end of its grace period of one slot. clk_sys
// takes the load at its restart, so the end of the grace period waits one slot. In the second
// round a sensitive fault in that extra slot rolls back at its end instead of the LKG update.
task automatic test_load_deferred();
  logic [31:0] data;
  logic [31:0] old_kp;
  logic [31:0] new_kp;
  int serial;
  int deferred_before;
  longint boundary;
  longint restart;
  setup_edge_faults();
  // the stall confirms faults 0 and 7, which are not sensitive
  model.told_causes = 64'h81;
  serial = 1;
  for (int roll = 0; roll < 2; roll++) begin
    rd(A_SERVO_KP + ACTIVE_OFFSET, old_kp);
    commit_grace(serial, 1, boundary);
    new_kp = 32'h000A_4000 + 32'(serial);
    serial++;
    deferred_before = model.deferred_loads;

    // stopped from 300 ticks before the load to 400 ticks after the end of the grace period
    wait_tick_phase(724);
    restart = boundary + SLOT_TICKS + 400;
    mark_disturbed_until(restart + 3 * SLOT_TICKS);
    stall_sys_until(restart);
    $display("deferred: round %0d, clk_sys stopped over the load at %0d and restarted at %0d", roll, boundary,
             restart);
    wait_ticks(20);
    check(model.deferred_loads == deferred_before + 1, "model defers the end of the grace period");
    rd(A_STATUS, data);
    check(!data[STATUS_PENDING] && data[3:0] == 4'(CS_OK), $sformatf("STATUS %h: the load taken at the restart",
                                                                        data));
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == new_kp, $sformatf("active SERVO_KP %h after the restart, expected %h", data, new_kp));
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data == old_kp, $sformatf("LKG SERVO_KP %h in the extra slot, expected %h", data, old_kp));
    if (roll == 1) begin
      pulse_fault_in(0, boundary + SLOT_TICKS + 700);
      wait_ticks(4);
      check(model.rollback_pending && model.rollback_tick == boundary + 2 * SLOT_TICKS,
            "model rolls back at the deferred end of the grace period");
    end

    // past the deferred end
    while (model.tick < boundary + 2 * SLOT_TICKS - 30) begin
      rd(A_SERVO_KP + LKG_OFFSET, data);
      wait_ticks(8);
    end
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data == old_kp, $sformatf("LKG SERVO_KP %h before the deferred end, expected %h", data, old_kp));
    while (model.tick < boundary + 2 * SLOT_TICKS + 30) wait_ticks(4);
    rd(A_STATUS, data);
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == ((roll == 1) ? old_kp : new_kp), $sformatf("round %0d: active SERVO_KP %h after the deferred end",
                                                             roll, data));
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data == ((roll == 1) ? old_kp : new_kp), $sformatf("round %0d: LKG SERVO_KP %h after the deferred end",
                                                             roll, data));
    rd(A_SYS_FAULT, data);
    check(data[SF_ROLLBACK] == (roll == 1), $sformatf("round %0d: SYS_FAULT %h", roll, data));
    read_set_words(LKG_OFFSET);
    wait_slots(3);
    drain_edge_log();
    wr(A_SYS_FAULT, 32'h1 << SF_ROLLBACK);
    clear_fault_status();
  end

  // clk_sys stopped over a commit load and over the rollback that a sensitive confirmation in
  // the first slot requests: the rollback waits one slot, like the end of the grace period
  rd(A_SERVO_KP + ACTIVE_OFFSET, old_kp);
  commit_grace(serial, 1, boundary);
  new_kp = 32'h000A_4000 + 32'(serial);
  serial++;
  deferred_before = model.deferred_loads;
  wait_tick_phase(724);
  restart = boundary + SLOT_TICKS + 400;
  mark_disturbed_until(restart + 3 * SLOT_TICKS);
  fork
    pulse_fault_in(0, boundary + 200);
  join_none
  stall_sys_until(restart);
  wait_ticks(20);
  $display("deferred: rollback requested at %0d, loads at %0d, %0d loads waited", model.rollback_request_tick - boundary,
           model.rollback_tick - boundary, model.deferred_loads - deferred_before);
  check(model.last_wait == WAIT_ROLLBACK && model.rollback_pending && model.rollback_tick == boundary + 2 * SLOT_TICKS,
        "model defers the rollback by one slot");
  rd(A_STATUS, data);
  check(!data[STATUS_PENDING] && data[3:0] == 4'(CS_OK), $sformatf("STATUS %h: the load taken at the restart", data));
  while (model.tick < boundary + 2 * SLOT_TICKS - 30) begin
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    wait_ticks(8);
  end
  rd(A_SERVO_KP + ACTIVE_OFFSET, data);
  check(data == new_kp, $sformatf("active SERVO_KP %h before the deferred rollback, expected %h", data, new_kp));
  while (model.tick < boundary + 2 * SLOT_TICKS + 30) wait_ticks(4);
  rd(A_STATUS, data);
  check(data[3:0] == 4'(CS_ROLLED_BACK), $sformatf("commit_status %0d after the deferred rollback", data[3:0]));
  rd(A_SERVO_KP + ACTIVE_OFFSET, data);
  check(data == old_kp, $sformatf("active SERVO_KP %h after the deferred rollback, expected %h", data, old_kp));
  rd(A_SYS_FAULT, data);
  check(data[SF_ROLLBACK], $sformatf("SYS_FAULT %h after the deferred rollback", data));
  read_set_words(ACTIVE_OFFSET);
  read_set_words(LKG_OFFSET);
  wait_slots(3);
  drain_edge_log();
  wr(A_SYS_FAULT, 32'h1 << SF_ROLLBACK);
  clear_fault_status();

  // A rollback due while clk_sys is stopped, with a commit pending behind it: the rollback is
  // not taken before the restart, so the commit waits a further slot
  begin
    cfg_write_t writes[$];
    logic [31:0] waiting_kp;
    longint done_tick;
    bit error;
    rd(A_SERVO_KP + ACTIVE_OFFSET, old_kp);
    commit_grace(serial, 2, boundary);
    serial++;
    wait_commit_done(2, done_tick);
    pulse_fault_in(0, boundary + 200);
    wait_ticks(8);
    check(model.rollback_pending && model.rollback_tick == boundary + SLOT_TICKS, "model expects a rollback");
    waiting_kp = 32'h000A_4000 + 32'(serial);
    serial++;
    writes.push_back(cw(A_SERVO_KP, waiting_kp));
    writes.push_back(cw(A_GRACE, 32'd1));
    commit(writes, error);
    check(!error, "commit behind the rollback accepted");
    check(model.commit_boundary == boundary + 2 * SLOT_TICKS, "the commit is due one slot after the rollback");
    deferred_before = model.deferred_loads;
    wait_tick_phase(724);
    restart = boundary + 2 * SLOT_TICKS + 400;
    mark_disturbed_until(restart + 3 * SLOT_TICKS);
    stall_sys_until(restart);
    wait_ticks(20);
    $display("deferred: commit behind a rollback loads at %0d, %0d loads waited", model.commit_boundary - boundary,
             model.deferred_loads - deferred_before);
    check(model.last_wait == WAIT_COMMIT && model.commit_boundary == boundary + 3 * SLOT_TICKS,
          "model defers the commit by one slot");
    rd(A_STATUS, data);
    check(data[STATUS_PENDING] && data[3:0] == 4'(CS_PENDING),
          $sformatf("STATUS %h: the commit still pending after the rollback", data));
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == old_kp, $sformatf("active SERVO_KP %h after the rollback taken at the restart, expected %h", data,
                                    old_kp));
    rd(A_SYS_FAULT, data);
    check(data[SF_ROLLBACK], $sformatf("SYS_FAULT %h after the rollback taken at the restart", data));
    while (model.tick < boundary + 3 * SLOT_TICKS - 30) begin
      rd(A_SERVO_KP + ACTIVE_OFFSET, data);
      rd(A_STATUS, data);
      wait_ticks(8);
    end
    while (model.tick < boundary + 3 * SLOT_TICKS + 30) wait_ticks(4);
    rd(A_STATUS, data);
    check(!data[STATUS_PENDING] && data[3:0] == 4'(CS_OK), $sformatf("STATUS %h after the deferred commit", data));
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == waiting_kp, $sformatf("active SERVO_KP %h after the deferred commit, expected %h", data,
                                        waiting_kp));
    while (model.tick < boundary + 4 * SLOT_TICKS + 30) wait_ticks(8);
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data == waiting_kp, $sformatf("LKG SERVO_KP %h after the grace period of the deferred commit", data));
    read_set_words(LKG_OFFSET);
    drain_edge_log();
    wr(A_SYS_FAULT, 32'h1 << SF_ROLLBACK);
    clear_fault_status();
  end
  check_rollbacks_logged();
  check(model.ambiguous_rises == 0, "every rise of a reaction pin attributed");
  model.told_causes = UNMODELLED_FAULTS;
endtask

// Output advances on the primary over the given clk_sys cycles, each against the increment. The
// first valid output after an invalid interval and the outputs the guard holds are left out.
task automatic check_advances(input logic [39:0] increment, input int cycles, input string what,
                              output int checked);
  logic [95:0] previous_time;
  logic [2:0] valid_history;
  bit held_before;
  int wrong;
  checked = 0;
  wrong = 0;
  valid_history = '0;
  held_before = 1'b1;
  @(negedge clk_sys);
  previous_time = tb_time;
  repeat (cycles) begin
    @(negedge clk_sys);
    valid_history = {valid_history[1:0], tb_valid};
    if (valid_history == 3'b111 && !tb_status[2] && !held_before && tb_status[3:0] == 4'h0) begin
      checked++;
      if (tb_time - previous_time != 96'(increment)) begin
        wrong++;
        if (wrong <= 4)
          check(1'b0, $sformatf("%s: tb_time advanced by %h, PRI_INC %h", what, tb_time - previous_time, increment));
      end
    end
    held_before = tb_status[2];
    previous_time = tb_time;
  end
  check(wrong == 0, $sformatf("%s: %0d of %0d advances off PRI_INC %h", what, wrong, checked, increment));
endtask

// Active set read back word by word against a set the model held
task automatic check_active_words(input logic [31:0] expected[CFG_WORDS], input string what);
  logic [31:0] data;
  int wrong;
  wrong = 0;
  for (int i = 0; i < CFG_WORDS; i++) begin
    bit mapped;
    logic [31:0] mask;
    logic [31:0] value;
    cfg_word_info(i, mapped, mask, value, EN_FRESH);
    if (!mapped) continue;
    rd(A_PRI_INC_LO + ACTIVE_OFFSET + 12'(4 * i), data);
    if ((data & mask) != (expected[i] & mask)) begin
      wrong++;
      check(1'b0, $sformatf("%s: active 0x%03h = %h, expected %h", what, A_PRI_INC_LO + 12'(4 * i), data,
                            expected[i] & mask));
    end
  end
  check(wrong == 0, $sformatf("%s: %0d active words differ from the LKG set", what, wrong));
endtask

// RR-3 at the top level. A set too tight for the clocks (the fast check over a single slot, with
// DET_EXPECT 8 counts high) is rolled back at the boundary after its confirmation, and clk_sys is
// stopped over that boundary. The set also raises PRI_INC by one LSB, so the output shows which
// set clk_sys uses. clk_sys must take the rollback at the first tick it observes after the
// restart, so a read 5 to 7 cycles after the restart, before a second tick can be observed,
// already finds the LKG set.
localparam int RBM_ROUNDS = 3;

task automatic test_rollback_missed();
  wtb_cfg_set set;
  logic [31:0] data;
  logic [31:0] lkg_words[CFG_WORDS];
  logic [39:0] lkg_increment;
  logic [39:0] bad_increment;
  bit error;
  longint done_tick;
  int deferred_before;
  int predicted_before[3];
  reseed_from_plusarg();
  agent.unlock();
  wait_slots(2);
  wait_tick_phase(100);

  // detector and band faults raise irq and roll back, but do not fail the output over
  begin
    cfg_write_t writes[$];
    for (int f = 3; f <= 6; f++) writes.push_back(cw(A_FAULT_CFG + 12'(4 * f), 32'h10B));
    writes.push_back(cw(A_GRACE, 32'd1));
    commit(writes, error);
    check(!error, "setup commit accepted");
    wait_commit_done(2, done_tick);
  end
  wait_slots(2);
  clear_fault_status();
  drain_log();
  log_read.delete();
  // the stalls confirm faults 0 and 7, which are not sensitive
  model.told_causes = (64'h1 << 0) | (64'h1 << 7);
  deferred_before = model.deferred_loads;
  set = new();

  for (int round = 0; round < RBM_ROUNDS; round++) begin
    string what;
    longint boundary;
    longint rollback;
    longint restart;
    int rollbacks_before;
    int requests_before;
    int checked;
    int slow_level;
    logic [95:0] time_before;
    realtime stop_time;
    real lead_ns;
    real expected_ns;
    real seen_ns;
    what = $sformatf("round %0d", round);
    for (int slot = 0; slot < 10 && model.det.over_within(8); slot++) wait_slots(1);
    check(!model.det.over_within(8), $sformatf("%s: no over evaluation left in the detector histories", what));
    check(irq === 1'b0, $sformatf("%s: irq low before the commit", what));
    lkg_words = model.lkg;
    lkg_increment = model.pri_inc();
    check(model.active == model.lkg, $sformatf("%s: model active set is the LKG set", what));
    for (int i = 0; i < 3; i++) predicted_before[i] = model.det.confirmations[i];
    rollbacks_before = model.rollbacks;
    requests_before = model.rollback_requests;

    // the too-tight set
    slow_level = model.det.window_value(16);
    set.slow_level = (slow_level < 0) ? -slow_level : slow_level;
    check(set.randomize() with { kind == SET_NOMINAL; }, "set randomized");
    make_too_tight(set, ROLL_FAST);
    set.pri_inc = lkg_increment + 40'd1;
    bad_increment = set.pri_inc;
    $display("rollback missed: %s, %s", what, set.describe());
    write_set(set);
    commit_mid_slot(error);
    check(!error, $sformatf("%s: commit accepted", what));
    boundary = model.commit_boundary;
    wait_commit_done(3, done_tick);
    check(done_tick >= 0 && done_tick <= boundary + 16, $sformatf("%s: commit of boundary %0d loaded by tick %0d",
                                                                 what, boundary, done_tick));
    // the new increment reaches the output 13 cycles after the load
    wait_sys(16);
    check_advances(bad_increment, 200, {what, ", new set"}, checked);
    check(checked >= 150, $sformatf("%s: %0d advances checked with the new set", what, checked));

    // the model places the rollback after the fast check confirms
    while (!model.rollback_pending && model.tick < boundary + longint'(set.grace) * SLOT_TICKS) wait_ticks(4);
    check(model.rollback_pending, $sformatf("%s: model requests a rollback in the grace period", what));
    rollback = model.rollback_tick;
    $display("rollback missed: %s, load at %0d, requested at %0d, rollback due at %0d", what, boundary,
             model.rollback_request_tick, rollback);
    check(rollback > boundary && (rollback - boundary) % SLOT_TICKS == 0 &&
          rollback <= boundary + longint'(set.grace) * SLOT_TICKS,
          $sformatf("%s: rollback due %0d ticks after the load", what, rollback - boundary));
    read_lead_ns(lead_ns);

    // clk_sys stopped 50 to 400 ticks before the rollback tick and restarted 20 to 700 ticks after it
    restart = rollback + longint'($urandom_range(20, 700));
    do @(negedge clk_ref); while (model.tick < rollback - longint'($urandom_range(50, 400)));
    #(real'($urandom_range(0, 19_999)) / 1000.0);
    @(negedge clk_sys);
    time_before = tb_time;
    stop_time = $realtime;
    mark_disturbed_until(restart + 3 * SLOT_TICKS);
    u_osc_sys.stop();
    model.sys_stop_event();
    do @(negedge clk_ref); while (model.tick < restart);
    #(real'($urandom_range(0, 19_999)) / 1000.0);
    u_osc_sys.start();
    model.sys_start_event();
    check(model.rollbacks == rollbacks_before + 1, $sformatf("%s: model rolled back in clk_ref", what));

    wait_sys(5);
    agent.access(A_PRI_INC_LO + ACTIVE_OFFSET, 1'b0, 32'h0, data, error, 4'h0, 3'b001, 1'b1);
    $display("rollback missed: %s, stopped %.0f ns, active PRI_INC_LO %h 7 cycles after the restart", what,
             $realtime - stop_time, data);
    check(!error && data == lkg_increment[31:0], $sformatf("%s: active PRI_INC_LO %h right after the restart, LKG %h",
                                                           what, data, lkg_increment[31:0]));
    agent.access(A_STATUS, 1'b0, 32'h0, data, error, 4'h0, 3'b001, 1'b1);
    check(!data[STATUS_PENDING] && data[3:0] == 4'(CS_ROLLED_BACK),
          $sformatf("%s: STATUS %h right after the restart", what, data));
    check_advances(lkg_increment, 400, {what, ", after the restart"}, checked);
    check(checked >= 300, $sformatf("%s: %0d advances checked after the restart", what, checked));

    // The primary was reloaded from the secondary, so the output continues from its value before
    // the stall by the time elapsed, less the lead of the primary before it.
    @(negedge clk_sys);
    expected_ns = ($realtime - stop_time) - lead_ns;
    seen_ns = ns_of(tb_time - time_before);
    $display("rollback missed: %s, output advanced %.3f ns over the stall, %.3f ns expected", what, seen_ns,
             expected_ns);
    check(seen_ns - expected_ns <= 2.0 * ns_of(96'(lkg_increment)) &&
          expected_ns - seen_ns <= 2.0 * ns_of(96'(lkg_increment)),
          $sformatf("%s: output %.3f ns off the elapsed time", what, seen_ns - expected_ns));

    // sets, status and log against the model
    rd(A_SYS_FAULT, data);
    check(data[SF_ROLLBACK], $sformatf("%s: SYS_FAULT %h after the restart", what, data));
    check_active_words(lkg_words, what);
    read_set_words(ACTIVE_OFFSET);
    read_set_words(LKG_OFFSET);
    check(model.last_rollback_tick == rollback && model.deferred_loads == deferred_before,
          $sformatf("%s: model took the rollback of %0d without a wait", what, rollback));
    wait_slots(2);
    agent.unlock();
    drain_log();
    check(count_log(FAULT_ROLLBACK) == model.rollback_requests - requests_before &&
          model.rollback_requests - requests_before == 1,
          $sformatf("%s: fault 9 logged %0d times, once expected", what, count_log(FAULT_ROLLBACK)));
    for (int f = 3; f <= 5; f++)
      check(count_log(f) == model.det.confirmations[f - 3] - predicted_before[f - 3],
            $sformatf("%s: fault %0d logged %0d times, model %0d", what, f, count_log(f),
                      model.det.confirmations[f - 3] - predicted_before[f - 3]));
    log_read.delete();
    clear_fault_status();
  end
  check(model.ambiguous_rises == 0, "every rise of a reaction pin attributed");
  check(dut.u_chk.decrease_count == 0, $sformatf("tb_time decreased %0d times", dut.u_chk.decrease_count));
  check(!tb_status[0], "still on the primary");
  model.told_causes = UNMODELLED_FAULTS;
endtask

// A commit pending when clk_ref is reset, for less than the commit timeout. The commit waits
// through the reset and loads at the first slot boundary after it, where its grace period starts.
// The reset comes before the commit's boundary in the first round and spans it in the second.
task automatic ref_reset_for(realtime length_ns);
  rst_ref_n = 1'b0;
  model.ref_reset_event();
  #(length_ns);
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;
endtask

task automatic test_commit_ref_reset();
  cfg_write_t writes[$];
  logic [31:0] data;
  logic [31:0] old_kp;
  logic [31:0] new_kp;
  bit error;
  longint boundary;
  setup_edge_faults();
  for (int round = 0; round < 2; round++) begin
    rd(A_SERVO_KP + ACTIVE_OFFSET, old_kp);
    new_kp = 32'h000A_4100 + 32'(round);
    wait_tick_phase(300);
    writes.delete();
    // about 11 us, longer than either reset
    writes.push_back(cw(A_COMMIT_TIMEOUT, 32'd4000));
    writes.push_back(cw(A_SERVO_KP, new_kp));
    writes.push_back(cw(A_GRACE, 32'd1));
    commit(writes, error);
    check(!error, $sformatf("round %0d: commit accepted", round));
    boundary = model.commit_boundary;
    wait_tick_phase((round == 0) ? 500 : 1000);
    ref_reset_for((round == 0) ? 400.0 : 1500.0);
    $display("ref reset: round %0d, commit due at %0d, clk_ref reset %s it", round, boundary,
             (round == 0) ? "before" : "across");
    wait_ticks(20);
    rd(A_STATUS, data);
    check(data[STATUS_PENDING] && data[3:0] == 4'(CS_PENDING) && !data[5],
          $sformatf("round %0d: STATUS %h after the reset, pending without the timeout", round, data));
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == old_kp, $sformatf("round %0d: active SERVO_KP %h before the load", round, data));
    while (model.tick < SLOT_TICKS - 30) begin
      rd(A_STATUS, data);
      wait_ticks(8);
    end
    while (model.tick < SLOT_TICKS + 30) wait_ticks(4);
    rd(A_STATUS, data);
    check(!data[STATUS_PENDING] && data[3:0] == 4'(CS_OK), $sformatf("round %0d: STATUS %h after tick 1024",
                                                                        round, data));
    rd(A_SERVO_KP + ACTIVE_OFFSET, data);
    check(data == new_kp, $sformatf("round %0d: active SERVO_KP %h after tick 1024", round, data));
    check(model.grace_running && model.grace_start_tick == SLOT_TICKS, "model starts the grace period at 1024");
    // the grace period of one slot ends with the LKG update
    while (model.tick < 2 * SLOT_TICKS + 30) wait_ticks(4);
    rd(A_SERVO_KP + LKG_OFFSET, data);
    check(data == new_kp, $sformatf("round %0d: LKG SERVO_KP %h after the grace period", round, data));
    read_set_words(ACTIVE_OFFSET);
    read_set_words(LKG_OFFSET);
    wait_slots(2);
    drain_edge_log();
    clear_fault_status();
  end
endtask

// A rollback load and a clk_ref reset that follows its boundary edge by 0.5 ns to 11 ns, with a
// commit pending and a commit timeout of 1 or 2 cycles. clk_sys may miss the announced rollback,
// but where it takes it and the timeout in one cycle the rollback goes first. In every case the
// timeout's copy of the shadow set must be the active set afterwards.
task automatic test_timeout_rollback();
  cfg_write_t writes[$];
  logic [31:0] data;
  logic [31:0] commit_kp;
  bit error;
  int serial;
  int seen;
  int missed;
  longint boundary;
  longint rollback;
  longint done_tick;
  setup_edge_faults();
  serial = 1;
  seen = 0;
  missed = 0;
  for (int timeout = 1; timeout <= 2; timeout++) begin
    for (int step = 0; step < 8; step++) begin
      realtime delay_ns;
      delay_ns = 0.5 + 1.5 * real'(step);
      commit_grace(serial++, 2, boundary);
      wait_commit_done(2, done_tick);
      pulse_fault_in(0, boundary + 200);
      wait_ticks(8);
      check(model.rollback_pending, "model expects a rollback");
      rollback = model.rollback_tick;
      commit_kp = 32'h000A_4000 + 32'(serial);
      serial++;
      writes.delete();
      writes.push_back(cw(A_COMMIT_TIMEOUT, 32'(timeout)));
      writes.push_back(cw(A_SERVO_KP, commit_kp));
      writes.push_back(cw(A_GRACE, 32'd1));
      commit(writes, error);
      check(!error, "commit before the rollback accepted");

      // the reset follows the edge of the rollback boundary
      do @(negedge clk_ref); while (model.tick < rollback - 1);
      @(posedge clk_ref);
      #(delay_ns);
      check(model.tick == rollback, $sformatf("reset after the edge of tick %0d, model at %0d", rollback,
                                              model.tick));
      ref_reset_for(200.0);
      wait_ticks(10);
      rd(A_SYS_FAULT, data);
      check(data[SF_TIMEOUT_APPLIED], $sformatf("timeout %0d, reset %.1f ns after the edge: SYS_FAULT %h",
                                                timeout, delay_ns, data));
      if (data[SF_ROLLBACK]) seen++;
      else missed++;
      $display("timeout rollback: timeout %0d, reset %.1f ns after the edge, rollback %s", timeout, delay_ns,
               data[SF_ROLLBACK] ? "taken" : "missed");
      rd(A_SERVO_KP + ACTIVE_OFFSET, data);
      check(data == commit_kp, $sformatf("timeout %0d, reset %.1f ns after the edge: active SERVO_KP %h, expected %h",
                                         timeout, delay_ns, data, commit_kp));
      rd(A_STATUS, data);
      check(data[STATUS_PENDING] && data[3:0] == 4'(CS_PENDING) && data[5],
            $sformatf("timeout %0d: STATUS %h after the reset", timeout, data));
      wait_commit_done(2, done_tick);
      rd(A_SERVO_KP + ACTIVE_OFFSET, data);
      agent.unlock();
      wr(A_SYS_FAULT, (32'h1 << SF_ROLLBACK) | (32'h1 << SF_TIMEOUT_APPLIED));
      wait_slots(1);
      clear_fault_status();
    end
  end
  $display("timeout rollback: the rollback taken in %0d resets and missed in %0d", seen, missed);
  check(seen > 0, "the sweep reaches the rollback load");
endtask

// Fault 13 never carries the failover reaction. A commit that gives it one is refused with
// CS_BAD_REACT whether or not the fault is enabled, after every other rule, and leaves the active
// set and the select alone.
task automatic both_bad_commit(input logic [31:0] fault_word, input cfg_write_t others[$],
                               input commit_status_e expected, input string what);
  cfg_write_t writes[$];
  logic [31:0] data;
  bit error;
  longint done_tick;
  writes = others;
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * FAULT_BOTH_BAD), fault_word));
  commit(writes, error);
  check(model.validate(model.shadow) == expected, $sformatf("%s: model finds %s", what,
                                                            model.validate(model.shadow).name()));
  rd(A_STATUS, data);
  if (expected == CS_OK) begin
    check(!error, $sformatf("%s: commit accepted", what));
    wait_commit_done(3, done_tick);
    rd(A_STATUS, data);
    check(data[3:0] == 4'(CS_OK), $sformatf("%s: STATUS %h after the load", what, data));
  end else begin
    check(error, $sformatf("%s: commit refused with PSLVERR", what));
    check(!data[STATUS_PENDING] && data[3:0] == 4'(expected),
          $sformatf("%s: STATUS %h, commit_status %0d expected", what, data, expected));
    rd(A_SYS_FAULT, data);
    check(data[SF_COMMIT_REFUSED], $sformatf("%s: SYS_FAULT %h, commit refused", what, data));
    wr(A_SYS_FAULT, 32'h1 << SF_COMMIT_REFUSED);
  end
  rd(A_FAULT_CFG + ACTIVE_OFFSET + 12'(4 * FAULT_BOTH_BAD), data);
  check(!data[FAULT_CFG_FAILOVER], $sformatf("%s: active FAULT_CFG of fault 13 %h", what, data));
  read_set_words(ACTIVE_OFFSET);
  read_set_words(LKG_OFFSET);
endtask

function automatic logic [31:0] reset_word(logic [11:0] address);
  bit mapped;
  logic [31:0] mask;
  logic [31:0] value;
  cfg_word_info(cfg_index(address), mapped, mask, value, EN_FRESH, EN_NET);
  return value;
endfunction

task automatic test_commit_both_bad_failover();
  logic [31:0] fault_reset;
  logic [31:0] data;
  cfg_write_t none[$];
  cfg_write_t others[$];
  int switches;
  bit select_moved;
  bit watching;
  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  fault_reset = fault_cfg_reset(FAULT_BOTH_BAD);
  check(!fault_reset[FAULT_CFG_FAILOVER], $sformatf("reset FAULT_CFG of fault 13 %h", fault_reset));
  switches = dut.u_chk.switch_count;
  select_moved = 1'b0;
  watching = 1'b1;
  fork
    while (watching) begin
      @(posedge clk_sys);
      if (tb_status[0] !== 1'b0) select_moved = 1'b1;
    end
  join_none

  both_bad_commit(fault_reset | (32'h1 << FAULT_CFG_FAILOVER), none, CS_BAD_REACT, "enabled, failover");
  both_bad_commit(32'h1 << FAULT_CFG_FAILOVER, none, CS_BAD_REACT, "disabled, failover only");
  both_bad_commit(32'h0000_01FF, none, CS_BAD_REACT, "every reaction");

  // a set that also breaks an earlier rule reads that rule's code
  others.push_back(cw(A_SERVO_CLAMP, 32'h0));
  both_bad_commit(fault_reset | (32'h1 << FAULT_CFG_FAILOVER), others, CS_BAD_SERVO, "servo clamp zero as well");
  others.delete();
  others.push_back(cw(A_SERVO_CLAMP, reset_word(A_SERVO_CLAMP)));
  others.push_back(cw(A_LOST_REF, 32'd9));
  both_bad_commit(fault_reset | (32'h1 << FAULT_CFG_FAILOVER), others, CS_BAD_LOST, "LOST_REF 9 as well");
  others.delete();
  others.push_back(cw(A_LOST_REF, reset_word(A_LOST_REF)));

  // every other reaction is allowed
  both_bad_commit(32'h0000_01DF, others, CS_OK, "every reaction but failover");
  rd(A_FAULT_CFG + ACTIVE_OFFSET + 12'(4 * FAULT_BOTH_BAD), data);
  check(data == 32'h0000_01DF, $sformatf("active FAULT_CFG of fault 13 %h after the accepted commit", data));
  both_bad_commit(fault_reset, none, CS_OK, "reset word");

  wait_slots(2);
  watching = 1'b0;
  check(!select_moved, "select stayed on the primary");
  check(dut.u_chk.switch_count == switches, $sformatf("%0d switches", dut.u_chk.switch_count - switches));
  check(!tb_status[0] && tb_valid, $sformatf("output on the primary and valid, tb_status %b", tb_status));
endtask

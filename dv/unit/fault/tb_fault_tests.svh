// Scenarios of tb_fault. Every tick also compares all outputs against the model.

task automatic pulse(int unsigned id);
  drive(id, 1'b1);
  tick();
  drive(id, 1'b0);
  tick();
endtask

task automatic expect_entry(int unsigned index, fault_vec_t vec, logic [NS_W-1:0] time_ns,
                            int unsigned seq, string what);
  fault_vec_t got_vec;
  logic [NS_W-1:0] got_time;
  int unsigned got_seq;
  read_log(index, got_vec, got_time, got_seq);
  check(got_vec == vec && got_time == time_ns && got_seq == seq, $sformatf(
        "%s: entry %0d is %h/%0d/%0d, expected %h/%0d/%0d",
        what,
        index,
        got_vec,
        got_time,
        got_seq,
        vec,
        time_ns,
        seq
        ));
endtask

task automatic expect_empty_slot(int unsigned index, string what);
  expect_entry(index, '0, '0, 0, what);
endtask

// Faults that rise together share one entry and one timestamp
task automatic test_simultaneous();
  fault_vec_t want;
  logic [NS_W-1:0] t_first;
  logic [NS_W-1:0] t_second;
  int unsigned pin = PIN0 + 5;

  set_fault(F_FAST, 1'b1, 2, react_of(1, 0, 1, 0, 0));
  set_fault(F_PHASE, 1'b1, 2, react_of(1, 0, 1, 0, 0));
  set_fault(F_SLOW, 1'b1, 2, react_of(1, 0, 1, 0, 0));
  set_fault(F_XC_BAND, 1'b1, 1, react_of(0, 0, 1, 0, 0));
  set_fault(F_ACCESS, 1'b1, 1, react_of(1, 0, 0, 0, 0));
  set_fault(F_MONOTONIC, 1'b1, 3, react_of(0, 1, 0, 0, 0));
  set_fault(F_XC_MISSING, 1'b1, 1, react_of(1, 0, 0, 0, 0));
  set_fault(pin, 1'b1, 1, react_of(0, 1, 0, 0, 0));
  set_fault(PIN0 + 1, 1'b1, 1, react_of(0, 1, 0, 0, 0));
  tick(2);

  // Levels on the wrong source port are ignored
  ref_faults[F_MONOTONIC] = 1'b1;
  ref_faults[PIN0+1] = 1'b1;
  sys_faults[F_XC_MISSING] = 1'b1;
  tick(4);
  check(stat_if.fault_live == '0 && stat_if.fault_status == '0, "levels on a foreign port ignored");
  drive_none();
  tick(2);

  // Pin two cycles ahead for its synchronizer
  drive(pin, 1'b1);
  tick(2);
  drive(F_FAST, 1'b1);
  drive(F_ACCESS, 1'b1);
  drive(F_PHASE, 1'b1);
  tick();
  want = bit_of(F_FAST) | bit_of(F_ACCESS) | bit_of(F_PHASE) | bit_of(pin);
  t_first = now_ns();
  check(confirm == want, $sformatf("four faults confirmed in one cycle: %h", confirm));
  tick();
  check(confirm == '0, "confirmation lasts one cycle");
  check(stat_if.log_count == 1, "one entry for four faults");
  expect_entry(0, want, t_first, 0, "simultaneous faults");

  // Second burst, one of them with its status still set
  drive_none();
  tick(3);
  drive(F_FAST, 1'b1);
  drive(F_SLOW, 1'b1);
  drive(F_XC_BAND, 1'b1);
  tick();
  t_second = now_ns();
  tick();
  want = bit_of(F_FAST) | bit_of(F_SLOW) | bit_of(F_XC_BAND);
  check(stat_if.log_count == 2, "second burst is one entry");
  expect_entry(1, want, t_second, 1, "second burst");

  // One cycle apart gives two entries 20 ns apart
  drive_none();
  tick(3);
  drive(F_FAST, 1'b1);
  tick();
  drive(F_SLOW, 1'b1);
  tick(2);
  check(stat_if.log_count == 4, "staggered faults give two entries");
  expect_entry(2, bit_of(F_FAST), now_ns() - 2 * PERIOD_NS, 2, "staggered first");
  expect_entry(3, bit_of(F_SLOW), now_ns() - PERIOD_NS, 3, "staggered second");
  drive_none();
  tick(3);
endtask

// DR-3: every confirmation of a flapping input is logged with its own time
task automatic test_flapping();
  logic [NS_W-1:0] times[$];
  int unsigned high;
  int unsigned low;
  int unsigned logged = 0;

  set_fault(F_FAST, 1'b1, 2, react_of(1, 0, 1, 0, 0));
  tick(2);

  for (int unsigned k = 0; k < 10; k++) begin
    high = 1 + k % 3;
    low  = 1 + k % 2;
    drive(F_FAST, 1'b1);
    tick();
    check(confirm == bit_of(F_FAST), $sformatf("flap %0d confirmed", k));
    times.push_back(now_ns());
    tick(high - 1);
    drive(F_FAST, 1'b0);
    tick(low);
    check(stat_if.fault_status[F_FAST], "status stays set while flapping");
  end
  tick();
  check(stat_if.log_count == 10, $sformatf("ten flaps, %0d entries", stat_if.log_count));
  for (int unsigned k = 0; k < 10; k++) begin
    expect_entry(k, bit_of(F_FAST), times[k], k, "flap");
  end
  logged = 10;
  repeat (10) retire();
  times.delete();

  // Fastest flapping, one cycle high and one low, emptied in batches
  for (int unsigned batch = 0; batch < 5; batch++) begin
    for (int unsigned k = 0; k < 8; k++) begin
      drive(F_FAST, 1'b1);
      tick();
      times.push_back(now_ns());
      drive(F_FAST, 1'b0);
      tick();
    end
    tick();
    check(stat_if.log_count == 8, "batch of eight flaps logged");
    for (int unsigned k = 0; k < 8; k++) begin
      expect_entry(0, bit_of(F_FAST), times[k], (logged + k) % 256, "fast flap");
      retire();
    end
    logged += 8;
    times.delete();
  end
  check(stat_if.log_overflow == 0, "no entry dropped while flapping");
endtask

// W1C only after the input fell, and never against a confirmation
task automatic test_w1c();
  set_fault(F_FAST, 1'b1, 2, react_of(1, 0, 0, 0, 0));
  set_fault(F_SLOW, 1'b1, 2, react_of(1, 0, 0, 0, 0));
  set_fault(F_ACCESS, 1'b1, 1, react_of(1, 0, 0, 0, 0));
  set_fault(PIN0 + 3, 1'b1, 1, react_of(1, 0, 0, 0, 0));
  tick(2);

  // W1C while the input is high
  drive(F_FAST, 1'b1);
  tick();
  w1c(bit_of(F_FAST));
  check(stat_if.fault_status[F_FAST], "W1C while high leaves the status set");
  tick(2);
  w1c(bit_of(F_FAST));
  check(stat_if.fault_status[F_FAST] && irq, "second W1C while high leaves the status set");
  drive(F_FAST, 1'b0);
  w1c(bit_of(F_FAST));
  check(!stat_if.fault_status[F_FAST], "W1C in the cycle the input is low clears");
  tick();
  check(!irq, "irq falls with the last status");

  // One-cycle pulse, W1C in the cycle its confirmation is reported
  drive(F_FAST, 1'b1);
  tick();
  drive(F_FAST, 1'b0);
  check(confirm[F_FAST], "pulse confirmed");
  w1c(bit_of(F_FAST));
  check(stat_if.fault_status[F_FAST], "W1C during the confirmation loses");
  w1c(bit_of(F_FAST));
  check(!stat_if.fault_status[F_FAST], "next W1C clears");

  // W1C sampled on the same edge as a new rise of a set status
  drive(F_FAST, 1'b1);
  tick();
  drive(F_FAST, 1'b0);
  tick(3);
  check(stat_if.fault_status[F_FAST], "status set before the new rise");
  drive(F_FAST, 1'b1);
  w1c(bit_of(F_FAST));
  check(confirm[F_FAST] && stat_if.fault_status[F_FAST], "new rise wins over the W1C");
  drive(F_FAST, 1'b0);
  tick();
  w1c(bit_of(F_FAST));
  check(!stat_if.fault_status[F_FAST], "cleared after the rise");

  // W1C of one fault while another confirms
  pulse(F_SLOW);
  tick();
  drive(F_FAST, 1'b1);
  w1c(bit_of(F_SLOW));
  check(!stat_if.fault_status[F_SLOW] && stat_if.fault_status[F_FAST],
        "W1C of one bit beside a confirmation of another");
  drive(F_FAST, 1'b0);
  tick();

  // Sys and pin faults clear the same way
  drive(F_ACCESS, 1'b1);
  drive(PIN0 + 3, 1'b1);
  tick(3);
  w1c(bit_of(F_ACCESS) | bit_of(PIN0 + 3));
  check(stat_if.fault_status[F_ACCESS] && stat_if.fault_status[PIN0+3],
        "sys and pin faults held while high");
  drive_none();
  tick(2);
  check(stat_if.fault_status[PIN0+3], "pin status held until its W1C");
  w1c(bit_of(F_ACCESS) | bit_of(PIN0 + 3) | bit_of(F_FAST));
  check(stat_if.fault_status == '0, "all cleared");
endtask

// Full log: new entries dropped and counted, saturating
task automatic test_log_full();
  set_fault(F_FAST, 1'b1, 1, react_of(1, 0, 0, 0, 0));
  tick(2);

  for (int unsigned k = 0; k < LOG_DEPTH; k++) pulse(F_FAST);
  check(stat_if.log_count == LOG_DEPTH && stat_if.log_overflow == 0, "log full, nothing dropped");
  for (int unsigned k = 0; k < LOG_DEPTH; k++) begin
    fault_vec_t vec;
    logic [NS_W-1:0] time_ns;
    int unsigned seq;
    read_log(k, vec, time_ns, seq);
    check(vec == bit_of(F_FAST) && seq == k, $sformatf("entry %0d holds seq %0d", k, seq));
  end

  for (int unsigned k = 0; k < 5; k++) pulse(F_FAST);
  check(stat_if.log_count == LOG_DEPTH, "count stays at the depth");
  check(stat_if.log_overflow == 5, $sformatf("five dropped, overflow %0d", stat_if.log_overflow));
  check(stat_if.log_next_seq == LOG_DEPTH, "dropped entries take no sequence number");
  expect_entry(LOG_DEPTH - 1, bit_of(F_FAST), model.entries[LOG_DEPTH-1].time_ns, LOG_DEPTH - 1,
               "newest entry kept");

  // Two faults rising together drop as one entry
  set_fault(F_SLOW, 1'b1, 1, react_of(1, 0, 0, 0, 0));
  drive(F_SLOW, 1'b1);
  pulse(F_FAST);
  drive(F_SLOW, 1'b0);
  check(stat_if.log_overflow == 6, "one dropped entry for two faults");

  for (int unsigned k = 0; k < 300; k++) pulse(F_FAST);
  check(stat_if.log_overflow == 255, $sformatf("overflow saturates, %0d", stat_if.log_overflow));

  // Reads have no side effect
  for (int unsigned k = 0; k < 3; k++) begin
    expect_entry(0, bit_of(F_FAST), model.entries[0].time_ns, 0, "repeated read");
    tick();
  end
  check(stat_if.log_count == LOG_DEPTH, "reads leave the count");

  // Slots past the count read as zero
  repeat (3) retire();
  check(stat_if.log_count == LOG_DEPTH - 3, "three retired");
  expect_entry(0, bit_of(F_FAST), model.entries[0].time_ns, 3, "oldest after three retires");
  for (int unsigned k = LOG_DEPTH - 3; k < LOG_DEPTH; k++) expect_empty_slot(k, "past the count");

  repeat (LOG_DEPTH - 3) retire();
  check(stat_if.log_count == 0, "log empty");
  expect_empty_slot(0, "empty log");
  retire();
  check(stat_if.log_count == 0 && stat_if.log_overflow == 255, "retire of an empty log ignored");
  pulse(F_FAST);
  expect_entry(0, bit_of(F_FAST), model.entries[0].time_ns, LOG_DEPTH, "first entry after drain");
endtask

// A write and a retire on the same edge both happen
task automatic test_log_retire();
  set_fault(F_FAST, 1'b1, 1, react_of(1, 0, 0, 0, 0));
  tick(2);

  // Empty log: the retire finds nothing, the write lands
  drive(F_FAST, 1'b1);
  tick();
  drive(F_FAST, 1'b0);
  check(confirm[F_FAST], "confirmation reported");
  retire();
  check(stat_if.log_count == 1, "retire of an empty log beside a write");
  expect_entry(0, bit_of(F_FAST), now_ns() - PERIOD_NS, 0, "write beside retire, empty");

  // Partly filled
  pulse(F_FAST);
  pulse(F_FAST);
  tick();
  check(stat_if.log_count == 3, "three entries");
  drive(F_FAST, 1'b1);
  tick();
  drive(F_FAST, 1'b0);
  retire();
  check(stat_if.log_count == 3, "write and retire keep the count");
  expect_entry(0, bit_of(F_FAST), model.entries[0].time_ns, 1, "oldest retired");
  expect_entry(2, bit_of(F_FAST), now_ns() - PERIOD_NS, 3, "new entry at the end");

  // Full: the retire frees the slot for the write
  while (stat_if.log_count < LOG_DEPTH) pulse(F_FAST);
  tick();
  check(stat_if.log_count == LOG_DEPTH && stat_if.log_next_seq == 17, "full again");
  expect_entry(0, bit_of(F_FAST), model.entries[0].time_ns, 1, "oldest when full");
  drive(F_FAST, 1'b1);
  tick();
  drive(F_FAST, 1'b0);
  retire();
  check(stat_if.log_count == LOG_DEPTH && stat_if.log_overflow == 0,
        "full log: write beside retire is kept");
  expect_entry(0, bit_of(F_FAST), model.entries[0].time_ns, 2, "oldest after the retire");
  expect_entry(LOG_DEPTH - 1, bit_of(F_FAST), now_ns() - PERIOD_NS, 17, "newest after the retire");

  // Full without a retire drops
  pulse(F_FAST);
  check(stat_if.log_overflow == 1 && stat_if.log_next_seq == 18, "full log drops");
  retire();
  check(stat_if.log_count == LOG_DEPTH - 1, "retire alone");
endtask

// Reaction latency in edges from the first edge that samples the level
task automatic test_react();
  int unsigned n;
  int unsigned ids  [2] = '{F_PHASE, F_MONOTONIC};
  reaction_e   kinds[5] = '{R_IRQ, R_NMI, R_FAILOVER, R_RESET, R_SAFE};

  // No other reaction in the set, so every output belongs to the fault under test
  for (int unsigned i = 0; i < FAULT_N; i++) set_fault(i, 1'b1, 0, '0);
  cfg.err_sev = 2'd3;
  tick(2);

  foreach (ids[s]) begin
    foreach (kinds[k]) begin
      react_t r;
      r = '0;
      case (kinds[k])
        R_IRQ: r.irq = 1'b1;
        R_NMI: r.nmi = 1'b1;
        R_FAILOVER: r.failover = 1'b1;
        R_RESET: r.reset = 1'b1;
        default: r.safe = 1'b1;
      endcase
      set_fault(ids[s], 1'b1, 1, r);
      tick();
      drive(ids[s], 1'b1);
      latency(kinds[k], n);
      check(n <= 2, $sformatf("%s of fault %0d after %0d cycles", kinds[k].name(), ids[s], n));
      check(n == 1, $sformatf(
            "%s of fault %0d registered once, %0d cycles", kinds[k].name(), ids[s], n));
      tick(3);
      check(reaction(kinds[k]), $sformatf("%s held", kinds[k].name()));
      drive(ids[s], 1'b0);
      if (kinds[k] == R_FAILOVER) begin
        // Follows the live input, no software needed
        tick();
        check(!failover_req, "failover request falls with the input");
        w1c(bit_of(ids[s]));
      end else begin
        tick(4);
        check(reaction(kinds[k]), $sformatf("%s held by the status", kinds[k].name()));
        w1c(bit_of(ids[s]));
        if (kinds[k] == R_SAFE) begin
          tick(10);
          check(safe_state, "safe state latched after the W1C");
          reset_dut();
          tick();
          check(!safe_state, "safe state cleared by reset");
        end else begin
          check(!reaction(kinds[k]), $sformatf("%s falls with the status", kinds[k].name()));
        end
      end
      set_fault(ids[s], 1'b1, 0, '0);
      tick(2);
    end
  end

  // The band fault requests failover but not the other request
  set_fault(F_XC_BAND, 1'b1, 1, react_of(0, 0, 1, 0, 0));
  set_fault(F_SLOW, 1'b1, 1, react_of(0, 0, 1, 0, 0));
  tick();
  drive(F_XC_BAND, 1'b1);
  latency(R_FAILOVER, n);
  check(n == 1, "band fault requests failover");
  tick(3);
  check(!failover_req_other, "band fault leaves failover_req_other low");
  drive(F_SLOW, 1'b1);
  latency(R_FAILOVER_OTHER, n);
  check(n == 1, $sformatf("slow fault raises failover_req_other after %0d cycles", n));
  drive(F_SLOW, 1'b0);
  tick();
  check(failover_req && !failover_req_other, "only the band fault left");
  drive(F_XC_BAND, 1'b0);
  tick();
  check(!failover_req, "failover request falls");
  w1c(bit_of(F_SLOW) | bit_of(F_XC_BAND));

  // Disabled faults request nothing
  set_fault(F_SLOW, 1'b0, 1, react_of(1, 1, 1, 1, 1));
  drive(F_SLOW, 1'b1);
  tick(4);
  check(!failover_req && !failover_req_other && !safe_state, "disabled fault requests nothing");
  drive(F_SLOW, 1'b0);
  tick(2);
endtask

task automatic expect_period(int unsigned period, int unsigned toggles, string what);
  logic level;
  int unsigned n;
  level = error_out;
  n = 0;
  while (error_out == level && n <= period) begin
    tick();
    n++;
  end
  check(error_out != level, $sformatf("%s: first toggle within %0d cycles", what, period));
  for (int unsigned k = 0; k < toggles; k++) begin
    level = error_out;
    n = 0;
    while (error_out == level && n <= period + 1) begin
      tick();
      n++;
    end
    check(n == period, $sformatf("%s: toggle after %0d cycles, expected %0d", what, n, period));
  end
endtask

task automatic expect_frozen(int unsigned cycles, string what);
  logic level;
  level = error_out;
  for (int unsigned k = 0; k < cycles; k++) begin
    tick();
    check(error_out == level, $sformatf("%s: error_out moved", what));
  end
endtask

// Error pin: rate while healthy, freeze on a severe status
task automatic test_error_out();
  int unsigned n;
  logic level;

  cfg.err_period = 16'd5;
  cfg.err_sev = 2'd2;
  set_fault(F_SLOW, 1'b1, 1, react_of(1, 0, 0, 0, 0));
  set_fault(F_FAST, 1'b1, 2, react_of(1, 0, 0, 0, 0));
  tick();
  expect_period(5, 8, "healthy");

  // Below the severity it keeps running
  drive(F_SLOW, 1'b1);
  expect_period(5, 6, "minor fault");
  drive(F_SLOW, 1'b0);

  // At the severity it freezes, also after the input falls
  drive(F_FAST, 1'b1);
  expect_frozen(30, "severe fault");
  drive(F_FAST, 1'b0);
  expect_frozen(20, "severe status after the input fell");

  // It restarts from the clearing edge, which counts as the first cycle
  level = error_out;
  w1c(bit_of(F_FAST));
  n = 1;
  while (error_out == level && n < 10) begin
    tick();
    n++;
  end
  check(n == 5, $sformatf("first toggle %0d cycles after the W1C edge", n));
  expect_period(5, 4, "after W1C");

  // A threshold above the status severity lets it run
  pulse(F_FAST);
  expect_frozen(10, "severe again");
  cfg.err_sev = 2'd3;
  expect_period(5, 4, "threshold raised");
  cfg.err_sev = 2'd2;
  expect_frozen(10, "threshold back");
  w1c(bit_of(F_FAST) | bit_of(F_SLOW));

  // Period 0 freezes
  cfg.err_period = 16'd0;
  expect_frozen(30, "period zero");
  cfg.err_period = 16'd3;
  expect_period(3, 6, "period 3");
  cfg.err_period = 16'd1;
  expect_period(1, 6, "period 1");

  // A shorter period while the count is past it toggles on the next edge
  cfg.err_period = 16'd12;
  expect_period(12, 1, "period 12");
  tick(8);
  level = error_out;
  cfg.err_period = 16'd4;
  tick();
  check(error_out != level, "shorter period toggles at once");
  expect_period(4, 3, "period 4");

  // Longer period
  cfg.err_period = 16'd1000;
  expect_period(1000, 1, "period 1000");
endtask

// fault_in pins reach the core through two synchronizer flops
task automatic test_ext_sync();
  int unsigned n;
  int unsigned pins[6] = '{0, 1, 7, 16, 30, 31};

  for (int unsigned j = 0; j < FAULT_EXT_N; j++) begin
    set_fault(PIN0 + j, 1'b1, 1, react_of(1, 0, 0, 0, 0));
  end
  tick(2);

  foreach (pins[p]) begin
    #($urandom_range(1, 17));
    fault_in[pins[p]] = 1'b1;
    n = 0;
    do begin
      tick();
      n++;
    end while (confirm == '0 && n < 8);
    check(n == 3, $sformatf("pin %0d confirmed after %0d edges", pins[p], n));
    check(confirm == bit_of(PIN0 + pins[p]), $sformatf(
          "pin %0d maps to fault %0d: %h", pins[p], PIN0 + pins[p], confirm));
    check(irq, "irq on the same edge as the confirmation");
    #($urandom_range(1, 17));
    fault_in[pins[p]] = 1'b0;
    tick(3);
    check(!stat_if.fault_live[PIN0+pins[p]], "pin low after the synchronizer");
    w1c(bit_of(PIN0 + pins[p]));
  end

  // A pin high between two edges only is seen once
  #(3);
  fault_in[9] = 1'b1;
  tick();
  #(5);
  fault_in[9] = 1'b0;
  tick(4);
  check(stat_if.fault_status[PIN0+9] && stat_if.log_count == $size(pins) + 1,
        "one-cycle pin pulse confirmed once");

  // Random pin traffic at random offsets within the cycle
  for (int unsigned k = 0; k < 400; k++) begin
    #($urandom_range(1, 17));
    if ($urandom_range(0, 2) == 0) fault_in[$urandom_range(0, FAULT_EXT_N-1)] ^= 1'b1;
    if ($urandom_range(0, 3) == 0) log_retire = 1'b1;
    if ($urandom_range(0, 5) == 0) fault_clear = {$urandom, $urandom};
    tick();
    log_retire  = 1'b0;
    fault_clear = '0;
  end
  fault_in = '0;
  tick(4);
endtask

// A confirmation in the cycle of a load is judged by the old set
task automatic test_cfg_load();
  cfg_t old_set;
  cfg_t new_set;

  for (int unsigned i = 0; i < FAULT_N; i++) set_fault(i, 1'b1, 0, '0);
  set_fault(F_FAST, 1'b1, 2, react_of(1, 0, 0, 0, 0), 1'b1);
  set_fault(F_SLOW, 1'b0, 2, react_of(1, 0, 0, 0, 0), 1'b1);
  set_fault(F_PHASE, 1'b1, 1, react_of(0, 1, 0, 0, 0), 1'b0);
  set_fault(F_SERVO_SAT, 1'b1, 1, react_of(0, 0, 0, 0, 0), 1'b0);
  set_fault(F_XC_BAND, 1'b1, 1, react_of(0, 0, 0, 0, 0), 1'b0);
  cfg.err_sev = 2'd3;
  tick(2);
  drive(F_SLOW, 1'b1);
  tick(3);
  check(stat_if.fault_status == '0, "disabled fault not confirmed");

  old_set = cfg;
  new_set = cfg;
  new_set.fault[F_FAST].enable = 1'b0;
  new_set.fault[F_FAST].react.irq = 1'b0;
  new_set.fault[F_FAST].cfg_sensitive = 1'b0;
  new_set.fault[F_SLOW].enable = 1'b1;
  new_set.fault[F_PHASE].cfg_sensitive = 1'b1;
  new_set.fault[F_PHASE].react.safe = 1'b1;
  new_set.fault[F_SERVO_SAT].cfg_sensitive = 1'b1;
  new_set.fault[F_XC_BAND].enable = 1'b0;

  // F_FAST and F_PHASE rise on the edge that starts the load cycle
  drive(F_FAST, 1'b1);
  drive(F_PHASE, 1'b1);
  tick();
  cfg = new_set;
  cfg_load = 1'b1;
  #1;
  check(confirm == (bit_of(F_FAST) | bit_of(F_PHASE)), $sformatf(
        "load cycle: confirmations judged by the old set, %h", confirm));
  check(confirm_sensitive, "load cycle: old sensitivity of F_FAST");
  check(irq && nmi && !safe_state, "load cycle: reactions of the old set");
  check(stat_if.log_count == 0, "entry not yet written");

  // F_SERVO_SAT rises on the first edge that samples the new set
  drive(F_SERVO_SAT, 1'b1);
  tick();
  cfg_load = 1'b0;
  check(confirm == (bit_of(F_SLOW) | bit_of(F_SERVO_SAT)), $sformatf(
        "cycle after the load: new set, %h", confirm));
  check(confirm_sensitive, "cycle after the load: new sensitivity of F_SERVO_SAT");
  check(safe_state, "new set: F_PHASE status now requests safe state");
  check(irq, "F_SLOW enabled by the new set requests irq");
  check(stat_if.log_count == 1, "load-cycle entry written");
  expect_entry(0, bit_of(F_FAST) | bit_of(F_PHASE), now_ns() - PERIOD_NS, 0, "load-cycle entry");

  // A band fault disabled by the new set confirms nothing
  drive(F_XC_BAND, 1'b1);
  tick(3);
  check(!stat_if.fault_status[F_XC_BAND], "disabled by the new set");

  // The same load with an insensitive rise: confirm_sensitive follows the old set
  cfg = old_set;
  cfg.fault[F_SLOW].enable = 1'b1;
  drive_none();
  tick(3);
  w1c('1);
  tick();
  new_set = cfg;
  new_set.fault[F_PHASE].cfg_sensitive = 1'b1;
  drive(F_PHASE, 1'b1);
  tick();
  cfg = new_set;
  cfg_load = 1'b1;
  #1;
  check(confirm == bit_of(F_PHASE) && !confirm_sensitive,
        "load cycle: F_PHASE insensitive in the old set");
  tick();
  cfg_load = 1'b0;
  drive_none();
  tick(3);
endtask

// Random traffic on every input, checked against the model each cycle. Faults are
// sparse pulses, so the reactions fall back to idle often enough to be compared.
function automatic react_t random_react(bit with_safe);
  react_t r;
  r.irq = $urandom_range(0, 2) == 0;
  r.nmi = $urandom_range(0, 3) == 0;
  r.failover = $urandom_range(0, 3) == 0;
  r.reset = $urandom_range(0, 3) == 0;
  r.safe = with_safe && $urandom_range(0, 15) == 0;
  return r;
endfunction

task automatic test_random();
  int unsigned cycles;
  int unsigned high_cycles[6];
  int unsigned toggles;
  int unsigned frozen;
  logic last_error_out;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

  for (int unsigned i = 0; i < FAULT_N; i++) begin
    set_fault(i, $urandom_range(0, 5) != 0, $urandom_range(0, 3), random_react(1'b0),
              1'($urandom_range(0, 1)));
  end
  cfg.err_period = 16'($urandom_range(1, 9));
  cfg.err_sev = 2'($urandom_range(1, 3));
  high_cycles = '{default: 0};
  toggles = 0;
  frozen = 0;
  last_error_out = error_out;

  for (int unsigned k = 0; k < cycles; k++) begin
    // Levels, including the masked bits of every port
    if ($urandom_range(0, 5) == 0) begin
      case ($urandom_range(
          0, 2
      ))
        0: ref_faults[$urandom_range(0, FAULT_N-1)] = 1'b1;
        1: sys_faults[$urandom_range(0, FAULT_N-1)] = 1'b1;
        default: fault_in[$urandom_range(0, FAULT_EXT_N-1)] = 1'b1;
      endcase
    end
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      if (ref_faults[i] && $urandom_range(0, 5) == 0) ref_faults[i] = 1'b0;
      if (sys_faults[i] && $urandom_range(0, 5) == 0) sys_faults[i] = 1'b0;
    end
    for (int unsigned i = 0; i < FAULT_EXT_N; i++) begin
      if (fault_in[i] && $urandom_range(0, 5) == 0) fault_in[i] = 1'b0;
    end
    if ($urandom_range(0, 3) == 0) begin
      fault_clear = $urandom_range(0, 1) ? stat_if.fault_status : {$urandom, $urandom};
    end
    // Slow retires in every other phase of 1000 cycles, so the log also fills
    log_retire = $urandom_range(0, (k / 1000) % 2 ? 40 : 2) == 0;
    log_index  = LOG_IDX_W'($urandom);

    // New set now and then, with a load pulse
    cfg_load   = 1'b0;
    if ($urandom_range(0, 199) == 0) begin
      for (int unsigned n = 0; n < 8; n++) begin
        int unsigned id = $urandom_range(0, FAULT_N - 1);
        set_fault(id, $urandom_range(0, 3) != 0, $urandom_range(0, 3), random_react(1'b1),
                  1'($urandom_range(0, 1)));
      end
      cfg.err_period = 16'($urandom_range(0, 12));
      cfg.err_sev = 2'($urandom_range(0, 3));
      cfg_load = 1'b1;
    end

    // Reset now and then, so safe_state can fall
    if ($urandom_range(0, 1999) == 0) reset_dut();
    tick();
    fault_clear = '0;

    // Activity, so a quiet run cannot pass
    high_cycles[R_IRQ] += irq;
    high_cycles[R_NMI] += nmi;
    high_cycles[R_FAILOVER] += failover_req;
    high_cycles[R_RESET] += reset_req;
    high_cycles[R_SAFE] += safe_state;
    high_cycles[R_FAILOVER_OTHER] += failover_req_other;
    toggles += error_out != last_error_out;
    frozen += error_out == last_error_out;
    last_error_out = error_out;
  end
  log_retire = 1'b0;
  cfg_load   = 1'b0;

  $display("random: high cycles irq %0d nmi %0d failover %0d reset %0d safe %0d other %0d",
           high_cycles[R_IRQ], high_cycles[R_NMI], high_cycles[R_FAILOVER], high_cycles[R_RESET],
           high_cycles[R_SAFE], high_cycles[R_FAILOVER_OTHER]);
  $display("random: error_out %0d toggles, %0d steady cycles", toggles, frozen);
  foreach (high_cycles[r]) begin
    check(high_cycles[r] > cycles / 50 && high_cycles[r] < cycles - cycles / 50, $sformatf(
          "random: %s high in %0d of %0d cycles", reaction_e'(r), high_cycles[r], cycles));
  end
  check(toggles > cycles / 50 && frozen > cycles / 5, "random: error_out both runs and freezes");
  check(model.written > 100 && model.dropped > 10, "random: log writes and drops");
endtask

// Test sequences of tb_top

// Every register's reset value and access type
task automatic test_reg_access();
  logic [31:0] data;
  bit error;
  // reset values of the whole map, unmapped offsets included
  for (int offset = 0; offset < 4096; offset += 4) begin
    if (offset >= 'hA00 && offset <= 'hAFC) continue;
    rd(12'(offset), data);
  end
  // ref window reads: mapped ones answer, the others end with an error
  for (int offset = 'hA00; offset <= 'hAFC; offset += 4) rd(12'(offset), data);

  // writes to read-only registers and unmapped offsets
  agent.unlock();
  wr_expect(A_ID, 32'h1234_5678, 1'b1, "write to ID");
  wr_expect(A_STATUS, 32'h1, 1'b1, "write to STATUS");
  wr_expect(A_TIME_MID, 32'h1, 1'b1, "write to TIME_MID");
  agent.unlock();
  wr_expect(A_PRI_INC_LO + ACTIVE_OFFSET, 32'h1, 1'b1, "write to the active set");
  agent.unlock();
  wr_expect(A_PRI_INC_LO + LKG_OFFSET, 32'h1, 1'b1, "write to the LKG set");
  agent.unlock();
  wr_expect(12'h170, 32'h1, 1'b1, "write to an unmapped shadow offset");
  agent.unlock();
  wr_expect(12'hC00, 32'h1, 1'b1, "write to an unmapped offset");

  // every shadow word takes random data under its field mask
  agent.unlock();
  for (int offset = 'h100; offset < 'h300; offset += 4) begin
    logic [31:0] value;
    value = $urandom();
    agent.access(12'(offset), 1'b1, value, data, error);
  end
  for (int offset = 'h100; offset < 'h300; offset += 4) rd(12'(offset), data);
  for (int offset = 'h400; offset < 'h600; offset += 4) rd(12'(offset), data);

  // partial strobes merge bytes on read-write registers
  agent.access(A_SERVO_CLAMP, 1'b1, 32'hAABB_CCDD, data, error, 4'b0101);
  agent.access(A_OP_AMOUNT_LO, 1'b1, 32'h1122_3344, data, error, 4'b1010);
  agent.access(A_COMMIT_TIMEOUT, 1'b1, 32'h0000_1234, data, error, 4'b0001);
  rd(A_SERVO_CLAMP, data);
  rd(A_OP_AMOUNT_LO, data);
  rd(A_COMMIT_TIMEOUT, data);
  // and are refused on command, W1C, LOCK and ref-window registers
  agent.access(A_CTRL, 1'b1, 32'h0, data, error, 4'b0001);
  agent.access(A_SYS_FAULT, 1'b1, 32'h0, data, error, 4'b0011);
  agent.access(A_REF_SCRATCH, 1'b1, 32'h55, data, error, 4'b0111);
  agent.access(A_LOCK, 1'b1, 32'h0, data, error, 4'b0111);

  // unprivileged writes raise the access violation, LOCK excepted
  agent.unlock();
  agent.access(A_SYS_IRQ_EN, 1'b1, 32'h0, data, error, 4'hF, 3'b000);
  rd(A_SYS_FAULT, data);
  check(data[SF_ACCESS], "SYS_FAULT access violation after an unprivileged write");
  wr(A_SYS_FAULT, 32'h1 << SF_ACCESS);
  // also to a read-only and an unmapped offset
  agent.access(A_STATUS, 1'b1, 32'h0, data, error, 4'hF, 3'b000);
  rd(A_SYS_FAULT, data);
  wr(A_SYS_FAULT, 32'h1 << SF_ACCESS);
  agent.access(12'hC00, 1'b1, 32'h0, data, error, 4'hF, 3'b000);
  rd(A_SYS_FAULT, data);
  wr(A_SYS_FAULT, 32'h1 << SF_ACCESS);
  // a locked write to a read-only register is no access violation
  wr(A_LOCK, 32'h0);
  wr_expect(A_STATUS, 32'h0, 1'b1, "locked write to STATUS");
  rd(A_SYS_FAULT, data);
  check(!data[SF_ACCESS], "no access violation for a locked write to STATUS");
  wr(A_SYS_FAULT, 32'h1 << SF_ACCESS);
  wr_expect(A_PRI_INC_LO + ACTIVE_OFFSET, 32'h0, 1'b1, "locked write to the active set");
  rd(A_SYS_FAULT, data);
  check(!data[SF_ACCESS], "no access violation for a locked write to the active set");
  wr(A_SYS_FAULT, 32'h1 << SF_ACCESS);
  wr_expect(A_FAULT_LIVE_LO, 32'h0, 1'b1, "locked write to a read-only window register");
  rd(A_SYS_FAULT, data);
  check(!data[SF_ACCESS], "no access violation for a locked write to a read-only window register");
  wr(A_SYS_FAULT, 32'h1 << SF_ACCESS);
  wr_expect(12'hAFC, 32'h0, 1'b1, "locked write to an unmapped window offset");
  rd(A_SYS_FAULT, data);
  check(!data[SF_ACCESS], "no access violation for a locked write to an unmapped window offset");
  wr(A_SYS_FAULT, 32'h1 << SF_ACCESS);
  rd(A_SYS_FAULT, data);
  agent.access(A_LOCK, 1'b1, UNLOCK_KEY1, data, error, 4'hF, 3'b000);
  agent.access(A_LOCK, 1'b1, UNLOCK_KEY2, data, error, 4'hF, 3'b000);
  rd(A_LOCK, data);
  // CTRL with two command bits
  agent.access(A_CTRL, 1'b1, 32'h6, data, error);
  // reads have no side effect: a second pass agrees with the model
  for (int offset = 0; offset < 'h48; offset += 4) rd(12'(offset), data);
  rd(A_REF_SCRATCH, data);
  rd(A_SERVO_TRIM, data);
  rd(A_LOG_INDEX, data);
endtask

// Unlock sequence, right and wrong
task automatic test_unlock();
  logic [31:0] data;
  rd(A_LOCK, data);
  check(data == 32'h0, "locked after reset");
  wr_expect(A_GRACE, 32'h5, 1'b1, "shadow write while locked");
  rd(A_SYS_FAULT, data);
  check(data[SF_ACCESS], "access violation after a locked write");

  wr(A_LOCK, UNLOCK_KEY1);
  rd(A_LOCK, data);
  check(data == 32'h2, "key 1 seen");
  wr(A_LOCK, UNLOCK_KEY2);
  rd(A_LOCK, data);
  check(data == 32'h1, "unlocked after both keys");
  wr_expect(A_GRACE, 32'h5, 1'b0, "shadow write while unlocked");
  wr_expect(A_XC_BAND, 32'h0100_0000, 1'b0, "second protected write while unlocked");
  wr(A_LOCK, 32'h0);
  wr_expect(A_GRACE, 32'h6, 1'b1, "write after relock by LOCK");

  // an interposed write relocks
  wr(A_LOCK, UNLOCK_KEY1);
  wr(A_SYS_FAULT, 32'h0);
  wr(A_LOCK, UNLOCK_KEY2);
  rd(A_LOCK, data);
  check(data[0] == 1'b0, "interposed write keeps the unit locked");
  wr_expect(A_GRACE, 32'h7, 1'b1, "write after an interrupted sequence");

  // an interposed write to an unmapped address relocks too
  wr(A_LOCK, UNLOCK_KEY1);
  wr_expect(12'hFF0, 32'h0, 1'b1, "unmapped write");
  wr(A_LOCK, UNLOCK_KEY2);
  rd(A_LOCK, data);
  check(data[0] == 1'b0, "interposed erroneous write keeps the unit locked");

  // key 2 first, wrong key 2, key 1 twice, a read in between
  wr(A_LOCK, UNLOCK_KEY2);
  rd(A_LOCK, data);
  check(data == 32'h0, "key 2 alone");
  wr(A_LOCK, UNLOCK_KEY1);
  wr(A_LOCK, UNLOCK_KEY2 ^ 32'h1);
  rd(A_LOCK, data);
  check(data == 32'h0, "wrong key 2");
  wr(A_LOCK, UNLOCK_KEY1);
  wr(A_LOCK, UNLOCK_KEY1);
  rd(A_STATUS, data);
  wr(A_LOCK, UNLOCK_KEY2);
  rd(A_LOCK, data);
  check(data == 32'h1, "key 1 restarts, reads do not interrupt");
  rd(A_STATUS, data);
  check(data[STATUS_UNLOCKED], "STATUS.unlocked");

  // a valid commit relocks
  begin
    bit error;
    agent.write_err(A_CTRL, 32'h1, error);
    check(!error, "commit of the reset set accepted");
    rd(A_LOCK, data);
    check(data == 32'h0, "commit relocks");
  end
  // unprivileged writes to LOCK are allowed
  begin
    bit error;
    agent.access(A_LOCK, 1'b1, UNLOCK_KEY1, data, error, 4'hF, 3'b000);
    agent.access(A_LOCK, 1'b1, UNLOCK_KEY2, data, error, 4'hF, 3'b000);
  end
  rd(A_LOCK, data);
  check(data == 32'h1, "unprivileged unlock");
  wr_expect(A_CTRL, 32'h2 | 32'h4, 1'b1, "two command bits");
endtask

// Validation codes, pending freeze, load at the slot boundary, LKG, commit timeout
task automatic test_commit();
  logic [31:0] data;
  bit error;
  longint done_tick;
  longint boundary;
  cfg_write_t none[$];
  bad_cfg_t bad[$];
  bad.push_back('{A_PRI_INC_HI, 32'h3, CS_BAD_INC});
  bad.push_back('{A_SEC_INC_HI, 32'h12, CS_BAD_INC});
  bad.push_back('{A_DET_WIN, 32'h1009, CS_BAD_WINDOW});
  bad.push_back('{A_DET_WIN, 32'h110C, CS_BAD_WINDOW});
  bad.push_back('{A_DET_EXPECT, 32'h1000_0000, CS_BAD_WINDOW});
  bad.push_back('{A_DET_FAST_THR, 32'h004A_004A, CS_BAD_THRESH});
  bad.push_back('{A_DET_PHASE_THR, 32'h0080_0000, CS_BAD_THRESH});
  bad.push_back('{A_XC_BAND, 32'h0, CS_BAD_THRESH});
  bad.push_back('{A_FO_CTRL, 32'h1_0000, CS_BAD_THRESH});
  bad.push_back('{A_GRACE, 32'h0, CS_BAD_THRESH});
  bad.push_back('{A_ERR_OUT, 32'h0002_0001, CS_BAD_THRESH});
  bad.push_back('{A_DET_NOFM, 32'h0011_3234, CS_BAD_NOFM});
  bad.push_back('{A_DET_NOFM, 32'h0011_9232, CS_BAD_NOFM});
  bad.push_back('{A_XC_NOFM, 32'h30, CS_BAD_NOFM});
  bad.push_back('{A_SLEW_RATE, 32'h0, CS_BAD_SLEW});
  bad.push_back('{A_SLEW_RATE, 32'd1049, CS_BAD_SLEW});
  bad.push_back('{A_LOST_REF, 32'd9, CS_BAD_LOST});
  bad.push_back('{A_LOST_REF, 32'd25, CS_BAD_LOST});
  if (EN_FRESH) bad.push_back('{A_FRESH + 12'd8, 32'h0000_0001, CS_BAD_FRESH});
  bad.push_back('{A_SERVO_CLAMP, 32'd85_899_346, CS_BAD_SERVO});

  foreach (bad[i]) begin
    bit mapped;
    logic [31:0] mask;
    logic [31:0] reset_value;
    cfg_write_t writes[$];
    writes.push_back(cw(bad[i].address, bad[i].value));
    commit(writes, error);
    check(error, $sformatf("commit with 0x%03h = %h refused", bad[i].address, bad[i].value));
    rd(A_STATUS, data);
    check(data[3:0] == 4'(bad[i].code), $sformatf("commit_status %0d, expected %0d for 0x%03h = %h",
                                                   data[3:0], bad[i].code, bad[i].address,
                                                   bad[i].value));
    rd(A_SYS_FAULT, data);
    check(data[SF_COMMIT_REFUSED], "SYS_FAULT commit refused");
    // a refused commit leaves the lock as it was
    rd(A_LOCK, data);
    wr(A_SYS_FAULT, 32'h1 << SF_COMMIT_REFUSED);
    // restore the word
    cfg_word_info(cfg_index(bad[i].address), mapped, mask, reset_value);
    agent.unlock();
    wr(bad[i].address, reset_value);
  end
  // two faults report the first rule in order
  begin
    cfg_write_t writes[$];
    writes.push_back(cw(A_LOST_REF, 32'd2));
    writes.push_back(cw(A_GRACE, 32'd0));
    commit(writes, error);
    rd(A_STATUS, data);
    check(data[3:0] == 4'(CS_BAD_THRESH), "first failing rule reported");
    agent.unlock();
    wr(A_LOST_REF, 32'h10);
    wr(A_GRACE, 32'h40);
  end

  // a valid commit in mid-slot
  wait_tick_phase(300);
  begin
    cfg_write_t writes[$];
    writes.push_back(cw(A_XC_BAND, 32'h0190_0000));
    writes.push_back(cw(A_SERVO_KP, 32'h0002_0010));
    writes.push_back(cw(A_GRACE, 32'd2));
    writes.push_back(cw(A_FO_CTRL, 32'd8));
    commit(writes, error);
  end
  check(!error, "valid commit accepted");
  boundary = model.commit_boundary;
  rd(A_STATUS, data);
  check(data[STATUS_PENDING] && data[3:0] == 4'(CS_PENDING), "pending after the commit");
  wr_expect(A_XC_BAND, 32'h0200_0000, 1'b1, "shadow write while pending");
  agent.write_err(A_CTRL, 32'h1, error);
  rd(A_STATUS, data);
  rd(A_XC_BAND + ACTIVE_OFFSET, data);
  check(data == 32'h01F4_0000, "active set unchanged before the boundary");
  wait_commit_done(2, done_tick);
  $display("commit: boundary tick %0d, pending cleared at tick %0d", boundary, done_tick);
  check(done_tick >= boundary && done_tick <= boundary + 4,
        $sformatf("commit applied at tick %0d, boundary %0d", done_tick, boundary));
  rd(A_XC_BAND + ACTIVE_OFFSET, data);
  rd(A_SERVO_KP + ACTIVE_OFFSET, data);
  rd(A_FO_CTRL + ACTIVE_OFFSET, data);
  rd(A_XC_BAND + LKG_OFFSET, data);
  rd(A_STATUS, data);
  // the LKG set keeps the old set during the grace period of 2 slots
  wait_slots(1);
  wait_ticks(8);
  rd(A_XC_BAND + LKG_OFFSET, data);
  check(data == 32'h01F4_0000, "LKG set unchanged during the grace period");
  // and takes the active set when it ends clean
  wait_slots(1);
  wait_ticks(8);
  rd(A_STATUS, data);
  rd(A_XC_BAND + LKG_OFFSET, data);
  check(data == 32'h0190_0000, $sformatf("LKG XC_BAND %h after a clean grace period", data));
  rd(A_SERVO_KP + LKG_OFFSET, data);

  // commit timeout with clk_ref stopped
  agent.unlock();
  wr(A_COMMIT_TIMEOUT, 32'd200);
  begin
    cfg_write_t writes[$];
    u_osc_ref.stop();
    model.ref_stop_event();
    model.ref_state_unknown($realtime + 1us);
    wait_sys(60);
    model.ref_declared_event();
    writes.push_back(cw(A_XC_BAND, 32'h01C2_0000));
    commit(writes, error);
    check(!error, "commit with clk_ref stopped accepted");
    rd(A_STATUS, data);
    check(data[STATUS_PENDING] && data[STATUS_REF_LOST], "pending with clk_ref lost");
    wait_sys(260);
    // the timeout copies the set, and the commit stays pending until clk_ref loads it
    rd(A_STATUS, data);
    check(model.timeout_applied, "model applied the commit timeout");
    check(data[STATUS_PENDING] && data[STATUS_TIMEOUT_APPLIED] && data[3:0] == 4'(CS_PENDING),
          $sformatf("STATUS %h after the commit timeout", data));
    rd(A_SYS_FAULT, data);
    check(data[SF_TIMEOUT_APPLIED], "SYS_FAULT commit applied by the timeout");
    rd(A_XC_BAND + ACTIVE_OFFSET, data);
    check(data == 32'h01C2_0000, "active set copied by the commit timeout");
    rd(A_XC_BAND + LKG_OFFSET, data);
    wr_expect(A_XC_BAND, 32'h01C2_0000, 1'b1, "shadow write while the timed-out commit is pending");
    u_osc_ref.start();
    model.ref_start_event();
    slot_disturbed = 1'b1;
    model.ref_state_unknown($realtime + 1us);
    wait_ticks(100);
    rd(A_XC_BAND + LKG_OFFSET, data);
    check(data == 32'h0190_0000, "a timeout apply does not update the LKG set");
    // the ref window stays closed until software clears the lost flag
    rd(A_REF_SCRATCH, data);
    wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
    rd(A_REF_SCRATCH, data);
    // clk_ref loads the set at a slot boundary, which ends the commit and starts the grace period
    wait_commit_done(2, done_tick);
    rd(A_STATUS, data);
    wait_slots(3);
    wait_ticks(8);
    rd(A_XC_BAND + LKG_OFFSET, data);
    check(data == 32'h01C2_0000, "LKG set updated after the grace period of the timed-out commit");
  end
endtask

// Ref window: wait states, timeout, errors when clk_ref is gone
task automatic test_ref_window();
  logic [31:0] data;
  bit error;
  agent.unlock();
  wr(A_REF_SCRATCH, 32'hCAFE_F00D);
  rd(A_REF_SCRATCH, data);
  wr(A_SERVO_TRIM, 32'hFFFF_FF00);
  rd(A_SERVO_TRIM, data);
  // wait states of a normal access
  begin
    apb_txn t;
    t = new();
    t.address = A_REF_SCRATCH;
    t.write = 1'b0;
    t.strobe = 4'h0;
    t.prot = 3'b001;
    agent.driver.run(t);
    agent.board.check(t);
    $display("ref window read took %0d wait states", t.waits);
    check(t.waits >= 2 && t.waits < 64, $sformatf("ref window wait states %0d", t.waits));
  end
  // unmapped offset inside the window
  agent.access(12'hAFC, 1'b0, 32'h0, data, error);
  // partial strobe and locked write end at once
  begin
    apb_txn t;
    t = new();
    t.address = A_REF_SCRATCH;
    t.write = 1'b1;
    t.wdata = 32'h1;
    t.strobe = 4'h3;
    t.prot = 3'b001;
    agent.driver.run(t);
    agent.board.check(t);
    check(t.waits == 0, $sformatf("partial strobe on the ref window waited %0d cycles", t.waits));
  end
  // timeout
  agent.unlock();
  wr(A_REF_TIMEOUT, 32'd4);
  model.sys_fault[SF_REF_TIMEOUT] = 1'b1;
  begin
    apb_txn t;
    t = new();
    t.address = A_REF_SCRATCH;
    t.write = 1'b0;
    t.strobe = 4'h0;
    t.prot = 3'b001;
    agent.driver.run(t);
    $display("ref window access with REF_TIMEOUT 4 ended after %0d wait states, PSLVERR %0d", t.waits,
             t.error);
    check(t.error && t.rdata == 32'h0, "ref window timeout ends with PSLVERR and zero data");
    check(t.waits >= 3 && t.waits <= 7, $sformatf("timeout after %0d wait states", t.waits));
    agent.transfers++;
  end
  rd(A_SYS_FAULT, data);
  check(data[SF_REF_TIMEOUT], "SYS_FAULT ref-window timeout");
  wr(A_REF_TIMEOUT, 32'd64);
  // the late answer is dropped, the next access sees its own data
  wait_ticks(10);
  rd(A_REF_SCRATCH, data);
  wr(A_REF_SCRATCH, 32'h1357_9BDF);
  rd(A_REF_SCRATCH, data);

  // clk_ref stopped: errors without a wait state
  u_osc_ref.stop();
  model.ref_stop_event();
  model.ref_state_unknown($realtime + 200.0);
  wait_sys(60);
  model.ref_declared_event();
  begin
    apb_txn t;
    t = new();
    t.address = A_REF_SCRATCH;
    t.write = 1'b0;
    t.strobe = 4'h0;
    t.prot = 3'b001;
    agent.driver.run(t);
    agent.board.check(t);
    check(t.error && t.waits == 0, $sformatf("ref window while lost: err %0d waits %0d", t.error, t.waits));
  end
  rd(A_STATUS, data);
  check(data[STATUS_REF_LOST], "STATUS.clk_ref lost");
  u_osc_ref.start();
  model.ref_start_event();
  slot_disturbed = 1'b1;
  model.ref_state_unknown($realtime + 500.0);
  wait_ticks(40);
  // the lost flag is sticky, so the window answers only after it is cleared
  begin
    apb_txn t;
    t = new();
    t.address = A_REF_SCRATCH;
    t.write = 1'b0;
    t.strobe = 4'h0;
    t.prot = 3'b001;
    agent.driver.run(t);
    agent.board.check(t);
    check(t.error && t.waits == 0, $sformatf("ref window with the lost flag set: err %0d waits %0d", t.error,
                                             t.waits));
  end
  rd(A_SYS_FAULT, data);
  check(data[SF_REF_LOST], "SYS_FAULT clk_ref lost");
  wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
  rd(A_STATUS, data);
  rd(A_REF_SCRATCH, data);

  // access waiting when clk_ref enters reset
  fork
    begin
      rd(A_REF_SCRATCH, data);
    end
    begin
      wait (apb.psel && apb.penable);
      @(posedge clk_sys);
      @(negedge clk_sys);
      rst_ref_n = 1'b0;
      model.ref_reset_event();
    end
  join
  // during the reset
  rd(A_REF_SCRATCH, data);
  wait_ticks(5);
  rd(A_REF_SCRATCH, data);
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;
  wait_ticks(30);
  // reset value after the clk_ref reset
  rd(A_REF_SCRATCH, data);
  rd(A_SERVO_TRIM, data);
  rd(A_REF_SCRATCH, data);
  rd(A_LOG_INDEX, data);

  // A clk_ref reset from 4 cycles before the access phase of a read to 3 cycles into it, in
  // half cycles. A read that clk_sys sees meet the reset ends with PSLVERR and zero data, after
  // as many wait states as the reset leaves it.
  for (int half = -8; half <= 6; half++) begin
    apb_txn t;
    t = new();
    t.address = A_REF_SCRATCH;
    t.write = 1'b0;
    t.strobe = 4'h0;
    t.prot = 3'b001;
    // the setup phase is driven at the fourth falling edge and the access phase at the fifth
    @(negedge clk_sys);
    fork
      begin
        repeat (3) @(negedge clk_sys);
        agent.driver.run(t, 1'b1);
      end
      begin
        #((5.0 + real'(half) / 2.0) * SYS_PERIOD_NS);
        rst_ref_n = 1'b0;
        model.ref_reset_event();
      end
    join
    agent.board.check(t);
    agent.transfers++;
    $display("ref window read with the clk_ref reset %.1f cycles from its access phase: %0d wait states, PSLVERR %0d",
             real'(half) / 2.0, t.waits, t.error);
    check(t.error && t.rdata == 32'h0, $sformatf("clk_ref reset %.1f cycles from the access phase: PSLVERR %0d, data %h",
                                                 real'(half) / 2.0, t.error, t.rdata));
    #100;
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    model.ref_release_event();
    slots_since_reset = 0;
    have_boundary = 1'b0;
    wait_ticks(30);
  end
endtask

// Step, slew, refused and busy operations
task automatic test_step_slew();
  logic [31:0] data;
  bit error;
  logic [95:0] expected_sum;
  logic [95:0] step_limit;
  wait_slots(3);
  agent.unlock();
  dut.u_chk.pri_inc = model.pri_inc();
  dut.u_chk.exact_rate = 1'b1;
  wait_sys(100);

  // step of 1000 ns
  dut.u_chk.step_pending = 96'(1000) << 32;
  dut.u_chk.step_seen = 1'b0;
  wr(A_OP_AMOUNT_LO, 32'd1000);
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr(A_OP_CTRL, 32'd1);
  rd(A_OP_STATUS, data);
  check(data[OP_BUSY] && data[5:4] == 2'd1, $sformatf("OP_STATUS %h after a step", data));
  agent.write_err(A_OP_CTRL, 32'd1, error);
  check(error, "second step while pending is busy");
  wait_ticks(12);
  rd(A_OP_STATUS, data);
  check(!data[OP_BUSY] && data[OP_APPLIED], $sformatf("OP_STATUS %h after the step applied", data));
  check(dut.u_chk.step_seen, "the output stepped by exactly 1000 ns once");
  dut.u_chk.step_pending = '0;
  // both timers stepped at one tick: the cross-check sees no offset
  wait_ticks(64);
  rd(A_XC_OFFSET_LO, data);
  begin
    logic [31:0] high;
    longint offset;
    rd(A_XC_OFFSET_HI, high);
    offset = longint'({high, data});
    $display("cross-check offset after the step: %.3f ns", real'(offset) / 65536.0);
    check(offset > -longint'(20) * 65536 && offset < longint'(20) * 65536,
          $sformatf("cross-check offset %.3f ns after a step", real'(offset) / 65536.0));
  end

  // negative step refused, nothing changes
  wr(A_OP_AMOUNT_LO, 32'hFFFF_FC18);
  wr(A_OP_AMOUNT_HI, 32'hFFFF_FFFF);
  agent.write_err(A_OP_CTRL, 32'd1, error);
  check(error, "negative step refused");
  rd(A_OP_STATUS, data);
  check(data[OP_REFUSED], "OP_STATUS.refused");
  rd(A_SYS_FAULT, data);
  check(data[SF_STEP_REFUSED], "SYS_FAULT step refused");
  agent.write_err(A_OP_CTRL, 32'd3, error);
  check(error, "kind 3 refused");
  agent.write_err(A_OP_CTRL, 32'd0, error);
  check(!error, "kind 0 completes");
  wait_ticks(20);

  // slew of +500 ns
  dut.u_chk.exact_rate = 1'b0;
  step_limit = model.pri_slew_step();
  dut.u_chk.slew_step_limit = step_limit;
  dut.u_chk.slew_extra_sum = '0;
  dut.u_chk.slew_cycles = 0;
  dut.u_chk.slew_watch = 1'b1;
  wr(A_OP_AMOUNT_LO, 32'd500);
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr(A_OP_CTRL, 32'd2);
  rd(A_OP_STATUS, data);
  check(data[OP_BUSY] && !data[OP_REFUSED] && data[5:4] == 2'd2, $sformatf("OP_STATUS %h after a slew", data));
  agent.write_err(A_OP_CTRL, 32'd1, error);
  check(error, "step while a slew is running is busy");
  do begin
    wait_ticks(50);
    rd(A_OP_STATUS, data);
  end while (data[OP_BUSY] && dut.u_chk.slew_cycles < 400000);
  wait_sys(20);
  dut.u_chk.slew_watch = 1'b0;
  expected_sum = 96'(500) << 32;
  $display("slew +500 ns: %0d cycles, extra %h, expected %h", dut.u_chk.slew_cycles,
           dut.u_chk.slew_extra_sum, expected_sum);
  check(dut.u_chk.slew_extra_sum == expected_sum, "slew absorbed exactly +500 ns");
  check(dut.u_chk.slew_cycles == longint'(((96'(500) << 32) + step_limit - 1) / step_limit),
        $sformatf("slew took %0d cycles", dut.u_chk.slew_cycles));

  // slew of -300 ns
  dut.u_chk.slew_extra_sum = '0;
  dut.u_chk.slew_cycles = 0;
  dut.u_chk.slew_watch = 1'b1;
  wr(A_OP_AMOUNT_LO, 32'hFFFF_FED4);
  wr(A_OP_AMOUNT_HI, 32'hFFFF_FFFF);
  wr(A_OP_CTRL, 32'd2);
  do begin
    wait_ticks(50);
    rd(A_OP_STATUS, data);
  end while (data[OP_BUSY] && dut.u_chk.slew_cycles < 400000);
  wait_sys(20);
  dut.u_chk.slew_watch = 1'b0;
  expected_sum = -(96'(300) << 32);
  $display("slew -300 ns: %0d cycles, extra %h, expected %h", dut.u_chk.slew_cycles,
           dut.u_chk.slew_extra_sum, expected_sum);
  check(dut.u_chk.slew_extra_sum == expected_sum, "slew absorbed exactly -300 ns");
  dut.u_chk.exact_rate = 1'b1;
  wait_ticks(200);
  // slew amount out of range
  wr(A_OP_AMOUNT_LO, 32'h0000_0001);
  wr(A_OP_AMOUNT_HI, 32'h0000_0001);
  agent.write_err(A_OP_CTRL, 32'd2, error);
  check(error, "slew above 2^31 ns refused");

  // PRI_INC 100 ppm up and back, with a slew under the new increment, against the time model
  begin
    cfg_write_t writes[$];
    longint done_tick;
    int changes_before;
    int slews_before;
    changes_before = tsb.increment_changes;
    slews_before = tsb.slews_done;
    dut.u_chk.exact_rate = 1'b0;
    wait_tick_phase(300);
    writes.push_back(cw(A_PRI_INC_LO, 32'hC72E_A61D));
    commit(writes, error);
    check(!error, "PRI_INC change accepted");
    wait_commit_done(2, done_tick);
    wait_ticks(20);
    wr(A_OP_AMOUNT_LO, 32'd10);
    wr(A_OP_AMOUNT_HI, 32'd0);
    wr(A_OP_CTRL, 32'd2);
    wait_ticks(900);
    writes.delete();
    wait_tick_phase(300);
    writes.push_back(cw(A_PRI_INC_LO, 32'hC71C_71C7));
    commit(writes, error);
    check(!error, "PRI_INC change back accepted");
    wait_commit_done(2, done_tick);
    wait_ticks(20);
    dut.u_chk.pri_inc = model.pri_inc();
    dut.u_chk.exact_rate = 1'b1;
    wait_ticks(100);
    $display("step_slew: %0d PRI_INC changes and %0d slews placed by the time model",
             tsb.increment_changes - changes_before, tsb.slews_done - slews_before);
    check(tsb.increment_changes == changes_before + 2, "both PRI_INC changes placed at the output");
    check(tsb.slews_done == slews_before + 1, "slew under the new increment absorbed exactly");
  end
endtask

// End-to-end time on the primary, exact and within the rate bound against the crystal
task automatic test_time_bound();
  logic [31:0] data;
  u_osc_sys.set_ppm(30.0);
  u_osc_sys.set_jitter_bound(20.0);
  u_osc_ref.set_jitter_bound(50.0);
  dut.u_chk.pri_inc = model.pri_inc();
  dut.u_chk.exact_rate = 1'b1;
  for (int i = 0; i < 40; i++) begin
    logic [95:0] time_before_read;
    logic [31:0] mid;
    wait_ticks(1000 + int'($urandom_range(0, 100)));
    time_before_read = tb_time;
    rd(A_TIME_MID, mid);
    check(mid - time_before_read[63:32] <= 32'd20, $sformatf("TIME_MID %0d, tb_time before the read %0d", mid,
                                                   time_before_read[63:32]));
  end
  rd(A_OUT_STATUS, data);
  check(data[OUT_VALID] && data[5:0] == 6'h0, $sformatf("OUT_STATUS %h on the primary", data));
  rd(A_FAULT_STATUS_LO, data);
  check(data[6:3] == 4'h0, $sformatf("no detector or band fault at 30 ppm, FAULT_STATUS %h", data));
  $display("time bound: %0d rate intervals after %0d slots, largest excess %.3f ns", tsb.rate_checks, 40,
           tsb.max_rate_error_ns);
  check(tsb.rate_checks >= 30, $sformatf("only %0d rate intervals judged on the primary", tsb.rate_checks));
endtask

// Configuration used by the failover tests: short lockout and grace, slow window of 16 slots
task automatic failover_setup(input int lockout_slots, input logic [31:0] leak);
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  wait_slots(3);
  wait_tick_phase(200);
  writes.push_back(cw(A_FO_CTRL, 32'(lockout_slots)));
  writes.push_back(cw(A_GRACE, 32'd1));
  writes.push_back(cw(A_DET_WIN, 32'h0E0C));
  writes.push_back(cw(A_DET_PHASE_LEAK, leak));
  // servo saturation keeps its log entry but drops its irq, so irq marks a failover confirmation
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
  commit(writes, error);
  check(!error, "failover configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
  clear_fault_status();
  wait_ticks(20);
  check(!irq, "irq low after clearing the fault status");
  drain_log();
  log_read.delete();
endtask

function automatic int count_log(int fault);
  int count;
  count = 0;
  foreach (log_read[i]) if (log_read[i].vector[fault]) count++;
  return count;
endfunction

// DR-1: clk_sys 0.5% fast for 10 slots, then nominal
task automatic test_transient_recovery();
  logic [31:0] data;
  int latency;
  int predicted_fast;
  int predicted_slow;
  longint onset_tick;
  realtime switch_time;
  agent.unlock();
  failover_setup(4, 32'h1000);
  dut.u_chk.pri_inc = model.pri_inc();
  wait_tick_phase(512);
  onset_tick = model.tick;
  u_osc_sys.set_ppm(5000.0);
  measure_failover(8, latency);
  $display("transient: select moved %0d clk_sys cycles after irq rose (bound 32 from the confirmation)",
           latency);
  check(latency >= 0 && latency <= 32, $sformatf("failover %0d cycles after irq", latency));
  $display("transient: discontinuity at the failover %.3f ns (limit 40 ns)",
           dut.u_chk.last_discontinuity_ns);
  check(tb_status[5] && tb_status[0], "holdover and on_secondary after the failover");
  // recovery after 10 slots of deviation
  do @(negedge clk_ref); while (model.tick < onset_tick + 10 * SLOT_TICKS);
  u_osc_sys.set_ppm(0.0);
  // re-phase, lockout, failback
  fork
    begin
      wait (tb_status[4] === 1'b1);
      $display("transient: lockout started at tick %0d", model.tick);
      wait (tb_status[0] === 1'b0);
      wait_sys(6);
      $display("transient: failback at tick %0d, discontinuity %.3f ns", model.tick,
               dut.u_chk.last_discontinuity_ns);
    end
    begin
      wait_slots(60);
    end
  join_any
  disable fork;
  check(!tb_status[0], "failed back within 60 slots of the recovery");
  check(!tb_status[5], "holdover cleared at failback");
  rd(A_XC_OFFSET_LO, data);
  // model predictions of the detector
  predicted_fast = model.det.confirmations[0];
  predicted_slow = model.det.confirmations[1];
  wait_ticks(100);
  drain_log();
  $display("transient: model predicts %0d fast and %0d slow confirmations (marginal evaluations %0d), log has %0d and %0d",
           predicted_fast, predicted_slow, model.det.marginal, count_log(3), count_log(4));
  check(count_log(3) == predicted_fast, "fast confirmations logged as predicted");
  check(count_log(4) == predicted_slow, "slow confirmations logged as predicted");
  // after the decay the output runs at the primary rate again
  wait (tb_status[3] === 1'b0);
  wait_sys(10);
  dut.u_chk.exact_rate = 1'b1;
  wait_ticks(500);
  dut.u_chk.exact_rate = 1'b0;
endtask

// DR-6: clk_ref stop and restart, on the primary and on the secondary
task automatic test_ref_stall();
  logic [31:0] data;
  longint stall_end_tick;
  realtime stop_time;
  longint stop_cycle;
  agent.unlock();
  wait_slots(4);
  clear_fault_status();
  wait_ticks(10);
  // on the primary
  @(posedge clk_ref);
  stop_time = $realtime;
  stop_cycle = dut.u_chk.sys_cycle;
  u_osc_ref.stop();
  model.ref_stop_event();
  model.ref_state_unknown($realtime + 2us);
  fork
    begin
      wait (sys_irq === 1'b1);
      $display("ref stall: sys_irq %0d clk_sys cycles after the last clk_ref edge",
               dut.u_chk.sys_cycle - stop_cycle);
      check(dut.u_chk.sys_cycle - stop_cycle <= 32, "lost clk_ref flagged within 32 clk_sys cycles");
    end
    begin
      #500;
      check(1'b0, "lost clk_ref not flagged");
    end
  join_any
  disable fork;
  model.ref_declared_event();
  rd(A_STATUS, data);
  check(data[STATUS_REF_LOST], "STATUS.clk_ref lost");
  #1us;
  u_osc_ref.start();
  model.ref_start_event();
  slot_disturbed = 1'b1;
  wait_slots(6);
  rd(A_SYS_FAULT, data);
  check(data[SF_REF_LOST], "SYS_FAULT lost clk_ref");
  wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
  rd(A_FAULT_STATUS_LO, data);
  check(data[5:3] == 3'h0, $sformatf("no frequency fault after a clk_ref stall, FAULT_STATUS %h", data));
  check(!tb_status[0], "still on the primary after a clk_ref stall");
  rd(A_XC_OFFSET_LO, data);
  begin
    logic [31:0] high;
    longint offset;
    rd(A_XC_OFFSET_HI, high);
    offset = longint'({high, data});
    $display("ref stall: cross-check offset after the restart %.3f ns", real'(offset) / 65536.0);
    check(offset > -longint'(30) * 65536 && offset < longint'(30) * 65536,
          "secondary re-phased after the stall");
  end

  // on the secondary, manual switch
  wr(A_CTRL, 32'h2);
  wait_ticks(20);
  check(tb_status[0] && !tb_status[5], "manual switch to the secondary");
  wait_slots(2);
  u_osc_ref.stop();
  model.ref_stop_event();
  model.ref_state_unknown($realtime + 2us);
  wait_sys(60);
  model.ref_declared_event();
  #800;
  check(!tb_valid && tb_status[1], "tb_valid low and both_bad while the secondary has failed");
  u_osc_ref.start();
  model.ref_start_event();
  stall_end_tick = model.tick;
  slot_disturbed = 1'b1;
  fork
    begin
      wait (tb_valid === 1'b1);
      $display("ref stall: tb_valid back %0d clk_ref cycles after the restart, tb_status %h", model.tick - stall_end_tick,
               tb_status);
    end
    wait_slots(3);
  join_any
  disable fork;
  check(tb_valid && tb_status[0], $sformatf("output valid on the secondary after the restart, tb_valid %0d tb_status %h",
                                            tb_valid, tb_status));
  if (!tb_valid) begin
    wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
    wait_slots(1);
    $display("ref stall: after clearing the lost flag tb_valid %0d tb_status %h", tb_valid, tb_status);
  end
  wr(A_SYS_FAULT, 32'h1 << SF_REF_LOST);
  rd(A_FAULT_STATUS_LO, data);
  check(data[13], "fault 13 both sources distrusted confirmed");
  rd(A_FAULT_STATUS_LO, data);
  check(data[5:3] == 3'h0, $sformatf("no frequency fault after the second stall, FAULT_STATUS %h", data));
endtask

// clk_sys stop and restart without reset
task automatic test_sys_stall();
  logic [31:0] data;
  logic [95:0] time_before;
  agent.unlock();
  wait_slots(4);
  clear_fault_status();
  wait_ticks(10);
  time_before = tb_time;
  u_osc_sys.stop();
  slot_disturbed = 1'b1;
  #1us;
  u_osc_sys.start();
  // the output may hold its stale value until the lost clk_sys level drops tb_valid
  fork
    wait (tb_valid === 1'b0);
    wait_sys(40);
  join_any
  disable fork;
  $display("sys stall: tb_valid %0d, %0d cycles with the stale output after the restart (limit 3)", tb_valid,
           dut.u_chk.max_stale_cycles);
  check(!tb_valid, "tb_valid dropped after the clk_sys restart");
  check(dut.u_chk.max_stale_cycles <= 3, "stale output at most 3 clk_sys cycles after the restart");
  fork
    begin
      wait (tb_valid === 1'b1);
    end
    begin
      wait_ticks(40);
      check(1'b0, "tb_valid did not return after the clk_sys stall");
    end
  join_any
  disable fork;
  $display("sys stall: output %.1f ns after the restart, %.1f ns before the stop", ns_of(tb_time),
           ns_of(time_before));
  wait_slots(5);
  rd(A_FAULT_STATUS_LO, data);
  check(data[0], "fault 0 lost clk_sys confirmed");
  check(data[5:3] == 3'h0, $sformatf("no frequency fault after a clk_sys stall, FAULT_STATUS %h", data));
  drain_log();
  foreach (log_read[i]) begin
    if (log_read[i].vector[0]) begin
      real delay;
      // tb_time trails its source by the 9-cycle output pipeline
      delay = real'(log_read[i].time_ns) - ns_of(time_before) - 9.0 * 1000.0 / 360.0;
      $display("sys stall: fault 0 logged %.1f ns after the source time at the stop", delay);
      check(delay >= 0.0 && delay <= 4 * 20.0 + 40.0, "lost clk_sys within 4 clk_ref cycles");
    end
  end
  check(!tb_status[0], "still on the primary after the clk_sys stall");
endtask

// clk_sys reset alone in mid-traffic, and an access in the first cycle after it
task automatic test_sys_reset();
  logic [31:0] data;
  int waits;
  bit error;
  bit ready_first;
  agent.unlock();
  wr(A_SYS_IRQ_EN, 32'h7E);
  wr(A_REF_SCRATCH, 32'hA5A5_0001);
  wait_slots(3);
  fork
    begin
      repeat (200) begin
        rd(12'(4 * $urandom_range(0, 17)), data);
      end
    end
    begin
      wait_ticks(50);
      @(negedge clk_ref);
      rst_sys_n = 1'b0;
      model.sys_reset_event();
      slot_disturbed = 1'b1;
      #100;
      @(negedge clk_sys);
      rst_sys_n = 1'b1;
    end
  join
  // second reset, with the first-cycle access
  wait_ticks(30);
  @(negedge clk_ref);
  rst_sys_n = 1'b0;
  model.sys_reset_event();
  slot_disturbed = 1'b1;
  #100;
  @(negedge clk_sys);
  rst_sys_n = 1'b1;
  first_cycle_access(A_SYS_IRQ_EN, data, error, ready_first, 3, waits);
  check(ready_first, "no wait state for a setup phase in the first cycle after the clk_sys reset");
  check(!error && data == SYS_IRQ_EN_RESET, $sformatf("SYS_IRQ_EN %h after the clk_sys reset", data));
  // third reset, with the setup phase in the last reset cycle: one wait state
  wait_ticks(30);
  @(negedge clk_ref);
  rst_sys_n = 1'b0;
  model.sys_reset_event();
  slot_disturbed = 1'b1;
  #100;
  @(negedge clk_sys);
  rst_sys_n = 1'b1;
  first_cycle_access(A_COMMIT_TIMEOUT, data, error, ready_first, 2, waits);
  $display("sys reset: setup phase in the reset took %0d wait states", waits);
  check(!ready_first && waits == 1, $sformatf("%0d wait states for a setup phase in the reset", waits));
  check(!error && data == 32'h400, $sformatf("COMMIT_TIMEOUT %h after the clk_sys reset", data));
  wait (tb_valid === 1'b1);
  wait_sys(5);
  rd(A_REF_SCRATCH, data);
  check(data == 32'hA5A5_0001, "clk_ref register kept across the clk_sys reset");
  wait_slots(5);
  rd(A_FAULT_STATUS_LO, data);
  check(data[2], "fault 2 clk_sys reset seen by clk_ref");
  check(data[5:3] == 3'h0, $sformatf("no frequency fault after the clk_sys reset, FAULT_STATUS %h", data));
  rd(A_STATUS, data);
endtask

// DR-7: clk_ref reset alone in mid-traffic, on the primary and after a failover
task automatic test_ref_reset();
  logic [31:0] data;
  bit error;
  agent.unlock();
  wait_slots(3);
  wr(A_REF_SCRATCH, 32'h0BAD_CAFE);
  fork
    begin
      repeat (60) begin
        rd(($urandom_range(0, 1) == 0) ? A_REF_SCRATCH : A_STATUS, data);
      end
    end
    begin
      wait_ticks(40);
      @(negedge clk_ref);
      rst_ref_n = 1'b0;
      model.ref_reset_event();
      #200;
      @(negedge clk_ref);
      rst_ref_n = 1'b1;
      model.ref_release_event();
      slots_since_reset = 0;
      have_boundary = 1'b0;
    end
  join
  // access right after the clk_ref reset: error or reset value
  rd(A_REF_SCRATCH, data);
  wait_ticks(30);
  rd(A_REF_SCRATCH, data);
  check(data == 32'h0, "REF_SCRATCH reset by the clk_ref reset");
  check(!tb_status[0], "still on the primary after the clk_ref reset");

  // after a failover on a sustained fault, a clk_ref reset must not fail back
  failover_setup(2, 32'h0180);
  dut.u_chk.pri_inc = model.pri_inc();
  wait_tick_phase(512);
  u_osc_sys.set_ppm(5000.0);
  fork
    wait (tb_status[0] === 1'b1);
    wait_slots(10);
  join_any
  disable fork;
  check(tb_status[0], "failed over on the 0.5% deviation");
  wait_slots(1);
  rst_ref_n = 1'b0;
  model.ref_reset_event();
  #200;
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;
  for (int i = 0; i < 10; i++) begin
    wait_slots(1);
    check(tb_status[0], $sformatf("no failback onto the bad primary %0d slots after the clk_ref reset", i + 1));
  end
  u_osc_sys.set_ppm(0.0);
endtask

// clk_sys 3% fast while the interpolator is clamped and the offset decays
task automatic test_clamp_decay();
  logic [31:0] data;
  int latency;
  agent.unlock();
  failover_setup(4, 32'h0180);
  dut.u_chk.pri_inc = model.pri_inc();
  u_osc_sys.set_ppm(30000.0);
  measure_failover(4, latency);
  $display("clamp: select moved %0d clk_sys cycles after irq rose, discontinuity %.3f ns", latency,
           dut.u_chk.last_discontinuity_ns);
  check(latency >= 0 && latency <= 32, $sformatf("failover %0d cycles after irq", latency));
  $display("clamp: tb_status.decaying set %0d clk_sys cycles after on_secondary rose", dut.u_chk.decaying_lag);
  check(dut.u_chk.decaying_lag == 0, "offset decaying in the cycle of the failover");
  // the offset decays only while the source advances, the output never decreases
  for (int i = 0; i < 8; i++) begin
    wait_slots(1);
    check(!tb_status[2], "no guard hold while clamped");
  end
  rd(A_FAULT_STATUS_LO, data);
  check(!data[12], "monotonic guard fault not raised");
  u_osc_sys.set_ppm(0.0);
endtask

// A commit load aimed at the tick of a fault_in confirmation, swept over the alignment
task automatic test_commit_fault_same_cycle();
  logic [31:0] data;
  bit error;
  longint done_tick;
  bit rolled_back[7];
  cfg_write_t writes[$];
  agent.unlock();
  wait_slots(3);
  // fault 32 sensitive, fault 33 not
  wait_tick_phase(100);
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 32), 32'h10B));
  writes.push_back(cw(A_GRACE, 32'd1));
  commit(writes, error);
  check(!error, "setup commit accepted");
  wait_commit_done(2, done_tick);
  // wait for its grace period of one slot
  wait_slots(2);
  for (int d = -3; d <= 3; d++) begin
    longint boundary;
    longint target;
    int rollbacks_before;
    writes.delete();
    wait_tick_phase(300);
    writes.push_back(cw(A_SERVO_KP, 32'(d + 100)));
    rollbacks_before = model.rollbacks;
    commit(writes, error);
    check(!error, "commit accepted");
    boundary = model.commit_boundary;
    // confirmation edge = first sampling edge + 2
    target = boundary + d - 2;
    do @(negedge clk_ref); while (model.tick + 1 < target);
    fault_in[0] = 1'b1;
    wait_ticks(6);
    @(negedge clk_ref);
    fault_in[0] = 1'b0;
    wait_slots(1);
    wait_ticks(20);
    rd(A_STATUS, data);
    rolled_back[d+3] = (data[3:0] == 4'(CS_ROLLED_BACK));
    $display("same cycle: confirmation at boundary %0d ticks -> commit_status %0d", d, data[3:0]);
    check(data[3:0] == 4'(CS_ROLLED_BACK) || data[3:0] == 4'(CS_OK), "commit_status OK or rolled back");
    check(rolled_back[d+3] == (model.rollbacks != rollbacks_before),
          $sformatf("confirmation at boundary %0d ticks: design rolled back %0d, model %0d", d, rolled_back[d+3],
                    model.rollbacks != rollbacks_before));
    read_set_words(ACTIVE_OFFSET);
    read_set_words(LKG_OFFSET);
    wait_slots(2);
  end
  // outcome must be one step from kept to rolled back, with the step at the load tick
  begin
    int first_rollback;
    first_rollback = 99;
    for (int i = 6; i >= 0; i--) if (rolled_back[i]) first_rollback = i - 3;
    for (int i = 0; i < 7; i++)
      check(rolled_back[i] == (i - 3 >= first_rollback), "rollback only for confirmations after the load");
    $display("same cycle: first rolled-back offset %0d (expected 1)",
             first_rollback);
    check(first_rollback == 1, "a confirmation in the load cycle requests no rollback, one a cycle later does");
  end
  drain_log();
  begin
    int rollbacks;
    rollbacks = 0;
    foreach (rolled_back[i]) rollbacks += rolled_back[i];
    check(count_log(9) == rollbacks, $sformatf("fault 9 logged %0d times for %0d rollbacks", count_log(9),
                                               rollbacks));
    check(count_log(32) == 7, $sformatf("fault 32 logged %0d times, 7 pulses", count_log(32)));
  end
endtask

// DR-3: clk_sys flapping around the fast threshold
task automatic test_flapping_primary();
  logic [31:0] data;
  agent.unlock();
  wait_slots(4);
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();
  for (int i = 0; i < 4; i++) begin
    wait_tick_phase(512);
    u_osc_sys.set_ppm(8000.0);
    wait_slots(3);
    wait_tick_phase(512);
    u_osc_sys.set_ppm(0.0);
    wait_slots(8);
    drain_log();
  end
  wait_slots(1);
  wait_ticks(100);
  drain_log();
  for (int c = 0; c < 3; c++) begin
    int logged;
    logged = count_log(3 + c);
    $display("flapping: fault %0d predicted %0d confirmations, logged %0d", 3 + c,
             model.det.confirmations[c], logged);
    check(logged == model.det.confirmations[c],
          $sformatf("fault %0d: %0d entries, model %0d", 3 + c, logged, model.det.confirmations[c]));
  end
  check(model.det.confirmations[0] >= 2, "the fast check confirmed more than once");
  // timestamps: one entry per confirmation, at the slot the model predicts
  begin
    int index;
    real first_time;
    index = 0;
    foreach (log_read[i]) begin
      if (log_read[i].vector[3] && index < model.det.confirm_slot[0].size()) begin
        if (index == 0) first_time = real'(log_read[i].time_ns);
        else begin
          real slots;
          slots = (real'(log_read[i].time_ns) - first_time) / (SLOT_TICKS * 20.0);
          check(slots > real'(model.det.confirm_slot[0][index] - model.det.confirm_slot[0][0]) - 0.2 &&
                slots < real'(model.det.confirm_slot[0][index] - model.det.confirm_slot[0][0]) + 0.2,
                $sformatf("fast confirmation %0d logged %.2f slots after the first, model %0d", index,
                          slots, model.det.confirm_slot[0][index] - model.det.confirm_slot[0][0]));
        end
        index++;
      end
    end
  end
  $display("flapping: marginal evaluations %0d", model.det.marginal);
endtask

// DR-8: a manual switch back is deferred until the gate opens
task automatic test_manual_switch();
  logic [31:0] data;
  agent.unlock();
  failover_setup(3, 32'h1000);
  dut.u_chk.pri_inc = model.pri_inc();
  // healthy: to the secondary at once, back only after the lockout
  wr(A_CTRL, 32'h2);
  wait_sys(40);
  check(tb_status[0] && !tb_status[5], "manual switch to the secondary is immediate, no holdover");
  $display("manual: discontinuity %.3f ns", dut.u_chk.last_discontinuity_ns);
  wr(A_CTRL, 32'h4);
  rd(A_OUT_STATUS, data);
  check(data[5:0] == tb_status && data[OUT_VALID] == tb_valid, $sformatf("OUT_STATUS %h, pins %h", data,
                                                                          {tb_valid, 2'b00, tb_status}));
  wait_sys(40);
  check(tb_status[0], "switch back deferred during the re-phase and lockout");
  fork
    wait (tb_status[0] === 1'b0);
    wait_slots(12);
  join_any
  disable fork;
  check(!tb_status[0], "switched back after the lockout");

  // a later request for the secondary cancels the deferred one
  wr(A_CTRL, 32'h2);
  wait_sys(40);
  wr(A_CTRL, 32'h4);
  wait_sys(40);
  wr(A_CTRL, 32'h2);
  wait_slots(8);
  check(tb_status[0], "deferred switch back cancelled by a later request");
  wr(A_CTRL, 32'h4);
  fork
    wait (tb_status[0] === 1'b0);
    wait_slots(12);
  join_any
  disable fork;
  check(!tb_status[0], "switched back");

  // during an active fault
  wait_slots(2);
  wait_tick_phase(512);
  u_osc_sys.set_ppm(5000.0);
  fork
    wait (tb_status[0] === 1'b1);
    wait_slots(10);
  join_any
  disable fork;
  check(tb_status[0] && tb_status[5], "failover on the deviation");
  wr(A_CTRL, 32'h2);
  wr(A_CTRL, 32'h4);
  for (int i = 0; i < 5; i++) begin
    wait_slots(1);
    check(tb_status[0], "switch back deferred while the fault is active");
  end
  u_osc_sys.set_ppm(0.0);
  fork
    wait (tb_status[0] === 1'b0);
    wait_slots(40);
  join_any
  disable fork;
  check(!tb_status[0], "switched back once the gate opened");
endtask

// Random traffic, fault_in pulses and clock behaviour within tolerance
task automatic test_random();
  logic [31:0] data;
  bit error;
  logic [11:0] addresses[$];
  int pulses;
  addresses = '{A_ID, A_BUILD, A_LOCK, A_STATUS, A_SYS_FAULT, A_SYS_IRQ_EN, A_COMMIT_TIMEOUT,
                A_OP_AMOUNT_LO, A_OP_STATUS, A_TIME_LO, A_OUT_STATUS, A_REF_TIMEOUT, A_GRACE,
                A_XC_BAND, A_SERVO_KP, A_FO_CTRL + ACTIVE_OFFSET, A_GRACE + LKG_OFFSET, 12'h170,
                12'hC00, A_REF_SCRATCH, A_SERVO_TRIM, A_LOG_INDEX, A_FAULT_STATUS_HI, A_FAULT_LIVE_LO,
                A_SERVO_STATUS};
  u_osc_sys.set_ppm(real'($urandom_range(0, 160)) - 80.0);
  u_osc_ref.set_ppm(real'($urandom_range(0, 60)) - 30.0);
  u_osc_sys.set_jitter_rms(real'($urandom_range(0, 30)));
  u_osc_ref.set_jitter_bound(real'($urandom_range(0, 200)));
  // fault_in 8 to 15 get an irq reaction
  agent.unlock();
  begin
    cfg_write_t writes[$];
    longint done_tick;
    wait_tick_phase(100);
    for (int i = 8; i < 16; i++) writes.push_back(cw(A_FAULT_CFG + 12'(4 * (32 + i)), 32'h00B));
    commit(writes, error);
    wait_commit_done(2, done_tick);
  end
  dut.u_chk.react_irq_mask = 32'h0000_FF00;
  dut.u_chk.reaction_enable = 1'b1;
  agent.driver.max_gap = 6;
  pulses = 0;
  fork
    begin
      repeat (600) begin
        logic [11:0] address;
        logic [31:0] value;
        int kind;
        address = addresses[$urandom_range(0, addresses.size() - 1)];
        value = $urandom();
        kind = $urandom_range(0, 9);
        if (kind < 6) rd(address, data);
        else if (kind < 8) agent.access(address, 1'b1, value, data, error, 4'(1 + $urandom_range(0, 14)));
        else if (kind == 8) agent.unlock();
        else agent.access(address, 1'b1, value, data, error, 4'hF, 3'(1 + $urandom_range(0, 6)));
      end
    end
    begin
      repeat (30) begin
        int bit_index;
        wait_ticks($urandom_range(20, 300));
        bit_index = $urandom_range(0, 31);
        @(negedge clk_ref);
        fault_in[bit_index] = 1'b1;
        pulses++;
        wait_ticks($urandom_range(2, 20));
        @(negedge clk_ref);
        fault_in[bit_index] = 1'b0;
      end
    end
  join
  dut.u_chk.reaction_enable = 1'b0;
  $display("random: %0d fault_in pulses, %0d transfers", pulses, agent.transfers);
  agent.unlock();
  rd(A_FAULT_STATUS_LO, data);
  check(data[6:3] == 4'h0, $sformatf("no detector or band fault in tolerance, FAULT_STATUS %h", data));
  check(!tb_status[0], "no failover in tolerance");
endtask

// DR-4: a clk_sys fault with the failover reaction switches the output directly
task automatic test_sys_fault_failover();
  logic [31:0] data;
  bit error;
  longint done_tick;
  int cycles;
  cfg_write_t writes[$];
  agent.unlock();
  wait_slots(3);
  wait_tick_phase(200);
  // fault 11 (access violation): enable, severity 1, irq and failover
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 11), 32'h02B));
  writes.push_back(cw(A_FO_CTRL, 32'd2));
  writes.push_back(cw(A_GRACE, 32'd1));
  commit(writes, error);
  check(!error, "fault 11 failover configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();
  dut.u_chk.pri_inc = model.pri_inc();
  wr(A_LOCK, 32'h0);
  check(!tb_status[0], "on the primary before the access violation");

  // count clk_sys edges from the one completing the PSLVERR transfer to on_secondary
  cycles = -1;
  fork
    begin
      @(posedge clk_sys iff (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 &&
                             apb.pslverr === 1'b1));
      cycles = 0;
      while (tb_status[0] !== 1'b1 && cycles < 2000) begin
        @(posedge clk_sys);
        cycles++;
      end
    end
    begin
      wr_expect(A_GRACE, 32'h5, 1'b1, "locked shadow write");
      wait_sys(2100);
    end
  join_any
  disable fork;
  wait_sys(6);
  $display("sys fault failover: on_secondary %0d clk_sys cycles after the PSLVERR transfer (requirement 32)",
           cycles);
  $display("sys fault failover: discontinuity %.3f ns (limit 40 ns)", dut.u_chk.last_discontinuity_ns);
  check(cycles >= 0 && cycles <= 32, $sformatf("failover %0d clk_sys cycles after the access violation", cycles));
  check(tb_status[0] && tb_status[5], "holdover on the secondary after the access violation");
  rd(A_SYS_FAULT, data);
  check(data[SF_ACCESS], "SYS_FAULT access violation");

  // the violation is an event, so the controller fails back without software
  fork
    wait (tb_status[0] === 1'b0);
    wait_slots(10);
  join_any
  disable fork;
  check(!tb_status[0], "failed back after the access violation");
  wait_sys(6);
  $display("sys fault failover: failback discontinuity %.3f ns", dut.u_chk.last_discontinuity_ns);
  wait_ticks(40);
  drain_log();
  check(count_log(11) == 1, $sformatf("fault 11 logged %0d times, expected once", count_log(11)));
endtask

// A software step while the offset decays after a failback
task automatic test_step_failback();
  logic [31:0] data;
  bit error;
  longint done_tick;
  longint onset_tick;
  int steps_before;
  cfg_write_t writes[$];
  agent.unlock();
  // a slow slew rate keeps the failover offset alive until well after the failback
  wait_slots(3);
  wait_tick_phase(200);
  writes.push_back(cw(A_FO_CTRL, 32'd2));
  writes.push_back(cw(A_GRACE, 32'd1));
  writes.push_back(cw(A_DET_WIN, 32'h0E0C));
  writes.push_back(cw(A_DET_PHASE_LEAK, 32'h1000));
  writes.push_back(cw(A_SLEW_RATE, 32'd32));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
  commit(writes, error);
  check(!error, "configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
  clear_fault_status();
  dut.u_chk.pri_inc = model.pri_inc();

  // clk_sys 0.5% fast for 8 slots
  wait_tick_phase(512);
  onset_tick = model.tick;
  u_osc_sys.set_ppm(5000.0);
  fork
    wait (tb_status[0] === 1'b1);
    wait_slots(10);
  join_any
  disable fork;
  check(tb_status[0], "failed over on the 0.5% deviation");
  do @(negedge clk_ref); while (model.tick < onset_tick + 8 * SLOT_TICKS);
  u_osc_sys.set_ppm(0.0);
  fork
    wait (tb_status[0] === 1'b0);
    wait_slots(40);
  join_any
  disable fork;
  check(!tb_status[0], "failed back after the recovery");
  wait_sys(200);
  $display("step failback: tb_status %h after the failback", tb_status);
  check(tb_status[3], "offset still decaying after the failback");

  // step of 1000 ns in the decay
  steps_before = tsb.steps_seen;
  dut.u_chk.step_pending = 96'(1000) << 32;
  dut.u_chk.step_seen = 1'b0;
  dut.u_chk.step_count = 0;
  dut.u_chk.step_watch = 1'b1;
  wr(A_OP_AMOUNT_LO, 32'd1000);
  wr(A_OP_AMOUNT_HI, 32'd0);
  wr(A_OP_CTRL, 32'd1);
  wait_ticks(20);
  wait_sys(5);
  dut.u_chk.step_watch = 1'b0;
  rd(A_OP_STATUS, data);
  begin
    real extra_ns;
    extra_ns = ns_of(dut.u_chk.step_advance - 96'(dut.u_chk.pri_inc));
    $display("step failback: %0d step cycles, extra %.6f ns, %0d steps in the time model",
             dut.u_chk.step_count, extra_ns, tsb.steps_seen - steps_before);
    check(dut.u_chk.step_count == 1, $sformatf("the output stepped %0d times", dut.u_chk.step_count));
    check(extra_ns > 999.9 && extra_ns < 1000.1, $sformatf("step of %.6f ns at the output", extra_ns));
    // both sources stepped, so the decay goes on around the step without a change of offset
    check(tsb.steps_seen == steps_before + 1, "the time model placed the step once in the decay");
  end
  check(tb_status[3] && !tb_status[0], "still decaying on the primary after the step");
  dut.u_chk.step_pending = '0;
  wait_ticks(64);
  rd(A_XC_OFFSET_LO, data);
  begin
    logic [31:0] high;
    longint offset;
    rd(A_XC_OFFSET_HI, high);
    offset = longint'({high, data});
    $display("step failback: cross-check offset after the step %.3f ns", real'(offset) / 65536.0);
    check(offset > -longint'(20) * 65536 && offset < longint'(20) * 65536, "both timers stepped at one tick");
  end
endtask

// Log full and overflow, read through the ref window
task automatic test_fault_log();
  logic [31:0] data;
  bit error;
  longint done_tick;
  logic [7:0] first_sequence;
  logic [63:0] time_ns[$];
  cfg_write_t writes[$];
  agent.unlock();
  wait_slots(3);
  wait_tick_phase(100);
  // fault_in 0 to 7 enabled, severity 1, no reaction
  for (int i = 0; i < 8; i++) writes.push_back(cw(A_FAULT_CFG + 12'(4 * (32 + i)), 32'h003));
  commit(writes, error);
  check(!error, "log configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(1);
  clear_fault_status();
  drain_log();
  log_read.delete();
  model.log_entries.delete();
  rd(A_LOG_STATUS, data);
  check(data[4:0] == 5'd0, $sformatf("log empty after draining, LOG_STATUS %h", data));
  first_sequence = data[23:16];

  // 20 confirmations, 4 of them with the log full
  for (int i = 0; i < 20; i++) begin
    @(negedge clk_ref);
    fault_in[i % 8] = 1'b1;
    wait_ticks(3);
    @(negedge clk_ref);
    fault_in[i % 8] = 1'b0;
    wait_ticks(4 + i);
  end
  wait_ticks(10);
  rd(A_LOG_STATUS, data);
  $display("fault log: LOG_STATUS %h after 20 confirmations", data);
  check(data[4:0] == 5'd16, $sformatf("log holds %0d entries, expected 16", data[4:0]));
  check(data[15:8] == 8'd4, $sformatf("overflow count %0d, expected 4", data[15:8]));
  check(data[23:16] == first_sequence + 8'd16, $sformatf("next sequence %0d, expected %0d", data[23:16],
                                                         first_sequence + 8'd16));
  check(model.log_entries.size() == 16 && model.log_overflow == 4, "model log full with 4 dropped");

  // every entry against the model, without retiring
  for (int i = 0; i < 16; i++) begin
    logic [63:0] vector;
    logic [63:0] entry_time;
    wr(A_LOG_INDEX, 32'(i));
    rd(A_LOG_VEC_LO, data);
    vector[31:0] = data;
    rd(A_LOG_VEC_HI, data);
    vector[63:32] = data;
    rd(A_LOG_TIME_LO, data);
    entry_time[31:0] = data;
    rd(A_LOG_TIME_HI, data);
    entry_time[63:32] = data;
    rd(A_LOG_SEQ, data);
    check(vector == model.log_entries[i].vector, $sformatf("entry %0d vector %h, expected %h", i, vector,
                                                           model.log_entries[i].vector));
    check(data[7:0] == first_sequence + 8'(i), $sformatf("entry %0d sequence %0d", i, data[7:0]));
    time_ns.push_back(entry_time);
    if (i > 0) begin
      longint expected_ns;
      longint seen_ns;
      // 20 ns per tick; the servo trim moves it by far less than a nanosecond here
      expected_ns = (model.log_entries[i].tick - model.log_entries[i-1].tick) * 20;
      seen_ns = longint'(time_ns[i] - time_ns[i-1]);
      check(seen_ns >= expected_ns - 1 && seen_ns <= expected_ns + 1,
            $sformatf("entry %0d logged %0d ns after the previous, model %0d ns", i, seen_ns, expected_ns));
    end
  end
  // a position at or above the count reads zero
  wr(A_LOG_INDEX, 32'd15);
  wr(A_LOG_RETIRE, 32'h1);
  rd(A_LOG_STATUS, data);
  check(data[4:0] == 5'd15, "one entry retired");
  rd(A_LOG_VEC_HI, data);
  check(data == 32'h0, "position at the entry count reads zero");
  // room again: the next confirmation is stored with the next sequence number
  @(negedge clk_ref);
  fault_in[3] = 1'b1;
  wait_ticks(3);
  @(negedge clk_ref);
  fault_in[3] = 1'b0;
  wait_ticks(10);
  rd(A_LOG_STATUS, data);
  check(data[4:0] == 5'd16 && data[15:8] == 8'd4 && data[23:16] == first_sequence + 8'd17,
        $sformatf("LOG_STATUS %h after a retire and a new confirmation", data));
  wr(A_LOG_INDEX, 32'd15);
  rd(A_LOG_VEC_HI, data);
  check(data == 32'h8, $sformatf("newest entry vector %h", data));
  rd(A_LOG_SEQ, data);
  check(data[7:0] == first_sequence + 8'd16, $sformatf("newest entry sequence %0d", data[7:0]));

  // W1C is ignored while the input is high
  @(negedge clk_ref);
  fault_in[5] = 1'b1;
  wait_ticks(6);
  wr(A_FAULT_STATUS_HI, 32'h20);
  rd(A_FAULT_STATUS_HI, data);
  check(data[5], "status bit kept by a W1C while its input is high");
  @(negedge clk_ref);
  fault_in[5] = 1'b0;
  wait_ticks(6);
  wr(A_FAULT_STATUS_HI, 32'h20);
  rd(A_FAULT_STATUS_HI, data);
  check(!data[5], "status bit cleared once its input is low");
  // the retires empty the log
  for (int i = 0; i < 17; i++) wr(A_LOG_RETIRE, 32'h1);
  rd(A_LOG_STATUS, data);
  // the confirmation of the W1C check found the log full
  check(data[4:0] == 5'd0 && data[15:8] == 8'(model.log_overflow) && model.log_overflow == 5,
        $sformatf("LOG_STATUS %h after retiring every entry, model overflow %0d", data, model.log_overflow));
endtask

// error_out toggles at the programmed period and freezes at the programmed severity
task automatic count_error_out(input int edges, output int toggles, output int first_interval,
                               output bit intervals_exact, input int period);
  logic previous;
  int since_toggle;
  toggles = 0;
  first_interval = -1;
  intervals_exact = 1'b1;
  since_toggle = -1;
  previous = error_out;
  repeat (edges) begin
    @(posedge clk_ref);
    #0.1;
    if (since_toggle >= 0) since_toggle++;
    if (error_out !== previous) begin
      if (since_toggle >= 0 && since_toggle != period) intervals_exact = 1'b0;
      if (toggles == 0) first_interval = since_toggle;
      toggles++;
      since_toggle = 0;
      previous = error_out;
    end
  end
endtask

task automatic test_error_out();
  logic [31:0] data;
  bit error;
  longint done_tick;
  int toggles;
  int first_interval;
  bit exact;
  cfg_write_t writes[$];
  localparam int PERIOD = 50;
  agent.unlock();
  wait_slots(3);
  wait_tick_phase(100);
  writes.push_back(cw(A_ERR_OUT, 32'h0002_0000 | PERIOD));
  // fault_in 1 severity 3, fault_in 2 severity 1, fault_in 3 severity 2
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 33), 32'h007));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 34), 32'h003));
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 35), 32'h005));
  commit(writes, error);
  check(!error, "error_out configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(1);
  clear_fault_status();
  wait_ticks(4 * PERIOD);

  count_error_out(10 * PERIOD, toggles, first_interval, exact, PERIOD);
  $display("error_out: %0d toggles in %0d clk_ref cycles, exact period %0d", toggles, 10 * PERIOD, exact);
  check(toggles >= 9 && toggles <= 10 && exact, $sformatf("error_out toggles every %0d cycles", PERIOD));

  // below the severity: keeps toggling
  @(negedge clk_ref);
  fault_in[2] = 1'b1;
  count_error_out(6 * PERIOD, toggles, first_interval, exact, PERIOD);
  check(toggles >= 5 && exact, $sformatf("error_out keeps toggling with a severity 1 fault, %0d toggles", toggles));

  // at and above the severity: frozen, then the first toggle one period after the clear
  for (int f = 3; f >= 1; f -= 2) begin
    logic level;
    realtime clear_time;
    int edges_after_clear;
    @(negedge clk_ref);
    fault_in[f] = 1'b1;
    wait_ticks(4);
    level = error_out;
    count_error_out(5 * PERIOD, toggles, first_interval, exact, PERIOD);
    $display("error_out: %0d toggles with a severity %0d fault set", toggles, (f == 1) ? 3 : 2);
    check(toggles == 0 && error_out == level, "error_out frozen while the fault status is set");
    @(negedge clk_ref);
    fault_in[f] = 1'b0;
    wait_ticks(4);
    wr(A_FAULT_STATUS_HI, 32'h1 << f);
    edges_after_clear = 0;
    while (error_out === level && edges_after_clear < 4 * PERIOD) begin
      @(posedge clk_ref);
      #0.1;
      edges_after_clear++;
    end
    $display("error_out: first toggle %0d clk_ref edges after the clearing write completed", edges_after_clear);
    // the write reaches clk_ref within a few edges, and the count starts at the clearing edge
    check(edges_after_clear >= PERIOD - 4 && edges_after_clear <= PERIOD,
          $sformatf("first toggle %0d edges after the clear, period %0d", edges_after_clear, PERIOD));
  end
  @(negedge clk_ref);
  fault_in[2] = 1'b0;
endtask

// Minimal build: BUILD bits and the registers of absent units read zero
task automatic test_minimal();
  logic [31:0] data;
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  check(!EN_FRESH && !EN_SELFTEST && !EN_LOCKSTEP, "built without the optional units");
  rd(A_BUILD, data);
  check(data == 32'h0000_0100, $sformatf("BUILD %h in the minimal build", data));
  test_reg_access();
  rd(A_FRESH_STATUS, data);
  for (int c = 0; c < 8; c++) rd(A_FRESH_LAST + 12'(4 * c), data);
  rd(A_SELFTEST_STATUS, data);
  // a freshness channel that would be refused in the default build is taken as written
  agent.unlock();
  for (int i = 'h100; i < 'h300; i += 4) begin
    bit mapped;
    logic [31:0] mask;
    logic [31:0] reset_value;
    cfg_word_info(cfg_index(12'(i)), mapped, mask, reset_value);
    if (mapped) wr(12'(i), reset_value);
  end
  wait_tick_phase(100);
  writes.push_back(cw(A_FRESH, 32'd100));
  writes.push_back(cw(A_FRESH + 12'd4, 32'd50));
  writes.push_back(cw(A_FRESH + 12'd8, 32'h0000_0403));
  commit(writes, error);
  check(!error, "freshness fields are not validated in the minimal build");
  wait_commit_done(2, done_tick);
  wait_slots(1);
  clear_fault_status();
  // events and heartbeats are ignored
  for (int i = 0; i < 40; i++) begin
    wait_sys(20);
    fresh_evt_seq[7:0] = 8'(3 * i);
    fresh_evt_crc[31:0] = 32'h0;
    wait_sys(4);
    fresh_evt_tgl <= fresh_evt_tgl ^ 8'hFF;
    wr(A_HEARTBEAT, 32'hFF);
  end
  wait_ticks(200);
  rd(A_FRESH_STATUS, data);
  for (int c = 0; c < 8; c++) rd(A_FRESH_LAST + 12'(4 * c), data);
  rd(A_SELFTEST_STATUS, data);
  rd(A_FAULT_STATUS_LO, data);
  check(data[25:14] == 12'h0, $sformatf("no fault of an absent unit, FAULT_STATUS_LO %h", data));
  rd(A_FAULT_LIVE_LO, data);
  check(data[25:14] == 12'h0, $sformatf("inputs of absent units tied low, FAULT_LIVE_LO %h", data));
endtask

// Failover latency and discontinuity at a 0.5% clk_sys fault after 64 disciplined slots
task automatic test_discontinuity();
  logic [31:0] data;
  int latency;
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  agent.unlock();
  wait_slots(3);
  wait_tick_phase(200);
  // servo saturation keeps its log entry but drops its irq, so irq marks the failover confirmation
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
  writes.push_back(cw(A_GRACE, 32'd1));
  commit(writes, error);
  check(!error, "configuration accepted");
  wait_commit_done(2, done_tick);
  // clk_sys 20 ppm fast, so the servo has a frequency to follow
  u_osc_sys.set_ppm(20.0);
  wait_slots(64);
  rd(A_SERVO_STATUS, data);
  $display("discontinuity: SERVO_STATUS %h after 64 slots", data);
  check(data[2] && !data[0], "servo drives the trim and is not in holdover");
  rd(A_XC_OFFSET_LO, data);
  begin
    logic [31:0] high;
    longint offset;
    rd(A_XC_OFFSET_HI, high);
    offset = longint'({high, data});
    $display("discontinuity: cross-check offset %.3f ns after 64 disciplined slots", real'(offset) / 65536.0);
  end
  clear_fault_status();
  wait_ticks(20);
  check(!irq, "irq low before the deviation");
  dut.u_chk.pri_inc = model.pri_inc();
  wait_tick_phase(512);
  u_osc_sys.set_ppm(5000.0);
  measure_failover(10, latency);
  $display("discontinuity: select moved %0d clk_sys cycles after irq rose (requirement 32)", latency);
  $display("discontinuity: output discontinuity at the failover %.3f ns (requirement 40 ns)",
           dut.u_chk.last_discontinuity_ns);
  check(latency >= 0 && latency <= 32, $sformatf("failover %0d cycles after the confirmation", latency));
  check(dut.u_chk.switch_count == 1, $sformatf("%0d switches", dut.u_chk.switch_count));
  u_osc_sys.set_ppm(0.0);
endtask

// Holdover helpers

// Largest |advance - PRI_INC| of tb_time while it stays valid, overall and at slot positions 30 to 90
real    step_watch_max_ns;
real    step_watch_window_ns;
bit     step_watch_run;

task automatic step_watch();
  logic [95:0] previous;
  bit previous_valid;
  step_watch_max_ns = 0.0;
  step_watch_window_ns = 0.0;
  step_watch_run = 1'b1;
  previous_valid = 1'b0;
  while (step_watch_run) begin
    @(posedge clk_sys);
    #0.05;
    if (tb_valid === 1'b1 && previous_valid) begin
      real excess;
      logic [95:0] advance;
      advance = tb_time - previous;
      excess = (advance >= 96'(model.pri_inc())) ? ns_of(advance - 96'(model.pri_inc())) :
          ns_of(96'(model.pri_inc()) - advance);
      if (excess > step_watch_max_ns) step_watch_max_ns = excess;
      if (model.tick % SLOT_TICKS >= 30 && model.tick % SLOT_TICKS <= 90 && excess > step_watch_window_ns)
        step_watch_window_ns = excess;
    end
    previous = tb_time;
    previous_valid = (tb_valid === 1'b1);
  end
endtask

task automatic read_trim(output int trim);
  logic [31:0] data;
  rd(A_SERVO_TRIM_ACT, data);
  trim = int'(data);
endtask

task automatic read_sec_inc(output logic [39:0] increment);
  logic [31:0] low;
  logic [31:0] high;
  rd(A_SEC_INC_LO + ACTIVE_OFFSET, low);
  rd(A_SEC_INC_HI + ACTIVE_OFFSET, high);
  increment = {high[7:0], low};
endtask

// Commit used by the holdover tests: servo saturation without irq, so irq marks the failover
task automatic holdover_setup(input int lockout_slots);
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  agent.unlock();
  wait_slots(3);
  wait_tick_phase(200);
  writes.push_back(cw(A_FAULT_CFG + 12'(4 * 8), 32'h001));
  writes.push_back(cw(A_GRACE, 32'd1));
  writes.push_back(cw(A_FO_CTRL, 32'(lockout_slots)));
  commit(writes, error);
  check(!error, "holdover configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
endtask

// Rate of the output in holdover against the crystal. Every sample is taken at a clk_ref edge,
// where tb_time is the interpolator of tick k - 2 plus one to three PRI_INC (tick observed 2 to
// 3 cycles late, 9-cycle output pipeline), so a span differs from its ticks times the secondary
// increment by at most a few PRI_INC. We allow 4 PRI_INC.
task automatic holdover_rate(input string label, input int slots, input logic [39:0] sec_inc, input int trim,
                             output real rate_ppm);
  logic [95:0] time_start;
  logic [95:0] time_end;
  longint edges;
  logic [95:0] expected;
  logic [95:0] difference;
  real bound_ns;
  real span_ns;
  real error_ns;
  bit left_holdover;
  @(posedge clk_ref);
  time_start = tb_time;
  edges = 0;
  left_holdover = 1'b0;
  repeat (slots * SLOT_TICKS) begin
    @(posedge clk_ref);
    edges++;
    if (tb_status[0] !== 1'b1 || tb_status[3] !== 1'b0 || tb_valid !== 1'b1) left_holdover = 1'b1;
  end
  time_end = tb_time;
  check(!left_holdover, $sformatf("%s: output on the secondary, valid and not decaying for the whole span", label));
  expected = 96'(edges) * 96'($signed({1'b0, sec_inc}) + 41'($signed(trim)));
  difference = (time_end - time_start >= expected) ? (time_end - time_start - expected) :
      (expected - (time_end - time_start));
  error_ns = ns_of(difference);
  bound_ns = 4.0 * ns_of(96'(model.pri_inc()));
  span_ns = ns_of(time_end - time_start);
  rate_ppm = (span_ns / (real'(edges) * 20.0) - 1.0) * 1.0e6;
  $display("%s: output advanced %.3f ns over %0d crystal ticks (%.3f ns of crystal time), %.2f ppm against the crystal",
           label, span_ns, edges, real'(edges) * 20.0, rate_ppm);
  $display("%s: %.3f ns from the ticks times SEC_INC plus the restored trim (limit %.3f ns, %.2f ppm over the span)",
           label, error_ns, bound_ns, bound_ns / (real'(edges) * 20.0) * 1.0e6);
  check(error_ns <= bound_ns, $sformatf("%s: holdover span off the secondary increment by %.3f ns", label, error_ns));
  // The restored trim carries the loop's own wander before the drift, so the rate against the
  // crystal is held to the in-tolerance offset of 100 ppm, half the slow check's 200 ppm. Following
  // the drifted primary or the clamped trim would give 200 ppm or more.
  check(rate_ppm <= 100.0 && rate_ppm >= -100.0,
        $sformatf("%s: holdover rate %.2f ppm against the crystal, limit 100 ppm", label, rate_ppm));
endtask

// Lowest and highest of the first count trims
function automatic void trim_span(input int trims[$], input int count, output int lowest, output int highest);
  lowest = trims[0];
  highest = trims[0];
  for (int i = 0; i < count; i++) begin
    if (trims[i] < lowest) lowest = trims[i];
    if (trims[i] > highest) highest = trims[i];
  end
endfunction

// One excursion: discipline, clk_sys drift until the slow check fails the output over, holdover rate
task automatic holdover_excursion(input string label, input real ppm, input int trims_before[$],
                                  input logic [39:0] sec_inc, output int restored);
  logic [31:0] data;
  int trims[$];
  int trim;
  int onset_slot;
  int latency;
  longint switch_tick;
  real rate_ppm;
  bit found;
  trims = trims_before;
  clear_fault_status();
  wait_ticks(20);
  check(!irq, $sformatf("%s: irq low before the drift", label));
  dut.u_chk.pri_inc = model.pri_inc();
  onset_slot = trims.size();
  wait_tick_phase(512);
  u_osc_sys.set_ppm(ppm);
  fork
    step_watch();
  join_none
  // trim of every slot until the failover
  switch_tick = -1;
  for (int slot = 0; slot < 90 && switch_tick < 0; slot++) begin
    wait_tick_phase(100);
    read_trim(trim);
    if (tb_status[0] === 1'b1) switch_tick = model.tick;
    else trims.push_back(trim);
  end
  check(switch_tick >= 0, $sformatf("%s: failover within 90 slots of the drift", label));
  $display("%s: failover in slot %0d of the drift, trim before it %0d (%.1f ppm)", label,
           trims.size() - onset_slot, trims[$], real'(trims[$]) / (20.0 * 4294967296.0) * 1.0e6);
  rd(A_FAULT_STATUS_LO, data);
  check(data[4] && !data[3] && !data[5] && !data[6], $sformatf("%s: slow check only, FAULT_STATUS_LO %h", label, data));
  // the correction is presented at position 41 of the decision slot and first loaded at 43 or 44,
  // so the watch keeps the largest step at positions 30 to 90 of every slot apart
  wait_slots(3);
  step_watch_run = 1'b0;
  wait_sys(2);
  $display("%s: discontinuity at the switch %.3f ns, largest step at the correction %.3f ns, largest over 3 slots %.3f ns (limit 40 ns)",
           label, dut.u_chk.last_discontinuity_ns, step_watch_window_ns, step_watch_max_ns);
  check(dut.u_chk.last_discontinuity_ns <= 40.0, $sformatf("%s: step at the switch", label));
  check(step_watch_max_ns <= 40.0, $sformatf("%s: step of %.3f ns near the holdover correction", label,
                                             step_watch_max_ns));
  rd(A_SERVO_STATUS, data);
  $display("%s: SERVO_STATUS %h in holdover", label, data);
  check(data[0] && data[5:4] == 2'd2 && !data[3],
        $sformatf("%s: holdover, restore by the slow check within the history, SERVO_STATUS %h", label, data));
  read_trim(restored);
  found = 1'b0;
  begin
    int lowest;
    int highest;
    trim_span(trims, onset_slot, lowest, highest);
    // the restore takes the integrator of a slot before the drift, which lies among its trims
    found = (restored >= lowest && restored <= highest);
    $display("%s: trims before the drift from %.2f to %.2f ppm", label,
             real'(lowest) / (20.0 * 4294967296.0) * 1.0e6, real'(highest) / (20.0 * 4294967296.0) * 1.0e6);
  end
  $display("%s: restored trim %0d (%.3f ppm), %0d slots recorded before the drift", label, restored,
           real'(restored) / (20.0 * 4294967296.0) * 1.0e6, onset_slot);
  check(found, $sformatf("%s: restored trim %0d within the trims before the drift", label, restored));
  // offset decay, then the rate
  fork
    wait (tb_status[3] === 1'b0);
    wait_slots(40);
  join_any
  disable fork;
  check(tb_status[3] === 1'b0, $sformatf("%s: offset decayed within 40 slots", label));
  check(tb_status[0] === 1'b1 && tb_status[5] === 1'b1, $sformatf("%s: still in holdover on the secondary", label));
  holdover_rate(label, 24, sec_inc, restored, rate_ppm);
endtask

// DR-2: holdover keeps crystal time after a slow clk_sys drift of +300 and -300 ppm
task automatic test_holdover();
  int trims[$];
  int trim;
  int restored;
  logic [39:0] sec_inc;
  holdover_setup(1);
  read_sec_inc(sec_inc);
  for (int direction = 0; direction < 2; direction++) begin
    string label;
    label = (direction == 0) ? "holdover +300 ppm" : "holdover -300 ppm";
    trims.delete();
    for (int slot = 0; slot < 64; slot++) begin
      wait_tick_phase(100);
      read_trim(trim);
      trims.push_back(trim);
    end
    $display("%s: trim after 64 disciplined slots %0d", label, trims[$]);
    holdover_excursion(label, direction == 0 ? 300.0 : -300.0, trims, sec_inc, restored);
    // back to nominal, failback after the slow window has emptied
    u_osc_sys.set_ppm(0.0);
    fork
      wait (tb_status[0] === 1'b0);
      wait_slots(150);
    join_any
    disable fork;
    check(tb_status[0] === 1'b0, $sformatf("%s: failed back within 150 slots of the recovery", label));
    wait_sys(6);
    clear_fault_status();
  end
endtask

// Second-review case 6: SEC_INC +100 ppm under the servo, slow-check failover 30 slots later
task automatic test_nominal_change();
  int trims[$];
  int trim;
  int trim_load;
  int restored;
  int shift;
  int pre_load;
  longint done_tick;
  logic [31:0] data;
  logic [39:0] sec_inc;
  logic [39:0] sec_inc_new;
  bit error;
  bit found;
  cfg_write_t writes[$];
  holdover_setup(16);
  for (int slot = 0; slot < 64; slot++) begin
    wait_tick_phase(100);
    read_trim(trim);
    trims.push_back(trim);
  end
  pre_load = trims.size();
  // 20.002 ns: the fraction 0.002 * 2^32 rounds to 8,589,935
  sec_inc_new = 40'h14_0083_126F;
  shift = -int'(sec_inc_new[31:0]);
  writes.push_back(cw(A_SEC_INC_LO, sec_inc_new[31:0]));
  writes.push_back(cw(A_SEC_INC_HI, 32'(sec_inc_new[39:32])));
  wait_tick_phase(200);
  commit(writes, error);
  check(!error, "SEC_INC change accepted");
  wait_tick_phase(6);
  read_trim(trim_load);
  read_sec_inc(sec_inc);
  $display("nominal change: trim %0d before the load, %0d after it (shift %0d)", trims[$], trim_load, shift);
  check(sec_inc == sec_inc_new, $sformatf("active SEC_INC %h", sec_inc));
  check(trim_load == trims[$] + shift, "trim dropped by the SEC_INC change at the load");
  // a restore from before the load carries its shift
  for (int i = 0; i < pre_load; i++) trims[i] = trims[i] + shift;
  // drift 1,000 ppm from load + 15 slots, so that the slow check confirms about 30 slots after the load
  for (int slot = 0; slot < 14; slot++) begin
    wait_tick_phase(100);
    read_trim(trim);
    trims.push_back(trim);
  end
  holdover_excursion("nominal change", 1000.0, trims, sec_inc, restored);
  // the restore reaches back before the load and carries its shift
  begin
    int lowest;
    int highest;
    trim_span(trims, pre_load, lowest, highest);
    found = (restored >= lowest && restored <= highest);
  end
  check(found, $sformatf("restored trim %0d within the trims from before the load plus the load shift", restored));
  $display("nominal change: effective secondary increment in holdover %.6f ns (crystal 20 ns)",
           ns_of(96'(sec_inc)) + real'(restored) / 4294967296.0);
  u_osc_sys.set_ppm(0.0);
endtask

// Random valid configuration, within the in-tolerance limits of the clocks used by commit_random.
// With with_net set the NET words follow, so that the draws of the other words stay as they were.
function automatic void random_valid_config(ref cfg_write_t writes[$], input bit with_net = 1'b0,
                                            input bit net_enable = 1'b0);
  int fast_window;
  int slow_window;
  int fast_on;
  int slow_on;
  int phase_on;
  int fast_m;
  int slow_m;
  int phase_m;
  int band_m;
  int expect_offset;
  writes.delete();
  // at 130 ppm a window of 2^W ticks sees about 2^(W-10) counts, so every ON is at least twice that plus 20
  fast_window = $urandom_range(10, 13);
  slow_window = $urandom_range(14, 16);
  fast_on = $urandom_range((1 << (fast_window - 9)) + 20, 400);
  slow_on = $urandom_range((1 << (slow_window - 9)) + 20, 600);
  phase_on = $urandom_range(64, 1000);
  writes.push_back(cw(A_DET_WIN, 32'((slow_window << 8) | fast_window)));
  writes.push_back(cw(A_DET_FAST_THR, 32'(($urandom_range(1, fast_on - 1) << 16) | fast_on)));
  writes.push_back(cw(A_DET_SLOW_THR, 32'(($urandom_range(1, slow_on - 1) << 16) | slow_on)));
  writes.push_back(cw(A_DET_PHASE_THR, 32'(($urandom_range(1, phase_on - 1) << 16) | phase_on)));
  // a leak above the in-tolerance deviation of about one count per slot
  writes.push_back(cw(A_DET_PHASE_LEAK, 32'($urandom_range(32'h0180, 32'h0400))));
  fast_m = $urandom_range(1, 8);
  slow_m = $urandom_range(1, 8);
  phase_m = $urandom_range(1, 8);
  writes.push_back(cw(A_DET_NOFM, 32'((phase_m << 20) | ($urandom_range(1, phase_m) << 16) | (slow_m << 12) |
                                      ($urandom_range(1, slow_m) << 8) | (fast_m << 4) | $urandom_range(1, fast_m))));
  // expected count within 20 ppm of nominal (0.147 counts)
  expect_offset = $urandom_range(0, 2 * 9664) - 9664;
  writes.push_back(cw(A_DET_EXPECT, 32'h1CCC_CCCD + 32'(expect_offset)));
  // gains around the reset loop: Kp 1/8 to 0.3, Ki 1/128 to 1/52 of the error per slot
  writes.push_back(cw(A_SERVO_KP, 32'((10 << 16) | $urandom_range(8192, 20000))));
  writes.push_back(cw(A_SERVO_KI, 32'((14 << 16) | $urandom_range(8192, 20000))));
  // clamp from 150 ppm, above the largest in-tolerance trim, to the limit
  writes.push_back(cw(A_SERVO_CLAMP, 32'($urandom_range(12884902, 85899345))));
  writes.push_back(cw(A_XC_BAND, 32'($urandom_range(100, 1000)) << 16));
  band_m = $urandom_range(1, 8);
  writes.push_back(cw(A_XC_NOFM, 32'((band_m << 4) | $urandom_range(1, band_m))));
  writes.push_back(cw(A_FO_CTRL, 32'($urandom_range(1, 64))));
  writes.push_back(cw(A_GRACE, 32'($urandom_range(1, 64))));
  if (with_net) random_valid_net_words(writes, fast_window, slow_window, net_enable);
endfunction

// NET words in ns. At 100 ppm a window of 2^W ticks gains 2^(W-9) ns, and the samples at its two
// ends add up to one clk_net period each, so every ON is at least twice the drift plus 40.
function automatic void random_valid_net_words(ref cfg_write_t writes[$], input int fast_window,
                                               input int slow_window, input bit enable);
  int fast_on;
  int slow_on;
  int phase_on;
  logic [15:0] latency;
  bit rearm;
  fast_on = $urandom_range((2 << (fast_window - 9)) + 40, 600);
  slow_on = $urandom_range((2 << (slow_window - 9)) + 40, 900);
  phase_on = $urandom_range(64, 1000);
  rearm = $urandom_range(0, 3) == 0;
  // A load that changes the latency leaves its slot uncounted, so most sets keep the reset value
  // to let qualify finish.
  latency = ($urandom_range(0, 3) == 0) ? 16'($urandom_range(0, 200)) : 16'd20;
  writes.push_back(cw(A_NET_CTRL, {latency, 14'h0, rearm, enable}));
  writes.push_back(cw(A_NET_FAST_THR, {16'($urandom_range(1, fast_on - 1)), 16'(fast_on)}));
  writes.push_back(cw(A_NET_SLOW_THR, {16'($urandom_range(1, slow_on - 1)), 16'(slow_on)}));
  writes.push_back(cw(A_NET_PHASE_THR, {16'($urandom_range(1, phase_on - 1)), 16'(phase_on)}));
  // 3 to 12 ns a slot, above the 2.05 ns of a 100 ppm offset
  writes.push_back(cw(A_NET_PHASE_LEAK, 32'($urandom_range(32'h0300, 32'h0C00))));
endfunction

// PTP clock within 100 ppm of clk_sys and of the crystal, clk_net anywhere from 100 to 250 MHz,
// with jitter, and net_valid high
task automatic net_in_tolerance(input int sys_ppm, input int ref_ppm);
  int lowest;
  int highest;
  lowest = ((sys_ppm > ref_ppm) ? sys_ppm : ref_ppm) - 100;
  highest = ((sys_ppm < ref_ppm) ? sys_ppm : ref_ppm) + 100;
  net_clock_period(real'($urandom_range(4000, 10000)) / 1000.0);
  u_osc_net.set_jitter_rms(real'($urandom_range(0, 30)));
  net_set_ppm(real'(lowest + int'($urandom_range(0, highest - lowest))));
  net_set_valid(1'b1);
  $display("commit_random: network clock %.3f ns, PTP time at %.0f ppm (clk_sys %0d ppm, crystal %0d ppm)",
           u_osc_net.current_period_ns(), u_ptp.current_ppm(), sys_ppm, ref_ppm);
endtask

// Fault confirmations in the log: every bit of every entry, detector ones against the model.
// A reference blame raises fault 26 in place of the detector fault that the model predicts, so
// fault 26 is false only beyond the predicted detector confirmations that were not logged.
task automatic count_confirmations(inout int predicted_before[3], output int total, output int unpredicted,
                                   output int detector_logged, inout int vote_logged[3]);
  int logged[64];
  int detector_unlogged;
  drain_log();
  foreach (logged[f]) logged[f] = 0;
  foreach (log_read[i]) for (int f = 0; f < 64; f++) if (log_read[i].vector[f]) logged[f]++;
  log_read.delete();
  total = 0;
  unpredicted = 0;
  detector_logged = 0;
  detector_unlogged = 0;
  for (int f = 0; f < 64; f++) begin
    int predicted;
    predicted = 0;
    if (f >= 3 && f <= 5) begin
      predicted = model.det.confirmations[f - 3] - predicted_before[f - 3];
      detector_logged += logged[f];
      if (predicted > logged[f]) detector_unlogged += predicted - logged[f];
    end
    if (f == VOTE_FAULT_FIRST) predicted = detector_unlogged;
    if (f >= VOTE_FAULT_FIRST && f < VOTE_FAULT_FIRST + 3) vote_logged[f - VOTE_FAULT_FIRST] += logged[f];
    total += logged[f];
    if (logged[f] > predicted) begin
      unpredicted += logged[f] - predicted;
      $display("commit_random: fault %0d confirmed %0d times, %0d predicted", f, logged[f], predicted);
    end
  end
  for (int i = 0; i < 3; i++) predicted_before[i] = model.det.confirmations[i];
endtask

// Requirement: at most one false fault per 1,000 random commits under traffic, clocks in tolerance.
// With +net the sets also carry the NET words and enable and disable the vote.
task automatic test_commit_random();
  logic [31:0] data;
  logic [11:0] reads[$];
  int commits;
  int accepted;
  int false_faults;
  int confirmations;
  int detector_confirmations;
  int predicted_before[3];
  int marginal_before;
  int vote_logged[3];
  int states_after_load[4];
  int sys_ppm;
  int ref_ppm;
  bit with_net;
  bit net_enable;
  bit error;
  if (!$value$plusargs("commits=%d", commits)) commits = 40;
  with_net = $test$plusargs("net");
  reads = '{A_ID, A_STATUS, A_SYS_FAULT, A_TIME_LO, A_OUT_STATUS, A_OP_STATUS, A_FAULT_STATUS_LO,
            A_SERVO_STATUS, A_XC_OFFSET_LO, A_DET_SLOW_VAL, A_GRACE + ACTIVE_OFFSET, A_XC_BAND + LKG_OFFSET};
  // clk_sys within 80 ppm and the crystal within 30 ppm, with jitter
  sys_ppm = $urandom_range(0, 160) - 80;
  u_osc_sys.set_ppm(real'(sys_ppm));
  ref_ppm = $urandom_range(0, 60) - 30;
  u_osc_ref.set_ppm(real'(ref_ppm));
  u_osc_sys.set_jitter_rms(real'($urandom_range(0, 30)));
  u_osc_ref.set_jitter_bound(real'($urandom_range(0, 100)));
  if (with_net) begin
    net_in_tolerance(sys_ppm, ref_ppm);
    reads.push_back(A_NET_STATUS);
    reads.push_back(A_VOTE_BLAMES);
    reads.push_back(A_VOTE_NET);
    reads.push_back(A_NET_CTRL + ACTIVE_OFFSET);
  end
  agent.driver.max_gap = 6;
  agent.unlock();
  wait_slots(4);
  clear_fault_status();
  drain_log();
  log_read.delete();
  for (int i = 0; i < 3; i++) predicted_before[i] = model.det.confirmations[i];
  marginal_before = model.det.marginal;
  false_faults = 0;
  confirmations = 0;
  detector_confirmations = 0;
  accepted = 0;
  vote_logged = '{0, 0, 0};
  states_after_load = '{0, 0, 0, 0};
  net_enable = 1'b0;
  for (int n = 0; n < commits; n++) begin
    cfg_write_t writes[$];
    longint done_tick;
    int total;
    int unpredicted;
    int detector_logged;
    // the vote stays on for about 32 commits at a time, long enough to reach admitted
    if (with_net) net_enable = net_enable ? ($urandom_range(0, 31) != 0) : ($urandom_range(0, 1) != 0);
    random_valid_config(writes, with_net, net_enable);
    // traffic between the shadow writes
    agent.unlock();
    foreach (writes[i]) begin
      wr(writes[i].address, writes[i].value);
      if ($urandom_range(0, 2) == 0) rd(reads[$urandom_range(0, reads.size() - 1)], data);
    end
    // keep the commit write away from a slot boundary, where the model cannot place the load
    do wait_ticks(1); while (model.tick % SLOT_TICKS < 8 || model.tick % SLOT_TICKS > 1000);
    agent.write_err(A_CTRL, 32'h1, error);
    check(!error, $sformatf("random valid commit %0d accepted", n));
    if (!error) accepted++;
    repeat ($urandom_range(1, 6)) rd(reads[$urandom_range(0, reads.size() - 1)], data);
    wait_commit_done(3, done_tick);
    repeat ($urandom_range(2, 10)) rd(reads[$urandom_range(0, reads.size() - 1)], data);
    read_set_words(ACTIVE_OFFSET);
    read_set_words(LKG_OFFSET);
    agent.unlock();
    if (with_net) states_after_load[int'(net.state)]++;
    if (n % 8 == 7 || n == commits - 1) begin
      count_confirmations(predicted_before, total, unpredicted, detector_logged, vote_logged);
      confirmations += total;
      detector_confirmations += detector_logged;
      false_faults += unpredicted;
      if (with_net) net_check_registers();
      wr(A_FAULT_STATUS_LO, 32'hFFFF_FFFF);
      wr(A_FAULT_STATUS_HI, 32'hFFFF_FFFF);
    end
  end
  // the last load's grace period and two more slots, then a final count
  wait_slots(3);
  begin
    int total;
    int unpredicted;
    int detector_logged;
    count_confirmations(predicted_before, total, unpredicted, detector_logged, vote_logged);
    confirmations += total;
    detector_confirmations += detector_logged;
    false_faults += unpredicted;
  end
  $display("commit_random: %0d random valid commits (%0d accepted), %0d confirmations, %0d of the detector, model predicts %0d",
           commits, accepted, confirmations, detector_confirmations,
           model.det.confirmations[0] + model.det.confirmations[1] + model.det.confirmations[2]);
  if (with_net) begin
    $display("commit_random: faults logged: reference outlier %0d, network outlier %0d, network lost %0d",
             vote_logged[0], vote_logged[1], vote_logged[2]);
    $display("commit_random: network state after the loads: off %0d, qualify %0d, admitted %0d, excluded %0d",
             states_after_load[0], states_after_load[1], states_after_load[2], states_after_load[3]);
  end
  $display("commit_random: %0d false faults in %0d commits (requirement at most 1 per 1,000 commits), %0d marginal detector evaluations",
           false_faults, commits, model.det.marginal - marginal_before);
  check(false_faults * 1000 <= commits, $sformatf("%0d false faults in %0d commits", false_faults, commits));
  check(accepted == commits, "every random valid commit accepted");
  if (with_net) check(states_after_load[int'(ADM_ADMITTED)] > 0, "the network source admitted after some load");
endtask

// clk_sys stalls of random length and phase. tb_valid must be low from the third clk_sys edge
// after each restart, stay low until the primary is reloaded, and come back.
task automatic test_sys_stall_valid();
  logic [31:0] data;
  int rises;
  int worst_stale;
  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  worst_stale = 0;
  for (int i = 0; i < 10; i++) begin
    real stall_ns;
    real phase_ns;
    stall_ns = 120.0 + real'($urandom_range(0, 2880));
    phase_ns = real'($urandom_range(0, 19999)) / 1000.0;
    wait_ticks($urandom_range(100, 700));
    #(phase_ns * 1ns);
    dut.u_chk.max_stale_cycles = 0;
    u_osc_sys.stop();
    slot_disturbed = 1'b1;
    #(stall_ns * 1ns);
    u_osc_sys.start();
    repeat (3) @(posedge clk_sys);
    @(negedge clk_sys);
    check(tb_valid === 1'b0, $sformatf("stall %0d of %.0f ns: tb_valid high after the third edge", i,
                                       stall_ns));
    rises = 0;
    fork
      begin
        forever begin
          @(posedge tb_valid);
          rises++;
        end
      end
      wait_ticks(40);
    join_any
    disable fork;
    check(rises == 1, $sformatf("stall %0d of %.0f ns: tb_valid rose %0d times after the restart", i,
                                stall_ns, rises));
    check(dut.u_chk.max_stale_cycles <= 3, $sformatf(
          "stall %0d of %.0f ns: stale output in %0d cycles after the restart", i, stall_ns,
          dut.u_chk.max_stale_cycles));
    if (dut.u_chk.max_stale_cycles > worst_stale) worst_stale = dut.u_chk.max_stale_cycles;
    $display("sys stall %0d: %.0f ns at phase %.3f ns, stale cycles %0d", i, stall_ns, phase_ns,
             dut.u_chk.max_stale_cycles);
  end
  $display("sys stall valid: at most %0d cycles with the stale output and tb_valid high (limit 3)",
           worst_stale);
  wait_slots(5);
  rd(A_FAULT_STATUS_LO, data);
  check(data[0], "fault 0 lost clk_sys confirmed");
  check(data[5:3] == 3'h0, $sformatf("no frequency fault after the clk_sys stalls, FAULT_STATUS %h", data));
  check(!tb_status[0], "still on the primary after the clk_sys stalls");
endtask

// Every sys-side fault event is confirmed and logged once: two access violations back to back,
// and a register integrity mismatch of one clk_sys cycle
task automatic test_sys_fault_events();
  logic [31:0] data;
  logic [31:0] rdata;
  bit error;
  agent.unlock();
  wait_slots(3);
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();

  // two protected writes while locked, each setup phase right after the previous transfer
  wr(A_LOCK, 32'h0);
  agent.access(A_GRACE, 1'b1, 32'h5, rdata, error, 4'hF, 3'b001, 1'b1);
  check(error, "first locked write refused");
  agent.access(A_GRACE, 1'b1, 32'h6, rdata, error, 4'hF, 3'b001, 1'b1);
  check(error, "second locked write refused");
  wait_ticks(20);
  rd(A_FAULT_STATUS_LO, data);
  check(data[11], "fault 11 confirmed");
  agent.unlock();
  drain_log();
  check(count_log(11) == 2, $sformatf("two back-to-back access violations logged %0d times",
                                      count_log(11)));

  // a third violation while SYS_FAULT bit 1 and the status bit are still set
  rd(A_SYS_FAULT, data);
  check(data[SF_ACCESS], "SYS_FAULT access violation still set");
  rd(A_FAULT_STATUS_LO, data);
  check(data[11], "fault 11 status still set");
  wr(A_LOCK, 32'h0);
  wr_expect(A_GRACE, 32'h7, 1'b1, "third locked write");
  wait_ticks(20);
  agent.unlock();
  drain_log();
  check(count_log(11) == 3, $sformatf("access violation with SYS_FAULT set logged, %0d in all",
                                      count_log(11)));

  // a one-cycle integrity mismatch in clk_sys
  @(negedge clk_sys);
  force dut.sys_integrity = 1'b1;
  @(negedge clk_sys);
  release dut.sys_integrity;
  wait_ticks(20);
  rd(A_FAULT_STATUS_LO, data);
  check(data[10], "one-cycle clk_sys integrity mismatch confirmed");
  drain_log();
  check(count_log(10) == 1, $sformatf("one-cycle integrity mismatch logged %0d times", count_log(10)));
  clear_fault_status();
  wait_ticks(20);
  rd(A_FAULT_STATUS_LO, data);
  check(!data[10] && !data[11], "fault status clears after the events");
endtask

// Read of a ref-window register without the agent's random gap, to keep a pair read short
task automatic read_quick(input logic [11:0] address, output logic [31:0] data);
  bit error;
  agent.access(address, 1'b0, 32'h0, data, error, 4'h0, 3'b001, 1'b1);
  check(!error, $sformatf("read of 0x%03h answered with PSLVERR", address));
endtask

// XC_OFFSET of the boundary pair of the current slot
//
// The register shows each pair for 16 ticks, and its two words are not read as one. We therefore
// take LO of the pair of tick 1008 late in the slot before, poll LO from position 1 until the
// boundary pair replaces it, then read HI and LO again. An unchanged LO shows that no later pair
// came in between, so HI belongs to the same pair.
task automatic read_boundary_offset(input int slot, output longint offset, output int position);
  logic [31:0] previous;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] low_again;
  wait_tick_phase(SLOT_TICKS - 4);
  read_quick(A_XC_OFFSET_LO, previous);
  while (int'(model.tick % SLOT_TICKS) == 0 || int'(model.tick % SLOT_TICKS) >= SLOT_TICKS / 2)
    @(posedge clk_ref);
  do begin
    read_quick(A_XC_OFFSET_LO, low);
    position = int'(model.tick % SLOT_TICKS);
  end while (low == previous && position <= 24);
  check(low != previous, $sformatf("slot %0d: no new pair in XC_OFFSET by position %0d", slot, position));
  read_quick(A_XC_OFFSET_HI, high);
  read_quick(A_XC_OFFSET_LO, low_again);
  check(low_again == low, $sformatf("slot %0d: XC_OFFSET_LO moved from %h to %h around the HI read, ended at position %0d",
                                    slot, low, low_again, int'(model.tick % SLOT_TICKS)));
  offset = longint'({{16{high[15]}}, high[15:0], low});
endtask

// Servo loop per slot against the exact and the real-valued model, clk_sys +50 ppm from power-on.
// The boundary pair's offset is read as it arrives, and the trim after the decision at position 32
// has become visible at 41. The reset gains are powers of two, so after the phase target a commit
// sets gains whose products need the guard bits and the rounding, with a shift above 16 for Ki.
task automatic test_servo_model();
  wtb_servo_model servo;
  logic [31:0] status;
  logic [31:0] trim_word;
  longint offset;
  longint error;
  int arrival;
  int kept;
  int latest_arrival;
  real phase_ns;
  servo = new();
  sec = new(model);
  sec.seed_from_zero(SNAP_TICKS, 2 * SNAP_TICKS);
  u_osc_sys.set_ppm(50.0);
  check(model.tick < SLOT_TICKS - 4, $sformatf("servo model started at tick %0d, after the first update", model.tick));
  kept = 0;
  latest_arrival = 0;
  phase_ns = 0.0;
  for (int slot = 1; slot <= 84; slot++) begin
    read_boundary_offset(slot, offset, arrival);
    sec.observe_offset(model.tick / SLOT_TICKS * SLOT_TICKS, offset);
    if (arrival > latest_arrival) latest_arrival = arrival;
    error = wtb_servo_model::error_of(48'(offset));
    phase_ns = real'(offset) / 65536.0;

    wait_tick_phase(44);
    rd(A_SERVO_STATUS, status);
    rd(A_SERVO_TRIM_ACT, trim_word);
    if (status[6])
      servo.update(error, model.active[cfg_index(A_SERVO_KP)], model.active[cfg_index(A_SERVO_KI)],
                   model.active[cfg_index(A_SERVO_CLAMP)]);
    else kept++;
    check(longint'($signed(trim_word)) == servo.trim,
          $sformatf("slot %0d: SERVO_TRIM_ACT %0d, model %0d (error %0d, updated %0d)", slot, $signed(trim_word),
                    servo.trim, error, status[6]));
    sec.set_trim(model.tick / SLOT_TICKS * SLOT_TICKS + 45, servo.trim);
    if (status[6])
      check(servo.real_error(longint'($signed(trim_word))) <= 1.0,
            $sformatf("slot %0d: trim %0d is %.3f LSB off the real-valued loop", slot, $signed(trim_word),
                      servo.real_error(longint'($signed(trim_word)))));
    if (slot == 65) begin
      $display("servo model: phase error %.3f ns after 64 slots at +50 ppm", phase_ns);
      check(phase_ns <= 20.0 && phase_ns >= -20.0, $sformatf("phase error %.3f ns after 64 slots", phase_ns));
      begin
        cfg_write_t writes[$];
        bit error_flag;
        wait_tick_phase(60);
        writes.push_back(cw(A_SERVO_KP, 32'h000B_5BA0));
        writes.push_back(cw(A_SERVO_KI, 32'h0012_C350));
        commit(writes, error_flag);
        check(!error_flag, "gain commit accepted");
      end
    end
    read_secondary_time();
  end
  $display("servo model: %0d updates, %0d slots kept, trim %0d LSB, worst %.3f LSB from the real-valued loop",
           servo.updates, kept, servo.trim, servo.max_real_error);
  $display("servo model: the boundary pair showed in XC_OFFSET by position %0d at the latest", latest_arrival);
  check(servo.updates >= 78, $sformatf("only %0d loop updates in 84 slots", servo.updates));
  check(model.active[cfg_index(A_SERVO_KI)] == 32'h0012_C350, "the new gains were in force at the end");
endtask

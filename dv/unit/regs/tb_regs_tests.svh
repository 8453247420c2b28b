// Tests of tb_regs, included in the module

// Expected sys registers after reset
function automatic void sys_table(ref reg_entry_t entries[$]);
  logic [31:0] build;
  build   = {12'd0, EN_NET, EN_LOCKSTEP, EN_SELFTEST, EN_FRESH, VERSION_VALUE};
  entries = {};
  entries.push_back('{R_ID, ID_VALUE, K_RO, '0, 1'b0});
  entries.push_back('{R_BUILD, build, K_RO, '0, 1'b0});
  entries.push_back('{R_LOCK, 32'h0, K_LOCK, '0, 1'b0});
  entries.push_back('{R_CTRL, 32'h0, K_CMD, '0, 1'b1});
  entries.push_back('{R_STATUS, 32'h0, K_RO, '0, 1'b0});
  entries.push_back('{R_SYS_FAULT, 32'h0, K_W1C, 32'hFF, 1'b0});
  entries.push_back('{R_SYS_IRQ_EN, 32'h1, K_RW, 32'hFF, 1'b1});
  entries.push_back('{R_COMMIT_TIMEOUT, 32'd1024, K_RW, 32'hFFFF, 1'b1});
  entries.push_back('{R_OP_AMOUNT_LO, 32'h0, K_RW, 32'hFFFF_FFFF, 1'b1});
  entries.push_back('{R_OP_AMOUNT_HI, 32'h0, K_RW, 32'hFFFF_FFFF, 1'b1});
  entries.push_back('{R_OP_CTRL, 32'h0, K_CMD, '0, 1'b1});
  entries.push_back('{R_OP_STATUS, 32'h0, K_RO, '0, 1'b0});
  entries.push_back('{R_TIME_LO, out_time[31:0], K_RO, '0, 1'b0});
  entries.push_back('{R_TIME_MID, out_time[63:32], K_RO, '0, 1'b0});
  entries.push_back('{R_TIME_HI, out_time[95:64], K_RO, '0, 1'b0});
  entries.push_back('{R_OUT_STATUS, {23'd0, tb_valid, 2'd0, tb_status}, K_RO, '0, 1'b0});
  entries.push_back('{R_REF_TIMEOUT, 32'd64, K_RW, 32'hFFFF, 1'b1});
  entries.push_back('{R_HEARTBEAT, 32'h0, K_CMD, '0, 1'b0});
  entries.push_back('{R_FRESH_STATUS, EN_FRESH ? fresh_status : 32'h0, K_RO, '0, 1'b0});
  for (int ch = 0; ch < FRESH_N; ch++) begin
    entries.push_back('{R_FRESH_LAST_BASE + reg_addr_t'(4 * ch), EN_FRESH ? fresh_last[ch] : 32'h0,
                      K_RO, '0, 1'b0});
  end
endfunction

function automatic bit is_mapped(reg_addr_t addr, const ref reg_entry_t entries[$]);
  int unsigned offset;
  foreach (entries[i]) if (entries[i].addr == addr) return 1'b1;
  if (addr >= REF_BASE && addr <= REF_END) return 1'b1;
  foreach (entries[i]) if (entries[i].addr == addr) return 1'b1;
  for (int set = 0; set < 3; set++) begin
    offset = int'(addr) - int'(R_PRI_INC_LO) - set * int'(ACTIVE_OFS);
    if (offset >= 0 && offset < 4 * CFG_WORDS && cfg_word_mask(offset / 4) != '0) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_map();
  reg_entry_t entries[$];
  logic [31:0] data;
  bit err;
  int unsigned unmapped_bad;
  int unsigned unmapped_count;
  sys_table(entries);

  // Reset values
  foreach (entries[i]) rd_expect(entries[i].addr, entries[i].reset, "reset value");
  check_set_reads(model_shadow, 12'h000, "shadow reset");
  check_set_reads(model_active, ACTIVE_OFS, "active reset");
  check_set_reads(model_lkg, LKG_OFS, "LKG reset");

  // Unmapped and misaligned addresses, read and write
  unmapped_bad   = 0;
  unmapped_count = 0;
  for (int a = 0; a < 4096; a += 4) begin
    if (!is_mapped(reg_addr_t'(a), entries)) begin
      unmapped_count++;
      rd(reg_addr_t'(a), data, err);
      if (!err || data != 0) unmapped_bad++;
      wr(reg_addr_t'(a), 32'hFFFF_FFFF, err);
      if (!err) unmapped_bad++;
    end
  end
  check(unmapped_count > 500 && unmapped_bad == 0, $sformatf(
        "%0d unmapped addresses, %0d answered OKAY", unmapped_count, unmapped_bad));
  rd(R_ID + 12'h1, data, err);
  check(err, "misaligned read gets PSLVERR");
  rd(R_ID + 12'h2, data, err);
  check(err, "misaligned read gets PSLVERR");

  // Access types, unlocked so only the type decides
  clear_sys_faults();
  unlock();
  foreach (entries[i]) begin
    logic [31:0] value;
    value = $urandom();
    case (entries[i].kind)
      K_RO: begin
        wr_expect(entries[i].addr, value, 1'b1, "write to read-only register");
        rd_expect(entries[i].addr, entries[i].reset, "read-only register unchanged",
                  entries[i].addr == R_STATUS ? 32'hFFFF_FEFF : 32'hFFFF_FFFF);
      end
      K_RW: begin
        wr_expect(entries[i].addr, value, 1'b0, "read/write register");
        rd_expect(entries[i].addr, value & entries[i].mask, "read/write register read back");
        wr_expect(entries[i].addr, entries[i].reset, 1'b0, "read/write register restore");
      end
      K_CMD:   rd_expect(entries[i].addr, 32'h0, "command register reads zero");
      default: ;
    endcase
  end
  for (int i = 0; i < CFG_WORDS; i++) begin
    if (cfg_word_mask(i) != '0) begin
      wr_expect(word_addr(i) + ACTIVE_OFS, $urandom(), 1'b1, "write to active copy");
      wr_expect(word_addr(i) + LKG_OFS, $urandom(), 1'b1, "write to LKG copy");
    end
  end
  check_set_reads(model_active, ACTIVE_OFS, "active after refused writes");
  check_set_reads(model_lkg, LKG_OFS, "LKG after refused writes");

  // Writable bits of every shadow word
  for (int i = 0; i < CFG_WORDS; i++) begin
    if (cfg_word_mask(i) != '0) begin
      wr_expect(word_addr(i), 32'hFFFF_FFFF, 1'b0, "shadow all ones");
      rd_expect(word_addr(i), stored_mask(i), $sformatf("shadow word %0d writable bits", i));
      wr_expect(word_addr(i), 32'h0, 1'b0, "shadow all zeros");
      rd_expect(word_addr(i), 32'h0, "shadow word zero");
      wr_expect(word_addr(i), model_shadow[i], 1'b0, "shadow restore");
    end
  end
  check_set_reads(model_shadow, 12'h000, "shadow restored");
  rd_expect(R_SYS_FAULT, 32'h0, "no fault from legal accesses", 32'hFE);
endtask

task automatic test_lock();
  logic [31:0] data;
  bit err;
  logic [31:0] saved;
  int unsigned access_before;

  // Locked writes
  access_before = access_events;
  rd(R_SYS_IRQ_EN, saved, err);
  wr_expect(R_SYS_IRQ_EN, 32'hFF, 1'b1, "protected write while locked");
  rd_expect(R_SYS_IRQ_EN, saved, "locked write has no effect");
  rd_expect(R_SYS_FAULT, 32'h2, "access fault after locked write", 32'h2);
  check(access_events == access_before + 1, $sformatf(
        "one fault_access event for one locked write, %0d seen", access_events - access_before));
  wr_expect(R_SYS_FAULT, 32'h2, 1'b0, "W1C needs no unlock");
  rd_expect(R_SYS_FAULT, 32'h0, "access fault cleared", 32'h2);
  wait_sys(2);
  check(!fault_access, "fault_access low after the event");
  wr_expect(word_addr(0), 32'h1234, 1'b1, "shadow write while locked");
  wr_expect(R_CTRL, 32'h1, 1'b1, "commit while locked");
  wr_expect(R_OP_CTRL, 32'h1, 1'b1, "operation while locked");

  // Wrong sequences
  wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "key 2 alone");
  rd_expect(R_LOCK, 32'h0, "key 2 alone leaves it locked");
  wr_expect(R_LOCK, UNLOCK_KEY1, 1'b0, "key 1");
  rd_expect(R_LOCK, 32'h2, "key 1 seen");
  wr_expect(R_SYS_FAULT, 32'h0, 1'b0, "other write between the keys");
  wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "key 2 after the other write");
  rd_expect(R_LOCK, 32'h0, "other write in between relocks");
  wr_expect(R_LOCK, UNLOCK_KEY1, 1'b0, "key 1");
  wr_expect(R_SYS_IRQ_EN, 32'h3, 1'b1, "protected write between the keys");
  wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "key 2 after the protected write");
  rd_expect(R_LOCK, 32'h0, "protected write in between relocks");
  wr_expect(R_LOCK, UNLOCK_KEY1, 1'b1, "key 1 with partial strobe", 4'h7);
  wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "key 2");
  rd_expect(R_LOCK, 32'h0, "partial key 1 does not count");
  wr_expect(R_LOCK, UNLOCK_KEY1 ^ 32'h1, 1'b0, "wrong key 1");
  wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "key 2");
  rd_expect(R_LOCK, 32'h0, "wrong key 1 does not count");

  // Right sequences, reads in between do not matter
  wr_expect(R_LOCK, UNLOCK_KEY1, 1'b0, "key 1");
  rd_expect(R_ID, ID_VALUE, "read between the keys");
  wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "key 2");
  rd_expect(R_LOCK, 32'h1, "unlocked");
  rd_expect(R_STATUS, 32'h100, "STATUS shows unlocked", 32'h100);
  wr_expect(R_SYS_IRQ_EN, 32'h3, 1'b0, "protected write when unlocked");
  wr_expect(R_COMMIT_TIMEOUT, 32'd500, 1'b0, "second protected write");
  wr_expect(R_SYS_FAULT, 32'h0, 1'b0, "unprotected write");
  rd_expect(R_LOCK, 32'h1, "still unlocked");
  wr_expect(R_LOCK, 32'h0, 1'b0, "other value to LOCK");
  rd_expect(R_LOCK, 32'h0, "other value relocks");
  wr_expect(R_LOCK, UNLOCK_KEY1, 1'b0, "key 1");
  wr_expect(R_LOCK, UNLOCK_KEY1, 1'b0, "key 1 again");
  wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "key 2");
  rd_expect(R_LOCK, 32'h1, "repeated key 1 then key 2 unlocks");
  wr_expect(R_LOCK, UNLOCK_KEY1, 1'b0, "key 1 while unlocked");
  rd_expect(R_LOCK, 32'h2, "key 1 while unlocked relocks with key 1 seen");
  wr_expect(R_SYS_IRQ_EN, 32'h3, 1'b1, "protected write after key 1");
  wr_expect(R_LOCK, UNLOCK_KEY1, 1'b0, "key 1 while unlocked");
  wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "key 2 right after it");
  rd_expect(R_LOCK, 32'h1, "key 1 seen while unlocked counts for the sequence");
  commit_expect(1'b0, "commit of the reset set");
  rd_expect(R_LOCK, 32'h0, "commit relocks");
  wait_slots(2);

  // Unprivileged accesses
  clear_sys_faults();
  wr_expect(R_LOCK, UNLOCK_KEY1, 1'b0, "unprivileged key 1", 4'hF, USER);
  wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "unprivileged key 2", 4'hF, USER);
  rd_expect(R_LOCK, 32'h1, "unprivileged unlock works");
  wr_expect(R_SYS_IRQ_EN, 32'h7, 1'b1, "unprivileged protected write", 4'hF, USER);
  rd_expect(R_SYS_IRQ_EN, 32'h3, "unprivileged write has no effect");
  rd_expect(R_SYS_FAULT, 32'h2, "access fault after unprivileged write", 32'h2);
  wr_expect(R_SYS_FAULT, 32'h2, 1'b1, "unprivileged W1C", 4'hF, USER);
  rd_expect(R_SYS_FAULT, 32'h2, "unprivileged W1C has no effect", 32'h2);
  rd(R_ID, data, err, USER);
  check(!err && data == ID_VALUE, "unprivileged read");
  begin
    reg_addr_t targets[$];
    targets = '{
        R_ID,
        R_STATUS,
        R_OP_STATUS,
        R_TIME_LO,
        R_CTRL,
        R_OP_CTRL,
        R_HEARTBEAT,
        R_OP_AMOUNT_LO,
        word_addr(5),
        word_addr(5) + ACTIVE_OFS,
        word_addr(5) + LKG_OFS,
        R_REF_SCRATCH,
        R_DET_STATUS,
        12'h158,
        12'hFFC,
        R_LOCK + 12'h1
    };
    foreach (targets[i]) begin
      clear_sys_faults();
      wr_expect(targets[i], 32'h0, 1'b1, "unprivileged write", 4'hF, USER);
      rd_expect(R_SYS_FAULT, 32'h2, $sformatf(
                "access fault from an unprivileged write to 0x%03h", targets[i]), 32'h2);
    end
    rd_expect(R_LOCK, 32'h1, "refused writes leave the unit unlocked");
    rd_expect(word_addr(5), model_shadow[5], "unprivileged shadow write has no effect");
    rd_expect(R_OP_AMOUNT_LO, 32'h0, "unprivileged amount write has no effect");
  end
  clear_sys_faults();

  // Locked writes to read-only or unmapped addresses are refused without an access fault
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
  wr_expect(R_ID, 32'h0, 1'b1, "locked write to a read-only register");
  wr_expect(word_addr(5) + ACTIVE_OFS, 32'h0, 1'b1, "locked write to the active copy");
  wr_expect(12'h170, 32'h0, 1'b1, "locked write to an unmapped address");
  rd_expect(R_SYS_FAULT, 32'h0, "no access fault for read-only or unmapped targets", 32'h2);

  // Strobes
  unlock();
  wr_expect(R_CTRL, 32'h1, 1'b1, "commit with partial strobe", 4'h1);
  expect_commit_code(CS_OK, 1'b0, "partial commit starts nothing");
  wr_expect(R_SYS_FAULT, 32'hFF, 1'b1, "W1C with partial strobe", 4'h1);
  wr_expect(R_OP_CTRL, 32'h1, 1'b1, "operation with partial strobe", 4'h3);
  wr_expect(R_HEARTBEAT, 32'h1, 1'b1, "heartbeat with partial strobe", 4'h1);
  wr_expect(R_REF_SCRATCH, 32'h1, 1'b1, "ref window write with partial strobe", 4'h1);
  wr_expect(R_CTRL, 32'h2, 1'b1, "switch with no strobe", 4'h0);
  wr_expect(R_SYS_FAULT, 32'hFF, 1'b1, "W1C with no strobe", 4'h0);
  wr_expect(R_LOCK, 32'h0, 1'b1, "LOCK with partial strobe", 4'hE);
  rd_expect(R_LOCK, 32'h0, "an erroneous LOCK write relocks");
  unlock();
  begin
    reg_addr_t addrs[$];
    logic [31:0] values[$];
    logic req_before;
    apb_result_t r;
    int unsigned late;
    ref_table(addrs, values);
    addrs.push_back(R_REF_SCRATCH);
    addrs.push_back(12'hA34);
    req_before = xfer.reg_req_tgl;
    late = 0;
    foreach (addrs[i]) begin
      agent.transfer(1'b1, addrs[i], 32'hFFFF_FFFF, 4'(1 << (i % 4)) | 4'(i % 3 == 0 ? 8 : 0), PRIV,
                     r);
      if (!r.err || r.waits != 0) late++;
    end
    check(late == 0, $sformatf("%0d ref window writes with partial strobe not refused at once", late
          ));
    check(xfer.reg_req_tgl == req_before, "no partial-strobe write reached clk_ref");
    rd_expect(R_LOCK, 32'h1, "strobe errors leave the unit unlocked");
  end
  wr_expect(word_addr(5), 32'h1122_3344, 1'b0, "shadow full write");
  wr_expect(word_addr(5), 32'hAABB_CCDD, 1'b0, "shadow byte merge", 4'b0101);
  rd_expect(word_addr(5), 32'h11BB_33DD, "shadow bytes merged");
  wr_expect(word_addr(5), 32'hFFFF_FFFF, 1'b0, "shadow no strobe", 4'h0);
  rd_expect(word_addr(5), 32'h11BB_33DD, "shadow write without strobe changes nothing");
  wr_expect(word_addr(5), model_shadow[5], 1'b0, "shadow restore");
  wr_expect(R_OP_AMOUNT_LO, 32'h1122_3344, 1'b0, "amount full write");
  wr_expect(R_OP_AMOUNT_LO, 32'hAABB_CCDD, 1'b0, "amount byte merge", 4'b1010);
  rd_expect(R_OP_AMOUNT_LO, 32'hAA22_CC44, "amount bytes merged");
  wr_expect(R_SYS_IRQ_EN, 32'hFF00, 1'b0, "control register byte merge", 4'b0010);
  rd_expect(R_SYS_IRQ_EN, 32'h3, "byte lane 1 of SYS_IRQ_EN holds no bits");

  // Interrupt
  wr_expect(R_SYS_IRQ_EN, 32'h2, 1'b0, "enable access interrupt");
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
  check(!sys_irq, "no interrupt saved the fault");
  wr_expect(R_SYS_IRQ_EN, 32'h0, 1'b1, "locked write raises the access fault");
  wait_sys(3);
  check(sys_irq, "sys_irq follows an enabled SYS_FAULT bit");
  clear_sys_faults();
  wait_sys(3);
  check(!sys_irq, "sys_irq falls when the bit is cleared");
endtask

// XC_OFFSET_HI answers with the offset that the last XC_OFFSET_LO read saw
task automatic test_offset_read();
  offset_t first;
  offset_t second;

  first = 48'hFFFF_FFFF_4C93;
  second = 48'h0000_0001_2345;
  stat.xc_offset = first;
  rd_expect(R_XC_OFFSET_LO, first[31:0], "LO of the first offset");
  stat.xc_offset = second;
  rd_expect(R_XC_OFFSET_HI, 32'(signed'(first[47:32])), "HI kept from the LO read");
  rd_expect(R_XC_OFFSET_HI, 32'(signed'(first[47:32])), "HI again without a new LO read");
  rd_expect(R_XC_OFFSET_LO, second[31:0], "LO of the second offset");
  stat.xc_offset = first;
  rd_expect(R_XC_OFFSET_HI, 32'(signed'(second[47:32])), "HI of the second offset");
  rd_expect(R_XC_OFFSET_LO, first[31:0], "LO of the first offset again");
  rd_expect(R_XC_OFFSET_HI, 32'(signed'(first[47:32])), "HI of the first offset again");
endtask

// A commit in the transfer right after a shadow write
task automatic commit_right_after(input int unsigned word, input logic [31:0] value,
                                  input bit exp_err, input int unsigned exp_waits,
                                  input string what);
  apb_result_t r;
  agent.keep_selected = 1'b1;
  agent.transfer(1'b1, word_addr(word), value, 4'hF, PRIV, r);
  check(!r.err && r.waits == 0, $sformatf("%s: shadow write err=%0d waits=%0d", what, r.err,
                                          r.waits));
  model_shadow[word] = value & stored_mask(word);
  agent.transfer(1'b1, R_CTRL, 32'h1, 4'hF, PRIV, r);
  check(r.err == exp_err && r.waits == exp_waits, $sformatf(
        "%s: commit err=%0d waits=%0d, expected err=%0d waits=%0d",
        what,
        r.err,
        r.waits,
        exp_err,
        exp_waits
        ));
  agent.keep_selected = 1'b0;
  agent.idle(1);
endtask

task automatic test_commit_wait();
  words_t w;
  apb_result_t r;
  logic [31:0] data;
  bit err;
  int unsigned polls;

  w = cfg_words(cfg_reset());

  // Each of the three words, with the zero-step flag changing under the commit. The increment
  // range rule refuses these sets first.
  unlock();
  wr_expect(word_addr(1), 32'h0, 1'b0, "pri_inc ns zero");
  commit_right_after(0, 32'h0010_0000, 1'b1, 1, "pri_inc 2^20, step nonzero");
  expect_commit_code(CS_BAD_INC, 1'b0, "pri_inc 2^20");
  commit_right_after(0, 32'h000F_FFFF, 1'b1, 1, "pri_inc below 2^20, zero step");
  expect_commit_code(CS_BAD_INC, 1'b0, "pri_inc below 2^20");
  commit_right_after(4, 32'd2, 1'b1, 1, "rate 2, step nonzero again");
  commit_right_after(4, 32'd1, 1'b1, 1, "rate 1, zero step again");
  commit_right_after(1, 32'h1, 1'b1, 1, "pri_inc above 2^32");
  check(!dut.u_sets.zero_step, "no zero step above 2^32");

  // A zero rate is refused by the slew rule
  wr_expect(word_addr(1), w[1], 1'b0, "restore pri_inc ns");
  wr_expect(word_addr(0), w[0], 1'b0, "restore pri_inc fraction");
  model_shadow[0] = w[0];
  model_shadow[1] = w[1];
  commit_right_after(4, 32'd0, 1'b1, 1, "rate zero");
  expect_commit_code(CS_BAD_SLEW, 1'b0, "rate zero");
  rd_expect(R_LOCK, 32'h1, "refused commits leave the unit unlocked");

  // The valid set commits after its wait state
  commit_right_after(4, 32'd700, 1'b0, 1, "valid rate");
  expect_commit_code(CS_PENDING, 1'b1, "commit behind the rate write");
  rd_expect(R_LOCK, 32'h0, "accepted commit relocks");
  polls = 0;
  do begin
    wait_sys(200);
    rd(R_STATUS, data, err);
    polls++;
  end while (data[4] && polls < 200);
  check(!err && !data[4] && data[3:0] == CS_OK, $sformatf("commit applied, STATUS 0x%03h", data));
  model_active = model_shadow;
  check_set_reads(model_active, ACTIVE_OFS, "active holds the committed rate");

  // No wait behind other words, or with an idle cycle in between
  unlock();
  commit_right_after(5, w[5] + 32'd1, 1'b0, 0, "commit behind a DET_EXPECT write");
  polls = 0;
  do begin
    wait_sys(200);
    rd(R_STATUS, data, err);
    polls++;
  end while (data[4] && polls < 200);
  check(!err && !data[4] && data[3:0] == CS_OK, $sformatf("second commit applied, STATUS 0x%03h",
                                                          data));
  unlock();
  wr_expect(word_addr(4), 32'd800, 1'b0, "rate write");
  model_shadow[4] = 32'd800;
  agent.transfer(1'b1, R_CTRL, 32'h1, 4'hF, PRIV, r);
  check(!r.err && r.waits == 0, $sformatf("commit after an idle cycle: err=%0d waits=%0d", r.err,
                                          r.waits));
  wait_slots(2);
  expect_commit_code(CS_OK, 1'b0, "third commit applied");
  model_active = model_shadow;
  check_set_reads(model_active, ACTIVE_OFS, "active after the third commit");
endtask

// Commit of a set, then wait until clk_sys has taken it
task automatic commit_and_wait(input cfg_t c, input string what);
  int unsigned loads_before;
  logic [31:0] data;
  bit err;
  int unsigned polls;
  loads_before = sys_cfg_loads;
  unlock();
  write_set(c);
  commit_expect(1'b0, what);
  polls = 0;
  do begin
    wait_sys(200);
    rd(R_STATUS, data, err);
    polls++;
  end while (data[4] && polls < 200);
  check(!data[4] && data[3:0] == CS_OK, $sformatf("%s: commit completed, STATUS 0x%03h", what, data
        ));
  check(sys_cfg_loads == loads_before + 1, $sformatf("%s: one cfg_load tick", what));
  model_active = model_shadow;
endtask

task automatic expect_bad_commit(input int unsigned word, input logic [31:0] value,
                                 input commit_status_e code, input string what);
  logic [31:0] keep;
  keep = model_shadow[word];
  unlock();
  wr_expect(word_addr(word), value, 1'b0, what);
  clear_sys_faults();
  unlock();
  commit_expect(1'b1, what);
  expect_commit_code(code, 1'b0, what);
  rd_expect(R_SYS_FAULT, 32'h10, {what, ": commit refused fault"}, 32'h10);
  rd_expect(R_LOCK, 32'h1, {what, ": refused commit leaves the unit unlocked"});
  unlock();
  wr_expect(word_addr(word), keep, 1'b0, "restore");
endtask

task automatic test_commit();
  cfg_t set_a;
  cfg_t set_b;
  int unsigned sys_pulses;
  int unsigned ref_pulses;
  words_t w;

  set_a = test_set(1);
  set_b = test_set(2);

  // Commit lands at the next slot boundary in both domains
  wait_slots(1);
  sys_pulses = sys_load_pulses;
  ref_pulses = ref_load_pulses;
  unlock();
  write_set(set_a);
  check_set_reads(model_shadow, 12'h000, "shadow holds set A");
  check_set_reads(model_active, ACTIVE_OFS, "active unchanged saved commit");
  commit_expect(1'b0, "commit set A");
  expect_commit_code(CS_PENDING, 1'b1, "commit pending");
  wr_expect(word_addr(3), 32'h0, 1'b1, "shadow write while pending");
  wr_expect(word_addr(3), 32'h0, 1'b1, "shadow write while pending (relocked)");
  unlock();
  wr_expect(word_addr(3), 32'h0, 1'b1, "shadow write while pending, unlocked");
  commit_expect(1'b1, "second commit while pending");
  expect_commit_code(CS_BUSY, 1'b1, "busy commit code");
  rd_expect(R_LOCK, 32'h1, "busy commit leaves the unit unlocked");
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
  wait_sys(100);
  check(same_words(cfg_ref_if.active, cfg_words(cfg_reset())),
        "ref copy unchanged inside the slot");
  check(same_words(cfg_sys.active, cfg_words(cfg_reset())), "sys active unchanged inside the slot");
  wait_slots(1);
  expect_commit_code(CS_OK, 1'b0, "commit done");
  model_active = model_shadow;
  check_set_reads(model_active, ACTIVE_OFS, "active holds set A");
  check(same_words(cfg_ref_if.active, model_active), "ref copy holds set A");
  check(same_words(cfg_sys.active, model_active), "sys cfg bus holds set A");
  check(xfer.active == cfg_sys.active, "active bus to clk_ref is the sys active set");
  check(sys_load_pulses == sys_pulses + 1, "one sys load pulse");
  check(ref_load_pulses == ref_pulses + 1, "one ref load pulse");
  check(sys_cfg_loads == 1, "one cfg_load tick");
  check_set_reads(model_lkg, LKG_OFS, "LKG unchanged during grace");

  // Grace of two slots ends clean
  wait_slots(2);
  check(sys_lkg_updates == 1, "lkg_update after the grace period");
  model_lkg = model_active;
  check_set_reads(model_lkg, LKG_OFS, "LKG holds set A");

  // Refused commits, one per rule
  w = cfg_words(set_a);
  expect_bad_commit(6, {19'd0, 5'd15, 3'd0, 5'd9}, CS_BAD_WINDOW, "fast window 9");
  expect_bad_commit(6, {19'd0, 5'd17, 3'd0, 5'd11}, CS_BAD_WINDOW, "slow window 17");
  expect_bad_commit(7, {16'd80, 16'd80}, CS_BAD_THRESH, "fast off equal to on");
  expect_bad_commit(9, {16'd301, 16'd300}, CS_BAD_THRESH, "phase off above on");
  expect_bad_commit(11, w[11] & ~32'hF, CS_BAD_NOFM, "fast N zero");
  expect_bad_commit(11, (w[11] & ~32'hFF) | 32'h36, CS_BAD_NOFM, "fast N above M");
  expect_bad_commit(15, 32'h91, CS_BAD_NOFM, "cross-check M nine");
  expect_bad_commit(4, 32'd0, CS_BAD_SLEW, "slew rate zero");
  expect_bad_commit(4, 32'd1049, CS_BAD_SLEW, "slew rate 1049");
  expect_bad_commit(12, 32'(LOST_REF_LIMIT_MIN) - 1, CS_BAD_LOST, "lost_ref_limit below its range");
  expect_bad_commit(12, 32'(LOST_REF_LIMIT_MAX) + 1, CS_BAD_LOST, "lost_ref_limit above its range");
  expect_bad_commit(18, 32'd0, CS_BAD_SERVO, "servo clamp zero");
  expect_bad_commit(FRESH_WORD0 + 3 * 1, 32'd6000, CS_BAD_FRESH,
                    "enabled channel with min above max");
  expect_bad_commit(FRESH_WORD0 + 3 * 1, 32'd5000 + 32'd1, CS_BAD_FRESH,
                    "min interval equal to max");
  unlock();
  wr_expect(word_addr(0), 32'h0, 1'b0, "pri_inc zero, low");
  expect_bad_commit(1, 32'h0, CS_BAD_INC, "pri_inc zero");
  unlock();
  wr_expect(word_addr(0), model_active[0], 1'b0, "restore pri_inc low");
  expect_bad_commit(0, 32'hAFFF_FFFF, CS_BAD_INC, "pri_inc just below its range");
  expect_bad_commit(0, 32'hE000_0001, CS_BAD_INC, "pri_inc just above its range");
  expect_bad_commit(1, 32'h3, CS_BAD_INC, "pri_inc of 3 ns");
  expect_bad_commit(3, 32'h12, CS_BAD_INC, "sec_inc below its range");
  expect_bad_commit(3, 32'h15, CS_BAD_INC, "sec_inc just above its range");
  expect_bad_commit(5, 32'h176F_FFFF, CS_BAD_WINDOW, "det_expect just below its range");
  expect_bad_commit(5, 32'h2328_0001, CS_BAD_WINDOW, "det_expect just above its range");
  expect_bad_commit(8, {16'd0, 16'd0}, CS_BAD_THRESH, "slow on and off zero");
  expect_bad_commit(14, 32'h0, CS_BAD_THRESH, "cross-check band zero");
  expect_bad_commit(19, 32'h1_0000, CS_BAD_THRESH, "lockout zero");
  expect_bad_commit(20, 32'h0, CS_BAD_THRESH, "grace zero");
  expect_bad_commit(21, {w[21][31:16], 16'd1}, CS_BAD_THRESH, "error period 1");
  expect_bad_commit(SELFTEST_WORD, 32'h0001_0000, CS_BAD_THRESH, "self-test enabled, period zero");
  expect_bad_commit(18, 32'd85_899_346, CS_BAD_SERVO, "servo clamp above its range");
  if (EN_FRESH) begin
    expect_bad_commit(FRESH_WORD0 + 3 * 1 + 2, w[FRESH_WORD0+3*1+2] & ~32'hFF00, CS_BAD_FRESH,
                      "crc_limit zero on an enabled channel");
  end

  // Fault 13 with failover, enabled or not, alone or with the other reactions
  expect_bad_commit(FAULT_WORD0 + 13, 32'h03F, CS_BAD_REACT, "fault 13 with failover");
  expect_bad_commit(FAULT_WORD0 + 13, 32'h020, CS_BAD_REACT, "fault 13 disabled, failover only");
  expect_bad_commit(FAULT_WORD0 + 13, 32'h1FF, CS_BAD_REACT, "fault 13 with every reaction");

  // The first failing rule is reported
  unlock();
  wr_expect(word_addr(12), 32'd2, 1'b0, "lost_ref_limit 2");
  expect_bad_commit(20, 32'h0, CS_BAD_THRESH, "grace zero ahead of lost_ref_limit 2");
  unlock();
  wr_expect(word_addr(12), w[12], 1'b0, "restore lost_ref_limit");
  unlock();
  wr_expect(word_addr(FAULT_WORD0 + 13), 32'h02F, 1'b0, "fault 13 with failover");
  expect_bad_commit(18, 32'd0, CS_BAD_SERVO, "servo clamp zero ahead of fault 13 failover");
  unlock();
  wr_expect(word_addr(FAULT_WORD0 + 13), w[FAULT_WORD0+13], 1'b0, "restore fault 13");

  // Zero primary slew step, computed from the shadow in the cycle after each write. The
  // increment range rule comes first, so these sets are refused with CS_BAD_INC.
  begin
    logic [39:0] pri[$];
    logic [10:0] rate[$];
    logic [50:0] product;
    pri = '{
        40'hF_FFFF,
        40'h10_0000,
        40'd1000,
        40'd1001,
        40'd349525,
        40'd349526,
        40'd0,
        40'd1,
        40'h1_0000_0000
    };
    rate = '{11'd1, 11'd1, 11'd1048, 11'd1048, 11'd3, 11'd3, 11'd5, 11'd1048, 11'd1};
    foreach (pri[i]) begin
      unlock();
      wr_expect(word_addr(1), 32'(pri[i][39:32]), 1'b0, "pri_inc ns");
      wr_expect(word_addr(0), pri[i][31:0], 1'b0, "pri_inc fraction");
      wr_expect(word_addr(4), 32'(rate[i]), 1'b0, "slew rate");
      product = 51'(pri[i]) * 51'(rate[i]);
      agent.idle(1);
      check(dut.u_sets.zero_step == (product < 51'h10_0000), $sformatf(
            "zero slew step flag %0d for pri_inc 0x%010h and rate %0d",
            dut.u_sets.zero_step,
            pri[i],
            rate[i]
            ));
      commit_expect(1'b1, "commit with a small pri_inc");
      expect_commit_code(CS_BAD_INC, 1'b0, "small pri_inc is refused by its range");
    end
    unlock();
    wr_expect(word_addr(0), w[0], 1'b0, "restore pri_inc fraction");
    wr_expect(word_addr(1), w[1], 1'b0, "restore pri_inc ns");
    wr_expect(word_addr(4), w[4], 1'b0, "restore slew rate");
    wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
  end

  // Limits of every range are accepted
  set_b.det_fast_win = 5'd10;
  set_b.det_slow_win = 5'd16;
  set_b.slew_rate = 11'd1;
  set_b.lost_ref_limit = LOST_REF_LIMIT_MIN;
  set_b.det_fast_n = 4'd8;
  set_b.det_fast_m = 4'd8;
  set_b.det_fast_on = 16'd1;
  set_b.det_fast_off = 16'd0;
  set_b.pri_inc = 40'h02_B000_0000;
  set_b.sec_inc = 40'h13_0000_0000;
  set_b.det_expect = 32'h1770_0000;
  set_b.err_period = 16'd2;
  set_b.fo_lockout = 16'd1;
  set_b.grace_slots = 16'd1;
  set_b.xc_band = 32'd1;
  set_b.servo_clamp = 32'd1;
  commit_and_wait(set_b, "commit at the lower limits");
  check_set_reads(model_active, ACTIVE_OFS, "active holds the limit set");
  set_b.slew_rate = SLEW_RATE_MAX;
  set_b.lost_ref_limit = LOST_REF_LIMIT_MAX;
  set_b.pri_inc = 40'h02_E000_0000;
  set_b.sec_inc = 40'h15_0000_0000;
  set_b.det_expect = 32'h2328_0000;
  set_b.servo_clamp = 32'd85_899_345;
  commit_and_wait(set_b, "commit at the upper limits");
  check(same_words(cfg_ref_if.active, model_active), "ref copy holds the upper limit set");
  check_set_reads(model_active, ACTIVE_OFS, "active holds the upper limit set");
endtask

task automatic confirm_fault(input int unsigned id);
  @(negedge clk_ref);
  fault_confirm[id] = 1'b1;
  @(negedge clk_ref);
  fault_confirm[id] = 1'b0;
endtask

task automatic test_rollback();
  cfg_t set_a;
  cfg_t set_b;
  cfg_t set_c;
  bit saw_rollback_level;
  int unsigned rollbacks;
  int unsigned updates;

  set_a = test_set(3);
  set_a.grace_slots = 16'd2;
  commit_and_wait(set_a, "commit set A");
  wait_slots(3);
  model_lkg = model_active;
  check_set_reads(model_lkg, LKG_OFS, "LKG holds set A");

  // A cfg_sensitive fault inside the grace period rolls back
  set_b = test_set(4);
  set_b.grace_slots = 16'd4;
  rollbacks = sys_lkg_loads;
  commit_and_wait(set_b, "commit set B");
  wait_sys(500);
  saw_rollback_level = 1'b0;
  fork
    confirm_fault(F_FAST);
    begin
      repeat (20) begin
        @(posedge clk_ref);
        saw_rollback_level |= fault_rollback;
      end
    end
  join
  check(saw_rollback_level, "rollback fault level raised");
  wait_slots(1);
  check(sys_lkg_loads == rollbacks + 1, "one lkg_load tick");
  expect_commit_code(CS_ROLLED_BACK, 1'b0, "rolled back code");
  rd_expect(R_SYS_FAULT, 32'h80, "rollback in SYS_FAULT", 32'h80);
  model_active = model_lkg;
  check_set_reads(model_active, ACTIVE_OFS, "active is set A again");
  check(same_words(cfg_ref_if.active, model_active), "ref copy is set A again");
  check(!fault_rollback, "rollback level falls after the rollback");
  check_set_reads(model_lkg, LKG_OFS, "LKG still set A");

  // A confirmation in the load cycle and one of a non-sensitive fault do not count
  set_c = test_set(5);
  set_c.grace_slots = 16'd3;
  rollbacks = sys_lkg_loads;
  updates = sys_lkg_updates;
  unlock();
  write_set(set_c);
  commit_expect(1'b0, "commit set C");
  @(negedge clk_ref);
  while (!dut_ref.do_commit) @(negedge clk_ref);
  @(posedge clk_ref);
  #1ns;
  fault_confirm[F_SLOW] = 1'b1;
  @(negedge clk_ref);
  check(cfg_ref_if.load, "confirmation placed in the load cycle");
  @(posedge clk_ref);
  #1ns;
  fault_confirm[F_SLOW] = 1'b0;
  model_active = model_shadow;
  wait_sys(2000);
  confirm_fault(F_ACCESS);
  wait_slots(4);
  check(sys_lkg_loads == rollbacks, "no rollback for the load-cycle or non-sensitive fault");
  check(sys_lkg_updates == updates + 1, "grace of set C ended clean");
  model_lkg = model_active;
  check_set_reads(model_lkg, LKG_OFS, "LKG holds set C");
  check_set_reads(model_active, ACTIVE_OFS, "active holds set C");

  // A rollback while a new commit is pending: the commit waits one slot and the code stays
  // CS_PENDING across the rollback
  set_b = test_set(12);
  set_b.grace_slots = 16'd4;
  commit_and_wait(set_b, "commit set D");
  wait_sys(500);
  rollbacks = sys_lkg_loads;
  confirm_fault(F_PHASE);
  set_c = test_set(13);
  unlock();
  write_set(set_c);
  clear_sys_faults();
  commit_expect(1'b0, "commit set E during the rollback request");
  wait_slots(1);
  check(sys_lkg_loads == rollbacks + 1, "rollback at the next boundary");
  expect_commit_code(CS_PENDING, 1'b1, "code stays pending across the rollback");
  rd_expect(R_SYS_FAULT, 32'h80, "rollback in SYS_FAULT while pending", 32'h80);
  check_set_reads(model_lkg, ACTIVE_OFS, "active rolled back to set C");
  wait_slots(1);
  expect_commit_code(CS_OK, 1'b0, "set E applied one slot after the rollback");
  model_active = model_shadow;
  check_set_reads(model_active, ACTIVE_OFS, "active holds set E");
  check(same_words(cfg_ref_if.active, model_active), "ref copy holds set E");
  clear_sys_faults();
endtask

task automatic test_timeout();
  cfg_t set_a;
  cfg_t set_b;
  cfg_t set_c;
  int unsigned loads;
  logic [31:0] data;
  bit err;
  apb_result_t r;

  unlock();
  wr_expect(R_COMMIT_TIMEOUT, 32'd200, 1'b0, "short commit timeout");

  // clk_ref stopped: sys applies after the timeout, clk_ref follows on return
  set_a = test_set(6);
  unlock();
  write_set(set_a);
  u_osc_ref.stop();
  wait (lost_ref);
  loads = sys_cfg_loads;
  agent.transfer(1'b0, R_REF_SCRATCH, '0, 4'h0, PRIV, r);
  check(r.err && r.waits == 0, "ref window answers at once while clk_ref is lost");
  unlock();
  commit_expect(1'b0, "commit while clk_ref is lost");
  wait_sys(150);
  check(same_words(cfg_sys.active, model_active), "active kept saved the timeout");
  wait_sys(100);
  model_active = model_shadow;
  check(same_words(cfg_sys.active, model_active), "active applied by the timeout");
  rd(R_STATUS, data, err);
  check(data[3:0] == CS_PENDING && data[4] && data[5] && data[7], $sformatf(
        "STATUS after timeout 0x%03h", data));
  rd_expect(R_SYS_FAULT, 32'h21, "timeout and lost clk_ref in SYS_FAULT", 32'h21);
  unlock();
  wr_expect(word_addr(2), 32'h0, 1'b1, "shadow stays frozen until clk_ref confirms");
  commit_expect(1'b1, "commit while the timed-out one is pending");
  expect_commit_code(CS_BUSY, 1'b1, "busy after a timeout apply");
  rd_expect(R_LOCK, 32'h1, "busy commit leaves the unit unlocked");
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
  u_osc_ref.start();
  wait_slots(2);
  rd(R_STATUS, data, err);
  check(!data[4] && data[5] && data[3:0] == CS_OK, $sformatf(
        "commit confirmed by clk_ref, STATUS 0x%03h", data));
  check(sys_cfg_loads == loads + 1, "clk_ref presented the commit after its return");
  check(same_words(cfg_ref_if.active, model_active), "ref copy holds set A");
  check_set_reads(model_active, ACTIVE_OFS, "active holds set A");
  clear_sys_faults();
  rd_expect(R_SYS_FAULT, 32'h0, "lost clk_ref cleared", 32'h1);

  // Ref-only reset longer than the timeout
  set_b = test_set(7);
  unlock();
  write_set(set_b);
  rst_ref_pin_n = 1'b0;
  wait (tick_if.ref_in_reset);
  unlock();
  commit_expect(1'b0, "commit during ref reset");
  wait_sys(300);
  model_active = model_shadow;
  check(same_words(cfg_sys.active, model_active), "timeout applied during ref reset");
  expect_commit_code(CS_PENDING, 1'b1, "pending code kept across the timeout apply");
  rst_ref_pin_n = 1'b1;
  wait_slots(2);
  rd(R_STATUS, data, err);
  check(!data[4], "commit confirmed after the ref reset");
  check(same_words(cfg_ref_if.active, model_active), "ref copy holds set B after its reset");

  // Ref-only reset shorter than the timeout: clk_ref takes the commit itself
  unlock();
  wr_expect(R_COMMIT_TIMEOUT, 32'd20000, 1'b0, "long commit timeout");
  set_c = test_set(8);
  unlock();
  write_set(set_c);
  loads = sys_cfg_loads;
  rst_ref_pin_n = 1'b0;
  wait (tick_if.ref_in_reset);
  unlock();
  commit_expect(1'b0, "commit during a short ref reset");
  wait_sys(40);
  rst_ref_pin_n <= 1'b1;
  wait_slots(2);
  model_active = model_shadow;
  rd(R_STATUS, data, err);
  check(!data[4] && !data[5] && data[3:0] == CS_OK, $sformatf(
        "commit through clk_ref after a short reset, STATUS 0x%03h", data));
  check(sys_cfg_loads == loads + 1, "cfg_load tick after the short reset");
  check(same_words(cfg_ref_if.active, model_active), "ref copy holds set C");
  check(same_words(cfg_sys.active, model_active), "sys active holds set C");

  // A stall with nothing pending reloads the ref copy from the active bus
  u_osc_ref.stop();
  wait (lost_ref);
  wait_sys(50);
  u_osc_ref.start();
  wait_slots(2);
  check(same_words(cfg_ref_if.active, model_active), "ref copy after a stall");
  clear_sys_faults();
endtask

// Expected ref window registers for the fixed status values
task automatic ref_table(ref reg_addr_t addrs[$], ref logic [31:0] values[$]);
  addrs  = {};
  values = {};
  addrs.push_back(R_FAULT_STATUS_LO);
  values.push_back(stat.fault_status[31:0]);
  addrs.push_back(R_FAULT_STATUS_HI);
  values.push_back(stat.fault_status[63:32]);
  addrs.push_back(R_FAULT_LIVE_LO);
  values.push_back(stat.fault_live[31:0]);
  addrs.push_back(R_FAULT_LIVE_HI);
  values.push_back(stat.fault_live[63:32]);
  addrs.push_back(R_FAULT_REACT);
  values.push_back({27'd0, stat.react_level});
  addrs.push_back(R_LOG_STATUS);
  values.push_back({8'd0, stat.log_next_seq, stat.log_overflow, 3'd0, stat.log_count});
  addrs.push_back(R_LOG_INDEX);
  values.push_back(32'(stat.log_index));
  addrs.push_back(R_LOG_RETIRE);
  values.push_back(32'h0);
  addrs.push_back(R_LOG_VEC_LO);
  values.push_back(stat.log_vec[31:0]);
  addrs.push_back(R_LOG_VEC_HI);
  values.push_back(stat.log_vec[63:32]);
  addrs.push_back(R_LOG_TIME_LO);
  values.push_back(stat.log_time[31:0]);
  addrs.push_back(R_LOG_TIME_HI);
  values.push_back(stat.log_time[63:32]);
  addrs.push_back(R_LOG_SEQ);
  values.push_back({24'd0, stat.log_seq});
  addrs.push_back(R_DET_STATUS);
  values.push_back({24'd0, stat.det_status});
  addrs.push_back(R_DET_FAST_VAL);
  values.push_back(stat.det_fast_val);
  addrs.push_back(R_DET_SLOW_VAL);
  values.push_back(stat.det_slow_val);
  addrs.push_back(R_DET_PHASE_VAL);
  values.push_back(stat.det_phase_val);
  addrs.push_back(R_DET_SLOT_DEV);
  values.push_back(stat.det_slot_dev);
  addrs.push_back(R_XC_OFFSET_LO);
  values.push_back(stat.xc_offset[31:0]);
  addrs.push_back(R_XC_OFFSET_HI);
  values.push_back({{16{stat.xc_offset[47]}}, stat.xc_offset[47:32]});
  addrs.push_back(R_XC_STATUS);
  values.push_back({24'd0, stat.xc_status});
  addrs.push_back(R_SERVO_TRIM);
  values.push_back(stat.manual_trim);
  addrs.push_back(R_SERVO_STATUS);
  values.push_back({24'd0, stat.servo_status});
  addrs.push_back(R_SERVO_TRIM_ACT);
  values.push_back(stat.servo_trim);
  addrs.push_back(R_SELFTEST_STATUS);
  values.push_back(stat.selftest_status);
  addrs.push_back(R_SEC_TIME_LO);
  values.push_back(stat.sec_time[31:0]);
  addrs.push_back(R_SEC_TIME_MID);
  values.push_back(stat.sec_time[63:32]);
  addrs.push_back(R_SEC_TIME_HI);
  values.push_back(stat.sec_time[95:64]);
  net_table(addrs, values);
endtask

task automatic test_refwin();
  reg_addr_t addrs[$];
  logic [31:0] values[$];
  apb_result_t r;
  logic [31:0] data;
  bit err;
  int unsigned clears;
  int unsigned retires;
  bit mapped;

  // Every ref register, PREADY low until the answer
  ref_table(addrs, values);
  foreach (addrs[i]) begin
    agent.transfer(1'b0, addrs[i], '0, 4'h0, PRIV, r);
    check(!r.err && r.rdata == values[i] && r.waits > 4, $sformatf(
          "ref register 0x%03h = 0x%08h err=%0d waits=%0d, expected 0x%08h",
          addrs[i],
          r.rdata,
          r.err,
          r.waits,
          values[i]
          ));
  end
  rd_expect(R_REF_SCRATCH, 32'h0, "scratch reset value");
  for (int a = REF_BASE; a <= REF_END; a += 4) begin
    mapped = (a == R_REF_SCRATCH);
    foreach (addrs[i]) if (addrs[i] == a) mapped = 1'b1;
    if (!mapped) begin
      rd(reg_addr_t'(a), data, err);
      check(err, $sformatf("unmapped ref address 0x%03h gets PSLVERR", a));
    end
  end

  // Writes
  clear_sys_faults();
  wr_expect(R_REF_SCRATCH, 32'h5555_AAAA, 1'b1, "ref write while locked");
  rd_expect(R_SYS_FAULT, 32'h2, "access fault from a locked ref write", 32'h2);
  unlock();
  wr_expect(R_REF_SCRATCH, 32'h5555_AAAA, 1'b0, "scratch write");
  rd_expect(R_REF_SCRATCH, 32'h5555_AAAA, "scratch read back");
  rd_expect(R_SYS_FAULT, 32'h0, "no ref timeout from answered accesses", 32'h40);
  wr_expect(R_SERVO_TRIM, 32'hFFFF_FF00, 1'b0, "manual trim write");
  rd_expect(R_SERVO_TRIM, 32'hFFFF_FF00, "manual trim read back");
  check(stat.manual_trim == trim_t'(32'hFFFF_FF00), "manual trim reaches the secondary");
  wr_expect(R_LOG_INDEX, 32'hFFFF_FFF5, 1'b0, "log index write");
  rd_expect(R_LOG_INDEX, 32'h5, "log index read back");
  check(stat.log_index == 4'h5, "log index reaches the fault unit");
  clears = fault_clear_pulses;
  wr_expect(R_FAULT_STATUS_HI, 32'h8000_0001, 1'b0, "fault status W1C");
  repeat (2) @(posedge clk_ref);
  check(fault_clear_pulses == clears + 1 && fault_clear_seen == {32'h8000_0001, 32'h0},
        "one fault_clear pulse with the written bits");
  retires = log_retires;
  wr_expect(R_LOG_RETIRE, 32'h1, 1'b0, "log retire");
  repeat (2) @(posedge clk_ref);
  check(log_retires == retires + 1, "one log_retire pulse");
  wr_expect(R_DET_STATUS, 32'h1, 1'b1, "write to a read-only ref register");
  wr_expect(12'hA34, 32'h1, 1'b1, "write to an unmapped ref address");
  wr_expect(R_REF_SCRATCH, 32'h1, 1'b1, "unprivileged ref write", 4'hF, USER);
  rd_expect(R_REF_SCRATCH, 32'h5555_AAAA, "refused writes leave scratch alone");
  rd(R_REF_SCRATCH, data, err, USER);
  check(!err && data == 32'h5555_AAAA, "unprivileged ref read");
  check(fault_clear_pulses == clears + 1 && log_retires == retires + 1,
        "reads have no side effects");

  // Answer timeout, then the late answer is dropped
  clear_sys_faults();
  unlock();
  wr_expect(R_REF_TIMEOUT, 32'd3, 1'b0, "short ref timeout");
  agent.transfer(1'b0, R_SEC_TIME_LO, '0, 4'h0, PRIV, r);
  check(r.err && r.waits >= 3 && r.waits < 10, $sformatf("ref access times out, waits=%0d", r.waits
        ));
  rd_expect(R_SYS_FAULT, 32'h40, "ref timeout in SYS_FAULT", 32'h40);
  unlock();
  wr_expect(R_REF_TIMEOUT, 32'd64, 1'b0, "default ref timeout");
  for (int i = 0; i < 4; i++) rd_expect(R_REF_SCRATCH, 32'h5555_AAAA, "access after a timeout");
  unlock();
  wr_expect(R_REF_TIMEOUT, 32'd3, 1'b0, "short ref timeout");
  wr_expect(R_REF_SCRATCH, 32'h1234_5678, 1'b1, "ref write times out");
  unlock();
  wr_expect(R_REF_TIMEOUT, 32'd64, 1'b0, "default ref timeout");
  rd_expect(R_REF_SCRATCH, 32'h1234_5678, "timed-out write still lands once");

  // Back to back, mixed with sys registers
  agent.keep_selected = 1'b1;
  for (int i = 0; i < 20; i++) begin
    int unsigned pick;
    pick = $urandom_range(addrs.size() - 1);
    if (i % 3 == 0) begin
      rd_expect(R_ID, ID_VALUE, "back-to-back sys read");
    end else if (addrs[pick] != R_SERVO_TRIM && addrs[pick] != R_LOG_INDEX) begin
      rd_expect(addrs[pick], values[pick], "back-to-back ref read");
    end
  end
  agent.keep_selected = 1'b0;
  agent.idle(1);

  // ref reset: immediate error, then the first access after it
  rst_ref_pin_n = 1'b0;
  wait (tick_if.ref_in_reset);
  agent.transfer(1'b0, R_REF_SCRATCH, '0, 4'h0, PRIV, r);
  check(r.err && r.waits == 0, "ref window answers at once while clk_ref is in reset");
  rd_expect(R_ID, ID_VALUE, "sys register during ref reset");
  rst_ref_pin_n = 1'b1;
  wait_slots(1);
  clear_sys_faults();
  rd_expect(R_REF_SCRATCH, 32'h0, "scratch reset by the ref reset");
  clear_sys_faults();
endtask

task automatic test_integrity();
  logic [31:0] data;
  bit err;
  cfg_t set_a;

  check(!fault_reg_integrity_sys && !fault_reg_integrity_ref, "no integrity fault at start");

  // Shadow word
  force dut.u_sets.g_word[5].g_used.u_word.cpl_q = dut.u_sets.g_word[5].g_used.u_word.value_q;
  wait_sys(4);
  check(fault_reg_integrity_sys, "shadow pair mismatch raises the sys integrity level");
  rd_expect(R_SYS_FAULT, 32'h4, "integrity in SYS_FAULT", 32'h4);
  release dut.u_sets.g_word[5].g_used.u_word.cpl_q;
  unlock();
  wr_expect(word_addr(5), model_shadow[5], 1'b0, "rewrite the shadow word");
  wait_sys(4);
  check(!fault_reg_integrity_sys, "rewrite clears the mismatch");
  clear_sys_faults();
  rd_expect(R_SYS_FAULT, 32'h0, "integrity bit cleared", 32'h4);

  // Active, LKG and control registers
  force dut.u_sets.u_active.cpl_q = dut.u_sets.u_active.value_q;
  wait_sys(4);
  check(fault_reg_integrity_sys, "active pair mismatch");
  @(negedge clk_sys);
  release dut.u_sets.u_active.cpl_q;
  force dut.u_sets.u_lkg.cpl_q = dut.u_sets.u_lkg.value_q;
  wait_sys(4);
  check(fault_reg_integrity_sys, "LKG pair mismatch");
  @(negedge clk_sys);
  release dut.u_sets.u_lkg.cpl_q;
  force dut.u_ref_timeout.cpl_q = dut.u_ref_timeout.value_q;
  wait_sys(4);
  check(fault_reg_integrity_sys, "control register pair mismatch");
  release dut.u_ref_timeout.cpl_q;
  unlock();
  wr_expect(R_REF_TIMEOUT, 32'd64, 1'b0, "rewrite REF_TIMEOUT");

  // Ref copy and manual trim
  force dut_ref.u_copy.cpl_q = dut_ref.u_copy.value_q;
  repeat (4) @(posedge clk_ref);
  check(fault_reg_integrity_ref, "ref copy pair mismatch raises the ref integrity level");
  @(negedge clk_ref);
  release dut_ref.u_copy.cpl_q;
  force dut_ref.u_window.u_manual_trim.cpl_q = dut_ref.u_window.u_manual_trim.value_q;
  repeat (4) @(posedge clk_ref);
  check(fault_reg_integrity_ref, "manual trim pair mismatch");
  release dut_ref.u_window.u_manual_trim.cpl_q;
  unlock();
  wr_expect(R_SERVO_TRIM, 32'h0, 1'b0, "rewrite the manual trim");

  // A commit rewrites active (and the ref copy), the grace end rewrites LKG
  set_a = test_set(9);
  set_a.grace_slots = 16'd1;
  commit_and_wait(set_a, "commit after corruption");
  wait_slots(2);
  wait_sys(4);
  check(!fault_reg_integrity_ref, "ref integrity level clears after the reload");
  check(!fault_reg_integrity_sys, "sys integrity level clears after commit and LKG update");
  clear_sys_faults();
  rd(R_SYS_FAULT, data, err);
  check(!err && data[2] == 1'b0, "integrity bit stays clear");
endtask

task automatic test_ops();
  logic [31:0] data;
  bit err;
  int unsigned seen;

  // Step
  unlock();
  wr_expect(R_OP_AMOUNT_LO, 32'd1000, 1'b0, "step amount low");
  wr_expect(R_OP_AMOUNT_HI, 32'd0, 1'b0, "step amount high");
  seen = op_requests_seen;
  wr_expect(R_OP_CTRL, 32'h1, 1'b0, "step request");
  rd_expect(R_OP_STATUS, 32'h11, "step busy");
  wr_expect(R_OP_CTRL, 32'h1, 1'b1, "second request while busy");
  rd_expect(R_OP_STATUS, 32'h11, "busy refusal keeps the status");
  wr_expect(R_OP_CTRL, 32'h0, 1'b0, "kind 0 while busy");
  rd_expect(R_OP_STATUS, 32'h11, "kind 0 changes nothing");
  wait_sys(200);
  check(op_requests_seen == seen + 1, "clk_ref saw one request");
  check(op_last_seen.kind == OP_STEP && op_last_seen.amount == 64'sd1000, "held operation value");
  rd_expect(R_OP_STATUS, 32'h14, "step applied, not busy");

  // Refused values
  clear_sys_faults();
  unlock();
  wr_expect(R_OP_AMOUNT_LO, 32'hFFFF_FFFB, 1'b0, "negative amount low");
  wr_expect(R_OP_AMOUNT_HI, 32'hFFFF_FFFF, 1'b0, "negative amount high");
  seen = op_requests_seen;
  wr_expect(R_OP_CTRL, 32'h1, 1'b1, "negative step");
  rd_expect(R_OP_STATUS, 32'h2, "negative step refused", 32'h3);
  rd_expect(R_SYS_FAULT, 32'h8, "step refused in SYS_FAULT", 32'h8);
  wr_expect(R_OP_CTRL, 32'h0, 1'b0, "operation kind 0");
  rd_expect(R_OP_STATUS, 32'h16, "kind 0 leaves OP_STATUS");
  wr_expect(R_OP_CTRL, 32'h3, 1'b1, "operation kind 3");
  wr_expect(R_OP_AMOUNT_LO, 32'h8000_0001, 1'b0, "slew amount 2^31 + 1");
  wr_expect(R_OP_AMOUNT_HI, 32'h0, 1'b0, "slew amount high");
  wr_expect(R_OP_CTRL, 32'h2, 1'b1, "slew out of range");
  wr_expect(R_OP_AMOUNT_LO, 32'h7FFF_FFFF, 1'b0, "slew amount -2^31 - 1");
  wr_expect(R_OP_AMOUNT_HI, 32'hFFFF_FFFF, 1'b0, "slew amount high");
  wr_expect(R_OP_CTRL, 32'h2, 1'b1, "slew out of range, negative");
  wait_sys(200);
  check(op_requests_seen == seen, "refused operations never crossed");

  // Slew at the negative limit, busy until the primary is done
  wr_expect(R_OP_AMOUNT_LO, 32'h8000_0000, 1'b0, "slew amount -2^31");
  wr_expect(R_OP_CTRL, 32'h2, 1'b0, "slew request");
  wait_sys(200);
  check(
      op_requests_seen == seen + 1 && op_last_seen.kind == OP_SLEW &&
        op_last_seen.amount == -64'sd2147483648,
      "slew held value");
  rd_expect(R_OP_STATUS, 32'h25, "slew applied and still busy");
  wr_expect(R_OP_CTRL, 32'h0, 1'b0, "kind 0 while the slew runs");
  clear_sys_faults();
  wr_expect(R_OP_CTRL, 32'h1, 1'b1, "negative step while the slew runs");
  rd_expect(R_OP_STATUS, 32'h27, "value error refused even while busy");
  rd_expect(R_SYS_FAULT, 32'h8, "refused step in SYS_FAULT while busy", 32'h8);
  clear_sys_faults();
  wr_expect(R_OP_AMOUNT_LO, 32'd5, 1'b0, "positive step amount low");
  wr_expect(R_OP_AMOUNT_HI, 32'd0, 1'b0, "positive step amount high");
  wr_expect(R_OP_CTRL, 32'h1, 1'b1, "valid step while the slew runs");
  rd_expect(R_OP_STATUS, 32'h27, "busy refusal changes nothing");
  rd_expect(R_SYS_FAULT, 32'h0, "busy refusal sets no fault", 32'h8);
  @(negedge clk_sys);
  slew_done = 1'b1;
  @(negedge clk_sys);
  slew_done = 1'b0;
  rd_expect(R_OP_STATUS, 32'h26, "slew done, refused kept");
  wr_expect(R_OP_AMOUNT_LO, 32'h8000_0000, 1'b0, "slew amount 2^31");
  wr_expect(R_OP_AMOUNT_HI, 32'h0, 1'b0, "slew amount high");
  wr_expect(R_OP_CTRL, 32'h2, 1'b0, "slew at the positive limit");
  wait_sys(200);
  @(negedge clk_sys);
  slew_done = 1'b1;
  @(negedge clk_sys);
  slew_done = 1'b0;

  // Dropped by a ref-only reset
  wr_expect(R_OP_AMOUNT_LO, 32'd7, 1'b0, "step amount");
  seen = op_requests_seen;
  wr_expect(R_OP_CTRL, 32'h1, 1'b0, "step just before a ref reset");
  rst_ref_pin_n = 1'b0;
  wait (tick_if.ref_in_reset);
  wait_sys(5);
  rd_expect(R_OP_STATUS, 32'h18, "step aborted by the ref reset");
  wr_expect(R_OP_CTRL, 32'h1, 1'b1, "step during the ref reset");
  rd_expect(R_OP_STATUS, 32'h1A, "step refused during the ref reset");
  rst_ref_pin_n = 1'b1;
  wait_slots(1);
  rd_expect(R_OP_STATUS, 32'h1A, "aborted step never applied");
  check(op_requests_seen == seen || op_requests_seen == seen + 1,
        "at most the one request crossed");

  // Manual switch pulses
  fork
    wr_expect(R_CTRL, 32'h2, 1'b0, "switch to secondary");
    begin
      @(posedge manual_to_secondary);
      check(1'b1, "manual_to_secondary pulse");
    end
  join
  fork
    wr_expect(R_CTRL, 32'h4, 1'b0, "switch to primary");
    begin
      @(posedge manual_to_primary);
      check(1'b1, "manual_to_primary pulse");
    end
  join
  wr_expect(R_CTRL, 32'h6, 1'b1, "both switch bits");
  rd_expect(R_OP_STATUS, 32'h1A, "status unchanged by CTRL");
  if (EN_FRESH) begin
    fork
      wr_expect(R_HEARTBEAT, 32'h81, 1'b0, "heartbeat");
      begin
        @(heartbeat);
        check(heartbeat == 8'h81, "heartbeat pulse bits");
      end
    join
  end
  clear_sys_faults();
endtask

task automatic test_resets();
  cfg_t set_a;
  logic [31:0] data;
  bit err;
  bit quiet;
  apb_result_t r;

  set_a = test_set(10);
  commit_and_wait(set_a, "commit saved the resets");

  // Raise sys_irq and SYS_FAULT, so the reset has something to clear
  unlock();
  wr_expect(R_SYS_IRQ_EN, 32'h3, 1'b0, "enable the access interrupt");
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
  wr_expect(R_SYS_IRQ_EN, 32'h0, 1'b1, "locked write raises the access fault");
  wait_sys(3);
  check(sys_irq, "sys_irq high before the reset");

  // sys reset in mid-traffic: outputs idle throughout
  fork
    begin
      for (int i = 0; i < 40; i++) begin
        agent.transfer(1'b0, R_ID, '0, 4'h0, PRIV, r);
        if (!rst_sys_n) break;
      end
    end
    begin
      wait_sys($urandom_range(30, 80));
      rst_sys_pin_n = 1'b0;
    end
  join_any
  wait (!rst_sys_n);
  disable fork;
  agent.reset_pins();
  quiet = 1'b1;
  @(posedge clk_sys);
  repeat (20) begin
    @(negedge clk_sys);
    port.psel = 1'b1;
    port.penable = ~port.penable;
    #1ps;
    quiet &= (port.pready === 1'b0) && (port.pslverr === 1'b0);
  end
  check(quiet, "PREADY and PSLVERR low while clk_sys is in reset");
  check(
      port.prdata === 32'h0 && sys_irq === 1'b0 && fault_access === 1'b0 &&
        fault_reg_integrity_sys === 1'b0 && lost_ref_clear === 1'b0 &&
        manual_to_secondary === 1'b0 && manual_to_primary === 1'b0 && heartbeat === '0,
      "every register unit output at its reset value while clk_sys is in reset");
  check(
      xfer.commit_tgl === 1'b0 && xfer.op_tgl === 1'b0 && xfer.reg_req_tgl === 1'b0 &&
        cfg_sys.load === 1'b0 && same_words(
      cfg_sys.active, cfg_words(cfg_reset())),
      "crossing outputs at their reset values while clk_sys is in reset");

  // setup phase in the last reset cycle, access phase in the first cycle after it
  @(negedge clk_sys);
  port.psel = 1'b0;
  port.penable = 1'b0;
  rst_sys_pin_n = 1'b1;
  while (1) begin
    @(negedge clk_sys);
    if (u_sys_reset.stage_q == 2'b01) break;
  end
  port.psel = 1'b1;
  port.penable = 1'b0;
  port.pwrite = 1'b0;
  port.paddr = R_ID;
  @(negedge clk_sys);
  check(rst_sys_n, "access phase in the first cycle after reset");
  port.penable = 1'b1;
  #1ps;
  while (port.pready !== 1'b1) begin
    @(negedge clk_sys);
    #1ps;
  end
  check(port.prdata == ID_VALUE && !port.pslverr, "access straddling the reset release");
  @(negedge clk_sys);
  port.psel = 1'b0;
  port.penable = 1'b0;

  // setup phase in the first cycle after the reset
  rst_sys_pin_n = 1'b0;
  wait (!rst_sys_n);
  wait_sys(3);
  rst_sys_pin_n <= 1'b1;
  @(posedge rst_sys_n);
  agent.transfer(1'b0, R_COMMIT_TIMEOUT, '0, 4'h0, PRIV, r);
  check(!r.err && r.rdata == 32'd1024 && r.waits == 0, "first access after sys reset");
  rd_expect(R_LOCK, 32'h0, "locked after sys reset");
  model_shadow = cfg_words(cfg_reset());
  model_active = model_shadow;
  model_lkg = model_shadow;
  check_set_reads(model_shadow, 12'h000, "shadow reset by the sys reset");
  check_set_reads(model_active, ACTIVE_OFS, "active reset by the sys reset");
  wait_slots(2);
  check(same_words(cfg_ref_if.active, model_active), "ref copy reloaded after the sys reset");

  // ref reset in the middle of a ref window access
  unlock();
  wr_expect(R_REF_SCRATCH, 32'hCAFE_0001, 1'b0, "scratch saved the ref reset");
  set_a = test_set(11);
  commit_and_wait(set_a, "commit saved the ref reset");
  fork
    agent.transfer(1'b0, R_REF_SCRATCH, '0, 4'h0, PRIV, r);
    begin
      wait (dut.u_ref_access.busy);
      rst_ref_pin_n = 1'b0;
    end
  join
  check(r.err, "ref window access cut by the ref reset gets PSLVERR");
  rd_expect(R_ID, ID_VALUE, "sys registers answer during the ref reset");
  rst_ref_pin_n = 1'b1;
  @(negedge tick_if.ref_in_reset);
  agent.transfer(1'b0, R_REF_SCRATCH, '0, 4'h0, PRIV, r);
  check(!r.err && r.rdata == 32'h0, "first ref access after the ref reset");
  agent.transfer(1'b0, R_STATUS, '0, 4'h0, PRIV, r);
  check(!r.err && r.waits == 0 && r.rdata[6] == 1'b0, "STATUS after the ref reset");
  wait_slots(2);
  check(same_words(cfg_ref_if.active, model_active),
        "ref copy reloaded from active after its reset");
  unlock();
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
endtask

task automatic test_traffic();
  int unsigned ops;
  logic [31:0] data;
  logic [31:0] value;
  logic [31:0] lanes;
  logic [3:0] strb;
  bit err;
  int unsigned index;

  unlock();
  for (ops = 0; ops < 3000; ops++) begin
    agent.idle_max = (ops / 500) % 2 == 0 ? 0 : 3;
    agent.keep_selected = (ops / 250) % 2 == 0;
    index = $urandom_range(CFG_WORDS - 1);
    case ($urandom_range(
        5
    ))
      0, 1: begin
        if (cfg_word_mask(index) != '0) begin
          value = $urandom();
          strb  = 4'($urandom());
          wr(word_addr(index), value, err, strb);
          for (int b = 0; b < 4; b++) lanes[8*b+:8] = {8{strb[b]}};
          model_shadow[index] = ((model_shadow[index] & ~lanes) | (value & lanes)) &
              stored_mask(index);
          check(!err, "random shadow write");
        end
      end
      2, 3: begin
        rd(word_addr(index), data, err);
        check(err == (cfg_word_mask(index) == '0) && (err || data == model_shadow[index]),
              $sformatf("random shadow read word %0d", index));
      end
      4: begin
        rd(word_addr(index) + ACTIVE_OFS, data, err);
        check(err == (cfg_word_mask(index) == '0) && (err || data == model_active[index]),
              $sformatf("random active read word %0d", index));
      end
      default: begin
        if (index % 2 == 0) begin
          rd_expect(R_REF_SCRATCH, 32'h0, "random ref read");
        end else begin
          rd_expect(R_TIME_MID, out_time[63:32], "random time read");
        end
      end
    endcase
  end
  agent.keep_selected = 1'b0;
  agent.idle_max = 0;
  agent.idle(1);
  check_set_reads(model_shadow, 12'h000, "shadow after random traffic");
endtask

// First accesses after a ref-only reset with the reset configuration
task automatic test_ref_reset();
  localparam logic [31:0] SCRATCH_VALUE = 32'h1357_9BDF;
  apb_result_t r;
  bit saw_lost;
  int aborted;
  int answered;

  unlock();
  wr_expect(R_REF_SCRATCH, 32'h0000_ABCD, 1'b0, "scratch before the ref reset");
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
  for (int round = 0; round < 4; round++) begin
    rst_ref_pin_n = 1'b0;
    wait (tick_if.ref_in_reset);
    wait_sys($urandom_range(10, 200));
    rst_ref_pin_n <= 1'b1;
    @(negedge tick_if.ref_in_reset);
    saw_lost = 1'b0;
    fork
      agent.transfer(1'b0, R_REF_SCRATCH, '0, 4'h0, PRIV, r);
      repeat (200) begin
        @(posedge clk_sys);
        saw_lost |= lost_ref;
      end
    join
    check(!r.err && r.rdata == 32'h0, $sformatf("first ref access after ref reset %0d", round));
    check(!saw_lost, $sformatf("no lost clk_ref declared after ref reset %0d", round));
    agent.transfer(1'b0, R_ID, '0, 4'h0, PRIV, r);
    check(!r.err && r.rdata == ID_VALUE && r.waits == 0, "sys register after the ref reset");
    clear_sys_faults();
  end

  // A read cut by a ref reset after 0 to 36 cycles of its access phase. Whichever way it
  // ends, nothing of it may come back: errors read zero, and after the reset the scratch
  // register reads its reset value.
  aborted  = 0;
  answered = 0;
  for (int delay = 0; delay <= 36; delay += 3) begin
    unlock();
    wr_expect(R_REF_SCRATCH, SCRATCH_VALUE, 1'b0, "scratch before the cut read");
    rd_expect(R_REF_SCRATCH, SCRATCH_VALUE, "scratch before the cut read");
    fork
      agent.transfer(1'b0, R_REF_SCRATCH, '0, 4'h0, PRIV, r);
      begin
        wait (port.psel && port.penable);
        repeat (delay + 1) @(posedge clk_sys);
        rst_ref_pin_n <= 1'b0;
      end
    join
    if (r.err) begin
      aborted++;
      check(r.rdata == 32'h0 && r.waits <= delay + 6, $sformatf(
            "read cut by the ref reset after %0d cycles: 0x%08h after %0d waits",
            delay,
            r.rdata,
            r.waits
            ));
    end else begin
      answered++;
      check(r.rdata == SCRATCH_VALUE, $sformatf(
            "read answered before the ref reset after %0d cycles: 0x%08h", delay, r.rdata));
    end
    wait (tick_if.ref_in_reset);
    agent.transfer(1'b0, R_REF_SCRATCH, '0, 4'h0, PRIV, r);
    check(r.err && r.waits == 0 && r.rdata == 32'h0, $sformatf(
          "read in the ref reset: 0x%08h err=%0d waits=%0d", r.rdata, r.err, r.waits));
    repeat (6) @(posedge clk_ref);
    @(negedge clk_ref);
    rst_ref_pin_n = 1'b1;
    repeat (30) @(posedge clk_ref);
    rd_expect(R_REF_SCRATCH, 32'h0, $sformatf("first read after the cut at %0d cycles", delay));
    rd_expect(R_REF_SCRATCH, 32'h0, $sformatf("second read after the cut at %0d cycles", delay));
    clear_sys_faults();
  end
  $display("reads cut by a ref reset: %0d ended with PSLVERR, %0d answered first", aborted,
           answered);
  check(aborted > 0 && answered > 0, $sformatf(
        "cut reads cover both outcomes: %0d ended by the reset, %0d answered", aborted, answered));
endtask

// Grace periods that end clean, with the LKG update on the exact boundary
task automatic test_grace();
  cfg_t set_a;
  cfg_t set_b;
  int unsigned updates;
  int unsigned rollbacks;
  longint unsigned load_tick;

  // The reset GRACE of 64 slots
  set_a = test_set(14);
  set_a.grace_slots = cfg_reset().grace_slots;
  updates = sys_lkg_updates;
  rollbacks = sys_lkg_loads;
  clear_sys_faults();
  commit_and_wait(set_a, "commit with the reset grace");
  load_tick = cfg_load_tick;
  check(load_tick % SLOT_TICKS == 0, $sformatf("commit loaded at tick %0d", load_tick));
  wait_slots(63);
  check(sys_lkg_updates == updates, "no LKG update inside the grace period");
  check_set_reads(model_lkg, LKG_OFS, "LKG unchanged inside the grace period");
  wait_slots(1);
  check(sys_lkg_updates == updates + 1, "one LKG update when the grace period ends");
  check(lkg_update_tick == load_tick + 64 * SLOT_TICKS, $sformatf(
        "lkg_update at tick %0d, load at tick %0d", lkg_update_tick, load_tick));
  check(sys_lkg_loads == rollbacks, "no rollback in a clean grace period");
  model_lkg = model_active;
  check_set_reads(model_lkg, LKG_OFS, "LKG holds the committed set");
  check_set_reads(model_active, ACTIVE_OFS, "active unchanged by the LKG update");
  check(same_words(cfg_ref_if.active, model_active), "ref copy unchanged by the LKG update");
  expect_commit_code(CS_OK, 1'b0, "commit status after a clean grace");
  rd_expect(R_SYS_FAULT, 32'h0, "no rollback fault after a clean grace", 32'h80);
  wait_slots(3);
  check(sys_lkg_updates == updates + 1, "one update per grace period");

  // A grace period of one slot
  set_b = test_set(15);
  set_b.grace_slots = 16'd1;
  commit_and_wait(set_b, "commit with a grace of one slot");
  load_tick = cfg_load_tick;
  check_set_reads(model_lkg, LKG_OFS, "LKG still holds the previous set");
  wait_slots(1);
  check(sys_lkg_updates == updates + 2, "LKG update one slot after the load");
  check(lkg_update_tick == load_tick + SLOT_TICKS, $sformatf(
        "lkg_update at tick %0d, load at tick %0d", lkg_update_tick, load_tick));
  model_lkg = model_active;
  check_set_reads(model_lkg, LKG_OFS, "LKG holds the one-slot set");
endtask

// A sensitive confirmation high for exactly the clk_ref cycle in which the tick count is `tick`
task automatic confirm_at_tick(input int unsigned id, input longint unsigned tick);
  do begin
    @(posedge clk_ref);
    #1ns;
  end while (k_q != tick);
  fault_confirm[id] = 1'b1;
  @(posedge clk_ref);
  #1ns;
  fault_confirm[id] = 1'b0;
endtask

// Confirmations at the edges of the slots of a grace period of two slots. `offset` places the
// confirmation relative to the boundary `slot` slots after the load. A confirmation before a
// boundary rolls back at it, one at or after it at the next.
task automatic grace_edge_case(input int unsigned salt, input int unsigned slot, input int offset,
                               input bit exp_rollback, input int unsigned exp_level_cycles,
                               input string what);
  cfg_t set;
  longint unsigned load_tick;
  longint unsigned boundary;
  longint unsigned rollback_tick;
  int unsigned rollbacks;
  int unsigned updates;
  int unsigned level_before;

  set = test_set(salt);
  set.grace_slots = 16'd2;
  commit_and_wait(set, what);
  load_tick = cfg_load_tick;
  boundary = load_tick + slot * SLOT_TICKS;
  rollback_tick = offset < 0 ? boundary : boundary + SLOT_TICKS;
  rollbacks = sys_lkg_loads;
  updates = sys_lkg_updates;
  level_before = rollback_level_cycles;
  confirm_at_tick(F_FAST, longint'(boundary) + offset);
  wait_slots(1);
  if (slot < 2) wait_slots(1);
  if (exp_rollback) begin
    check(sys_lkg_loads == rollbacks + 1 && lkg_load_tick == rollback_tick, $sformatf(
          "%s: %0d rollbacks, last at tick %0d, expected one at %0d (load at %0d)",
          what,
          sys_lkg_loads - rollbacks,
          lkg_load_tick,
          rollback_tick,
          load_tick
          ));
    check(sys_lkg_updates == updates, $sformatf("%s: no LKG update", what));
    expect_commit_code(CS_ROLLED_BACK, 1'b0, what);
    model_active = model_lkg;
    check_set_reads(model_active, ACTIVE_OFS, {what, ": active rolled back"});
  end else begin
    check(sys_lkg_loads == rollbacks, $sformatf("%s: %0d rollbacks, expected none", what,
                                                sys_lkg_loads - rollbacks));
    check(sys_lkg_updates == updates + 1 && lkg_update_tick == load_tick + 2 * SLOT_TICKS,
          $sformatf("%s: LKG update at tick %0d, expected at %0d", what, lkg_update_tick,
                    load_tick + 2 * SLOT_TICKS));
    model_lkg = model_active;
    check_set_reads(model_lkg, LKG_OFS, {what, ": LKG holds the committed set"});
  end
  check(rollback_level_cycles - level_before == exp_level_cycles, $sformatf(
        "%s: rollback level high for %0d cycles, expected %0d",
        what,
        rollback_level_cycles - level_before,
        exp_level_cycles
        ));
  check(same_words(cfg_ref_if.active, model_active), {what, ": ref copy matches"});
endtask

task automatic test_grace_edges();
  cfg_t set_a;

  set_a = test_set(20);
  set_a.grace_slots = 16'd1;
  commit_and_wait(set_a, "commit of the first LKG set");
  wait_slots(2);
  model_lkg = model_active;
  check_set_reads(model_lkg, LKG_OFS, "LKG holds the first set");

  // In the last cycle of the first slot, and two cycles before its end
  grace_edge_case(21, 1, -1, 1'b1, 1, "last cycle of the first slot");
  grace_edge_case(22, 1, -2, 1'b1, 1, "second to last cycle of the first slot");

  // In the last cycle of the grace period, and in the first cycle after it
  grace_edge_case(23, 2, -1, 1'b1, 1, "last cycle of the grace period");
  grace_edge_case(24, 2, 0, 1'b0, 0, "first cycle after the grace period");

  // In the first cycle of the second slot
  grace_edge_case(25, 1, 0, 1'b1, SLOT_TICKS - 1, "first cycle of the second slot");
endtask

// Stops clk_sys from a few ticks before slot boundary `boundary` until `after` ticks past it
task automatic stall_sys_over(input longint unsigned boundary, input int unsigned after);
  wait (rst_ref_n && k_q + 8 >= boundary);
  u_osc_sys.stop();
  wait (k_q >= boundary + after);
  u_osc_sys.start();
  wait_sys(30);
endtask

function automatic longint unsigned next_boundary();
  return (k_q / SLOT_TICKS + 1) * SLOT_TICKS;
endfunction

// clk_sys stopped over the ticks that announce a commit, an LKG update and a rollback
task automatic test_missed_load();
  cfg_t set_a;
  cfg_t set_b;
  cfg_t set_c;
  int unsigned loads;
  int unsigned updates;
  int unsigned rollbacks;
  longint unsigned boundary;
  longint unsigned load_tick;

  // A commit whose cfg_load tick is missed
  set_a = test_set(31);
  set_a.grace_slots = 16'd2;
  loads = sys_cfg_loads;
  unlock();
  write_set(set_a);
  wait_slots(1);
  commit_expect(1'b0, "commit before the stall");
  boundary = next_boundary();
  stall_sys_over(boundary, 4);
  check(sys_cfg_loads == loads, "clk_sys did not observe the cfg_load tick");
  check(cfg_load_tick == boundary, $sformatf("clk_ref loaded at tick %0d, boundary %0d",
                                             cfg_load_tick, boundary));
  model_active = model_shadow;
  check(same_words(cfg_ref_if.active, model_active), "clk_ref holds the committed set");
  check(same_words(cfg_sys.active, model_active), "clk_sys holds the committed set after the stall");
  check_set_reads(model_active, ACTIVE_OFS, "active set read after the missed commit");
  expect_commit_code(CS_OK, 1'b0, "missed commit no longer pending");

  // The LKG update at the end of its grace period is missed
  updates = sys_lkg_updates;
  stall_sys_over(boundary + 2 * SLOT_TICKS, 4);
  check(sys_lkg_updates == updates, "clk_sys did not observe the lkg_update tick");
  check(lkg_update_tick == boundary + 2 * SLOT_TICKS, $sformatf(
        "lkg_update at tick %0d, load at tick %0d", lkg_update_tick, boundary));
  model_lkg = model_active;
  check(same_words(cfg_sys.active, model_active), "clk_sys active set after the missed update");
  check_set_reads(model_lkg, LKG_OFS, "LKG set after the missed update");

  // A rollback whose lkg_load tick is missed
  set_b = test_set(32);
  set_b.grace_slots = 16'd4;
  rollbacks = sys_lkg_loads;
  commit_and_wait(set_b, "commit set B");
  wait_sys(500);
  confirm_fault(F_FAST);
  boundary = next_boundary();
  stall_sys_over(boundary, 4);
  check(sys_lkg_loads == rollbacks, "clk_sys did not observe the lkg_load tick");
  model_active = model_lkg;
  check(same_words(cfg_ref_if.active, model_active), "clk_ref rolled back");
  check(same_words(cfg_sys.active, model_active), "clk_sys rolled back after the stall");
  check_set_reads(model_active, ACTIVE_OFS, "active set after the missed rollback");
  expect_commit_code(CS_ROLLED_BACK, 1'b0, "missed rollback reported");
  rd_expect(R_SYS_FAULT, 32'h80, "missed rollback in SYS_FAULT", 32'h80);
  clear_sys_faults();

  // Stopped over a commit load and the end of its one-slot grace period: the update waits for
  // clk_sys to take the commit, and both sets agree in both domains afterwards
  set_c = test_set(33);
  set_c.grace_slots = 16'd1;
  loads = sys_cfg_loads;
  updates = sys_lkg_updates;
  unlock();
  write_set(set_c);
  wait_slots(1);
  commit_expect(1'b0, "commit before the long stall");
  boundary = next_boundary();
  stall_sys_over(boundary, 3 * SLOT_TICKS + 10);
  load_tick = cfg_load_tick;
  check(load_tick == boundary, $sformatf("clk_ref loaded at tick %0d, boundary %0d", load_tick,
                                         boundary));
  model_active = model_shadow;
  check(same_words(cfg_sys.active, model_active), "clk_sys took the commit after the long stall");
  check(lkg_update_tick < load_tick, "no LKG update while clk_sys had not taken the commit");
  wait_slots(2);
  check(sys_lkg_updates == updates + 1, "one LKG update after the long stall");
  check(lkg_update_tick >= load_tick + 4 * SLOT_TICKS, $sformatf(
        "LKG update at tick %0d waited for clk_sys, load at tick %0d", lkg_update_tick, load_tick));
  model_lkg = model_active;
  check_set_reads(model_lkg, LKG_OFS, "LKG set after the deferred update");
  check_set_reads(model_active, ACTIVE_OFS, "active set after the deferred update");
  check(same_words(cfg_ref_if.active, model_active), "clk_ref copy after the deferred update");
  check(sys_cfg_loads == loads, "the long stall hid the cfg_load tick from clk_sys");
endtask

// clk_sys stopped over a commit load and the end of its one-slot grace period, with a sensitive
// confirmation in the slot that the grace period stays open for. That slot counts as within the
// grace period, so it rolls back at the first boundary after clk_sys has taken the commit, and
// the LKG update never comes.
task automatic test_deferred_rollback();
  cfg_t set_a;
  cfg_t set_b;
  int unsigned updates;
  int unsigned rollbacks;
  longint unsigned boundary;
  longint unsigned restart_tick;

  set_a = test_set(34);
  set_a.grace_slots = 16'd1;
  commit_and_wait(set_a, "commit of the LKG set");
  wait_slots(2);
  model_lkg = model_active;
  check_set_reads(model_lkg, LKG_OFS, "LKG holds the first set");

  set_b = test_set(35);
  set_b.grace_slots = 16'd1;
  updates = sys_lkg_updates;
  rollbacks = sys_lkg_loads;
  unlock();
  write_set(set_b);
  wait_slots(1);
  clear_sys_faults();
  unlock();
  commit_expect(1'b0, "commit before the long stall");
  boundary = next_boundary();
  fork
    stall_sys_over(boundary, 3 * SLOT_TICKS + 10);
    confirm_at_tick(F_SLOW, boundary + SLOT_TICKS + 200);
  join
  restart_tick = k_q;
  check(cfg_load_tick == boundary, $sformatf("clk_ref loaded at tick %0d, boundary %0d",
                                             cfg_load_tick, boundary));
  check(sys_lkg_loads == rollbacks, "no rollback while clk_sys had not taken the commit");
  check(fault_rollback, "rollback requested in the extra slot of the grace period");
  wait_slots(2);
  check(sys_lkg_loads == rollbacks + 1 && lkg_load_tick == boundary + 4 * SLOT_TICKS, $sformatf(
        "%0d rollbacks, last at tick %0d, expected one at %0d (restart at %0d)",
        sys_lkg_loads - rollbacks,
        lkg_load_tick,
        boundary + 4 * SLOT_TICKS,
        restart_tick
        ));
  check(sys_lkg_updates == updates, "no LKG update for the rolled back commit");
  check(!fault_rollback, "rollback level falls at the rollback");
  model_active = model_lkg;
  check_set_reads(model_active, ACTIVE_OFS, "active rolled back");
  check_set_reads(model_lkg, LKG_OFS, "LKG still the first set");
  check(same_words(cfg_ref_if.active, model_active), "clk_ref copy rolled back");
  expect_commit_code(CS_ROLLED_BACK, 1'b0, "deferred rollback reported");
  rd_expect(R_SYS_FAULT, 32'h80, "deferred rollback in SYS_FAULT", 32'h80);
endtask

// A ref-window read cut by a clk_ref reset at every cycle of its access. An OKAY answer must
// carry the value clk_ref held before the reset. A second pass keeps clk_sys blind to the reset,
// as a late synchronizer would, so only the answer code can tell: a reset acknowledge must never
// end the read, and clk_ref must not serve the read again after its reset.
task automatic test_refwin_reset();
  localparam logic [31:0] SCRATCH_VALUE = 32'h2468_ACE1;
  apb_result_t r;
  realtime ref_out_of_reset;
  realtime ended;
  int answered;
  int aborted;
  int served_after;

  for (int blind = 0; blind < 2; blind++) begin
    answered = 0;
    aborted = 0;
    served_after = 0;
    unlock();
    wr_expect(R_REF_TIMEOUT, blind ? 32'd400 : 32'd64, 1'b0, "ref timeout");
    for (int delay = 0; delay <= 40; delay++) begin
      unlock();
      wr_expect(R_REF_SCRATCH, SCRATCH_VALUE, 1'b0, "scratch before the cut read");
      rd_expect(R_REF_SCRATCH, SCRATCH_VALUE, "scratch before the cut read");
      ref_out_of_reset = 0.0;
      fork
        begin
          agent.transfer(1'b0, R_REF_SCRATCH, '0, 4'h0, PRIV, r);
          ended = $realtime;
        end
        begin
          wait (port.psel && port.penable);
          repeat (delay + 1) @(posedge clk_sys);
          if (blind) begin
            force u_tick_bridge.ref_in_reset = 1'b0;
            force lost_ref = 1'b0;
            force ref_stalled = 1'b0;
          end
          rst_ref_pin_n = 1'b0;
          repeat (4) @(posedge clk_ref);
          @(negedge clk_ref);
          rst_ref_pin_n = 1'b1;
          wait (rst_ref_n);
          ref_out_of_reset = $realtime;
        end
      join
      release u_tick_bridge.ref_in_reset;
      release lost_ref;
      release ref_stalled;
      if (r.err) begin
        aborted++;
        check(r.rdata == 32'h0, $sformatf("read cut after %0d cycles: error with 0x%08h", delay,
                                          r.rdata));
      end else if (r.rdata == SCRATCH_VALUE) begin
        answered++;
      end else begin
        served_after++;
        check(1'b0, $sformatf(
              "read cut after %0d cycles ended OKAY with 0x%08h, clk_ref out of reset %0s",
              delay, r.rdata, ended > ref_out_of_reset ? "before" : "after"));
      end
      wait_sys(60);
      clear_sys_faults();
      rd_expect(R_REF_SCRATCH, 32'h0, $sformatf("first read after the cut at %0d cycles", delay));
    end
    $display("%s reset: %0d answered before it, %0d ended with PSLVERR, %0d served after it",
             blind ? "blind" : "seen", answered, aborted, served_after);
    check(answered > 0 && aborted > 0, "cut reads cover both outcomes");
  end
  unlock();
  wr_expect(R_REF_TIMEOUT, 32'd64, 1'b0, "ref timeout back to reset");
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
endtask

// Whether the detector holds the thresholds, windows and confirmation of set c
function automatic bit detector_holds(cfg_t c);
  return u_detector.set_q.expect_count == c.det_expect &&
      int'(u_detector.set_q.fast_shift) == int'(c.det_fast_win) - 10 &&
      int'(u_detector.set_q.slow_shift) == int'(c.det_slow_win) - 10 &&
      u_detector.set_q.fast_on == c.det_fast_on && u_detector.set_q.fast_off == c.det_fast_off &&
      u_detector.set_q.slow_on == c.det_slow_on && u_detector.set_q.slow_off == c.det_slow_off &&
      u_detector.set_q.phase_on == c.det_phase_on && u_detector.set_q.phase_off == c.det_phase_off &&
      u_detector.set_q.phase_leak == c.det_phase_leak && u_detector.set_q.fast_n == c.det_fast_n &&
      u_detector.set_q.fast_m == c.det_fast_m && u_detector.set_q.slow_n == c.det_slow_n &&
      u_detector.set_q.slow_m == c.det_slow_m && u_detector.set_q.phase_n == c.det_phase_n &&
      u_detector.set_q.phase_m == c.det_phase_m;
endfunction

// Pairs and evaluations of the clk_ref cycles up to the given tick. A pair is counted in the
// cycle its band is compared, and only when its snapshot arrived after the tick given as from.
task automatic judge_until(input longint unsigned until_tick, input longint unsigned from_tick,
                           input cfg_t c, input string what, output int pairs, output int evals);
  pairs = 0;
  evals = 0;
  while (k_q < until_tick) begin
    @(posedge clk_ref);
    #1ps;
    if (u_xcheck.pair_q && k_q > from_tick + 1) begin
      pairs++;
      check(u_xcheck.set_pair_q.band == c.xc_band, $sformatf(
            "%s: pair at tick %0d judged against band 0x%08h", what, k_q,
            u_xcheck.set_pair_q.band));
    end
    if (u_detector.stage3_q) begin
      evals++;
      check(detector_holds(c), $sformatf("%s: slot evaluated at tick %0d with another set", what,
                                         k_q));
    end
  end
endtask

// A committed set with a 20 us band, its own detector thresholds and windows, and N and M of 1
// judges everything after a ref-only reset. The pairs are 5 us apart, so a pair judged against
// the reset band (500 ns) would be an excursion. After a clk_ref stall the copy takes the set
// that the commit timeout applied when the first snapshot with ref_lost arrives.
task automatic test_ref_reload();
  localparam logic [31:0] WIDE_BAND = 32'd20_000 << 16;
  localparam logic [31:0] NARROW_BAND = 32'd1_000 << 16;
  cfg_t wide;
  cfg_t narrow;
  logic excursion_before;
  int pairs;
  int evals;
  longint unsigned refresh_tick;
  words_t before_stall;
  logic [31:0] data;
  bit err;

  wide = test_set(12);
  wide.xc_band = WIDE_BAND;
  wide.xc_n = 4'd1;
  wide.xc_m = 4'd1;
  check(wide.det_fast_win != cfg_reset().det_fast_win && wide.det_fast_on != cfg_reset().det_fast_on
        && wide.det_slow_n != cfg_reset().det_slow_n, "committed detector set differs from reset");
  pri_time = time_t'(64'd5_000) << FRAC_W;
  commit_and_wait(wide, "wide band");
  wait_slots(1);
  check(!xc_band, "no band fault at 5 us against 20 us");

  for (int round = 0; round < 3; round++) begin
    rst_ref_pin_n = 1'b0;
    wait (tick_if.ref_in_reset);
    wait_sys($urandom_range(10, 400));
    rst_ref_pin_n = 1'b1;
    @(posedge rst_ref_n);
    excursion_before = xc_excursion_tgl;
    check(same_words(cfg_ref_if.active, cfg_words(cfg_reset())), "reset set while in reset");
    @(posedge clk_ref);
    #1ps;
    check(k_q == 1 && same_words(cfg_ref_if.active, model_active), $sformatf(
          "round %0d: copy holds the committed set from tick %0d", round, k_q));
    judge_until(SLOT_TICKS - 1, 0, wide, $sformatf("round %0d", round), pairs, evals);
    check(pairs >= 50 && evals == 1, $sformatf(
          "round %0d: %0d pairs and %0d evaluations judged before the first boundary", round,
          pairs, evals));
    check(xc_excursion_tgl == excursion_before && !xc_band, $sformatf(
          "round %0d: no excursion and no band fault after the reset", round));
    judge_until(SLOT_TICKS + 20, 0, wide, $sformatf("round %0d boundary", round), pairs, evals);
  end

  // Stall with a commit pending: the timeout applies a set with a 1 us band in clk_sys
  narrow = wide;
  narrow.xc_band = NARROW_BAND;
  narrow.det_fast_on = wide.det_fast_on + 16'd7;
  narrow.det_slow_win = 5'd14;
  unlock();
  wr_expect(R_COMMIT_TIMEOUT, 32'd200, 1'b0, "short commit timeout");
  write_set(narrow);
  @(posedge clk_ref);
  while (k_q % SLOT_TICKS != 200) @(posedge clk_ref);
  u_osc_ref.stop();
  wait (lost_ref);
  unlock();
  commit_expect(1'b0, "commit while clk_ref is stalled");
  wait_sys(300);
  before_stall = model_active;
  model_active = model_shadow;
  check(same_words(cfg_sys.active, model_active), "timeout applied the narrow set");
  u_osc_ref.start();
  do begin
    @(posedge clk_ref);
    #1ps;
  end while (!(snap_if.snap_valid && snap_if.snap.ref_lost));
  refresh_tick = k_q;
  check(same_words(cfg_ref_if.active, before_stall),
        "wide set until the first snapshot with ref_lost");
  @(posedge clk_ref);
  #1ps;
  check(same_words(cfg_ref_if.active, model_active) && k_q % SLOT_TICKS > 200, $sformatf(
        "copy holds the applied set at tick %0d, before the next boundary", k_q));
  judge_until((k_q / SLOT_TICKS + 1) * SLOT_TICKS + 20, refresh_tick, narrow, "after the stall",
              pairs, evals);
  check(pairs >= 40 && evals == 1, $sformatf(
        "%0d pairs and %0d evaluations after the stall up to the next boundary", pairs, evals));
  wait_slots(1);
  rd(R_STATUS, data, err);
  check(!data[4] && data[3:0] == CS_OK, $sformatf("commit loaded after the stall, STATUS 0x%03h",
                                                  data));
  check(same_words(cfg_ref_if.active, model_active), "ref copy holds the narrow set");
  clear_sys_faults();
  unlock();
  wr_expect(R_COMMIT_TIMEOUT, 32'd1024, 1'b0, "commit timeout back to reset");
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
  pri_time = '0;
endtask

// SYS_FAULT bit 0 and STATUS bit 7 read one flag. A write of 1 during the stall must leave it
// set in both, and the flag must clear after clk_ref runs again and rise again at the next loss.
task automatic expect_lost_flag(input bit set, input string what);
  rd_expect(R_SYS_FAULT, set ? 32'h1 : 32'h0, $sformatf("%s: SYS_FAULT bit 0", what), 32'h1);
  rd_expect(R_STATUS, set ? 32'h80 : 32'h0, $sformatf("%s: STATUS bit 7", what), 32'h80);
endtask

// The read follows the write of 1 without an idle cycle
task automatic clear_lost_flag(input reg_addr_t read_addr, input logic [31:0] exp,
                               input string what);
  agent.keep_selected = 1'b1;
  wr_expect(R_SYS_FAULT, 32'h1, 1'b0, what);
  agent.keep_selected = 1'b0;
  rd_expect(read_addr, exp, $sformatf("%s, read right behind", what), exp);
endtask

task automatic test_lost_clear();
  wait_slots(1);
  clear_sys_faults();
  expect_lost_flag(1'b0, "before the first stall");

  for (int loss = 0; loss < 2; loss++) begin
    string what;
    what = $sformatf("loss %0d", loss);

    // Declared lost within LOST_REF + 4 clk_sys cycles of the last edge
    @(posedge clk_ref);
    u_osc_ref.stop();
    wait_sys(int'(LOST_REF_LIMIT_RESET) + 4 + 8);
    check(ref_stalled, $sformatf("%s: clk_ref declared lost", what));
    expect_lost_flag(1'b1, $sformatf("%s, declared", what));
    check(sys_irq, $sformatf("%s: sys_irq with the lost flag", what));

    // Writes of 1 while clk_ref is still stalled
    clear_lost_flag(R_SYS_FAULT, 32'h1, $sformatf("%s, clear during the stall", what));
    clear_lost_flag(R_STATUS, 32'h80, $sformatf("%s, second clear during the stall", what));
    wait_sys(100);
    check(ref_stalled, $sformatf("%s: clk_ref still declared lost after the clears", what));
    expect_lost_flag(1'b1, $sformatf("%s, after the clears during the stall", what));
    check(sys_irq, $sformatf("%s: sys_irq kept through the clears", what));

    // clk_ref runs again, the flag stays until it is cleared
    u_osc_ref.start();
    wait_sys(100);
    check(!ref_stalled, $sformatf("%s: declaration ended after the restart", what));
    expect_lost_flag(1'b1, $sformatf("%s, after the restart", what));
    clear_lost_flag(R_STATUS, 32'h0, $sformatf("%s, clear after the restart", what));
    rd_expect(R_SYS_FAULT, 32'h0, $sformatf("%s, SYS_FAULT after the clear", what), 32'h1);
    wait_sys(3);
    check(!sys_irq, $sformatf("%s: sys_irq falls with the clear", what));
    wait_slots(1);
    expect_lost_flag(1'b0, $sformatf("%s, a slot after the clear", what));
  end
endtask

// clk_sys stops during a window access and stays stopped over a whole clk_ref reset of the
// required length, so it never sees the reset. The access must end with the answer clk_ref gave
// before the reset or with PSLVERR, and a write must not take effect after the reset.
task automatic test_refwin_stall();
  localparam logic [31:0] OLD_VALUE = 32'h1357_9BDF;
  localparam logic [31:0] NEW_VALUE = 32'hCAFE_0042;
  apb_result_t r;
  int answered;
  int refused;

  for (int write = 0; write < 2; write++) begin
    answered = 0;
    refused  = 0;
    for (int delay = 0; delay <= 40; delay++) begin
      unlock();
      wr_expect(R_REF_SCRATCH, OLD_VALUE, 1'b0, "scratch before the stall");
      fork
        agent.transfer(write[0], R_REF_SCRATCH, write ? NEW_VALUE : '0, write ? 4'hF : 4'h0, PRIV,
                       r);
        begin
          wait (port.psel && port.penable);
          repeat (delay + 1) @(posedge clk_sys);
          u_osc_sys.stop();
          repeat (2) @(posedge clk_ref);
          rst_ref_pin_n = 1'b0;
          repeat (4) @(posedge clk_ref);
          @(negedge clk_ref);
          rst_ref_pin_n = 1'b1;
          wait (rst_ref_n);
          repeat (10) @(posedge clk_ref);
          u_osc_sys.start();
        end
      join
      if (r.err) begin
        refused++;
        check(r.rdata == 32'h0, $sformatf("%s stalled after %0d cycles: error with 0x%08h",
                                          write ? "write" : "read", delay, r.rdata));
      end else begin
        answered++;
        check(write || r.rdata == OLD_VALUE, $sformatf(
              "read stalled after %0d cycles ended OKAY with 0x%08h, not the value of before the reset",
              delay, r.rdata));
      end
      wait_sys(60);
      clear_sys_faults();
      rd_expect(R_REF_SCRATCH, 32'h0, $sformatf("scratch after a %s stalled after %0d cycles",
                                                write ? "write" : "read", delay));
    end
    $display("%s stalled over a clk_ref reset: %0d answered before it, %0d ended with PSLVERR",
             write ? "write" : "read", answered, refused);
    check(answered > 0 && refused > 0, "stalled accesses cover both outcomes");
  end
  unlock();
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
endtask

// Network window registers, zero without the network input
task automatic net_table(ref reg_addr_t addrs[$], ref logic [31:0] values[$]);
  reg_addr_t net_addrs[9];
  logic [31:0] net_values[9];
  net_addrs = '{12'hAA0, 12'hAA4, 12'hAA8, 12'hAAC, 12'hAB0, 12'hAB4, 12'hAB8, 12'hABC, 12'hAC0};
  net_values = '{
      stat.net_status,
      stat.net_nr_val[0],
      stat.net_nr_val[1],
      stat.net_nr_val[2],
      stat.net_pn_val[0],
      stat.net_pn_val[1],
      stat.net_pn_val[2],
      stat.vote_blames,
      stat.vote_net
  };
  foreach (net_addrs[i]) begin
    addrs.push_back(net_addrs[i]);
    values.push_back(EN_NET ? net_values[i] : 32'h0);
  end
endtask

// Reset words of NET_CTRL, NET_FAST_THR, NET_SLOW_THR, NET_PHASE_THR and NET_PHASE_LEAK
localparam logic [31:0] NET_RESET_WORDS[NET_WORDS] = '{
    32'h0014_0000,
    32'h0067_00CE,
    32'h00A7_0105,
    32'h0164_02C7,
    32'h0000_042B
};

// One bit of a network field in a whole set, for the complement checks
function automatic cfg_t net_flip(int unsigned pick);
  cfg_t c;
  c = '0;
  case (pick)
    0: c.net_phase_on[5] = 1'b1;
    1: c.net_enable = 1'b1;
    default: c.net_latency[9] = 1'b1;
  endcase
  return c;
endfunction

localparam cfg_t ACTIVE_FLIP = net_flip(0);
localparam cfg_t LKG_FLIP = net_flip(1);
localparam cfg_t COPY_FLIP = net_flip(2);

task automatic expect_net_fields(input cfg_t c, input cfg_t exp, input string what);
  check(
      c.net_enable == exp.net_enable && c.net_rearm == exp.net_rearm &&
        c.net_latency == exp.net_latency && c.net_phase_leak == exp.net_phase_leak &&
        c.net_fast_on == exp.net_fast_on && c.net_fast_off == exp.net_fast_off &&
        c.net_slow_on == exp.net_slow_on && c.net_slow_off == exp.net_slow_off &&
        c.net_phase_on == exp.net_phase_on && c.net_phase_off == exp.net_phase_off,
      {what, ": network fields"});
endtask

task automatic test_net();
  reg_addr_t addrs[$];
  logic [31:0] values[$];
  reg_addr_t set_offsets[3] = '{12'h000, ACTIVE_OFS, LKG_OFS};
  logic [31:0] set_words[NET_WORDS];
  logic [31:0] data;
  apb_result_t r;
  bit err;
  cfg_t c;
  cfg_t exp;

  // BUILD bit 19
  rd_expect(R_BUILD, {12'd0, EN_NET, EN_LOCKSTEP, EN_SELFTEST, EN_FRESH, 16'h0100}, "BUILD");
  if (EN_FRESH && EN_SELFTEST && EN_LOCKSTEP && EN_NET) rd_expect(R_BUILD, 32'h000F_0100, "BUILD");
  if (!EN_FRESH && !EN_SELFTEST && !EN_LOCKSTEP && !EN_NET) begin
    rd_expect(R_BUILD, 32'h0000_0100, "BUILD");
  end

  // Reset words in all three sets, and the unmapped gap behind them
  foreach (set_offsets[s]) begin
    for (int j = 0; j < NET_WORDS; j++) begin
      rd_expect(R_NET_CTRL + reg_addr_t'(4 * j) + set_offsets[s], EN_NET ? NET_RESET_WORDS[j] : 0,
                "network word reset value");
    end
    for (int a = 12'h170; a < 12'h180; a += 4) begin
      rd(reg_addr_t'(a) + set_offsets[s], data, err);
      check(err && data == 0, $sformatf("0x%03h is unmapped", a + set_offsets[s]));
    end
  end

  // Shadow writes are protected, merge their bytes and leave active and LKG alone
  clear_sys_faults();
  wr_expect(R_NET_FAST_THR, 32'h0000_0001, 1'b1, "locked network word write");
  rd_expect(R_SYS_FAULT, 32'h2, "access fault from a locked shadow write", 32'h2);
  rd_expect(R_NET_FAST_THR, EN_NET ? NET_RESET_WORDS[1] : 0, "locked write changed nothing");
  clear_sys_faults();
  unlock();
  for (int j = 0; j < NET_WORDS; j++) begin
    logic [31:0] value;
    value = $urandom();
    wr_expect(R_NET_CTRL + reg_addr_t'(4 * j), value, 1'b0, "network word write");
    rd_expect(R_NET_CTRL + reg_addr_t'(4 * j), value & stored_mask(NET_WORD0 + j),
              "network word read back");
    wr_expect(R_NET_CTRL + reg_addr_t'(4 * j), 32'hFFFF_FFFF, 1'b0, "network word bytes", 4'b0100);
    rd_expect(R_NET_CTRL + reg_addr_t'(4 * j), (value | 32'h00FF_0000) & stored_mask(NET_WORD0 + j),
              "network word byte merge");
  end
  for (int j = 0; j < NET_WORDS; j++) begin
    rd_expect(R_NET_CTRL + reg_addr_t'(4 * j) + ACTIVE_OFS, EN_NET ? NET_RESET_WORDS[j] : 0,
              "active network word unchanged by shadow writes");
    rd_expect(R_NET_CTRL + reg_addr_t'(4 * j) + LKG_OFS, EN_NET ? NET_RESET_WORDS[j] : 0,
              "LKG network word unchanged by shadow writes");
    wr_expect(R_NET_CTRL + reg_addr_t'(4 * j), model_shadow[NET_WORD0+j], 1'b0, "restore");
  end
  rd_expect(R_SYS_FAULT, 32'h0, "no fault from the shadow writes", 32'hFE);

  // Off-thresholds not below their on-thresholds are refused, ahead of the N-of-M rule
  if (EN_NET) begin
    for (int j = 1; j <= 3; j++) begin
      logic [15:0] on;
      on = 16'($urandom_range(1, 16'hFFFE));
      expect_bad_commit(NET_WORD0 + j, {on, on}, CS_BAD_THRESH, "network off equal to on");
      expect_bad_commit(NET_WORD0 + j, {on + 16'd1, on}, CS_BAD_THRESH, "network off above on");
      expect_bad_commit(NET_WORD0 + j, 32'h0, CS_BAD_THRESH, "network on and off zero");
      expect_bad_commit(NET_WORD0 + j, 32'hFFFF_FFFF, CS_BAD_THRESH, "network on and off all ones");
    end
    unlock();
    wr_expect(word_addr(11), model_shadow[11] & ~32'hF, 1'b0, "fast N zero");
    expect_bad_commit(NET_WORD0 + 2, 32'h0010_0010, CS_BAD_THRESH,
                      "network threshold ahead of N-of-M");
    unlock();
    wr_expect(word_addr(11), model_shadow[11], 1'b0, "restore fast N");
  end else begin
    // Without the network input the words are not stored and never refuse a commit
    c = cfg_reset();
    c.net_fast_on = 16'd10;
    c.net_fast_off = 16'd10;
    c.net_slow_on = 16'd0;
    c.net_slow_off = 16'd0;
    c.net_phase_on = 16'd1;
    c.net_phase_off = 16'd2;
    c.net_enable = 1'b1;
    commit_and_wait(c, "commit with unstored network thresholds");
  end

  // Complement checks of the network words
  if (EN_NET) begin
    check(!fault_reg_integrity_sys && !fault_reg_integrity_ref,
          "no integrity fault before the flips");
    g_net_words.flip_shadow_words();
    clear_sys_faults();

    force dut.u_sets.u_active.cpl_q = ~(dut.u_sets.u_active.value_q ^ ACTIVE_FLIP);
    wait_sys(4);
    check(fault_reg_integrity_sys, "flipped net_phase_on bit of the active pair");
    @(negedge clk_sys);
    release dut.u_sets.u_active.cpl_q;
    force dut.u_sets.u_lkg.cpl_q = ~(dut.u_sets.u_lkg.value_q ^ LKG_FLIP);
    wait_sys(4);
    check(fault_reg_integrity_sys, "flipped net_enable bit of the LKG pair");
    @(negedge clk_sys);
    release dut.u_sets.u_lkg.cpl_q;
    force dut_ref.u_copy.cpl_q = ~(dut_ref.u_copy.value_q ^ COPY_FLIP);
    repeat (4) @(posedge clk_ref);
    check(fault_reg_integrity_ref, "flipped net_latency bit of the ref copy pair");
    @(negedge clk_ref);
    release dut_ref.u_copy.cpl_q;
  end

  // A valid set with every network field changed is loaded whole, at the limits of the rule
  c = test_set(5);
  c.grace_slots = 16'd1;
  c.net_enable = 1'b1;
  c.net_rearm = 1'b1;
  c.net_latency = 16'd1234;
  c.net_fast_on = 16'd500;
  c.net_fast_off = 16'd499;
  c.net_slow_on = 16'd1;
  c.net_slow_off = 16'd0;
  c.net_phase_on = 16'hFFFF;
  c.net_phase_off = 16'hFFFE;
  c.net_phase_leak = 16'h1234;
  set_words = '{32'h04D2_0003, 32'h01F3_01F4, 32'h0000_0001, 32'hFFFE_FFFF, 32'h0000_1234};
  commit_and_wait(c, "commit of new network fields");
  exp = EN_NET ? c : '0;
  for (int j = 0; j < NET_WORDS; j++) begin
    rd_expect(R_NET_CTRL + reg_addr_t'(4 * j) + ACTIVE_OFS, EN_NET ? set_words[j] : 0,
              "active network word after the commit");
    rd_expect(R_NET_CTRL + reg_addr_t'(4 * j) + LKG_OFS, EN_NET ? NET_RESET_WORDS[j] : 0,
              "LKG network word inside the grace period");
  end
  check_set_reads(model_active, ACTIVE_OFS, "active set after the commit");
  expect_net_fields(cfg_sys.active, exp, "sys active set");
  expect_net_fields(cfg_ref_if.active, exp, "ref copy");
  check(same_words(cfg_ref_if.active, model_active), "ref copy holds the whole set");
  wait_slots(2);
  check(sys_lkg_updates >= 1, "LKG update after the grace period");
  model_lkg = model_active;
  for (int j = 0; j < NET_WORDS; j++) begin
    rd_expect(R_NET_CTRL + reg_addr_t'(4 * j) + LKG_OFS, EN_NET ? set_words[j] : 0,
              "LKG network word after the grace period");
  end
  check_set_reads(model_lkg, LKG_OFS, "LKG set after the grace period");
  wait_sys(4);
  check(!fault_reg_integrity_sys && !fault_reg_integrity_ref,
        "integrity levels clear once the commit and LKG update rewrote the pairs");

  // Window registers: values of the status interface, writes answered with an error by clk_ref
  addrs  = {};
  values = {};
  net_table(addrs, values);
  clear_sys_faults();
  unlock();
  foreach (addrs[i]) begin
    agent.transfer(1'b0, addrs[i], '0, 4'h0, PRIV, r);
    check(!r.err && r.rdata == values[i] && r.waits > 4, $sformatf(
          "window 0x%03h = 0x%08h err=%0d waits=%0d, expected 0x%08h",
          addrs[i],
          r.rdata,
          r.err,
          r.waits,
          values[i]
          ));
    agent.transfer(1'b1, addrs[i], $urandom(), 4'hF, PRIV, r);
    check(r.err && r.waits > 4, $sformatf(
          "write to window 0x%03h answered with an error by clk_ref", addrs[i]));
  end
  rd_expect(R_SYS_FAULT, 32'h0, "window writes raise no access fault", 32'h42);
  wr_expect(R_LOCK, 32'h0, 1'b0, "relock");
  wr_expect(R_NET_STATUS, 32'h1, 1'b1, "locked window write");
  rd_expect(R_SYS_FAULT, 32'h0, "locked read-only window write is no access violation", 32'h2);
endtask

// clk_sys reset alone, with the pin low for `cycles` clk_ref cycles from tick position `position`
// of a slot. Pending: 0 nothing, 1 a grace period that ends at the next boundary, 2 a commit,
// 3 a rollback request.
task automatic sys_reset_case(input int unsigned position, input int unsigned cycles,
                              input int unsigned pending, input int unsigned salt,
                              input string what);
  cfg_t set_first;
  cfg_t set_a;
  words_t reset_words;
  int unsigned cfg_loads;
  int unsigned lkg_loads;
  int unsigned lkg_updates;
  int unsigned announced;
  int unsigned reloads;
  int unsigned stale_cycles;
  int unsigned first_stale;
  int unsigned seen_cycles;
  longint unsigned end_tick;
  logic [31:0] data;
  bit err;

  // A committed set that differs from the reset set. Before a grace end or rollback, a first
  // commit leaves an even load generation, which the clk_sys reset does not hold back.
  set_a = test_set(salt);
  set_a.err_period = 16'd40;
  set_a.grace_slots = pending == 3 ? 16'd4 : 16'd1;
  clear_sys_faults();
  if (pending == 1 || pending == 3) begin
    set_first = test_set(salt + 1);
    set_first.grace_slots = 16'd4;
    commit_and_wait(set_first, {what, ": first commit"});
  end
  commit_and_wait(set_a, what);
  check(same_words(cfg_ref_if.active, model_active), {what, ": ref copy holds the committed set"});
  if (pending == 0 || pending == 2) begin
    wait_slots(1);
    model_lkg = model_active;
    check_set_reads(model_lkg, LKG_OFS, {what, ": LKG updated"});
  end
  if (pending == 2) begin
    unlock();
    write_set(test_set(salt + 1));
    commit_expect(1'b0, {what, ": commit left pending"});
    expect_commit_code(CS_PENDING, 1'b1, {what, ": commit pending before the reset"});
  end
  if (pending == 3) begin
    wait_sys(500);
    confirm_fault(F_FAST);
  end

  cfg_loads = sys_cfg_loads;
  lkg_loads = sys_lkg_loads;
  lkg_updates = sys_lkg_updates;
  announced = 0;
  reloads = 0;
  seen_cycles = 0;
  do begin
    @(posedge clk_ref);
    #1ns;
  end while (k_q % SLOT_TICKS != position);
  rst_sys_pin_n = 1'b0;

  // Pin low for the given cycles. From the third clk_ref edge after the pin falls to two
  // boundaries after clk_ref stops seeing the reset, the copy must hold the reset set.
  reset_words = cfg_words(cfg_reset());
  for (int unsigned i = 0; i < CFG_WORDS; i++) reset_words[i] &= stored_mask(i);
  stale_cycles = 0;
  first_stale = 0;
  end_tick = '1;
  fork
    begin
      repeat (cycles) @(posedge clk_ref);
      #1ns;
      rst_sys_pin_n = 1'b1;
    end
    for (int unsigned edges = 1; k_q < end_tick; edges++) begin
      @(posedge clk_ref);
      #1ps;
      if (snap_if.sys_in_reset) begin
        seen_cycles++;
        if (cfg_load_next || lkg_load_next || lkg_update_next) announced++;
      end else if (seen_cycles != 0 && end_tick == '1) begin
        end_tick = (k_q / SLOT_TICKS + 2) * SLOT_TICKS + 20;
      end
      if (ref_set_reload) reloads++;
      if (edges >= 3 && !same_words(cfg_ref_if.active, reset_words)) begin
        if (stale_cycles == 0) first_stale = edges;
        stale_cycles++;
      end
    end
  join

  check(seen_cycles >= 2, $sformatf("%s: clk_ref saw the reset for %0d cycles", what,
                                    seen_cycles));
  check(stale_cycles == 0, $sformatf(
        "%s: ref copy off the reset set in %0d cycles, from edge %0d after the pin fell", what,
        stale_cycles, first_stale));
  check(announced == 0, $sformatf("%s: %0d loads announced while clk_ref saw the reset", what,
                                  announced));
  check(reloads == 0, $sformatf("%s: %0d clk_ref reload pulses for a clk_sys reset", what,
                                reloads));
  wait_sys(20);
  check(sys_cfg_loads == cfg_loads && sys_lkg_loads == lkg_loads &&
        sys_lkg_updates == lkg_updates, $sformatf(
        "%s: clk_sys took %0d commits, %0d rollbacks and %0d LKG updates after the reset", what,
        sys_cfg_loads - cfg_loads, sys_lkg_loads - lkg_loads, sys_lkg_updates - lkg_updates));
  model_shadow = reset_words;
  model_active = reset_words;
  model_lkg = reset_words;
  check_set_reads(model_active, ACTIVE_OFS, {what, ": active reset"});
  check_set_reads(model_lkg, LKG_OFS, {what, ": LKG reset"});
  rd(R_STATUS, data, err);
  check(!err && data[4] == 1'b0 && data[3:0] != CS_ROLLED_BACK, $sformatf(
        "%s: STATUS 0x%03h after the reset", what, data));
  rd_expect(R_SYS_FAULT, 32'h0, {what, ": no rollback in SYS_FAULT"}, 32'h80);
endtask

// The copy takes the reset set while clk_ref sees a clk_sys reset, not at the next boundary, also
// where the reset meets a boundary with a load due
task automatic test_sys_reset_reload();
  sys_reset_case(100, 10, 0, 40, "10 cycles at position 100");
  sys_reset_case(100, 3, 0, 41, "3 cycles at position 100");
  sys_reset_case($urandom_range(50, 900), $urandom_range(54, 95), 0, 42, "long reset");
  sys_reset_case(SLOT_TICKS - 3, 10, 1, 43, "seen at the boundary that ends the grace period");
  sys_reset_case(SLOT_TICKS - 3, 10, 2, 44, "seen at the boundary of a pending commit");
  sys_reset_case(SLOT_TICKS - 2, 10, 2, 46, "seen after the boundary of a pending commit");
  sys_reset_case(SLOT_TICKS - 3, 10, 3, 48, "seen at the boundary of a rollback");
endtask

// ---------------------------------------------------------------------------------------------
// Operations whose apply tick clk_sys skips, and stale acknowledges after the resets. The
// register unit completes an operation at the first tick it observes from its apply tick A on,
// whose bundle carries the operation's op_ack (doc/interface.rst, Timebase operations).

// Amount and kind, with the lock opened first
task automatic op_write(input op_kind_e kind, input longint amount, input bit exp_err = 1'b0);
  unlock();
  wr_expect(R_OP_AMOUNT_LO, amount[31:0], 1'b0, "operation amount low");
  wr_expect(R_OP_AMOUNT_HI, amount[63:32], 1'b0, "operation amount high");
  wr_expect(R_OP_CTRL, 32'(kind), exp_err, "operation request");
endtask

// Waits for the completion of a step, with a bound in clk_ref ticks
task automatic op_wait_idle(input string what);
  logic [31:0] data;
  bit err;
  int unsigned guard;
  guard = 0;
  do begin
    wait_sys(20);
    rd(R_OP_STATUS, data, err);
    guard++;
  end while (data[0] && guard < 400);
  check(!data[0], $sformatf("%s: operation done, OP_STATUS 0x%02h", what, data));
endtask

// One operation with clk_sys stopped from between the edges of A - 1 and A until after the
// edge of A + gap - 1. gap 1 only delays the observation of A, gap 2 and more skip it.
task automatic op_over_gap(input op_kind_e kind, input longint amount, input int unsigned gap,
                           input string what);
  int unsigned seen;
  int unsigned applies;
  int unsigned answered;
  longint unsigned apply_tick;
  tick_num_t first_after;
  bit first_taken;
  seen = op_requests_seen;
  applies = sys_applies;
  op_write(kind, amount);
  rd_expect(R_OP_STATUS, 32'h01 | (32'(kind) << 4), {what, ": busy after the request"});
  // the stub arms in the cycle after the edge of A - 1
  wait (op_armed_q);
  apply_tick = op_apply_at_q;
  u_osc_sys.stop();
  wait (k_q >= apply_tick + gap - 1);
  @(negedge clk_ref);
  u_osc_sys.start();
  // the first tick observed from A on
  first_taken = 1'b0;
  while (!first_taken) begin
    @(posedge clk_sys);
    if (tick_if.tick && tick_num_t'(tick_if.tick_num - tick_num_t'(apply_tick)) < 8'd128) begin
      first_after = tick_if.tick_num;
      first_taken = 1'b1;
    end
  end
  wait_sys(4);
  check(op_requests_seen == seen + 1, {what, ": clk_ref saw one request"});
  check(sys_applies == applies + 1, $sformatf("%s: %0d completions, expected 1", what,
                                              sys_applies - applies));
  check(sys_apply_tick_num == first_after, $sformatf(
        "%s: completed at tick %0d, expected the first observed tick %0d from A = %0d on", what,
        sys_apply_tick_num, first_after, tick_num_t'(apply_tick)));
  if (gap >= 2)
    check(first_after != tick_num_t'(apply_tick), {what, ": the gap skipped A"});
  if (kind == OP_SLEW) begin
    rd_expect(R_OP_STATUS, 32'h25, {what, ": slew applied and busy"});
    wait_sys(30);
    rd_expect(R_OP_STATUS, 32'h25, {what, ": busy until the primary is done"});
    @(negedge clk_sys);
    slew_done = 1'b1;
    @(negedge clk_sys);
    slew_done = 1'b0;
    rd_expect(R_OP_STATUS, 32'h24, {what, ": slew done"});
  end else begin
    rd_expect(R_OP_STATUS, 32'h14, {what, ": step applied, not busy"});
  end
  // the next operation is accepted and completes as usual
  wait_sys(20);
  seen = op_requests_seen;
  op_write(OP_STEP, 1);
  op_wait_idle({what, ": next step"});
  rd_expect(R_OP_STATUS, 32'h14, {what, ": next step applied"});
  check(op_requests_seen == seen + 1, {what, ": next request crossed"});
endtask

task automatic test_op_skip();
  wait_sys(100);
  op_over_gap(OP_STEP, 1000, 2, "step over a two-edge gap");
  op_over_gap(OP_STEP, 0, 3, "zero step over a three-edge gap");
  op_over_gap(OP_STEP, 64'h0000_0123_4567_89AB, 12, "step over a long gap");
  op_over_gap(OP_SLEW, -64'sd2147483648, 2, "slew over a two-edge gap");
  op_over_gap(OP_SLEW, 5, 7, "slew over a long gap");
  // a gap that only delays the observation of A completes at A
  op_over_gap(OP_STEP, 77, 1, "step with A observed late");
  op_over_gap(OP_SLEW, 9, 1, "slew with A observed late");
  check(op_ack_q == xfer.op_tgl, "op_ack follows the toggle");
endtask

// Brings the toggle to 1, so the next reset moves it and older bundles show op_ack 1
task automatic op_toggle_up(input string what);
  if (!xfer.op_tgl) begin
    op_write(OP_STEP, 3);
    op_wait_idle(what);
  end
  wait_sys(40);
  check(xfer.op_tgl && tick_if.bundle.op_ack, {what, ": toggle and op_ack at 1"});
endtask

// After a reset, a step written at once must complete only at its own apply tick
task automatic op_after_reset(input string what);
  int unsigned applies;
  applies = sys_applies;
  op_write(OP_STEP, 11);
  op_wait_idle(what);
  rd_expect(R_OP_STATUS, 32'h14, {what, ": step applied"});
  check(sys_applies == applies + 1, $sformatf("%s: %0d completions", what, sys_applies - applies));
  check(sys_apply_tick_num == tick_num_t'(ref_apply_tick), $sformatf(
        "%s: completed at tick %0d, its apply tick is %0d", what, sys_apply_tick_num,
        tick_num_t'(ref_apply_tick)));
  check(op_last_seen.kind == OP_STEP && op_last_seen.amount == 11, {what, ": held operation"});
endtask

task automatic test_op_stale();
  wait_sys(100);
  // clk_sys reset of the shortest length, the step written in the first cycles after it
  op_toggle_up("before the short clk_sys reset");
  @(negedge clk_ref);
  rst_sys_pin_n = 1'b0;
  #60ns;
  rst_sys_pin_n = 1'b1;
  wait (rst_sys_n);
  op_after_reset("step right after a short clk_sys reset");

  // clk_sys stands still through its reset, so its toggle drops only when it runs again
  op_toggle_up("before the clk_sys reset without a clock");
  u_osc_sys.stop();
  #10ns;
  rst_sys_pin_n = 1'b0;
  #100ns;
  rst_sys_pin_n = 1'b1;
  #5ns;
  u_osc_sys.start();
  wait (rst_sys_n);
  op_after_reset("step right after a clk_sys reset without a clock");

  // clk_ref stands still over the clk_sys reset and the request: after its restart it shows
  // the old op_ack until it has seen the toggle drop
  op_toggle_up("before the clk_ref stall");
  u_osc_ref.stop();
  #50ns;
  rst_sys_pin_n = 1'b0;
  #100ns;
  rst_sys_pin_n = 1'b1;
  wait (rst_sys_n);
  wait_sys(60);
  fork
    op_after_reset("step written in a clk_ref stall over a clk_sys reset");
    begin
      #500ns;
      u_osc_ref.start();
    end
  join

  // bundles held at the old op_ack for several ticks after the clk_sys reset, as when clk_ref
  // resolves the dropped toggle late
  op_toggle_up("before the late acknowledge");
  op_ack_held = 1'b1;
  op_ack_hold = 1'b1;
  @(negedge clk_ref);
  rst_sys_pin_n = 1'b0;
  #60ns;
  rst_sys_pin_n = 1'b1;
  wait (rst_sys_n);
  fork
    op_after_reset("step while old bundles still show op_ack 1");
    begin
      repeat (12) @(negedge clk_ref);
      op_ack_hold = 1'b0;
    end
  join

  // clk_ref reset: the step written as soon as clk_sys sees it end
  op_toggle_up("before the clk_ref reset");
  unlock();
  wr_expect(R_OP_AMOUNT_LO, 32'd11, 1'b0, "amount before the clk_ref reset");
  wr_expect(R_OP_AMOUNT_HI, 32'd0, 1'b0, "amount high before the clk_ref reset");
  @(negedge clk_ref);
  rst_ref_pin_n = 1'b0;
  wait (tick_if.ref_in_reset);
  #100ns;
  rst_ref_pin_n = 1'b1;
  wait (!tick_if.ref_in_reset);
  begin
    int unsigned applies;
    applies = sys_applies;
    wr_expect(R_OP_CTRL, 32'h1, 1'b0, "step as the clk_ref reset ends");
    op_wait_idle("step after the clk_ref reset");
    rd_expect(R_OP_STATUS, 32'h14, "step after the clk_ref reset applied");
    check(sys_applies == applies + 1, "one completion after the clk_ref reset");
    check(sys_apply_tick_num == tick_num_t'(ref_apply_tick), $sformatf(
          "completed at tick %0d after the clk_ref reset, its apply tick is %0d",
          sys_apply_tick_num, tick_num_t'(ref_apply_tick)));
  end
  clear_sys_faults();
endtask

// Register unit and clk_ref configuration copy, with the real bridges and lost-clock check
module tb_regs #(
    parameter bit EN_FRESH = 1'b1,
    parameter bit EN_SELFTEST = 1'b1,
    parameter bit EN_LOCKSTEP = 1'b1,
    parameter bit EN_NET = 1'b1
);
  timeunit 1ns; timeprecision 1ps;

  import wtb_pkg::*;
  import regs_tb_pkg::*;
  import wtb_seed_pkg::*;

  localparam real REF_PERIOD_NS = 20.0;
  localparam real SYS_PERIOD_NS = 1000.0 / 360.0;
  localparam longint unsigned WATCHDOG_SYS_CYCLES = 4_000_000;
  localparam int unsigned SLOT_TICKS = 1 << SLOT_TICKS_LOG2;

  // Clocks and resets
  logic clk_ref;
  logic clk_sys;
  logic rst_ref_pin_n;
  logic rst_sys_pin_n;
  logic rst_ref_n;
  logic rst_sys_n;

  wtb_osc #(
      .PERIOD_NS(REF_PERIOD_NS),
      .SALT     (11)
  ) u_osc_ref (
      .clk(clk_ref)
  );

  wtb_osc #(
      .PERIOD_NS(SYS_PERIOD_NS),
      .SALT     (12)
  ) u_osc_sys (
      .clk(clk_sys)
  );

  wtb_reset_sync u_ref_reset (
      .clk      (clk_ref),
      .rst_pin_n(rst_ref_pin_n),
      .rst_n    (rst_ref_n)
  );

  wtb_reset_sync u_sys_reset (
      .clk      (clk_sys),
      .rst_pin_n(rst_sys_pin_n),
      .rst_n    (rst_sys_n)
  );

  // Interfaces
  tb_apb_port port (.clk(clk_sys));
  wtb_apb_if apb ();
  wtb_cfg_if cfg_sys ();
  wtb_cfg_if cfg_ref_if ();
  wtb_xfer_if xfer ();
  wtb_tick_if tick_if ();
  wtb_snap_if snap_if ();
  wtb_ref_stat_if stat ();

  assign apb.paddr = port.paddr;
  assign apb.psel = port.psel;
  assign apb.penable = port.penable;
  assign apb.pwrite = port.pwrite;
  assign apb.pwdata = port.pwdata;
  assign apb.pstrb = port.pstrb;
  assign apb.pprot = port.pprot;
  assign port.prdata = apb.prdata;
  assign port.pready = apb.pready;
  assign port.pslverr = apb.pslverr;

  // Sys-side stimulus
  logic lost_ref;
  logic ref_stalled;
  logic lost_ref_clear;
  logic slew_done;
  logic op_apply;
  time_t out_time;
  logic tb_valid;
  tb_status_t tb_status;
  logic [31:0] fresh_status;
  logic [FRESH_N-1:0][31:0] fresh_last;
  logic [FRESH_N-1:0] heartbeat;
  logic manual_to_secondary;
  logic manual_to_primary;
  logic sys_irq;
  logic fault_access;
  logic fault_reg_integrity_sys;

  wtb_regs #(
      .EN_FRESH   (EN_FRESH),
      .EN_SELFTEST(EN_SELFTEST),
      .EN_LOCKSTEP(EN_LOCKSTEP),
      .EN_NET     (EN_NET)
  ) dut (
      .clk                (clk_sys),
      .rst_n              (rst_sys_n),
      .apb                (apb),
      .cfg                (cfg_sys),
      .xfer               (xfer),
      .ticks              (tick_if),
      .lost_ref           (lost_ref),
      .ref_stalled        (ref_stalled),
      .lost_ref_clear     (lost_ref_clear),
      .slew_done          (slew_done),
      .op_apply           (op_apply),
      .out_time           (out_time),
      .tb_valid           (tb_valid),
      .tb_status          (tb_status),
      .fresh_status       (fresh_status),
      .fresh_last         (fresh_last),
      .heartbeat          (heartbeat),
      .manual_to_secondary(manual_to_secondary),
      .manual_to_primary  (manual_to_primary),
      .sys_irq            (sys_irq),
      .fault_access       (fault_access),
      .fault_reg_integrity(fault_reg_integrity_sys)
  );

  wtb_lost_ref u_lost_ref (
      .clk        (clk_sys),
      .rst_n      (rst_sys_n),
      .cfg        (cfg_sys),
      .tick       (tick_if),
      .clear      (lost_ref_clear),
      .lost_ref   (lost_ref),
      .ref_stalled(ref_stalled)
  );

  // Ref side: tick counter stub, operation stub, cfg_ref
  logic [RAW_TICK_W-1:0] k_q;
  logic slot_next;
  tick_bundle_t bundle_next;
  logic cfg_load_next;
  logic lkg_load_next;
  logic lkg_update_next;
  logic load_gen_next;
  load_kind_t load_kind_next;
  logic fault_rollback;
  logic fault_reg_integrity_ref;
  logic ref_set_reload;
  fault_vec_t fault_confirm;

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      k_q <= '0;
    end else begin
      k_q <= k_q + 1'b1;
    end
  end

  assign slot_next = ((k_q + 1'b1) & (SLOT_TICKS - 1)) == 0;

  wtb_cfg_ref #(
      .EN_NET(EN_NET)
  ) dut_ref (
      .clk                (clk_ref),
      .rst_n              (rst_ref_n),
      .xfer               (xfer),
      .cfg                (cfg_ref_if),
      .snap               (snap_if),
      .stat               (stat),
      .slot_next          (slot_next),
      .fault_confirm      (fault_confirm),
      .cfg_load           (cfg_load_next),
      .lkg_load           (lkg_load_next),
      .lkg_update         (lkg_update_next),
      .load_gen           (load_gen_next),
      .load_kind          (load_kind_next),
      .fault_rollback     (fault_rollback),
      .fault_reg_integrity(fault_reg_integrity_ref),
      .set_reload         (ref_set_reload)
  );

  // Operation stub: apply tick = tick of the seen toggle + 2. The bundle's op_ack is the
  // toggle taken: it moves in the bundle of the apply tick, or in the next bundle when a
  // request of kind OP_NONE is dropped (the register unit's reset value). With op_ack_hold the
  // bundles keep showing op_ack_held, as they do before clk_ref has seen a toggle that moved.
  logic op_meta_q;
  logic op_sync_q;
  logic op_seen_q;
  logic op_armed_q;
  logic op_ack_q;
  logic op_ack_next;
  logic [RAW_TICK_W-1:0] op_apply_at_q;
  logic op_apply_next;
  int unsigned op_requests_seen;
  op_t op_last_seen;
  bit op_ack_hold;
  logic op_ack_held;
  int unsigned ref_apply_ticks;
  longint unsigned ref_apply_tick;

  assign op_apply_next = op_armed_q && (k_q + 1'b1 == op_apply_at_q);
  assign op_ack_next = op_apply_next ? op_seen_q : op_ack_q;

  always @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      op_meta_q <= 1'b0;
      op_sync_q <= 1'b0;
      op_seen_q <= 1'b0;
      op_armed_q <= 1'b0;
      op_ack_q <= 1'b0;
      op_apply_at_q <= '0;
    end else begin
      op_meta_q <= xfer.op_tgl;
      op_sync_q <= op_meta_q;
      op_ack_q  <= op_ack_next;
      if (op_apply_next) begin
        ref_apply_ticks <= ref_apply_ticks + 1;
        ref_apply_tick  <= k_q + 1;
      end
      if (op_sync_q != op_seen_q) begin
        op_seen_q        <= op_sync_q;
        op_requests_seen <= op_requests_seen + 1;
        op_last_seen     <= xfer.op;
        if (xfer.op.kind != OP_NONE) begin
          op_armed_q    <= 1'b1;
          op_apply_at_q <= k_q + 2;
        end else begin
          op_ack_q <= op_sync_q;
        end
      end else if (op_apply_next) begin
        op_armed_q <= 1'b0;
      end
    end
  end

  // Completions in clk_sys. Each op_apply pulse comes with an observed tick and answers an apply
  // tick that clk_ref has written, never one from before it (a stale op_ack).
  int unsigned sys_applies;
  int unsigned applies_answered;
  longint unsigned sys_apply_tick_num;

  always @(posedge clk_sys) begin
    if (rst_sys_n && op_apply) begin
      sys_applies <= sys_applies + 1;
      sys_apply_tick_num <= tick_if.tick_num;
      check(tick_if.tick, "op_apply with an observed tick");
      check(ref_apply_ticks > applies_answered, $sformatf(
            "op_apply without a new apply tick in clk_ref (%0d written, %0d answered)",
            ref_apply_ticks, applies_answered));
      applies_answered <= ref_apply_ticks;
    end
  end

  always_comb begin
    bundle_next            = '0;
    bundle_next.valid      = 1'b1;
    bundle_next.slot       = slot_next;
    bundle_next.cfg_load   = cfg_load_next;
    bundle_next.lkg_load   = lkg_load_next;
    bundle_next.lkg_update = lkg_update_next;
    bundle_next.load_gen   = load_gen_next;
    bundle_next.load_kind  = load_kind_next;
    bundle_next.op_apply   = op_apply_next;
    bundle_next.op_ack     = op_ack_hold ? op_ack_held : op_ack_next;
  end

  wtb_tick_bridge u_tick_bridge (
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_n),
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .rst_sys_pin_n(rst_sys_pin_n),
      .rst_ref_pin_n(rst_ref_pin_n),
      .bundle_next  (bundle_next),
      .tick_num_next(k_q[TICK_CNT_W-1:0] + 1'b1),
      .sys_lost     (1'b0),
      .tick_out     (tick_if)
  );

  fault_vec_t sys_faults;
  time_t pri_time;

  always_comb begin
    sys_faults = '0;
    sys_faults[F_LOST_REF] = lost_ref;
    sys_faults[F_ACCESS] = fault_access;
    sys_faults[F_REG_INTEGRITY] = fault_reg_integrity_sys;
  end

  wtb_snap_bridge u_snap_bridge (
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_n),
      .rst_sys_pin_n(rst_sys_pin_n),
      .tick_in      (tick_if),
      .pri_time     (pri_time),
      .src_time     ('0),
      .on_secondary (1'b0),
      .span         (1'b0),
      .ref_lost     (ref_stalled),
      .src_valid    (tb_valid),
      .src_stale    (1'b0),
      .sys_faults   (sys_faults),
      .snap_out     (snap_if)
  );

  // Cross-check and detector behind the ref copy. The secondary reads zero, so every pair's
  // offset is pri_time less the latency.
  wtb_ref_stat_if judge_stat ();
  logic xc_band;
  logic xc_excursion_tgl;

  wtb_xcheck u_xcheck (
      .clk                (clk_ref),
      .rst_n              (rst_ref_n),
      .cfg                (cfg_ref_if),
      .snap_in            (snap_if),
      .sec_time           ('0),
      .tick_count         (k_q[TICK_CNT_W-1:0]),
      .sec_valid          (1'b1),
      .restart_tgl        (1'b0),
      .selftest_valid     (1'b0),
      .selftest_ready     (),
      .selftest_above     (1'b0),
      .selftest_negative  (1'b0),
      .selftest_done      (),
      .selftest_over      (),
      .band_fault         (xc_band),
      .missing_fault      (),
      .excursion_tgl      (xc_excursion_tgl),
      .offset             (),
      .offset_valid       (),
      .offset_tick        (),
      .offset_on_secondary(),
      .stat               (judge_stat)
  );

  wtb_detector u_detector (
      .clk             (clk_ref),
      .rst_n           (rst_ref_n),
      .cfg             (cfg_ref_if),
      .snap            (snap_if),
      .tick_count      (k_q[SLOT_TICKS_LOG2+SLOT_IDX_W-1:0]),
      .set_reload      (ref_set_reload),
      .stat            (judge_stat),
      .fault_fast      (),
      .fault_slow      (),
      .fault_phase     (),
      .lost_sys        (),
      .sys_reset       (),
      .sys_reload      (),
      .eval            (),
      .first_fast_slot (),
      .first_slow_slot (),
      .first_phase_slot(),
      .inj_valid       (1'b0),
      .inj_ready       (),
      .inj_check       (2'd0),
      .inj_above       (1'b0),
      .inj_negative    (1'b0),
      .inj_done        (),
      .inj_over        (),
      .inj_under       ()
  );

  // Ref status values behind the window, fixed per run
  initial begin
    void'(reseed_process("status values", 1));
    stat.fault_status = {$urandom(), $urandom()};
    stat.fault_live = {$urandom(), $urandom()};
    stat.react_level = react_t'($urandom());
    stat.log_count = 5'($urandom());
    stat.log_overflow = 8'($urandom());
    stat.log_next_seq = 8'($urandom());
    stat.log_vec = {$urandom(), $urandom()};
    stat.log_time = {$urandom(), $urandom()};
    stat.log_seq = 8'($urandom());
    stat.det_status = 8'($urandom());
    stat.det_fast_val = $urandom();
    stat.det_slow_val = $urandom();
    stat.det_phase_val = $urandom();
    stat.det_slot_dev = $urandom();
    stat.xc_offset = offset_t'({$urandom(), $urandom()});
    stat.xc_status = 8'($urandom());
    stat.servo_trim = trim_t'($urandom());
    stat.servo_status = 8'($urandom());
    stat.sec_time = {$urandom(), $urandom(), $urandom()};
    stat.selftest_status = $urandom();
    for (int k = 0; k < NET_KINDS; k++) begin
      stat.net_nr_val[k] = $urandom();
      stat.net_pn_val[k] = $urandom();
    end
    stat.net_status = {10'd0, 22'($urandom())};
    stat.vote_blames = $urandom();
    stat.vote_net = $urandom();
  end

  // Monitors
  int unsigned sys_cfg_loads;
  int unsigned sys_lkg_loads;
  int unsigned sys_lkg_updates;
  int unsigned sys_load_pulses;
  int unsigned ref_load_pulses;
  int unsigned bad_load_ticks;
  int unsigned fault_clear_pulses;
  int unsigned log_retires;
  fault_vec_t fault_clear_seen;
  longint unsigned sys_cycles;

  // Fault 11 is one pulse per access violation
  int unsigned access_events = 0;

  always @(posedge clk_sys) begin
    if (rst_sys_n && fault_access) access_events <= access_events + 1;
  end

  always @(posedge clk_sys) begin
    sys_cycles <= sys_cycles + 1;
    if (rst_sys_n && tick_if.tick) begin
      if (tick_if.bundle.cfg_load) sys_cfg_loads <= sys_cfg_loads + 1;
      if (tick_if.bundle.lkg_load) sys_lkg_loads <= sys_lkg_loads + 1;
      if (tick_if.bundle.lkg_update) sys_lkg_updates <= sys_lkg_updates + 1;
      if ((tick_if.bundle.cfg_load || tick_if.bundle.lkg_load || tick_if.bundle.lkg_update) &&
          !tick_if.bundle.slot)
        bad_load_ticks <= bad_load_ticks + 1;
    end
    if (rst_sys_n && cfg_sys.load) sys_load_pulses <= sys_load_pulses + 1;
    if (sys_cycles > WATCHDOG_SYS_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d sys cycles", sys_cycles);
      $fatal(1);
    end
  end

  // Ticks that carried the last commit load, rollback and LKG update, and the cycles in which
  // the rollback fault level was high
  longint unsigned cfg_load_tick;
  longint unsigned lkg_load_tick;
  longint unsigned lkg_update_tick;
  int unsigned     rollback_level_cycles;

  always @(posedge clk_ref) begin
    if (rst_ref_n && cfg_load_next) cfg_load_tick <= k_q + 1;
    if (rst_ref_n && lkg_load_next) lkg_load_tick <= k_q + 1;
    if (rst_ref_n && lkg_update_next) lkg_update_tick <= k_q + 1;
    if (rst_ref_n && fault_rollback) rollback_level_cycles <= rollback_level_cycles + 1;
    if (rst_ref_n && cfg_ref_if.load) ref_load_pulses <= ref_load_pulses + 1;
    if (rst_ref_n && stat.fault_clear != '0) begin
      fault_clear_pulses <= fault_clear_pulses + 1;
      fault_clear_seen   <= stat.fault_clear;
    end
    if (rst_ref_n && stat.log_retire) log_retires <= log_retires + 1;
  end

  // ---------------------------------------------------------------------------------------------
  // Helpers

  apb_agent agent;
  words_t   model_shadow;
  words_t   model_active;
  words_t   model_lkg;

  localparam logic [2:0] PRIV = 3'b001;
  localparam logic [2:0] USER = 3'b000;

  task automatic wr(input reg_addr_t addr, input logic [31:0] data, output bit err,
                    input logic [3:0] strb = 4'hF, input logic [2:0] prot = PRIV);
    apb_result_t r;
    agent.transfer(1'b1, addr, data, strb, prot, r);
    err = r.err;
  endtask

  task automatic rd(input reg_addr_t addr, output logic [31:0] data, output bit err,
                    input logic [2:0] prot = PRIV);
    apb_result_t r;
    agent.transfer(1'b0, addr, '0, 4'h0, prot, r);
    data = r.rdata;
    err  = r.err;
  endtask

  task automatic wr_expect(input reg_addr_t addr, input logic [31:0] data, input bit exp_err,
                           input string what, input logic [3:0] strb = 4'hF,
                           input logic [2:0] prot = PRIV);
    bit err;
    wr(addr, data, err, strb, prot);
    check(err == exp_err, $sformatf(
          "%s: write 0x%03h PSLVERR=%0d, expected %0d", what, addr, err, exp_err));
  endtask

  task automatic rd_expect(input reg_addr_t addr, input logic [31:0] exp, input string what,
                           input logic [31:0] mask = '1);
    logic [31:0] data;
    bit err;
    rd(addr, data, err);
    check(!err && ((data & mask) == (exp & mask)), $sformatf(
          "%s: read 0x%03h = 0x%08h err=%0d, expected 0x%08h", what, addr, data, err, exp & mask));
  endtask

  task automatic unlock();
    wr_expect(R_LOCK, UNLOCK_KEY1, 1'b0, "unlock key 1");
    wr_expect(R_LOCK, UNLOCK_KEY2, 1'b0, "unlock key 2");
  endtask

  function automatic reg_addr_t word_addr(int unsigned i);
    return R_PRI_INC_LO + reg_addr_t'(4 * i);
  endfunction

  // The slot boundary counted in clk_ref
  task automatic wait_slots(int unsigned slots);
    repeat (slots) begin
      @(posedge clk_ref);
      while (!slot_next) @(posedge clk_ref);
      @(posedge clk_ref);
    end
    // let clk_sys observe the tick
    repeat (12) @(posedge clk_sys);
  endtask

  task automatic wait_sys(int unsigned cycles);
    repeat (cycles) @(posedge clk_sys);
  endtask

  // A valid set that differs from the reset values in every general word
  function automatic cfg_t test_set(int unsigned salt);
    cfg_t c;
    c = cfg_reset();
    c.pri_inc = PRI_INC_RESET + inc_t'(salt);
    c.sec_inc = SEC_INC_RESET - inc_t'(salt);
    c.slew_rate = 11'd500 + 11'(salt);
    c.det_expect = DET_EXPECT_RESET + 32'(salt);
    c.det_fast_win = 5'd11;
    c.det_slow_win = 5'd15;
    c.det_fast_on = 16'd80 + 16'(salt);
    c.det_fast_off = 16'd40;
    c.det_slow_on = 16'd100;
    c.det_slow_off = 16'd50 + 16'(salt);
    c.det_phase_on = 16'd300;
    c.det_phase_off = 16'd100;
    c.det_phase_leak = 16'h0200 + 16'(salt);
    c.det_fast_n = 4'd3;
    c.det_fast_m = 4'd5;
    c.det_slow_n = 4'd1;
    c.det_slow_m = 4'd8;
    c.det_phase_n = 4'd2;
    c.det_phase_m = 4'd2;
    c.lost_ref_limit = 5'd20;
    c.xc_latency = XC_LATENCY_RESET + 32'(salt);
    c.xc_band = XC_BAND_RESET - 32'(salt);
    c.xc_n = 4'd1;
    c.xc_m = 4'd4;
    c.servo_kp = 16'd9 + 16'(salt);
    c.servo_kp_shift = 5'd3;
    c.servo_ki = 16'd2;
    c.servo_ki_shift = 5'd4;
    c.servo_clamp = SERVO_CLAMP_RESET + 32'(salt);
    c.fo_lockout = 16'd20 + 16'(salt);
    c.fo_sel_secondary = 1'b0;
    c.grace_slots = 16'd2;
    c.err_period = 16'd1000 + 16'(salt);
    c.err_sev = 2'd1;
    c.fresh[salt%FRESH_N].enable = 1'b1;
    c.fresh[salt%FRESH_N].min_interval = 32'd100;
    c.fresh[salt%FRESH_N].max_interval = 32'd5000 + 32'(salt);
    c.fault[F_REG_INTEGRITY].react.failover = salt[0];
    return c;
  endfunction

  // Bits each shadow word stores. The minimal build stores no freshness word.
  function automatic logic [31:0] stored_mask(int unsigned i);
    if (!EN_FRESH && i >= FRESH_WORD0 && i < FRESH_WORD0 + 3 * FRESH_N) return '0;
    return cfg_word_stored_mask(i);
  endfunction

  // Writes every mapped word of a set into the shadow and the model
  task automatic write_set(input cfg_t c);
    words_t w;
    w = cfg_words(c);
    for (int unsigned i = 0; i < CFG_WORDS; i++) begin
      if (cfg_word_mask(i) != '0 && w[i] != model_shadow[i]) begin
        wr_expect(word_addr(i), w[i], 1'b0, "shadow write");
        model_shadow[i] = w[i] & stored_mask(i);
      end
    end
  endtask

  task automatic check_set_reads(input words_t exp, input reg_addr_t offset, input string what);
    logic [31:0] data;
    bit err;
    int unsigned bad;
    bad = 0;
    for (int unsigned i = 0; i < CFG_WORDS; i++) begin
      if (cfg_word_mask(i) != '0) begin
        rd(word_addr(i) + offset, data, err);
        if (err || data != exp[i]) begin
          bad++;
          if (bad < 4)
            $display("  %s word %0d: 0x%08h err=%0d, expected 0x%08h", what, i, data, err, exp[i]);
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d words differ", what, bad));
  endtask

  function automatic bit same_words(cfg_t c, words_t exp);
    words_t w;
    w = cfg_words(c);
    for (int unsigned i = 0; i < CFG_WORDS; i++) begin
      if (w[i] != exp[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic commit_expect(input bit exp_err, input string what);
    wr_expect(R_CTRL, 32'h1, exp_err, what);
  endtask

  task automatic expect_commit_code(input commit_status_e code, input bit pending,
                                    input string what);
    logic [31:0] data;
    bit err;
    rd(R_STATUS, data, err);
    check(!err && data[3:0] == code && data[4] == pending, $sformatf(
          "%s: STATUS = 0x%03h, expected code %0d pending %0d", what, data, code, pending));
  endtask

  task automatic clear_sys_faults();
    wr_expect(R_SYS_FAULT, 32'hFF, 1'b0, "SYS_FAULT clear");
  endtask

  // Shadow pairs of the network words exist only with the network input. Each word gets one
  // complement bit flipped inside its field mask and is then rewritten.
  task automatic expect_flip_seen(input int unsigned word);
    wait_sys(4);
    check(fault_reg_integrity_sys, $sformatf("flipped bit of shadow word %0d", word));
  endtask

  task automatic rewrite_flipped(input int unsigned word);
    unlock();
    wr_expect(word_addr(word), model_shadow[word], 1'b0, "rewrite the word");
    wait_sys(4);
    check(!fault_reg_integrity_sys, $sformatf("rewrite of shadow word %0d clears the mismatch", word
          ));
  endtask

  `define FLIP_SHADOW_WORD(WORD, BITS) \
    force dut.u_sets.g_word[WORD].g_used.u_word.cpl_q = \
        ~(dut.u_sets.g_word[WORD].g_used.u_word.value_q ^ (BITS)); \
    expect_flip_seen(WORD); \
    release dut.u_sets.g_word[WORD].g_used.u_word.cpl_q; \
    rewrite_flipped(WORD);

  if (EN_NET) begin : g_net_words
    task automatic flip_shadow_words();
      `FLIP_SHADOW_WORD(23, 32'h0002_0000)
      `FLIP_SHADOW_WORD(24, 32'h0000_0100)
      `FLIP_SHADOW_WORD(25, 32'h0100_0000)
      `FLIP_SHADOW_WORD(26, 32'h8000_0000)
      `FLIP_SHADOW_WORD(27, 32'h0000_0008)
    endtask
  end else begin : g_net_words
    task automatic flip_shadow_words();
      $display("TEST FAILED: no network shadow words in this build");
      $fatal(1);
    endtask
  end

  // ---------------------------------------------------------------------------------------------
  // Tests

  `include "tb_regs_tests.svh"

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "map";
    selftest_built = EN_SELFTEST;
    net_built = EN_NET;
    void'(reseed_process("test"));

    agent = new(port);
    agent.reset_pins();
    sys_cycles = 0;
    sys_cfg_loads = 0;
    sys_lkg_loads = 0;
    sys_lkg_updates = 0;
    sys_load_pulses = 0;
    ref_load_pulses = 0;
    rollback_level_cycles = 0;
    bad_load_ticks = 0;
    fault_clear_pulses = 0;
    log_retires = 0;
    op_requests_seen = 0;
    ref_apply_ticks = 0;
    applies_answered = 0;
    sys_applies = 0;
    op_ack_hold = 1'b0;
    op_ack_held = 1'b0;
    fault_confirm = '0;
    slew_done = 1'b0;
    out_time = {$urandom(), $urandom(), $urandom()};
    pri_time = '0;
    tb_valid = 1'b1;
    tb_status = tb_status_t'($urandom());
    fresh_status = $urandom();
    for (int ch = 0; ch < FRESH_N; ch++) fresh_last[ch] = $urandom();
    model_shadow = cfg_words(cfg_reset());
    for (int unsigned i = 0; i < CFG_WORDS; i++) model_shadow[i] &= stored_mask(i);
    model_active = model_shadow;
    model_lkg = model_shadow;

    // clk_ref leaves reset first, so clk_sys never sees a silent ref at start
    // a falling edge on both pins puts the reset synchronizers into reset at once
    rst_ref_pin_n = 1'b1;
    rst_sys_pin_n = 1'b1;
    #1ps;
    rst_ref_pin_n = 1'b0;
    rst_sys_pin_n = 1'b0;
    #200ns;
    rst_ref_pin_n = 1'b1;
    #400ns;
    rst_sys_pin_n = 1'b1;
    wait (rst_sys_n);

    case (test)
      "map": test_map();
      "lock": test_lock();
      "commit": test_commit();
      "commit_wait": test_commit_wait();
      "rollback": test_rollback();
      "timeout": test_timeout();
      "refwin": test_refwin();
      "integrity": test_integrity();
      "ops": test_ops();
      "resets": test_resets();
      "ref_reset": test_ref_reset();
      "traffic": test_traffic();
      "grace": test_grace();
      "grace_edges": test_grace_edges();
      "offset_read": test_offset_read();
      "deferred_rollback": test_deferred_rollback();
      "missed_load": test_missed_load();
      "refwin_reset": test_refwin_reset();
      "refwin_stall": test_refwin_stall();
      "ref_reload": test_ref_reload();
      "lost_clear": test_lost_clear();
      "net": test_net();
      "sys_reset_reload": test_sys_reset_reload();
      "op_skip": test_op_skip();
      "op_stale": test_op_stale();
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $fatal(1);
      end
    endcase

    check(bad_load_ticks == 0, "bundle load flags only on slot ticks");
    if (checks == 0) begin
      $display("TEST FAILED: no checks ran");
      $fatal(1);
    end
    if (failures != 0) begin
      $display("TEST FAILED: %0d of %0d checks failed", failures, checks);
      $fatal(1);
    end
    $display("TEST PASSED: %s, %0d checks, %0d transfers", test, checks, agent.transfers);
    $finish;
  end

endmodule

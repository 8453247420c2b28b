// Unit testbench of the lockstep copies, one scenario per +test=NAME
//
// The failover controller and its copy run on clk_sys, the fault unit with its core copy on
// clk_ref, each under random traffic and with its own reset. A flip is a deposit of one
// inverted state bit, an injection forces one compared bit for one cycle.
module tb_lockstep;
  import wtb_pkg::*;
  import wtb_seed_pkg::*;

  localparam real SYS_PERIOD_NS = 2.778;
  localparam real REF_PERIOD_NS = 20.0;
  localparam int unsigned BOUND = 3;
  localparam int unsigned SLOW_WIN_W = $bits(cfg_reset().det_slow_win);

  logic clk_sys = 1'b0;
  logic clk_ref = 1'b0;
  logic rst_sys_n = 1'b0;
  logic rst_ref_n = 1'b0;

  always #(SYS_PERIOD_NS / 2.0) clk_sys = ~clk_sys;
  always #(REF_PERIOD_NS / 2.0) clk_ref = ~clk_ref;

  int unsigned seed;
  int errors = 0;
  int checks = 0;
  longint watchdog = 2_000_000;
  longint sys_cycle = 0;
  longint ref_cycle = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%t ERROR %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // clk_sys: failover controller and its copy
  // ---------------------------------------------------------------------------

  logic                    tick = 1'b0;
  logic                    tick_skipped = 1'b0;
  logic                    sys_stall = 1'b0;
  logic                    ref_restarting = 1'b0;
  logic                    snap_tick = 1'b0;
  logic                    tick_valid = 1'b1;
  logic                    tick_slot = 1'b0;
  logic                    tick_sys_reload = 1'b0;
  logic                    failover_req = 1'b0;
  logic                    failover_req_other = 1'b0;
  logic                    excursion_tgl = 1'b0;
  logic                    sys_failover = 1'b0;
  logic                    ref_down = 1'b0;
  logic                    sec_distrusted = 1'b0;
  logic                    pri_blamed = 1'b0;
  logic                    manual_to_secondary = 1'b0;
  logic                    manual_to_primary = 1'b0;
  logic                    cfg_sel_secondary = 1'b0;
  logic [FO_LOCKOUT_W-1:0] lockout_slots = 16'd2;
  logic [  SLOW_WIN_W-1:0] slow_win = SLOW_WIN_W'(10);
  logic                    pri_valid = 1'b1;
  logic                    secondary_valid = 1'b1;
  logic                    corr_next = 1'b0;

  logic [             1:0] select;
  logic                    switch_to_secondary;
  logic                    switch_to_primary;
  logic                    clear_offset;
  logic                    reloading;
  logic                    stale;
  logic                    reload_req;
  logic                    restart_tgl;
  logic                    span;
  logic                    holdover;
  logic                    lockout;
  logic                    both_bad;
  logic [  FO_STATE_W-1:0] fo_state;
  logic                    sys_mismatch;

  wtb_fo_ctrl u_fo_main (
      .clk                (clk_sys),
      .rst_n              (rst_sys_n),
      .tick               (tick),
      .tick_skipped       (tick_skipped),
      .sys_stall          (sys_stall),
      .ref_restarting     (ref_restarting),
      .snap_tick          (snap_tick),
      .tick_valid         (tick_valid),
      .tick_slot          (tick_slot),
      .tick_sys_reload    (tick_sys_reload),
      .failover_req       (failover_req),
      .failover_req_other (failover_req_other),
      .excursion_tgl      (excursion_tgl),
      .sys_failover       (sys_failover),
      .ref_down           (ref_down),
      .sec_distrusted     (sec_distrusted),
      .pri_blamed         (pri_blamed),
      .manual_to_secondary(manual_to_secondary),
      .manual_to_primary  (manual_to_primary),
      .cfg_sel_secondary  (cfg_sel_secondary),
      .lockout_slots      (lockout_slots),
      .slow_win           (slow_win),
      .pri_valid          (pri_valid),
      .secondary_valid    (secondary_valid),
      .corr_next          (corr_next),
      .select             (select),
      .switch_to_secondary(switch_to_secondary),
      .switch_to_primary  (switch_to_primary),
      .clear_offset       (clear_offset),
      .reloading          (reloading),
      .stale              (stale),
      .reload_req         (reload_req),
      .restart_tgl        (restart_tgl),
      .span               (span),
      .holdover           (holdover),
      .lockout            (lockout),
      .both_bad           (both_bad),
      .state_out          (fo_state)
  );

  wtb_lockstep_sys u_ls_sys (
      .clk                     (clk_sys),
      .rst_n                   (rst_sys_n),
      .tick                    (tick),
      .tick_skipped            (tick_skipped),
      .sys_stall               (sys_stall),
      .ref_restarting          (ref_restarting),
      .snap_tick               (snap_tick),
      .tick_valid              (tick_valid),
      .tick_slot               (tick_slot),
      .tick_sys_reload         (tick_sys_reload),
      .failover_req            (failover_req),
      .failover_req_other      (failover_req_other),
      .excursion_tgl           (excursion_tgl),
      .sys_failover            (sys_failover),
      .ref_down                (ref_down),
      .sec_distrusted          (sec_distrusted),
      .pri_blamed              (pri_blamed),
      .manual_to_secondary     (manual_to_secondary),
      .manual_to_primary       (manual_to_primary),
      .cfg_sel_secondary       (cfg_sel_secondary),
      .lockout_slots           (lockout_slots),
      .slow_win                (slow_win),
      .pri_valid               (pri_valid),
      .secondary_valid         (secondary_valid),
      .corr_next               (corr_next),
      .main_select             (select),
      .main_switch_to_secondary(switch_to_secondary),
      .main_switch_to_primary  (switch_to_primary),
      .main_clear_offset       (clear_offset),
      .main_reloading          (reloading),
      .main_stale              (stale),
      .main_reload_req         (reload_req),
      .main_restart_tgl        (restart_tgl),
      .main_span               (span),
      .main_holdover           (holdover),
      .main_lockout            (lockout),
      .main_both_bad           (both_bad),
      .main_state              (fo_state),
      .mismatch                (sys_mismatch)
  );

  // One toggle of the vote levels in this many cycles, on average
  int unsigned distrust_one_in = 5000;

  // Random controller inputs. Levels change rarely, strobes are short, so the controller
  // walks through holdover, re-phase, lockout and failback many times.
  function automatic bit chance(int unsigned one_in);
    return ($urandom % one_in) == 0;
  endfunction

  // A draw never stands in an operand of &&, || or ?:, because the simulator evaluates such an
  // operand always in one build and only when needed in another. These two draw only when the
  // operator would.
  function automatic bit and_chance(bit level, int unsigned one_in);
    if (!level) return 1'b0;
    return chance(one_in);
  endfunction

  function automatic bit or_chance(bit level, int unsigned one_in);
    if (level) return 1'b1;
    return chance(one_in);
  endfunction

  task automatic drive_sys();
    tick                = chance(7);
    tick_skipped        = and_chance(tick, 40);
    sys_stall           = chance(2000);
    snap_tick           = and_chance(tick, 4);
    tick_slot           = and_chance(tick, 6);
    manual_to_secondary = chance(3000);
    manual_to_primary   = chance(1500);
    corr_next           = chance(300);
    if (chance(200)) tick_valid = or_chance(!tick_valid, 2);
    if (chance(400)) tick_sys_reload = and_chance(!tick_sys_reload, 3);
    if (chance(600)) failover_req = !failover_req;
    if (chance(500)) failover_req_other = and_chance(!failover_req_other, 2);
    if (chance(700)) excursion_tgl = !excursion_tgl;
    if (chance(800)) sys_failover = and_chance(!sys_failover, 2);
    if (chance(1500)) ref_down = and_chance(!ref_down, 2);
    if (chance(distrust_one_in)) sec_distrusted = !sec_distrusted;
    if (chance(distrust_one_in)) pri_blamed = and_chance(!pri_blamed, 2);
    if (chance(1500)) ref_restarting = and_chance(!ref_restarting, 2);
    if (chance(4000)) cfg_sel_secondary = !cfg_sel_secondary;
    if (chance(3000)) lockout_slots = FO_LOCKOUT_W'($urandom_range(0, 3));
    if (chance(3000)) slow_win = SLOW_WIN_W'($urandom_range(8, 18));
    if (chance(300)) pri_valid = or_chance(!pri_valid, 2);
    if (chance(300)) secondary_valid = or_chance(!secondary_valid, 2);
  endtask

  initial begin
    void'(reseed_process("clk_sys inputs", 1));
    forever @(negedge clk_sys) drive_sys();
  end

  // ---------------------------------------------------------------------------
  // clk_ref: fault unit with the core copy
  // ---------------------------------------------------------------------------

  fault_vec_t                   ref_faults = '0;
  fault_vec_t                   sys_faults = '0;
  logic       [FAULT_EXT_N-1:0] fault_in = '0;
  time_t                        sec_time = '0;
  cfg_t                         cfg = cfg_reset();
  fault_vec_t                   fault_clear = '0;
  logic                         log_retire = 1'b0;
  logic       [  LOG_IDX_W-1:0] log_index = '0;

  wtb_snap_if snap_if ();
  wtb_cfg_if cfg_if ();
  wtb_ref_stat_if stat_if ();

  assign snap_if.snap_valid   = 1'b0;
  assign snap_if.snap         = '0;
  assign snap_if.act_code     = '0;
  assign snap_if.ref_gap      = 1'b0;
  assign snap_if.sys_in_reset = 1'b0;
  assign snap_if.sys_faults   = sys_faults;
  assign cfg_if.active        = cfg;
  assign cfg_if.load          = 1'b0;
  assign stat_if.fault_clear  = fault_clear;
  assign stat_if.log_retire   = log_retire;
  assign stat_if.log_index    = log_index;

  logic irq;
  logic nmi;
  logic reset_req;
  logic safe_state;
  logic error_out;
  logic failover_out;
  logic failover_other_out;
  logic ref_mismatch;
  fault_vec_t ref_levels;

  // Fault 25 comes back into the unit, as in the top level
  always_comb begin
    ref_levels             = ref_faults;
    ref_levels[F_LS_FAULT] = ref_mismatch;
  end

  wtb_fault #(
      .EN_LOCKSTEP(1'b1)
  ) u_fault (
      .clk               (clk_ref),
      .rst_n             (rst_ref_n),
      .ref_faults        (ref_levels),
      .fault_in          (fault_in),
      .sec_time          (sec_time),
      .snap_if           (snap_if),
      .cfg_if            (cfg_if),
      .stat_if           (stat_if),
      .fault_levels      (),
      .confirm           (),
      .confirm_sensitive (),
      .irq               (irq),
      .nmi               (nmi),
      .reset_req         (reset_req),
      .safe_state        (safe_state),
      .error_out         (error_out),
      .failover_req      (failover_out),
      .failover_req_other(failover_other_out),
      .lockstep_mismatch (ref_mismatch)
  );

  // Random fault traffic: levels that rise and fall, clears, retires, reads of the log and
  // configuration changes as a commit or rollback would make them. Fault 25 is left
  // enabled with the safe reaction, so a false mismatch would also show on the pins.
  // The fields of the set are drawn into a variable first. The simulator splits an assignment
  // to a field that spans two words into one per word, and a draw on its right side would run
  // once per part.
  task automatic drive_ref();
    int unsigned draw;
    int unsigned clear_high;
    sec_time   = sec_time + time_t'(TIME_W'(20) << FRAC_W);
    log_retire = chance(8);
    log_index  = LOG_IDX_W'($urandom);
    if (chance(10)) begin
      clear_high  = $urandom;
      draw        = $urandom;
      fault_clear = {clear_high, draw};
    end else if (chance(50)) begin
      fault_clear = '1;
    end else begin
      fault_clear = '0;
    end
    for (int i = 0; i < FAULT_N; i++) begin
      if (i != int'(F_LS_FAULT)) begin
        if (chance(400)) ref_faults[i] = !ref_faults[i];
      end
      if (chance(900)) sys_faults[i] = !sys_faults[i];
      if (i >= FAULT_N - FAULT_EXT_N) begin
        if (chance(900)) fault_in[i-(FAULT_N-FAULT_EXT_N)] = !fault_in[i-(FAULT_N-FAULT_EXT_N)];
      end
    end
    if (chance(300)) begin
      for (int i = 0; i < FAULT_N; i++) begin
        if (i != int'(F_LS_FAULT)) begin
          draw = $urandom;
          cfg.fault[i] = fault_cfg_t'(draw);
          if (chance(16)) draw = 3;
          else draw = $urandom_range(0, 2);
          cfg.fault[i].sev = SEV_W'(draw);
        end
      end
      draw = $urandom_range(0, 12);
      cfg.err_period = 16'(draw);
      if (chance(4)) draw = $urandom;
      else draw = 3;
      cfg.err_sev = SEV_W'(draw);
    end
  endtask

  initial begin
    void'(reseed_process("clk_ref inputs", 2));
    forever @(negedge clk_ref) drive_ref();
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // A mismatch is expected only after a flip or injection in the same reset period. The
  // flags start random, so we count from the end of the first resets.
  bit started = 1'b0;
  bit sys_armed = 1'b0;
  bit ref_armed = 1'b0;
  int sys_false = 0;
  int ref_false = 0;

  always @(posedge clk_sys) begin
    sys_cycle++;
    if (started && sys_mismatch && !sys_armed) sys_false++;
  end

  // nonblocking, because the watchdog reads it at the same edge
  always @(posedge clk_ref) begin
    ref_cycle <= ref_cycle + 1;
    if (started && ref_mismatch && !ref_armed) ref_false++;
  end

  // Traffic seen, so that a quiet run cannot pass the random test
  int sys_resets = 0;
  int ref_resets = 0;
  int failovers = 0;
  int failbacks = 0;
  int both_bad_primary = 0;
  int distrusted_failbacks = 0;
  int confirmations = 0;
  int error_toggles = 0;
  logic error_before = 1'b0;
  bit [7:0] modes_seen = '0;

  always @(posedge clk_sys) begin
    if (rst_sys_n) begin
      failovers += int'(switch_to_secondary);
      failbacks += int'(switch_to_primary);
      modes_seen[u_fo_main.state.mode] = 1'b1;
      both_bad_primary += int'(both_bad && select[0]);
      distrusted_failbacks += int'((u_fo_main.state.mode != 3'd0) && u_fo_main.fall_back);
    end
  end

  always @(posedge clk_ref) begin
    if (rst_ref_n) begin
      confirmations += $countones(u_fault.confirm);
    end
  end

  // Pins on a core mismatch: safe_state with the level, error_out held from the cycle before
  int pin_errors = 0;
  int frozen_cycles = 0;

  always @(posedge clk_ref) begin
    #0.1;
    if (started && rst_ref_n && ref_mismatch) begin
      if (!safe_state || error_out != error_before) pin_errors++;
      frozen_cycles++;
    end else if (started && rst_ref_n && error_out != error_before) begin
      error_toggles++;
    end
    error_before = error_out;
  end

  // Resets of one domain, held for a few cycles, released at a negative edge so that the
  // first cycle after the reset already carries traffic
  task automatic reset_sys(int unsigned cycles);
    @(negedge clk_sys);
    rst_sys_n = 1'b0;
    sys_resets++;
    repeat (cycles) @(negedge clk_sys);
    sys_armed = 1'b0;
    rst_sys_n = 1'b1;
  endtask

  task automatic reset_ref(int unsigned cycles);
    @(negedge clk_ref);
    rst_ref_n = 1'b0;
    ref_resets++;
    repeat (cycles) @(negedge clk_ref);
    ref_armed = 1'b0;
    rst_ref_n = 1'b1;
  endtask

  // Waits for the flag of one domain after a disturbance placed just before a rising edge,
  // and returns the number of rising edges it took, or BOUND + 1 if it did not come
  task automatic edges_to_flag(bit ref_side, output int unsigned edges);
    edges = BOUND + 1;
    for (int unsigned e = 1; e <= BOUND; e++) begin
      if (ref_side) @(posedge clk_ref);
      else @(posedge clk_sys);
      #0.1;
      if (ref_side ? ref_mismatch : sys_mismatch) begin
        edges = e;
        break;
      end
    end
  endtask

  // Flip of one state bit, main or copy, in mid-traffic
  task automatic flip_sys(bit in_copy, int unsigned index);
    int unsigned edges;
    repeat ($urandom_range(20, 200)) @(negedge clk_sys);
    check(!sys_mismatch, $sformatf("sys mismatch before the flip of bit %0d", index));
    sys_armed = 1'b1;
    if (in_copy) u_ls_sys.u_copy.state_q[index] = !u_ls_sys.u_copy.state_q[index];
    else u_fo_main.state_q[index] = !u_fo_main.state_q[index];
    edges_to_flag(1'b0, edges);
    check(edges <= BOUND, $sformatf(
          "flip of %s controller bit %0d not flagged within %0d cycles",
          in_copy ? "copy" : "main",
          index,
          BOUND
          ));
    repeat (20) @(posedge clk_sys);
    check(sys_mismatch, "sys mismatch not sticky");
    reset_sys($urandom_range(1, 4));
    @(posedge clk_sys);
    #0.1;
    check(!sys_mismatch, "sys mismatch not cleared by the clk_sys reset");
  endtask

  task automatic flip_ref(bit in_copy, int unsigned index);
    int unsigned edges;
    repeat ($urandom_range(10, 60)) @(negedge clk_ref);
    check(!ref_mismatch, $sformatf("ref mismatch before the flip of bit %0d", index));
    ref_armed = 1'b1;
    if (in_copy)
      u_fault.g_lockstep.u_lockstep_ref.u_copy.state_q[index] =
        !u_fault.g_lockstep.u_lockstep_ref.u_copy.state_q[index];
    else u_fault.u_core.state_q[index] = !u_fault.u_core.state_q[index];
    edges_to_flag(1'b1, edges);
    check(edges <= BOUND, $sformatf(
          "flip of %s core bit %0d not flagged within %0d cycles",
          in_copy ? "copy" : "main",
          index,
          BOUND
          ));
    repeat (10) @(posedge clk_ref);
    #0.1;
    check(ref_mismatch && safe_state, "ref mismatch or safe_state not sticky");
    reset_ref($urandom_range(1, 4));
    @(posedge clk_ref);
    #0.1;
    check(!ref_mismatch, "ref mismatch not cleared by the clk_ref reset");
  endtask

  // One compared bit forced for one cycle, on the main side or on the copy side
  localparam int unsigned CMP_MAX_W = 1024;
  int unsigned sys_cmp_w;
  int unsigned ref_cmp_w;

  initial begin
    sys_cmp_w = $bits(u_ls_sys.u_cmp.main_outputs);
    ref_cmp_w = $bits(u_fault.g_lockstep.u_lockstep_ref.u_cmp.main_outputs);
  end

  task automatic inject_sys(bit in_copy, int unsigned index);
    logic [CMP_MAX_W-1:0] value;
    int unsigned edges;
    repeat ($urandom_range(20, 100)) @(negedge clk_sys);
    sys_armed = 1'b1;
    if (in_copy) begin
      value = CMP_MAX_W'(u_ls_sys.u_cmp.copy_outputs);
      value[index] = !value[index];
      force u_ls_sys.u_cmp.copy_outputs = value[$bits(u_ls_sys.u_cmp.copy_outputs)-1:0];
    end else begin
      value = CMP_MAX_W'(u_ls_sys.u_cmp.main_outputs);
      value[index] = !value[index];
      force u_ls_sys.u_cmp.main_outputs = value[$bits(u_ls_sys.u_cmp.main_outputs)-1:0];
    end
    @(posedge clk_sys);
    #0.1;
    release u_ls_sys.u_cmp.copy_outputs;
    release u_ls_sys.u_cmp.main_outputs;
    edges = sys_mismatch ? 1 : BOUND + 1;
    if (!sys_mismatch) begin
      edges_to_flag(1'b0, edges);
      edges++;
    end
    check(
        edges <= BOUND, $sformatf(
        "forced %s compared bit %0d of the controller not flagged", in_copy ? "copy" : "main", index
        ));
    reset_sys(2);
  endtask

  task automatic inject_ref(bit in_copy, int unsigned index);
    logic [CMP_MAX_W-1:0] value;
    int unsigned edges;
    repeat ($urandom_range(5, 20)) @(negedge clk_ref);
    ref_armed = 1'b1;
    if (in_copy) begin
      value = CMP_MAX_W'(u_fault.g_lockstep.u_lockstep_ref.u_cmp.copy_outputs);
      value[index] = !value[index];
      force u_fault.g_lockstep.u_lockstep_ref.u_cmp.copy_outputs = value[$bits(
          u_fault.g_lockstep.u_lockstep_ref.u_cmp.copy_outputs
      )-1:0];
    end else begin
      value = CMP_MAX_W'(u_fault.g_lockstep.u_lockstep_ref.u_cmp.main_outputs);
      value[index] = !value[index];
      force u_fault.g_lockstep.u_lockstep_ref.u_cmp.main_outputs = value[$bits(
          u_fault.g_lockstep.u_lockstep_ref.u_cmp.main_outputs
      )-1:0];
    end
    @(posedge clk_ref);
    #0.1;
    release u_fault.g_lockstep.u_lockstep_ref.u_cmp.copy_outputs;
    release u_fault.g_lockstep.u_lockstep_ref.u_cmp.main_outputs;
    edges = ref_mismatch ? 1 : BOUND + 1;
    if (!ref_mismatch) begin
      edges_to_flag(1'b1, edges);
      edges++;
    end
    check(edges <= BOUND, $sformatf(
          "forced %s compared bit %0d of the core not flagged", in_copy ? "copy" : "main", index));
    reset_ref(2);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  string test_name;

  // Long traffic with resets of either domain alone, at random times
  task automatic run_random(int unsigned ref_cycles);
    fork
      begin
        repeat (ref_cycles / 400) begin
          repeat ($urandom_range(100, 700)) @(negedge clk_ref);
          if (chance(2)) reset_sys($urandom_range(1, 30));
          else reset_ref($urandom_range(1, 5));
        end
      end
    join
  endtask

  task automatic run_flips(bit in_copy);
    fork
      for (int unsigned i = 0; i < FO_STATE_W; i++) flip_sys(in_copy, i);
      for (int unsigned i = 0; i < FAULT_STATE_W; i++) flip_ref(in_copy, i);
    join
  endtask

  task automatic run_injections(bit in_copy);
    fork
      for (int unsigned i = 0; i < sys_cmp_w; i++) inject_sys(in_copy, i);
      for (int unsigned i = 0; i < ref_cmp_w; i++) inject_ref(in_copy, i);
    join
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("watchdog=%d", watchdog));
    seed = reseed_process("test");
    fork
      reset_sys(4);
      reset_ref(4);
    join
    started = 1'b1;
    case (test_name)
      "random": begin
        run_random(100_000);
        $display("%0d and %0d resets, %0d failovers, %0d failbacks, modes %b", sys_resets,
                 ref_resets, failovers, failbacks, modes_seen);
        $display("%0d confirmations, %0d error_out toggles", confirmations, error_toggles);
        check(frozen_cycles == 0, "error_out frozen without a mismatch");
        check(sys_resets > 20 && ref_resets > 20, "too few resets of one domain alone");
        check(failovers > 20 && failbacks > 5, "controller rarely left the primary");
        check(modes_seen[5:0] == '1, "controller missed a state");
        check(confirmations > 1000 && error_toggles > 1000, "fault core traffic too thin");
      end
      "distrust": begin
        distrust_one_in = 800;
        run_random(100_000);
        $display("%0d and %0d resets, %0d failovers, %0d failbacks, %0d from distrust", sys_resets,
                 ref_resets, failovers, failbacks, distrusted_failbacks);
        $display("%0d cycles of both_bad on the primary", both_bad_primary);
        check(sys_resets > 20 && ref_resets > 20, "too few resets of one domain alone");
        check(distrusted_failbacks > 20, "too few failbacks from a distrusted secondary");
        check(both_bad_primary > 1000, "too few cycles of both_bad on the primary");
      end
      "flip_main": run_flips(1'b0);
      "flip_copy": run_flips(1'b1);
      "inject_main": run_injections(1'b0);
      "inject_copy": run_injections(1'b1);
      default: check(1'b0, {"unknown test ", test_name});
    endcase
    check(sys_false == 0, $sformatf("%0d clk_sys cycles with a false mismatch", sys_false));
    check(ref_false == 0, $sformatf("%0d clk_ref cycles with a false mismatch", ref_false));
    check(pin_errors == 0, $sformatf(
          "%0d cycles with error_out moving or safe_state low", pin_errors));
    $display("%s: %0d sys and %0d ref cycles, %0d checks, %0d frozen error_out cycles", test_name,
             sys_cycle, ref_cycle, checks, frozen_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk_ref) begin
    if (ref_cycle > watchdog) begin
      $display("TEST FAILED: watchdog after %0d clk_ref cycles", ref_cycle);
      $finish;
    end
  end

endmodule

// Unit test of the self-test with the real detector and cross-check as its targets
`timescale 1ns / 1ps

module tb_selftest #(
    parameter bit EN_NET = 1'b0
);
  import wtb_pkg::*;
  import wtb_seed_pkg::*;

  localparam int SLOT = 1024;
  localparam int ROUND_POSITION = 512;
  localparam int DET_RESULT_POSITION = 520;
  localparam int DEADLINE_POSITION = 527;
  localparam int TICK_LOW_W = SLOT_TICKS_LOG2 + SLOT_IDX_W;
  localparam time_t NS = time_t'(1) << FRAC_W;

  int checks = 0;
  int errors = 0;
  longint unsigned watchdog = 0;
  longint unsigned watchdog_limit;
  int seed;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR: %s (k=%0d)", what, k);
    end
  endtask

  // Clock with a stall switch, synchronous reset
  logic clk = 1'b0;
  bit   clk_run = 1'b1;
  logic rst_n = 1'b0;

  always #10 if (clk_run) clk = !clk;

  wtb_cfg_if cfg_if ();
  wtb_snap_if snap_if ();
  wtb_ref_stat_if stat_if ();

  // Tick count as the secondary timer keeps it
  longint k = 0;
  int position;

  always @(posedge clk) begin
    if (!rst_n) k <= 0;
    else k <= k + 1;
  end

  assign position = int'(k % SLOT);

  // Detector
  logic det_fast;
  logic det_slow;
  logic det_phase;
  logic det_valid;
  logic det_ready;
  logic [1:0] det_check;
  logic det_above;
  logic det_negative;
  logic det_done;
  logic det_over;
  logic det_under;
  logic det_off_zero;
  logic det_counted;

  wtb_detector u_detector (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg_if.dst),
      .snap            (snap_if.sink),
      .tick_count      (TICK_LOW_W'(k)),
      .set_reload      (1'b0),
      .stat            (stat_if.det),
      .fault_fast      (det_fast),
      .fault_slow      (det_slow),
      .fault_phase     (det_phase),
      .lost_sys        (),
      .sys_reset       (),
      .sys_reload      (),
      .eval            (),
      .counted         (det_counted),
      .first_fast_slot (),
      .first_slow_slot (),
      .first_phase_slot(),
      .inj_valid       (det_valid),
      .inj_ready       (det_ready),
      .inj_check       (det_check),
      .inj_above       (det_above),
      .inj_negative    (det_negative),
      .inj_done        (det_done),
      .inj_over        (det_over),
      .inj_under       (det_under),
      .inj_off_zero    (det_off_zero)
  );

  // Cross-check, fed with pairs at zero offset
  logic  xc_valid;
  logic  xc_ready;
  logic  xc_above;
  logic  xc_negative;
  logic  xc_done;
  logic  xc_over;
  logic  xc_band;
  time_t sec_time;

  assign sec_time = time_t'(k) * time_t'(20) * NS + time_t'(64'd1_000_000) * NS;

  wtb_xcheck u_xcheck (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg_if.dst),
      .snap_in            (snap_if.sink),
      .sec_time           (sec_time),
      .tick_count         (tick_num_t'(k)),
      .sec_valid          (1'b1),
      .restart_tgl        (1'b0),
      .selftest_valid     (xc_valid),
      .selftest_ready     (xc_ready),
      .selftest_above     (xc_above),
      .selftest_negative  (xc_negative),
      .selftest_done      (xc_done),
      .selftest_over      (xc_over),
      .band_fault         (xc_band),
      .missing_fault      (),
      .excursion_tgl      (),
      .offset             (),
      .offset_valid       (),
      .offset_tick        (),
      .offset_on_secondary(),
      .stat               (stat_if.xc)
  );

  // Network checks, with no samples and the vote held in qualify
  wtb_net_if net_if ();
  wtb_vote_if vote_if ();
  logic net_valid;
  logic net_ready;
  logic [1:0] net_check;
  logic net_above;
  logic net_negative;
  logic net_done;
  logic net_over;
  logic net_under;
  logic net_off_zero;

  assign net_if.sample_valid = 1'b0;
  assign net_if.sample_tick = '0;
  assign net_if.sample_time = '0;
  assign net_if.sample_net_valid = 1'b0;
  assign net_if.net_valid = 1'b1;
  assign net_if.lost = 1'b0;
  assign net_if.in_reset = 1'b0;
  assign vote_if.state = NET_QUALIFY;
  assign vote_if.restart = 1'b0;

  wtb_net_check u_net (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_if.dst),
      .snap        (snap_if.sink),
      .net         (net_if.sink),
      .tick_count  (TICK_LOW_W'(k)),
      .det_counted (det_counted),
      .set_reload  (1'b0),
      .vote        (vote_if.check),
      .stat        (stat_if.net),
      .inj_valid   (net_valid),
      .inj_ready   (net_ready),
      .inj_check   (net_check),
      .inj_above   (net_above),
      .inj_negative(net_negative),
      .inj_done    (net_done),
      .inj_over    (net_over),
      .inj_under   (net_under),
      .inj_off_zero(net_off_zero)
  );

  logic fault_det;
  logic fault_xc;

  wtb_selftest #(
      .EN_NET(EN_NET)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_if.dst),
      .slot_position(SLOT_TICKS_LOG2'(k)),
      .det_valid    (det_valid),
      .det_ready    (det_ready),
      .det_check    (det_check),
      .det_above    (det_above),
      .det_negative (det_negative),
      .det_done     (det_done),
      .det_over     (det_over),
      .det_under    (det_under),
      .det_off_zero (det_off_zero),
      .net_valid    (net_valid),
      .net_ready    (net_ready),
      .net_check    (net_check),
      .net_above    (net_above),
      .net_negative (net_negative),
      .net_done     (net_done),
      .net_over     (net_over),
      .net_under    (net_under),
      .net_off_zero (net_off_zero),
      .xc_valid     (xc_valid),
      .xc_ready     (xc_ready),
      .xc_above     (xc_above),
      .xc_negative  (xc_negative),
      .xc_done      (xc_done),
      .xc_over      (xc_over),
      .fault_det    (fault_det),
      .fault_xc     (fault_xc),
      .stat         (stat_if.selftest)
  );

  // Snapshot pairs: one per 16 ticks, arriving 15 to 17 ticks after their tick, so that some
  // meet the cross-check injections of a round
  longint pair_at = -1;
  snap_t  pair_snap;

  initial begin
    void'(reseed_process("snapshot pairs", 1));
    forever begin
      @(posedge clk);
      snap_if.snap_valid <= 1'b0;
      snap_if.act_code   <= ACT_CODE_W'(k * 7);
      if (!rst_n) begin
        pair_at = -1;
      end else begin
        if (k % 16 == 0) begin
          pair_snap = '0;
          pair_snap.tick = tick_num_t'(k);
          pair_snap.sys_count = SYS_CNT_W'(k * 36 / 5);
          pair_snap.pri_time = sec_time + (time_t'(cfg_if.active.xc_latency) << 16);
          pair_at = k + 15 + longint'($urandom_range(0, 2));
        end
        if (k == pair_at) begin
          snap_if.snap_valid <= 1'b1;
          snap_if.snap <= pair_snap;
        end
      end
    end
  end

  // Stuck compares and answers, applied by force to the real comparators or to the self-test's
  // inputs; the model below predicts the verdict from them on its own
  typedef enum int {
    STUCK_NONE,
    STUCK_FAST_OVER_0,
    STUCK_SLOW_OVER_1,
    STUCK_PHASE_UNDER_1,
    STUCK_PHASE_UNDER_0,
    STUCK_BAND_0,
    STUCK_BAND_1,
    STUCK_CALM_0,
    STUCK_DET_READY_0,
    STUCK_DET_DONE_0,
    STUCK_XC_READY_0,
    STUCK_XC_DONE_0,
    STUCK_DET_DONE_1,
    STUCK_XC_DONE_1,
    STUCK_NET_PN_OVER_0,
    STUCK_NET_NR_UNDER_1,
    STUCK_NET_READY_0,
    STUCK_NET_DONE_0,
    STUCK_NET_DONE_1
  } stuck_e;

  stuck_e stuck = STUCK_NONE;

  function automatic bit det_answer_missing(stuck_e s);
    return s == STUCK_DET_READY_0 || s == STUCK_DET_DONE_0 ||
        (EN_NET && (s == STUCK_NET_READY_0 || s == STUCK_NET_DONE_0));
  endfunction

  function automatic bit xc_answer_missing(stuck_e s);
    return s == STUCK_XC_READY_0 || s == STUCK_XC_DONE_0;
  endfunction

  // A forced compare or handshake breaks what the checkers of the targets and of the self-test
  // expect, for example a slow fault confirmed by forced over answers at evaluations, so their
  // assertions are off while the force is on. The scope is ignored in Verilator, which turns
  // every assertion off.
  task automatic apply_stuck(stuck_e which);
    $assertoff(0, u_detector.u_fast.u_det_check_chk, u_detector.u_slow.u_det_check_chk,
               u_detector.u_phase.u_det_check_chk, u_xcheck.u_xcheck_chk, dut.u_selftest_chk,
               u_net.u_net_check_chk);
    case (which)
      STUCK_FAST_OVER_0: force u_detector.u_fast.over = 1'b0;
      STUCK_SLOW_OVER_1: force u_detector.u_slow.over = 1'b1;
      STUCK_PHASE_UNDER_1: force u_detector.u_phase.under = 1'b1;
      STUCK_PHASE_UNDER_0: force u_detector.u_phase.under = 1'b0;
      STUCK_BAND_0: force u_xcheck.over_band = 1'b0;
      STUCK_BAND_1: force u_xcheck.over_band = 1'b1;
      STUCK_CALM_0: force det_under = 1'b0;
      STUCK_DET_READY_0: force det_ready = 1'b0;
      STUCK_DET_DONE_0: force det_done = 1'b0;
      STUCK_XC_READY_0: force xc_ready = 1'b0;
      STUCK_XC_DONE_0: force xc_done = 1'b0;
      STUCK_DET_DONE_1: force det_done = 1'b1;
      STUCK_XC_DONE_1: force xc_done = 1'b1;
      STUCK_NET_PN_OVER_0: force u_net.g_series[1].u_series.g_kind[0].u_check.over = 1'b0;
      STUCK_NET_NR_UNDER_1: force u_net.g_series[0].u_series.g_kind[2].u_check.under = 1'b1;
      STUCK_NET_READY_0: force net_ready = 1'b0;
      STUCK_NET_DONE_0: force net_done = 1'b0;
      STUCK_NET_DONE_1: force net_done = 1'b1;
      default: ;
    endcase
    stuck = which;
  endtask

  task automatic release_stuck();
    release u_detector.u_fast.over;
    release u_detector.u_slow.over;
    release u_detector.u_phase.under;
    release u_xcheck.over_band;
    release det_under;
    release det_ready;
    release det_done;
    release xc_ready;
    release xc_done;
    release u_net.g_series[1].u_series.g_kind[0].u_check.over;
    release u_net.g_series[0].u_series.g_kind[2].u_check.under;
    release net_ready;
    release net_done;
    // A released flop output keeps the forced value until its next edge
    repeat (2) @(negedge clk);
    $asserton(0, u_detector.u_fast.u_det_check_chk, u_detector.u_slow.u_det_check_chk,
              u_detector.u_phase.u_det_check_chk, u_xcheck.u_xcheck_chk, dut.u_selftest_chk,
              u_net.u_net_check_chk);
    stuck = STUCK_NONE;
  endtask

  // Answer of a correct comparator, changed by the stuck signal. A below value is OFF - 1, so it
  // is calm unless OFF is zero.
  function automatic bit det_round_fails(stuck_e s, cfg_t c);
    bit fails;
    bit over;
    bit under;
    bit calm_due;
    logic [THR_W-1:0] off[3];
    off   = '{c.det_fast_off, c.det_slow_off, c.det_phase_off};
    fails = 1'b0;
    for (int check = 0; check < 3; check++) begin
      calm_due = off[check] != '0;
      for (int above = 0; above < 2; above++) begin
        over  = above == 1;
        under = above == 0 && calm_due;
        if (check == 0 && s == STUCK_FAST_OVER_0) over = 1'b0;
        if (check == 1 && s == STUCK_SLOW_OVER_1) over = 1'b1;
        if (check == 2 && s == STUCK_PHASE_UNDER_1) under = 1'b1;
        if (check == 2 && s == STUCK_PHASE_UNDER_0) under = 1'b0;
        if (s == STUCK_CALM_0) under = 1'b0;
        if (above == 1) fails |= !(over && !under);
        else fails |= over || under != calm_due;
      end
    end
    // A network series that disagrees with the other answers over and under at once
    if (EN_NET && s inside {STUCK_NET_PN_OVER_0, STUCK_NET_NR_UNDER_1}) fails = 1'b1;
    // An answer without an injection, in the first cycle of the round
    return fails || s == STUCK_DET_DONE_1 || (EN_NET && s == STUCK_NET_DONE_1);
  endfunction

  function automatic bit xc_round_fails(stuck_e s);
    return s inside {STUCK_BAND_0, STUCK_BAND_1, STUCK_XC_DONE_1};
  endfunction

  // Reference model of the rounds
  int m_count;
  bit m_parity;
  bit m_sign;
  bit m_det_round;
  bit m_xc_round;
  bit m_det_missing;
  bit m_xc_missing;
  bit m_fault_det;
  bit m_fault_xc;
  bit m_det_fails;
  bit m_xc_fails;
  int m_det_rounds;
  int m_xc_rounds;
  int det_index;
  int xc_index;
  int rounds_seen;
  int negative_rounds;
  int xc_late;

  function automatic void model_reset();
    m_count = 0;
    m_parity = 0;
    m_sign = 0;
    m_det_round = 0;
    m_xc_round = 0;
    m_fault_det = 0;
    m_fault_xc = 0;
    m_det_rounds = 0;
    m_xc_rounds = 0;
    det_index = 6;
    xc_index = 2;
  endfunction

  bit prev_fault_det;
  bit prev_fault_xc;
  logic [31:0] prev_status;

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > watchdog_limit) begin
      $display("TEST FAILED: cycle watchdog");
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      model_reset();
    end else begin
      // Status of this cycle against the model, away from the round's own cycles
      if (position < ROUND_POSITION || position > 530) begin
        check(
            stat_if.selftest_status == {
              14'd0, m_fault_xc, m_fault_det, 8'(m_xc_rounds), 8'(m_det_rounds)
              },
            $sformatf(
            "status %h, model fault %b %b rounds %0d %0d",
            stat_if.selftest_status,
            m_fault_xc,
            m_fault_det,
            m_xc_rounds,
            m_det_rounds
            ));
      end
      check(fault_det == stat_if.selftest_status[16] && fault_xc == stat_if.selftest_status[17],
            "fault outputs equal the status bits");

      // Levels change only where the specification puts them
      if (fault_det != prev_fault_det) begin
        check(
            position == DET_RESULT_POSITION || position == ROUND_POSITION + 1 ||
                  position == DEADLINE_POSITION + 1,
            $sformatf("fault 14 level changed at position %0d", position));
      end
      if (fault_xc != prev_fault_xc) begin
        check(
            position == 516 || position == 517 || position == ROUND_POSITION + 1 ||
                  position == DEADLINE_POSITION + 1,
            $sformatf("fault 15 level changed at position %0d", position));
        if (position == 517) xc_late++;
      end

      // Injection order and values
      if (det_valid && det_ready) begin
        check(det_index < 6, "detector injection outside a round");
        check(position == ROUND_POSITION + 1 + det_index, $sformatf(
              "detector injection %0d at position %0d", det_index, position));
        check(det_check == 2'(det_index / 2) && det_above == (det_index % 2 == 0), $sformatf(
              "detector injection %0d is check %0d above %b", det_index, det_check, det_above));
        check(det_negative == m_sign, "detector injection sign");
        det_index++;
      end
      if (xc_valid && xc_ready) begin
        check(xc_index < 2, "cross-check injection outside a round");
        check(position >= ROUND_POSITION + 1 && position <= ROUND_POSITION + 3, $sformatf(
              "cross-check injection at position %0d", position));
        check(xc_above == (xc_index == 0) && xc_negative == m_sign, "cross-check injection");
        xc_index++;
      end
      if (stuck != STUCK_DET_READY_0) begin
        check(!(det_valid && !det_ready), "the detector is always ready for a round");
      end

      // Round results, at the positions the status check leaves out. A round with a missing
      // answer fails at its deadline and is not counted.
      if (position == DET_RESULT_POSITION - 1 && m_det_round && !m_det_missing) begin
        check(det_index == 6, "every detector injection of the round was sent");
        m_fault_det = m_det_fails;
        m_det_rounds++;
        m_det_round = 0;
      end
      if (position == 519 && m_xc_round && !m_xc_missing) begin
        check(xc_index == 2, "every cross-check injection of the round was sent");
        m_fault_xc = m_xc_fails;
        m_xc_rounds++;
        m_xc_round = 0;
      end
      if (position == DEADLINE_POSITION) begin
        check(!det_valid && !xc_valid || m_det_missing || m_xc_missing,
              "no injection waiting at the deadline");
        if (m_det_round) m_fault_det = 1'b1;
        if (m_xc_round) m_fault_xc = 1'b1;
        m_det_round = 0;
        m_xc_round  = 0;
      end

      // Decision at position 512 with the set in force
      if (position == ROUND_POSITION) begin
        if (!cfg_if.active.selftest_en) begin
          m_count = 0;
          m_fault_det = 0;
          m_fault_xc = 0;
        end else if (m_count + 1 >= int'(cfg_if.active.selftest_period)) begin
          m_count = 0;
          m_det_round = 1;
          m_xc_round = 1;
          m_sign = m_parity;
          m_parity = !m_parity;
          m_det_fails = det_round_fails(stuck, cfg_if.active);
          m_xc_fails = xc_round_fails(stuck);
          m_det_missing = det_answer_missing(stuck);
          m_xc_missing = xc_answer_missing(stuck);
          det_index = 0;
          xc_index = 0;
          rounds_seen++;
          negative_rounds += m_sign;
        end else begin
          m_count++;
        end
      end
    end
    prev_fault_det = fault_det;
    prev_fault_xc = fault_xc;
    prev_status = stat_if.selftest_status;
  end

  // Configuration in clk_ref
  cfg_t cfg;

  task automatic load(input cfg_t c);
    @(negedge clk);
    cfg = c;
    cfg_if.active = c;
    cfg_if.load = 1'b1;
    @(negedge clk);
    cfg_if.load = 1'b0;
  endtask

  // A valid set with new thresholds and band
  function automatic cfg_t random_thresholds(cfg_t c);
    int unsigned band;
    c.det_fast_on = THR_W'($urandom_range(60, 4000));
    c.det_fast_off = THR_W'($urandom_range(0, int'(c.det_fast_on) - 1));
    c.det_slow_on = THR_W'($urandom_range(80, 65535));
    c.det_slow_off = THR_W'($urandom_range(0, int'(c.det_slow_on) - 1));
    c.det_phase_on = THR_W'($urandom_range(1, 65535));
    c.det_phase_off = THR_W'($urandom_range(0, int'(c.det_phase_on) - 1));
    // The band is drawn into a variable first, and not in an operand of ?:. The simulator
    // splits an assignment to a field that spans two words into one per word, and a draw on
    // its right side would run twice.
    if ($urandom_range(1, 3) == 1) band = 32'd1;
    else band = $urandom();
    c.xc_band = band == 0 ? 32'd1 : band;
    // OFF at zero, where no below value is calm
    if ($urandom_range(0, 3) == 0) c.det_fast_off = '0;
    if ($urandom_range(0, 3) == 0) c.det_slow_off = '0;
    if ($urandom_range(0, 3) == 0) c.det_phase_off = '0;
    c.net_fast_on   = NET_THR_W'($urandom_range(1, 65535));
    c.net_fast_off  = NET_THR_W'($urandom_range(0, int'(c.net_fast_on) - 1));
    c.net_slow_on   = NET_THR_W'($urandom_range(1, 65535));
    c.net_slow_off  = NET_THR_W'($urandom_range(0, int'(c.net_slow_on) - 1));
    c.net_phase_on  = NET_THR_W'($urandom_range(1, 65535));
    c.net_phase_off = NET_THR_W'($urandom_range(0, int'(c.net_phase_on) - 1));
    return c;
  endfunction

  task automatic wait_position(int target);
    @(negedge clk);
    while (position != target) @(negedge clk);
  endtask

  task automatic wait_slots(int n);
    repeat (n * SLOT) @(negedge clk);
  endtask

  // Reset with the reset set, and the first cycle after it
  task automatic ref_reset();
    @(negedge clk);
    rst_n = 1'b0;
    cfg = cfg_reset();
    cfg_if.active = cfg;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    check(stat_if.selftest_status == 32'd0 && !fault_det && !fault_xc,
          "status and faults zero in the first cycle after the reset");
    check(!det_valid && !xc_valid, "no injection in the first cycle after the reset");
  endtask

  // Keep a force out of a round's own cycles, its deadline included
  task automatic wait_outside_round();
    while (position > ROUND_POSITION - 4 && position < DEADLINE_POSITION + 4) @(negedge clk);
  endtask

  // Stuck compare or answer from a random point until its fault rises, then release and clear.
  // A wrong answer is flagged at the end of the next round, a missing one at its deadline.
  task automatic stuck_case(stuck_e which, bit detectable);
    longint start;
    longint bound;
    int period;
    bit seen;
    bit on_xc;
    period = int'(cfg.selftest_period);
    on_xc  = which inside {STUCK_BAND_0, STUCK_BAND_1, STUCK_XC_READY_0, STUCK_XC_DONE_0,
                           STUCK_XC_DONE_1};
    bound = longint'(period) * SLOT + 8;
    if (det_answer_missing(which) || xc_answer_missing(which)) bound = longint'(period) * SLOT + 16;
    repeat ($urandom_range(1, period * SLOT)) @(negedge clk);
    wait_outside_round();
    apply_stuck(which);
    start = k;
    seen  = 1'b0;
    while (k - start <= bound + 2 && !seen) begin
      @(negedge clk);
      seen = on_xc ? fault_xc : fault_det;
    end
    if (detectable) begin
      check(seen && (k - start) <= bound, $sformatf(
            "stuck compare %s flagged after %0d cycles, bound %0d", which.name(), k - start, bound
            ));
      $display("RESULT stuck %s: fault after %0d clk_ref cycles (bound %0d)", which.name(),
               k - start, bound);
    end else begin
      check(!seen, $sformatf("stuck %s is outside what the rounds check", which.name()));
    end
    wait_outside_round();
    release_stuck();
    wait_slots(period + 1);
    check(!fault_det && !fault_xc, "fault levels low after a passing round");
  endtask

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 400_000;
    seed = reseed_process("test");
    cfg = cfg_reset();
    cfg_if.active = cfg;
    cfg_if.load = 1'b0;
    snap_if.snap_valid = 1'b0;
    snap_if.snap = '0;
    snap_if.act_code = '0;
    snap_if.ref_gap = 1'b0;
    snap_if.sys_in_reset = 1'b0;
    snap_if.sys_faults = '0;
    rounds_seen = 0;
    negative_rounds = 0;
    xc_late = 0;
    model_reset();

    // Reset set: period 4, first round in slot 3
    ref_reset();
    wait_position(ROUND_POSITION + 1);
    check(det_valid == 1'b0, "no round in slot 0");
    while (k < 3 * SLOT + ROUND_POSITION + 1) @(negedge clk);
    check(det_valid && position == ROUND_POSITION + 1, "first round in slot 3");
    wait_slots(9);
    check(m_det_rounds == 3, $sformatf("%0d rounds in 12 slots at period 4", m_det_rounds));

    // Every slot, with thresholds and band changed at random cycles, rounds included
    cfg.selftest_period = 16'd1;
    load(cfg);
    for (int i = 0; i < 120; i++) begin
      if (i % 3 == 0) wait_position(ROUND_POSITION + 1 + $urandom_range(0, 5));
      else repeat ($urandom_range(50, 900)) @(negedge clk);
      load(random_thresholds(cfg));
    end
    cfg = cfg_reset();
    cfg.selftest_period = 16'd1;
    load(cfg);

    // Period changes and the enable, at slot boundaries as the loads come
    for (int i = 0; i < 16; i++) begin
      wait_position(0);
      cfg.selftest_period = 16'($urandom_range(1, 5));
      cfg.selftest_en = $urandom_range(0, 3) != 0;
      cfg_if.active = cfg;
      wait_slots($urandom_range(1, 6));
    end
    cfg.selftest_en = 1'b1;
    cfg.selftest_period = 16'd2;
    load(cfg);
    wait_slots(3);

    // Stuck comparators and answers, each flagged within one period: a wrong or untimely answer
    // at the end of the round, a missing one at its deadline
    for (int which = int'(STUCK_FAST_OVER_0); which <= int'(STUCK_XC_DONE_1); which++) begin
      stuck_case(stuck_e'(which), 1'b1);
    end

    // A wrong, missing or untimely network answer fails the detector's round, and without EN_NET
    // the network checks are not asked
    for (int which = int'(STUCK_NET_PN_OVER_0); which <= int'(STUCK_NET_DONE_1); which++) begin
      stuck_case(stuck_e'(which), EN_NET);
    end

    // With OFF at zero no value is calm, so a calm compare stuck at false gives the right answer
    cfg.det_phase_off = '0;
    load(cfg);
    wait_slots(2);
    stuck_case(STUCK_PHASE_UNDER_0, 1'b0);
    cfg = cfg_reset();
    cfg.selftest_period = 16'd2;
    load(cfg);
    wait_slots(2);

    // Enable cleared while a fault is up lowers it at the next position 512
    apply_stuck(STUCK_BAND_0);
    wait_slots(3);
    check(fault_xc, "stuck band compare flagged");
    cfg.selftest_en = 1'b0;
    load(cfg);
    wait_position(ROUND_POSITION + 1);
    check(!fault_xc && !fault_det, "faults low once the self-test is disabled");
    release_stuck();
    cfg.selftest_en = 1'b1;
    load(cfg);
    wait_slots(3);

    // clk_ref stall in the middle of a round. It ends off the 10 ns grid of the clock process,
    // so that process never sees clk_run change in its own time step.
    wait_position(ROUND_POSITION + 3);
    clk_run = 1'b0;
    #2005;
    clk_run = 1'b1;
    wait_slots(4);

    // Reset in the middle of a round with a fault up, then the reset set again
    apply_stuck(STUCK_FAST_OVER_0);
    wait_slots(3);
    check(fault_det, "stuck fast compare flagged");
    wait_position(ROUND_POSITION + 3);
    release_stuck();
    ref_reset();
    wait_slots(8);
    check(m_det_rounds == 2 && m_xc_rounds == 2, "rounds counted from the reset");

    $display("%0d rounds, %0d with negative values, %0d cross-check results late by a pair",
             rounds_seen, negative_rounds, xc_late);
    check(rounds_seen > 60 && negative_rounds > 25, "rounds of both signs");
    check(xc_late > 0, "a pair delayed a cross-check injection at least once");
    $display("%0d checks, %0d errors", checks, errors);
    if (checks > 0 && errors == 0) $display("TEST PASSED: selftest, EN_NET %0d", EN_NET);
    else $display("TEST FAILED: selftest");
    $finish;
  end

endmodule
